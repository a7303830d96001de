// CPU cluster with a small MESI and O cache and a write-back buffer

typedef struct {
  int         state;
  line_data_t data;
} cache_line_t;

typedef struct {
  int        slice;
  dat_flit_t beats[2];
} wb_send_t;

typedef struct {
  int         state;  // M or O while valid, I once a snoop took the line
  line_data_t data;
} wb_entry_t;

class chx_cluster extends chx_agent;
  cache_line_t cache[line_t];
  wb_entry_t wbb[line_t];
  snp_item_t snp_q[$];
  snp_flit_t pending_set[$];
  bit hold_snoops;  // answer nothing until released
  bit hold_set_snoops;  // leave SnpCleanInvSet untouched until released
  snp_flit_t held_set[$];
  bit hold_wb_data;  // keep WriteBack data until released
  wb_send_t held_wb[$];
  int answer_state = -1;  // STATE of the next snoop answer on s_rsp, whatever the rules say

  function new(int id, chx_cfg cfg, chx_fabric fab, chx_check chk);
    super.new(id, cfg, fab, chk);
  endfunction

  virtual function void reset();
    super.reset();
    cache.delete();
    wbb.delete();
    snp_q.delete();
    pending_set.delete();
    held_set.delete();
    held_wb.delete();
    hold_snoops = 0;
    hold_set_snoops = 0;
    hold_wb_data = 0;
    answer_state = -1;
  endfunction

  function int state_of(line_t line);
    return cache.exists(line) ? cache[line].state : `CHX_ST_I;
  endfunction

  function void set_state(line_t line, int state);
    if (state == `CHX_ST_I) cache.delete(line);
    else cache[line].state = state;
    if (sb != null) sb.cache_state_changed(id, line, state);
  endfunction

  function void do_store(line_t line);
    cache[line].data[63:0] = cache[line].data[63:0] + 1;
    cache[line].state = `CHX_ST_M;
    if (sb != null) begin
      sb.cache_state_changed(id, line, `CHX_ST_M);
      sb.store_done(id, line, cache[line].data[63:0]);
    end
    chk.store(id, line, cache[line].data[63:0]);
  endfunction

  function void do_load(line_t line);
    chk.load(id, line, cache[line].data);
    if (sb != null) sb.load_done(id, line, cache[line].data);
  endfunction

  // Operations started by tests and generators. Each returns a finished txn on a hit.
  function chx_txn load(line_t line);
    chx_txn t = new_txn(`CHX_OP_READ_SHARED, line);
    if (cache.exists(line)) begin
      do_load(line);
      t.done = 1;
      return t;
    end
    issue(t);
    return t;
  endfunction

  function chx_txn store(line_t line);
    int st = state_of(line);
    chx_txn t;
    if (st == `CHX_ST_E || st == `CHX_ST_M) begin
      t = new_txn(`CHX_OP_READ_UNIQUE, line);
      do_store(line);
      t.done = 1;
      return t;
    end
    t = new_txn(st == `CHX_ST_I ? `CHX_OP_READ_UNIQUE : `CHX_OP_CLEAN_UNIQUE, line);
    t.store = 1;
    issue(t);
    return t;
  endfunction

  // Exclusive pair: ReadShared with EXCL from I, then CleanUnique with EXCL from S or O
  function chx_txn load_excl(line_t line);
    chx_txn t = new_txn(`CHX_OP_READ_SHARED, line);
    t.excl = 1;
    issue(t);
    return t;
  endfunction

  function chx_txn store_excl(line_t line);
    chx_txn t = new_txn(`CHX_OP_CLEAN_UNIQUE, line);
    t.excl  = 1;
    t.store = 1;
    issue(t);
    return t;
  endfunction

  // Evict a clean line, write back a dirty one
  function chx_txn evict(line_t line);
    int st = state_of(line);
    chx_txn t;
    if (st == `CHX_ST_M || st == `CHX_ST_O) begin
      t = new_txn(`CHX_OP_WRITE_BACK, line);
      wbb[line] = '{state: st, data: cache[line].data};
    end else begin
      t = new_txn(`CHX_OP_EVICT, line);
      if (st == `CHX_ST_I) begin
        t.done = 1;
        return t;
      end
    end
    set_state(line, `CHX_ST_I);
    issue(t);
    return t;
  endfunction

  // Send a request of any opcode, used by error tests
  function chx_txn raw(int op, line_t line, int slice);
    chx_txn t = new_txn(op, line);
    t.slice = slice;
    issue(t);
    return t;
  endfunction

  // Random held line not busy: kind 0 any, 1 clean, 2 dirty, 3 S or O, 4 any for another agent
  function bit pick_held(int kind, output line_t line);
    line_t cand[$];
    foreach (cache[l]) begin
      int st = cache[l].state;
      if (line_busy(l)) continue;
      if (kind == 1 && !(st == `CHX_ST_S || st == `CHX_ST_E)) continue;
      if (kind == 2 && !(st == `CHX_ST_M || st == `CHX_ST_O)) continue;
      if (kind == 3 && !(st == `CHX_ST_S || st == `CHX_ST_O)) continue;
      cand.push_back(l);
    end
    if (cand.size() == 0) return 0;
    line = cand[$urandom_range(cand.size()-1)];
    return 1;
  endfunction

  function bit full();
    return cache.size() >= cfg.cache_lines;
  endfunction

  virtual function void recv_rsp(int slice, rsp_flit_t r);
    chx_txn t;
    if (retry_rsp(slice, r)) return;
    if (!txns.exists(r.txnid)) begin
      chx_log::error($sformatf("agent %0d %s for unknown txn %0d", id, rsp_name(r.opcode), r.txnid
                     ));
      return;
    end
    t = txns[r.txnid];
    if (r.err == `CHX_ERR_FAULT) begin
      // error completion ends any request
      t.err = r.err;
      if (t.op == `CHX_OP_WRITE_BACK) wbb.delete(t.line);
      finish(t);
      return;
    end
    case (r.opcode)
      `CHX_RSP_COMP: begin
        if (t.op == `CHX_OP_EVICT) finish(t);
        else if (t.op == `CHX_OP_CLEAN_UNIQUE) begin
          t.err = r.err;
          // failed exclusive store: the line stays as it was, CompAck still follows
          if (t.excl && r.err == `CHX_ERR_EXFAIL) begin
            send_ack(t.slice, r.dbid, t.txnid, t.line);
            finish(t);
            return;
          end
          if (!cache.exists(t.line)) begin
            chx_log::error(
                $sformatf(
                "agent %0d CleanUnique %h got Comp after its copy was invalidated", id, t.line));
            cache[t.line] = '{state: `CHX_ST_I, data: '0};
          end
          if (r.state != `CHX_ST_E && r.state != `CHX_ST_M)
            chx_log::error($sformatf(
                           "agent %0d CleanUnique Comp with state %s", id, state_name(r.state)));
          // an O copy stays dirty
          set_state(t.line, cache[t.line].state == `CHX_ST_O ? `CHX_ST_M : `CHX_ST_E);
          if (t.store) do_store(t.line);
          send_ack(t.slice, r.dbid, t.txnid, t.line);
          finish(t);
        end else chx_log::error($sformatf("agent %0d Comp for %s", id, req_name(t.op)));
      end
      `CHX_RSP_COMP_DBID_RESP: begin
        if (t.op != `CHX_OP_WRITE_BACK)
          chx_log::error($sformatf("agent %0d CompDBIDResp for %s", id, req_name(t.op)));
        else begin
          dat_flit_t head = '{agent: 4'(id), txnid: r.dbid, default: 0};
          dat_flit_t beats[2];
          if (wbb[t.line].state == `CHX_ST_I) begin
            head.opcode = `CHX_DAT_CB_WR_CANCEL;
            head.state  = `CHX_ST_I;
          end else begin
            head.opcode = `CHX_DAT_CB_WR_DATA;
            head.state  = `CHX_ST_I;
          end
          dat_split(head, wbb[t.line].data, '1, beats);
          if (hold_wb_data) held_wb.push_back('{slice: t.slice, beats: beats});
          else fab.send_dat(t.slice, beats);
          wbb.delete(t.line);
          finish(t);
        end
      end
      default: chx_log::error($sformatf("agent %0d unexpected %s", id, rsp_name(r.opcode)));
    endcase
  endfunction

  virtual function void recv_dat(int slice, dat_flit_t d);
    chx_txn t;
    if (d.opcode == `CHX_DAT_COMP_DATA && !txns.exists(d.txnid) && faulted(d.txnid)) return;
    if (d.opcode != `CHX_DAT_COMP_DATA || !txns.exists(d.txnid)) begin
      chx_log::error($sformatf("agent %0d data opcode %0d for txn %0d", id, d.opcode, d.txnid));
      return;
    end
    t = txns[d.txnid];
    if (t.op != `CHX_OP_READ_SHARED && t.op != `CHX_OP_READ_UNIQUE && t.op != `CHX_OP_CLEAN_UNIQUE) begin
      chx_log::error($sformatf("agent %0d CompData for %s", id, req_name(t.op)));
      return;
    end
    t.data[d.beat*256+:256] = d.data;
    if (d.err == `CHX_ERR_FAULT) t.err = `CHX_ERR_FAULT;
    // The fault manager finishes a CompData cut by the fence with a beat 1 of its own, in state I
    if (t.beats == 0) begin
      t.state = d.state;
      t.dbid  = d.dbid;
    end else if ((d.state != t.state && !(d.beat && d.err == `CHX_ERR_FAULT)) || d.dbid != t.dbid)
      chx_log::error($sformatf("agent %0d CompData beats disagree", id));
    t.beats++;
    if (t.beats < 2) return;

    if (t.err == `CHX_ERR_FAULT) begin
      send_ack(t.slice, t.dbid, t.txnid, t.line);
      if (t.op == `CHX_OP_CLEAN_UNIQUE && cache.exists(t.line)) set_state(t.line, `CHX_ST_I);
      finish(t);
      return;
    end
    if (t.op == `CHX_OP_READ_SHARED) begin
      if (!(t.state inside {`CHX_ST_S, `CHX_ST_E}))
        chx_log::error($sformatf("agent %0d ReadShared filled in %s", id, state_name(t.state)));
    end else if (!(t.state inside {`CHX_ST_E, `CHX_ST_M}))
      chx_log::error($sformatf("agent %0d %s filled in %s", id, req_name(t.op), state_name(t.state)
                     ));
    if (cache.exists(t.line) && t.op != `CHX_OP_CLEAN_UNIQUE)
      chx_log::error($sformatf("agent %0d fill of line %h already held", id, t.line));
    cache[t.line] = '{state: t.state, data: t.data};
    if (sb != null) sb.cache_state_changed(id, t.line, t.state);
    if (t.store) do_store(t.line);
    else do_load(t.line);
    send_ack(t.slice, t.dbid, t.txnid, t.line);
    finish(t);
  endfunction

  virtual function void recv_snp(int slice, snp_flit_t s);
    snp_item_t item;
    int delay = cfg.snp_delay_max > 0 ? $urandom_range(cfg.snp_delay_max, cfg.snp_delay_min) : 0;
    if (id == cfg.slow_snp_agent) delay = cfg.slow_snp_cycles;
    item.due   = chx_log::cycle + delay;
    item.slice = slice;
    item.snp   = s;
    if (slice != slice_of(s.addr))
      chx_log::error($sformatf("agent %0d snoop for %h from slice %0d", id, s.addr, slice));
    snp_q.push_back(item);
  endfunction

  // Answer one snoop from the cache or the write-back buffer
  function void answer(int slice, snp_flit_t s);
    line_t line = s.addr;
    bit in_wbb = !cache.exists(line) && wbb.exists(line) && wbb[line].state != `CHX_ST_I;
    int st = in_wbb ? wbb[line].state : state_of(line);
    line_data_t data = in_wbb ? wbb[line].data : (cache.exists(line) ? cache[line].data : '0);
    int new_st = st;
    bit dirty = st == `CHX_ST_M || st == `CHX_ST_O;
    rsp_flit_t r = '{agent: 4'(id), txnid: s.txnid, opcode: `CHX_RSP_SNP_RESP, default: 0};
    dat_flit_t head = '{agent: 4'(id), txnid: s.txnid, default: 0};
    dat_flit_t beats[2];
    int fwd_state = -1;
    bit broadcast = $countones(s.tgtvec) > 1;

    chx_log::debug($sformatf(
                   "agent %0d %s %h in %s%s",
                   id,
                   snp_name(
                       s.opcode
                   ),
                   line,
                   state_name(
                       st
                   ),
                   in_wbb ? " (wb buffer)" : ""
                   ));
    case (s.opcode)
      `CHX_SNP_SHARED_FWD:
      if (st != `CHX_ST_I) begin
        fwd_state = `CHX_ST_S;
        new_st = dirty ? `CHX_ST_O : `CHX_ST_S;
      end
      `CHX_SNP_UNIQUE_FWD:
      if (st != `CHX_ST_I) begin
        fwd_state = dirty ? `CHX_ST_M : `CHX_ST_E;
        new_st = `CHX_ST_I;
      end
      `CHX_SNP_ONCE_FWD: if (st != `CHX_ST_I) fwd_state = `CHX_ST_I;
      `CHX_SNP_INVALID, `CHX_SNP_CLEAN_INV: new_st = `CHX_ST_I;
      `CHX_SNP_CLEAN_INV_SET: begin
        if (hold_set_snoops) held_set.push_back(s);
        else flush_set(s);
        return;
      end
      default: chx_log::error($sformatf("agent %0d snoop opcode %0d", id, s.opcode));
    endcase

    // on a broadcast only an E, O or M holder forwards
    if (broadcast && st == `CHX_ST_S && fwd_state >= 0) begin
      fwd_state = -1;
      if (s.opcode == `CHX_SNP_UNIQUE_FWD) new_st = `CHX_ST_I;
    end

    if (fwd_state >= 0) begin
      dat_flit_t fwd = '{
          opcode: `CHX_DAT_COMP_DATA,
          agent: s.fwdid,
          txnid: s.fwdtxnid,
          dbid: s.txnid,
          state: 3'(fwd_state),
          default: 0
      };
      if (s.fwdid >= 12) chx_log::error($sformatf("agent %0d forward to agent %0d", id, s.fwdid));
      else begin
        dat_split(fwd, data, '1, beats);
        fab.forward_dat(s.fwdid, beats);
      end
      r.opcode = `CHX_RSP_SNP_RESP_FWDED;
      r.state  = 3'(new_st);
      send_answer(slice, r);
    end else if (dirty && new_st == `CHX_ST_I) begin
      head.opcode = `CHX_DAT_SNP_RESP_DATA;
      head.state  = `CHX_ST_I;
      dat_split(head, data, '1, beats);
      fab.send_dat(slice, beats);
    end else begin
      r.state = st == `CHX_ST_I ? `CHX_ST_I : 3'(new_st);
      send_answer(slice, r);
    end

    if (in_wbb) wbb[line].state = new_st;
    else if (new_st != st) set_state(line, new_st);
  endfunction

  function void send_answer(int slice, rsp_flit_t r);
    if (answer_state >= 0) begin
      r.state = 3'(answer_state);
      answer_state = -1;
    end
    fab.send_rsp(slice, r);
  endfunction

  // A line of the set named by SnpCleanInvSet, whatever its tag
  static function bit in_set(line_t line, line_t addr);
    return line[11:0] == addr[11:0];
  endfunction

  // Set rebuild: copy back every line held in the set, then answer
  function void flush_set(snp_flit_t s);
    line_t held[$];
    foreach (cache[line]) if (in_set(line, s.addr)) held.push_back(line);
    foreach (held[i])
    if (busy.exists(held[i])) copy_back_beside(held[i]);
    else void'(evict(held[i]));
    pending_set.push_back(s);
  endfunction

  // A line whose CleanUnique is parked behind the rebuild is still given up.
  // The copy-back goes out beside the CleanUnique, which keeps the line busy.
  function void copy_back_beside(line_t line);
    int st = state_of(line);
    chx_txn t = new_txn(
        (st == `CHX_ST_M || st == `CHX_ST_O) ? `CHX_OP_WRITE_BACK : `CHX_OP_EVICT, line
    );
    if (t.op == `CHX_OP_WRITE_BACK) wbb[line] = '{state: st, data: cache[line].data};
    set_state(line, `CHX_ST_I);
    t.txnid = alloc_txnid();
    txns[t.txnid] = t;
    send_request(t, 1, 0);
  endfunction

  // Every copy-back of the set is done at the cluster: Comp in, or CompDBIDResp in and data sent
  function bit set_flushed(snp_flit_t s);
    if (held_wb.size() > 0) return 0;
    foreach (txns[id])
    if (in_set(
            txns[id].line, s.addr
        ) && (txns[id].op == `CHX_OP_WRITE_BACK || txns[id].op == `CHX_OP_EVICT))
      return 0;
    return 1;
  endfunction

  virtual function void tick();
    tick_common();
    if (!hold_wb_data)
      while (held_wb.size() > 0) begin
        wb_send_t w = held_wb.pop_front();
        fab.send_dat(w.slice, w.beats);
      end
    while (!hold_snoops && snp_q.size() > 0 && snp_q[0].due <= chx_log::cycle) begin
      snp_item_t item = snp_q.pop_front();
      answer(item.slice, item.snp);
    end
    while (!hold_set_snoops && held_set.size() > 0) flush_set(held_set.pop_front());
    while (pending_set.size() > 0 && set_flushed(
        pending_set[0]
    )) begin
      snp_flit_t s = pending_set.pop_front();
      fab.send_rsp(slice_of(s.addr),
                   '{opcode: `CHX_RSP_SNP_RESP, agent: 4'(id), txnid: s.txnid, default: 0});
    end
  endfunction
endclass
