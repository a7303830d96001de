// Common part of the cluster and I/O agents

class chx_txn;
  int                     agent;
  int                     op;
  line_t                  line;
  int                     slice;
  bit              [ 7:0] txnid;
  bit                     excl;
  bit                     order;
  bit                     store;  // cluster: store once unique
  int                     cls;
  bit                     retried;
  int                     resends;
  int                     beats;
  line_data_t             data;
  int                     state;
  int                     err;
  bit              [ 7:0] dbid;
  bit                     got_dbid;
  bit                     got_comp;
  bit                     data_sent;
  bit                     done;
  line_data_t             wdata;
  bit              [63:0] wmask;
  longint unsigned        lane_seq;
  longint unsigned        start_cycle;
  longint unsigned        end_cycle;
endclass

typedef struct {
  longint unsigned due;
  int              slice;
  snp_flit_t       snp;
} snp_item_t;

typedef struct {
  longint unsigned due;
  int              slice;
  bit [7:0]        owner;
  line_t           line;
  rsp_flit_t       rsp;
} rsp_item_t;

typedef class chx_monitor;

class chx_agent;
  int id;
  chx_monitor mon;
  chx_cfg cfg;
  chx_fabric fab;
  chx_check chk;
  chx_sb_pkg::chx_sb_if sb;

  chx_txn txns[bit [7:0]];
  chx_txn busy[line_t];
  bit [7:0] next_txnid;
  chx_txn retry_q[4][2][$];
  int grants[4][2];
  longint unsigned grant_since[4][2];
  rsp_item_t ack_q[$];
  rsp_item_t acks_out[line_t];
  longint unsigned quiet_until[bit [7:0]];  // TxnIDs ended by Comp FAULT
  bit hold_acks;  // keep every CompAck in ack_q

  // statistics
  longint unsigned completed;
  longint unsigned retries;
  longint unsigned errors_seen;
  longint unsigned latency_sum;

  function new(int id, chx_cfg cfg, chx_fabric fab, chx_check chk);
    this.id  = id;
    this.cfg = cfg;
    this.fab = fab;
    this.chk = chk;
  endfunction

  virtual function void reset();
    txns.delete();
    busy.delete();
    ack_q.delete();
    acks_out.delete();
    quiet_until.delete();
    hold_acks = 0;
    for (int k = 0; k < 4; k++)
    for (int c = 0; c < 2; c++) begin
      retry_q[k][c].delete();
      grants[k][c] = 0;
      grant_since[k][c] = 0;
    end
    next_txnid = 8'($urandom);
  endfunction

  function int outstanding();
    return txns.size() + ack_q.size();
  endfunction

  // A line stays busy until the CompAck of its last request has left
  function bit line_busy(line_t line);
    return busy.exists(line) || ack_pending(line);
  endfunction

  // A test that sent the CompAck of a line itself drops the agent's own
  function void drop_ack(line_t line);
    foreach (ack_q[i])
    if (ack_q[i].line == line) begin
      ack_q.delete(i);
      return;
    end
  endfunction

  // A CompAck that has left the agent but not yet reached the slice, which a request of the
  // same line on s_req could overtake
  function bit ack_in_fabric(line_t line);
    if (!acks_out.exists(line)) return 0;
    if (fab.rsp_waiting(acks_out[line].slice, acks_out[line].rsp)) return 1;
    acks_out.delete(line);
    return 0;
  endfunction

  function bit ack_pending(line_t line);
    foreach (ack_q[i]) if (ack_q[i].line == line) return 1;
    return 0;
  endfunction

  function bit faulted(bit [7:0] txnid);
    return quiet_until.exists(txnid) && quiet_until[txnid] > chx_log::cycle;
  endfunction

  // A TxnID is free once its CompAck has left and, after Comp FAULT, 64 more cycles have passed
  function bit [7:0] alloc_txnid();
    for (int i = 0; i < 256; i++) begin
      bit used = 0;
      next_txnid++;
      foreach (ack_q[j]) if (ack_q[j].owner == next_txnid) used = 1;
      if (!txns.exists(next_txnid) && !used && !faulted(next_txnid)) return next_txnid;
    end
    chx_log::error($sformatf("agent %0d out of TxnIDs", id));
    return next_txnid;
  endfunction

  function chx_txn new_txn(int op, line_t line);
    chx_txn t = new;
    t.agent = id;
    t.op    = op;
    t.line  = line;
    t.slice = slice_of(line);
    t.cls   = (op == `CHX_OP_WRITE_BACK || op == `CHX_OP_EVICT) ? 1 : 0;
    t.start_cycle = chx_log::cycle;
    chk.touch(line);
    return t;
  endfunction

  // Send the first copy of a request
  function void issue(chx_txn t);
    if (line_busy(t.line))
      chx_log::error($sformatf("agent %0d second request to line %h", id, t.line));
    t.txnid = alloc_txnid();
    txns[t.txnid] = t;
    busy[t.line] = t;
    send_request(t, 1, 0);
  endfunction

  function void send_request(chx_txn t, bit allowretry, int pcrdtype);
    req_flit_t r;
    r.opcode     = 4'(t.op);
    r.srcid      = 4'(id);
    r.txnid      = t.txnid;
    r.addr       = t.line;
    r.excl       = t.excl;
    r.order      = t.order;
    r.allowretry = allowretry;
    r.pcrdtype   = 2'(pcrdtype);
    if (allowretry) fab.send_req(t.slice, r);
    else fab.send_resend(t.slice, r);
    if (mon != null) mon.note_request(t.slice, r);
    chx_log::debug($sformatf(
                   "agent %0d %s %h txn %0d %s",
                   id,
                   req_name(
                       t.op
                   ),
                   t.line,
                   t.txnid,
                   allowretry ? "first" : "resend"
                   ));
  endfunction

  function void finish(chx_txn t);
    t.done = 1;
    t.end_cycle = chx_log::cycle;
    txns.delete(t.txnid);
    if (busy.exists(t.line) && busy[t.line] == t) busy.delete(t.line);
    completed++;
    if (mon != null) mon.request_done(t);
    latency_sum += t.end_cycle - t.start_cycle;
    if (t.err == `CHX_ERR_FAULT) begin
      errors_seen++;
      if (t.beats < 2) quiet_until[t.txnid] = chx_log::cycle + 64;
      if (sb != null) sb.error_completion(id, t.line, t.op);
    end
  endfunction

  function void send_ack(int slice, bit [7:0] dbid, bit [7:0] owner, line_t line);
    rsp_item_t a;
    a.line = line;
    a.due = chx_log::cycle +
        (cfg.ack_delay_max > 0 ? $urandom_range(cfg.ack_delay_max, cfg.ack_delay_min) : 0);
    a.slice = slice;
    a.owner = owner;
    a.rsp = '{opcode: `CHX_RSP_COMP_ACK, agent: 4'(id), txnid: dbid, default: 0};
    ack_q.push_back(a);
  endfunction

  // RetryAck and PCrdGrant bookkeeping
  function bit retry_rsp(int slice, rsp_flit_t r);
    if (r.opcode == `CHX_RSP_RETRY_ACK) begin
      chx_txn t;
      if (!txns.exists(r.txnid)) begin
        chx_log::error($sformatf("agent %0d RetryAck for unknown txn %0d", id, r.txnid));
        return 1;
      end
      t = txns[r.txnid];
      if (r.pcrdtype != 2'(t.cls))
        chx_log::error($sformatf(
                       "agent %0d RetryAck class %0d for %s", id, r.pcrdtype, req_name(t.op)));
      if (slice != t.slice)
        chx_log::error($sformatf("agent %0d RetryAck from slice %0d", id, slice));
      t.retried = 1;
      retries++;
      retry_q[slice][t.cls].push_back(t);
      return 1;
    end
    if (r.opcode == `CHX_RSP_PCRD_GRANT) begin
      if (r.pcrdtype > 1)
        chx_log::error($sformatf("agent %0d PCrdGrant class %0d", id, r.pcrdtype));
      else begin
        if (grants[slice][r.pcrdtype] == 0) grant_since[slice][r.pcrdtype] = chx_log::cycle;
        grants[slice][r.pcrdtype]++;
      end
      return 1;
    end
    return 0;
  endfunction

  function void tick_common();
    for (int k = 0; k < 4; k++)
    for (int c = 0; c < 2; c++) begin
      while (grants[k][c] > 0 && retry_q[k][c].size() > 0) begin
        chx_txn t = retry_q[k][c].pop_front();
        grants[k][c]--;
        grant_since[k][c] = chx_log::cycle;
        t.resends++;
        send_request(t, 0, c);
      end
      // a grant may overtake its RetryAck, so it waits a while for one
      if (grants[k][c] > 0 && retry_q[k][c].size() == 0 && chx_log::cycle > grant_since[k][c] + 64) begin
        chx_log::error(
            $sformatf(
            "agent %0d PCrdGrant class %0d from slice %0d with no retried request", id, c, k));
        grants[k][c] = 0;
      end
    end
    while (!hold_acks && ack_q.size() > 0 && ack_q[0].due <= chx_log::cycle) begin
      rsp_item_t a = ack_q.pop_front();
      fab.send_rsp(a.slice, a.rsp);
      acks_out[a.line] = a;
    end
  endfunction

  virtual function void recv_snp(int slice, snp_flit_t s);
    chx_log::error($sformatf("agent %0d snooped", id));
  endfunction

  virtual function void recv_rsp(int slice, rsp_flit_t r);
  endfunction

  virtual function void recv_dat(int slice, dat_flit_t d);
  endfunction

  virtual function void tick();
  endfunction
endclass
