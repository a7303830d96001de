// I/O-coherent agent: ReadOnce and WriteUnique, plain or ordered

class chx_io_agent extends chx_agent;
  int lane;  // own byte lane, 0 to 3
  chx_txn order_q[$];  // ordered writes in issue order
  chx_txn wait_dbid[$];  // ordered writes not yet sent
  bit malform_next;  // next write sends an illegal opcode on its second beat
  int err_beat = -1;  // next write sends this beat with ERR FAULT
  bit hold_data;  // keep write data until released
  wb_send_t held_data[$];

  function new(int id, chx_cfg cfg, chx_fabric fab, chx_check chk);
    super.new(id, cfg, fab, chk);
    lane = id - 8;
  endfunction

  virtual function void reset();
    super.reset();
    order_q.delete();
    wait_dbid.delete();
    held_data.delete();
    hold_data = 0;
    err_beat  = -1;
  endfunction

  function chx_txn read_once(line_t line);
    chx_txn t = new_txn(`CHX_OP_READ_ONCE, line);
    issue(t);
    return t;
  endfunction

  // Exclusive pair: ReadOnce with EXCL, then a WriteUnique with EXCL of the counter bytes
  function chx_txn read_once_excl(line_t line);
    chx_txn t = new_txn(`CHX_OP_READ_ONCE, line);
    t.excl = 1;
    issue(t);
    return t;
  endfunction

  function chx_txn write_excl(line_t line, longint unsigned value, bit ordered);
    chx_txn t = new_txn(`CHX_OP_WRITE_UNIQUE, line);
    t.excl = 1;
    t.store = 1;
    t.order = ordered;
    t.wdata = '0;
    t.wdata[63:0] = value;
    t.wmask = 64'hff;
    if (ordered) begin
      order_q.push_back(t);
      if (ordered_blocked(t)) begin
        t.txnid = alloc_txnid();
        txns[t.txnid] = t;
        busy[t.line] = t;
        wait_dbid.push_back(t);
        return t;
      end
    end
    issue(t);
    return t;
  endfunction

  // Partial write of the own lane, or a whole-line pattern
  function chx_txn write_unique(line_t line, bit full, bit ordered);
    chx_txn t = new_txn(`CHX_OP_WRITE_UNIQUE, line);
    t.order = ordered;
    if (full) begin
      t.lane_seq = chk.next_lane(line, lane);
      t.wdata = chk.full_pattern(lane, t.lane_seq);
      t.wmask = '1;
    end else begin
      t.lane_seq = chk.next_lane(line, lane);
      t.wdata = '0;
      t.wdata[(8+8*lane)*8+:64] = t.lane_seq;
      t.wmask = lane_mask(lane);
    end
    if (ordered) begin
      order_q.push_back(t);
      // the next ordered write waits for the previous DBIDResp
      if (ordered_blocked(t)) begin
        t.txnid = alloc_txnid();
        txns[t.txnid] = t;
        busy[t.line] = t;
        wait_dbid.push_back(t);
        return t;
      end
    end
    issue(t);
    return t;
  endfunction

  function bit ordered_blocked(chx_txn t);
    foreach (order_q[i]) begin
      if (order_q[i] == t) return 0;
      if (!order_q[i].got_dbid) return 1;
    end
    return 0;
  endfunction

  function chx_txn raw(int op, line_t line, int slice);
    chx_txn t = new_txn(op, line);
    t.slice = slice;
    issue(t);
    return t;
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
      t.err = r.err;
      t.got_comp = 1;
      t.got_dbid = 1;
      settle(t);
      return;
    end
    case (r.opcode)
      `CHX_RSP_DBID_RESP: begin
        if (t.op != `CHX_OP_WRITE_UNIQUE || t.got_dbid)
          chx_log::error($sformatf("agent %0d DBIDResp for %s", id, req_name(t.op)));
        t.got_dbid = 1;
        t.dbid = r.dbid;
        send_write_data(t);
      end
      `CHX_RSP_COMP: begin
        if (t.op != `CHX_OP_WRITE_UNIQUE || !t.data_sent)
          chx_log::error($sformatf("agent %0d Comp for %s before its data", id, req_name(t.op)));
        t.got_comp = 1;
        t.err = r.err;
        settle(t);
      end
      default: chx_log::error($sformatf("agent %0d unexpected %s", id, rsp_name(r.opcode)));
    endcase
  endfunction

  function void send_write_data(chx_txn t);
    dat_flit_t head = '{opcode: `CHX_DAT_NCB_WR_DATA, agent: 4'(id), txnid: t.dbid, default: 0};
    dat_flit_t beats[2];
    dat_split(head, t.wdata, t.wmask, beats);
    if (malform_next) begin
      beats[1].opcode = `CHX_DAT_COMP_DATA;
      malform_next = 0;
    end
    if (err_beat >= 0) begin
      beats[err_beat].err = `CHX_ERR_FAULT;
      err_beat = -1;
    end
    if (hold_data) held_data.push_back('{slice: t.slice, beats: beats});
    else fab.send_dat(t.slice, beats);
    t.data_sent = 1;
  endfunction

  // Completion of a write; ordered writes acknowledge in issue order
  function void settle(chx_txn t);
    if (!t.order) begin
      complete_write(t);
      return;
    end
    while (order_q.size() > 0 && order_q[0].got_comp) begin
      chx_txn o = order_q.pop_front();
      if (o.err != `CHX_ERR_FAULT) send_ack(o.slice, o.dbid, o.txnid, o.line);
      complete_write(o);
    end
  endfunction

  function void complete_write(chx_txn t);
    // a passing exclusive store writes the counter, a failed one nothing
    if (t.excl && t.store) begin
      if (t.err == `CHX_ERR_EXOK) chk.store(id, t.line, t.wdata[63:0]);
    end else if (t.err != `CHX_ERR_FAULT && t.err != `CHX_ERR_EXFAIL)
      chk.lane_written(t.line, lane, t.lane_seq);
    if (sb != null) sb.write_done(id, t.line, t.wdata, t.wmask, t.order, t.err);
    finish(t);
  endfunction

  virtual function void recv_dat(int slice, dat_flit_t d);
    chx_txn t;
    if (d.opcode == `CHX_DAT_COMP_DATA && !txns.exists(d.txnid) && faulted(d.txnid)) return;
    if (d.opcode != `CHX_DAT_COMP_DATA || !txns.exists(
            d.txnid
        ) || txns[d.txnid].op != `CHX_OP_READ_ONCE) begin
      chx_log::error($sformatf("agent %0d data opcode %0d for txn %0d", id, d.opcode, d.txnid));
      return;
    end
    t = txns[d.txnid];
    t.data[d.beat*256+:256] = d.data;
    if (d.err == `CHX_ERR_FAULT) t.err = `CHX_ERR_FAULT;
    t.beats++;
    if (t.beats < 2) return;
    if (t.err != `CHX_ERR_FAULT) begin
      if (d.state != `CHX_ST_I && slice >= 0)
        chx_log::error($sformatf("agent %0d ReadOnce data in state %s", id, state_name(d.state)));
      chk.load(id, t.line, t.data);
      if (sb != null) sb.load_done(id, t.line, t.data);
    end
    finish(t);
  endfunction

  virtual function void tick();
    tick_common();
    while (!hold_data && held_data.size() > 0) begin
      wb_send_t w = held_data.pop_front();
      fab.send_dat(w.slice, w.beats);
    end
    // release ordered writes held for the previous DBIDResp
    while (wait_dbid.size() > 0 && !ordered_blocked(
        wait_dbid[0]
    )) begin
      chx_txn t = wait_dbid.pop_front();
      send_request(t, 1, 0);
    end
  endfunction
endclass
