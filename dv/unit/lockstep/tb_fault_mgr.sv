// Fault manager unit test: an abstract core, agents and memory around chx_fault_mgr

`include "chx_defines.vh"

module tb_fault_mgr;

  localparam NUM_TRK = `CHX_NUM_TRK;
  localparam TRK_W = 6;
  localparam AGENTS = `CHX_NUM_AGENTS;
  localparam LINK = 2;
  localparam SNOOP_MAX = 12;
  localparam RETRY_OUT = 4;
  localparam MEM_BOUND = 120;
  localparam RDQ_DEPTH = `CHX_RDQ_DEPTH;

  // Clock, reset and DUT ports
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic divergence = 1'b0;
  logic buf_error = 1'b0;
  logic cfg_parity_err = 1'b0;
  logic quar_overflow = 1'b0;
  logic fatal_data_ue = 1'b0;
  logic fatal_data_addr = 1'b0;
  logic status_ready = 1'b0;
  logic cmp_snp_valid;
  logic [`CHX_SNP_W-1:0] cmp_snp_flit;
  logic cmp_rsp_valid;
  logic [`CHX_RSP_W-1:0] cmp_rsp_flit;
  logic cmp_dat_valid;
  logic [`CHX_DAT_W-1:0] cmp_dat_flit;
  logic cmp_req_crd;
  logic [1:0] cmp_rsp_crd;
  logic cmp_dat_crd;
  logic cmp_acc_valid;
  logic [TRK_W-1:0] cmp_acc_trk;
  logic [`CHX_AGENT_W-1:0] cmp_acc_agent;
  logic [`CHX_TXNID_W-1:0] cmp_acc_txnid;
  logic cmp_rel_valid;
  logic [TRK_W-1:0] cmp_rel_trk;
  logic cmp_move_valid;
  logic [TRK_W-1:0] cmp_move_trk;
  logic [`CHX_RDQ_W-1:0] cmp_move_rdq;
  logic [`CHX_AGENT_W-1:0] cmp_move_agent;
  logic [`CHX_TXNID_W-1:0] cmp_move_txnid;
  logic cmp_move_ack;
  logic cmp_rdq_rel_valid;
  logic [`CHX_RDQ_W-1:0] cmp_rdq_rel_idx;
  logic s_req_valid;
  logic [`CHX_REQ_W-1:0] s_req_flit;
  logic [1:0] s_rsp_valid;
  logic [2*`CHX_RSP_W-1:0] s_rsp_flit;
  logic s_dat_valid;
  logic [`CHX_DAT_W-1:0] s_dat_flit;
  logic m_rsp_crd;
  logic m_dat_crd;
  logic aw_valid;
  logic aw_bad;
  logic aw_handshake;
  logic w_handshake;
  logic w_buf_valid;
  logic w_bad;

  wire fatal;
  wire safe;
  wire fault;
  wire [`CHX_CAUSE_W-1:0] fault_cause;
  wire drained;
  wire ev_retry_valid;
  wire fm_req_crd;
  wire [1:0] fm_rsp_crd;
  wire fm_dat_crd;
  wire fm_rsp_valid;
  wire [`CHX_RSP_W-1:0] fm_rsp_flit;
  wire fm_dat_valid;
  wire [`CHX_DAT_W-1:0] fm_dat_flit;
  wire fm_rready;
  wire fm_bready;
  wire fm_w_open;
  wire fm_w_strip;
  wire fm_w_valid;
  wire fm_w_last;

  chx_fault_mgr #(
      .NUM_TRK  (NUM_TRK),
      .TRK_W    (TRK_W),
      .REQ_DEPTH(`CHX_REQ_DEPTH)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .divergence    (divergence),
      .buf_error     (buf_error),
      .cfg_parity_err(cfg_parity_err),
      .quar_overflow (quar_overflow),
      .fatal_data_ue (fatal_data_ue),
      .fatal_data_addr(fatal_data_addr),
      .status_ready  (status_ready),
      .cmp_snp_valid (cmp_snp_valid),
      .cmp_snp_flit  (cmp_snp_flit),
      .cmp_rsp_valid (cmp_rsp_valid),
      .cmp_rsp_flit  (cmp_rsp_flit),
      .cmp_dat_valid (cmp_dat_valid),
      .cmp_dat_flit  (cmp_dat_flit[`CHX_DATH_W-1:0]),
      .cmp_req_crd   (cmp_req_crd),
      .cmp_rsp_crd   (cmp_rsp_crd),
      .cmp_dat_crd   (cmp_dat_crd),
      .cmp_acc_valid (cmp_acc_valid),
      .cmp_acc_trk   (cmp_acc_trk),
      .cmp_acc_agent (cmp_acc_agent),
      .cmp_acc_txnid (cmp_acc_txnid),
      .cmp_rel_valid (cmp_rel_valid),
      .cmp_rel_trk   (cmp_rel_trk),
      .cmp_move_valid(cmp_move_valid),
      .cmp_move_trk  (cmp_move_trk),
      .cmp_move_rdq  (cmp_move_rdq),
      .cmp_move_agent(cmp_move_agent),
      .cmp_move_txnid(cmp_move_txnid),
      .cmp_move_ack  (cmp_move_ack),
      .cmp_rdq_rel_valid(cmp_rdq_rel_valid),
      .cmp_rdq_rel_idx(cmp_rdq_rel_idx),
      .s_req_valid   (s_req_valid),
      .s_req_flit    (s_req_flit),
      .s_rsp_valid   (s_rsp_valid),
      .s_rsp_flit    (s_rsp_flit),
      .s_dat_valid   (s_dat_valid),
      .s_dat_flit    (s_dat_flit),
      .m_rsp_crd     (m_rsp_crd),
      .m_dat_crd     (m_dat_crd),
      .aw_valid      (aw_valid),
      .aw_bad        (aw_bad),
      .aw_handshake  (aw_handshake),
      .w_handshake   (w_handshake),
      .w_buf_valid   (w_buf_valid),
      .w_bad         (w_bad),
      .fatal         (fatal),
      .safe          (safe),
      .fault         (fault),
      .fault_cause   (fault_cause),
      .drained       (drained),
      .ev_retry_valid(ev_retry_valid),
      .fm_req_crd    (fm_req_crd),
      .fm_rsp_crd    (fm_rsp_crd),
      .fm_dat_crd    (fm_dat_crd),
      .fm_rsp_valid  (fm_rsp_valid),
      .fm_rsp_flit   (fm_rsp_flit),
      .fm_dat_valid  (fm_dat_valid),
      .fm_dat_flit   (fm_dat_flit),
      .fm_rready     (fm_rready),
      .fm_bready     (fm_bready),
      .fm_w_open     (fm_w_open),
      .fm_w_strip    (fm_w_strip),
      .fm_w_valid    (fm_w_valid),
      .fm_w_last     (fm_w_last)
  );

  // Bookkeeping
  int cycle = 0;
  int errors = 0;
  int passed = 0;
  int failed = 0;
  string test_name = "";

  function automatic void error(string what);
    errors++;
    if (errors <= 10) $display("[%0d] FAIL %s: %s", cycle, test_name, what);
  endfunction

  // Flit builders
  function automatic logic [`CHX_RSP_W-1:0] rsp(int op, int agent, int txnid, int dbid, int st,
                                                 int err, int pcrd);
    return {2'(pcrd), 2'(err), 3'(st), 8'(dbid), 8'(txnid), 4'(agent), 3'(op)};
  endfunction

  function automatic logic [`CHX_DAT_W-1:0] dat(int op, int agent, int txnid, int dbid, int beat,
                                                 int err);
    return {256'd0, {32{1'b1}}, 1'(beat), 2'(err), 3'd0, 8'(dbid), 8'(txnid), 4'(agent), 3'(op)};
  endfunction

  // Requests as the agents see them
  typedef struct {
    bit in_flight;
    int agent;
    int txnid;
    int op;
    bit ordered;
    int sent;
    int finals;
    int final_cycle;
    int beats;
    bit retried;
    bit granted;
    int first_sent;
    int at_fault;
    bit ack_due;
    bit data_due;
    int dbid;
  } req_t;

  req_t reqs[int];
  int next_txnid[AGENTS];
  int retried_list[AGENTS][2][$];

  function automatic int key(int agent, int txnid);
    return agent * 256 + txnid;
  endfunction

  function automatic bit is_read(int op);
    return op == `CHX_OP_READ_SHARED || op == `CHX_OP_CLEAN_UNIQUE || op == `CHX_OP_READ_ONCE;
  endfunction

  function automatic bit wants_ack(req_t r);
    return op_ack(r.op, r.ordered);
  endfunction

  function automatic bit op_ack(int op, bit ordered);
    return op == `CHX_OP_READ_SHARED || op == `CHX_OP_CLEAN_UNIQUE ||
        (op == `CHX_OP_WRITE_UNIQUE && ordered);
  endfunction

  function automatic int op_class(int op);
    return (op == `CHX_OP_WRITE_BACK || op == `CHX_OP_EVICT) ? 1 : 0;
  endfunction

  // Scheduled port events, by cycle
  typedef struct {
    int kind;  // 0 request, 1 s_rsp flit, 2 s_dat flit
    logic [`CHX_DAT_W-1:0] flit;
  } in_t;

  in_t in_q[$];
  int in_due[$];

  function automatic void schedule(int kind, logic [`CHX_DAT_W-1:0] flit, int delay);
    in_t item;
    item.kind = kind;
    item.flit = flit;
    in_q.push_back(item);
    in_due.push_back(cycle + delay);
  endfunction

  // Credits held by the agents for the inbound channels, and by the slice for m_rsp and m_dat
  int req_credits;
  int rsp_credits[2];
  int dat_credits;
  int crd_rsp_due[$];
  int crd_dat_due[$];
  int rsp_room;
  int dat_room;

  // Abstract core: request buffer, trackers, owed retries
  typedef struct {
    bit live;
    int agent;
    int txnid;
    int op;
    bit ordered;
    int step;
    int wake;
    bit fwd;
    int holder;
  } trk_t;

  trk_t trk[NUM_TRK];
  int rdq_beats[RDQ_DEPTH];
  int core_buf[$];
  int core_buf_at[$];
  bit core_buf_resend[$];
  int crd_lane_due[2][$];
  int crd_data_due[$];
  int core_retries;
  int core_owed[AGENTS][2];
  int core_out[2];
  int core_promised;
  int grant_next[2];
  int crd_out_due[$];
  int core_rsp_q[$];
  logic [`CHX_RSP_W-1:0] core_rsp_flit[$];
  logic [`CHX_DAT_W-1:0] core_dat_q[$];

  // Test knobs
  int fault_at;
  int fault_cycle;
  int hold_min;
  int hold_max;
  int new_pct;
  bit writes_only;
  bit reads_only = 0;
  int worst_done;
  int worst_retry;
  int worst_new;
  bit faulted;
  int retry_queue = 4;
  int fwd_pct = 50;
  int mem_min = 20;
  int queued_max = 0;
  int rsp_stall_for = 0;
  int rsp_stall_until = 0;
  int mirror_max = 0;
  // 0 divergence, 1 uncorrectable line data, 2 line-data address mismatch
  int fault_kind = 0;
  // -1 fault at fault_at, else in the first cycle from fault_at in which the core compares this
  // CompData beat
  int cut_beat = -1;
  int cut_key;
  int cut_seen;
  int cut_finished;

  // AXI write side: AW and W buffers of the shell as counts
  int aw_buf;
  int w_buf;
  int aw_sent;
  int w_sent;
  int w_ahead_cycles = 0;
  bit w_kept;
  bit aw_kept;
  int w_pad_beats;

  function automatic int free_trackers();
    int n = 0;
    foreach (trk[i]) if (!trk[i].live) n++;
    return n;
  endfunction

  function automatic int pick_free();
    int c[$];
    foreach (trk[i]) if (!trk[i].live) c.push_back(i);
    return c[$urandom_range(c.size() - 1)];
  endfunction

  // Agent side: a flit from the slice reaches an agent
  function automatic void agent_rsp(logic [`CHX_RSP_W-1:0] f);
    int op = f[`CHX_RSP_OPCODE];
    int a = f[`CHX_RSP_AGENT];
    int t = f[`CHX_RSP_TXNID];
    int k = key(a, t);
    crd_rsp_due.push_back(cycle + LINK + $urandom_range(1, 3));
    if (op == `CHX_RSP_PCRD_GRANT) begin
      int cls = f[`CHX_RSP_PCRDTYPE];
      if (retried_list[a][cls].size() == 0) begin
        error($sformatf("PCrdGrant class %0d to agent %0d owes nothing", cls, a));
        return;
      end
      k = retried_list[a][cls].pop_front();
      reqs[k].retried = 0;
      reqs[k].granted = 1;
      reqs[k].sent = -1;
      send_request(reqs[k], 0, cls);
      return;
    end
    if (!reqs.exists(k) || reqs[k].finals > 0 || reqs[k].retried) begin
      error($sformatf("%0d to agent %0d txn %0d that is not outstanding", op, a, t));
      return;
    end
    case (op)
      `CHX_RSP_RETRY_ACK: begin
        reqs[k].retried = 1;
        retried_list[a][f[`CHX_RSP_PCRDTYPE]].push_back(k);
      end
      `CHX_RSP_DBID_RESP: begin
        reqs[k].dbid = f[`CHX_RSP_DBID];
        send_data(reqs[k], `CHX_DAT_NCB_WR_DATA);
      end
      `CHX_RSP_COMP_DBID_RESP: begin
        reqs[k].dbid = f[`CHX_RSP_DBID];
        finish(k, 0);
        send_data(reqs[k], `CHX_DAT_CB_WR_DATA);
      end
      `CHX_RSP_COMP: begin
        if (reqs[k].beats != 0) error($sformatf("Comp to agent %0d txn %0d after CompData beat 0", a, t));
        reqs[k].dbid = f[`CHX_RSP_DBID];
        finish(k, f[`CHX_RSP_ERR] != `CHX_ERR_FAULT && wants_ack(reqs[k]));
      end
      default: error($sformatf("response opcode %0d", op));
    endcase
  endfunction

  function automatic void agent_dat(logic [`CHX_DAT_W-1:0] f, bit from_home);
    int a = f[`CHX_DAT_AGENT];
    int t = f[`CHX_DAT_TXNID];
    int k = key(a, t);
    if (from_home) crd_dat_due.push_back(cycle + LINK + $urandom_range(1, 3));
    if (f[`CHX_DAT_OPCODE] != `CHX_DAT_COMP_DATA) error("m_dat opcode");
    if (!reqs.exists(k) || reqs[k].finals > 0 || reqs[k].retried || !is_read(reqs[k].op)) begin
      error($sformatf("CompData to agent %0d txn %0d that is not an outstanding read", a, t));
      return;
    end
    if (f[`CHX_DAT_BEAT] != (reqs[k].beats != 0)) error("CompData beat order");
    if (k == cut_key && cut_beat == 1 && f[`CHX_DAT_BEAT] && f[`CHX_DAT_ERR] != `CHX_ERR_FAULT)
      error($sformatf("beat 1 of the cut CompData of agent %0d txn %0d without FAULT", a, t));
    if (f[`CHX_DAT_ERR] == `CHX_ERR_FAULT &&
        (f[`CHX_DAT_DATA] != '0 || f[`CHX_DAT_BE] != '1)) begin
      error($sformatf("FAULT CompData to agent %0d txn %0d with nonzero DATA or partial BE", a, t));
    end
    reqs[k].beats++;
    if (reqs[k].beats == 2) begin
      reqs[k].dbid = f[`CHX_DAT_DBID];
      finish(k, wants_ack(reqs[k]));
    end
  endfunction

  int outstanding[AGENTS];

  function automatic void finish(int k, bit ack);
    if (reqs[k].finals == 0) outstanding[reqs[k].agent]--;
    reqs[k].finals++;
    reqs[k].final_cycle = cycle;
    if (ack) schedule(1, rsp(`CHX_RSP_COMP_ACK, reqs[k].agent, reqs[k].dbid, 0, 0, 0, 0),
                      LINK + $urandom_range(1, 6));
  endfunction

  function automatic void send_data(req_t r, int op);
    schedule(2, dat(op, r.agent, r.dbid, 0, 0, 0), LINK + $urandom_range(1, 4));
    schedule(2, dat(op, r.agent, r.dbid, 0, 1, 0), LINK + $urandom_range(5, 8));
  endfunction

  int req_queued;

  function automatic void send_request(req_t r, bit allow, int pcrd);
    logic [`CHX_REQ_W-1:0] f = '0;
    f[`CHX_REQ_OPCODE] = 4'(r.op);
    f[`CHX_REQ_SRCID] = 4'(r.agent);
    f[`CHX_REQ_TXNID] = 8'(r.txnid);
    f[`CHX_REQ_ADDR] = 34'($urandom);
    f[`CHX_REQ_ORDER] = r.ordered;
    f[`CHX_REQ_ALLOWRETRY] = allow;
    f[`CHX_REQ_PCRDTYPE] = 2'(pcrd);
    schedule(0, {{(`CHX_DAT_W - `CHX_REQ_W) {1'b0}}, f}, LINK);
    req_queued++;
  endfunction

  // A new request from a random agent, if it holds a request credit
  function automatic void new_request();
    req_t r;
    int a = $urandom_range(AGENTS - 1);
    int ops[$];
    if (req_queued >= req_credits || outstanding[a] >= 16) return;
    if (a < `CHX_NUM_CLUSTERS && reads_only) ops = '{`CHX_OP_READ_SHARED, `CHX_OP_CLEAN_UNIQUE};
    else if (reads_only) ops = '{`CHX_OP_READ_ONCE};
    else if (a < `CHX_NUM_CLUSTERS && writes_only) ops = '{`CHX_OP_WRITE_BACK, `CHX_OP_EVICT};
    else if (a < `CHX_NUM_CLUSTERS)
      ops = '{`CHX_OP_READ_SHARED, `CHX_OP_CLEAN_UNIQUE, `CHX_OP_WRITE_BACK, `CHX_OP_EVICT};
    else if (writes_only) ops = '{`CHX_OP_WRITE_UNIQUE};
    else ops = '{`CHX_OP_READ_ONCE, `CHX_OP_WRITE_UNIQUE};
    r.agent = a;
    r.op = ops[$urandom_range(ops.size() - 1)];
    r.ordered = (r.op == `CHX_OP_WRITE_UNIQUE) && ($urandom_range(1) == 0);
    r.txnid = next_txnid[a];
    next_txnid[a] = (next_txnid[a] + 1) % 256;
    if (reqs.exists(key(a, r.txnid))) return;
    r.sent = -1;
    r.in_flight = 0;
    r.finals = 0;
    r.final_cycle = -1;
    r.beats = 0;
    r.retried = 0;
    r.granted = 0;
    r.first_sent = -1;
    r.at_fault = 0;
    r.dbid = 0;
    reqs[key(a, r.txnid)] = r;
    outstanding[a]++;
    send_request(r, 1, 0);
  endfunction

  // A snooped holder answers a forwarding snoop, forwarding the line directly now and then
  function automatic void agent_snoop(logic [`CHX_SNP_W-1:0] f);
    int holder = 0;
    int trk_idx = f[`CHX_SNP_TXNID];
    int k = key(f[`CHX_SNP_FWDID], f[`CHX_SNP_FWDTXNID]);
    bit forward = $urandom_range(99) < 60;
    for (int i = 0; i < 8; i++) if (f[`CHX_SNP_TGTVEC] >> i & 1) holder = i;
    if (forward && (!reqs.exists(k) || reqs[k].finals > 0))
      error("forward for a request that is not live");
    else if (forward) reqs[k].dbid = trk_idx;
    schedule(1, rsp(forward ? `CHX_RSP_SNP_RESP_FWDED : `CHX_RSP_SNP_RESP, holder, trk_idx, 0, 0,
                    0, 0), LINK + $urandom_range(1, SNOOP_MAX));
    if (forward) fwd_due.push_back(k);
    if (forward) fwd_at.push_back(cycle + LINK + $urandom_range(0, 1));
  endfunction

  int fwd_due[$];
  int fwd_at[$];

  // Core: emits compared events until the fault
  function automatic void core_step();
    cmp_snp_valid = 0;
    cmp_rsp_valid = 0;
    cmp_dat_valid = 0;
    cmp_acc_valid = 0;
    cmp_rel_valid = 0;
    cmp_move_valid = 0;
    cmp_rdq_rel_valid = 0;
    cmp_req_crd = 0;
    cmp_rsp_crd = 2'b00;
    cmp_dat_crd = 0;
    if (faulted || !status_ready) return;

    // credit returns for the inbound buffers
    if (crd_out_due.size() > 0 && crd_out_due[0] <= cycle) begin
      void'(crd_out_due.pop_front());
      cmp_req_crd = 1;
    end
    for (int l = 0; l < 2; l++) begin
      if (s_rsp_valid[l]) crd_lane_due[l].push_back(cycle + 1);
      if (crd_lane_due[l].size() > 0 && crd_lane_due[l][0] <= cycle) begin
        void'(crd_lane_due[l].pop_front());
        cmp_rsp_crd[l] = 1;
      end
    end
    if (s_dat_valid) crd_data_due.push_back(cycle + 1);
    if (crd_data_due.size() > 0 && crd_data_due[0] <= cycle) begin
      void'(crd_data_due.pop_front());
      cmp_dat_crd = 1;
    end

    // queued m_rsp and m_dat flits, with credits
    if (core_rsp_flit.size() > 0 && rsp_room > 0) begin
      cmp_rsp_valid = 1;
      cmp_rsp_flit = core_rsp_flit.pop_front();
      if (cmp_rsp_flit[`CHX_RSP_OPCODE] inside {`CHX_RSP_RETRY_ACK, `CHX_RSP_PCRD_GRANT})
        core_retries--;
    end
    if (core_dat_q.size() > 0 && dat_room > 0) begin
      cmp_dat_valid = 1;
      cmp_dat_flit = core_dat_q.pop_front();
      if (cmp_dat_flit[`CHX_DAT_DBID] >= NUM_TRK) rdq_beats[cmp_dat_flit[`CHX_DAT_DBID] - NUM_TRK]--;
    end

    // Take the oldest request that can move: a resend onto its promised tracker, a first send
    // that its class admits, or a RetryAck while the class has fewer than RETRY_OUT retries out.
    // Other first sends stay held in the buffer. RetryAcks and grants share a four-entry queue.
    if ($urandom_range(1) == 0) begin
      for (int i = 0; i < core_buf.size(); i++) begin
        int k = core_buf[i];
        int cls = op_class(reqs[k].op);
        int spare = cls == 0 ? 10 : 6;
        bit take = 0;
        if (core_buf_at[i] > cycle) break;
        if (core_buf_resend[i]) begin
          core_promised--;
          core_out[cls]--;
          take = 1;
        end else if (free_trackers() - core_promised > spare) begin
          take = 1;
        end else if (core_out[cls] < RETRY_OUT && core_retries < retry_queue) begin
          core_owed[reqs[k].agent][cls]++;
          core_out[cls]++;
          core_retries++;
          core_rsp_flit.push_back(rsp(`CHX_RSP_RETRY_ACK, reqs[k].agent, reqs[k].txnid, 0, 0, 0,
                                      cls));
        end else continue;
        if (take) begin
          int n = pick_free();
          trk[n].live = 1;
          trk[n].agent = reqs[k].agent;
          trk[n].txnid = reqs[k].txnid;
          trk[n].op = reqs[k].op;
          trk[n].ordered = reqs[k].ordered;
          trk[n].step = 0;
          trk[n].fwd = 0;
          trk[n].wake = cycle + $urandom_range(hold_min, hold_max);
          cmp_acc_valid = 1;
          cmp_acc_trk = 6'(n);
          cmp_acc_agent = 4'(reqs[k].agent);
          cmp_acc_txnid = 8'(reqs[k].txnid);
        end
        core_buf.delete(i);
        core_buf_at.delete(i);
        core_buf_resend.delete(i);
        crd_out_due.push_back(cycle + 1);
        break;
      end
    end

    // one PCrdGrant per cycle, round robin over the agents, each promising a tracker
    for (int c = 0; c < 2; c++) begin
      if (free_trackers() - core_promised <= (c == 0 ? 9 : 5) || core_retries >= retry_queue)
        continue;
      for (int i = 0; i < AGENTS; i++) begin
        int a = (grant_next[c] + i) % AGENTS;
        if (core_owed[a][c] == 0) continue;
        core_owed[a][c]--;
        core_promised++;
        core_retries++;
        grant_next[c] = (a + 1) % AGENTS;
        core_rsp_flit.push_back(rsp(`CHX_RSP_PCRD_GRANT, a, 0, 0, 0, 0, c));
        c = 2;
        break;
      end
    end

    rdq_step();

    // advance one live tracker whose time has come
    if (!cmp_acc_valid) begin
      foreach (trk[n]) begin
        if (trk[n].live && trk[n].wake <= cycle) begin
          advance(n);
          break;
        end
      end
    end
  endfunction

  int snoop_answer[NUM_TRK];
  bit acked[NUM_TRK];
  int data_in[NUM_TRK];

  function automatic void advance(int n);
    int k = key(trk[n].agent, trk[n].txnid);
    trk[n].wake = cycle + $urandom_range(2, 20);
    case (trk[n].step)
      0: begin
        snoop_answer[n] = 0;
        acked[n] = 0;
        data_in[n] = 0;
        if (is_read(trk[n].op) && trk[n].agent < 8 && $urandom_range(99) < fwd_pct) begin
          logic [`CHX_SNP_W-1:0] s = '0;
          int holder = (trk[n].agent + 1 + $urandom_range(6)) % 8;
          s[`CHX_SNP_OPCODE] = `CHX_SNP_SHARED_FWD;
          s[`CHX_SNP_TGTVEC] = 8'(1 << holder);
          s[`CHX_SNP_TXNID] = 8'(n);
          s[`CHX_SNP_FWDID] = 4'(trk[n].agent);
          s[`CHX_SNP_FWDTXNID] = 8'(trk[n].txnid);
          cmp_snp_valid = 1;
          cmp_snp_flit = s;
          trk[n].fwd = 1;
          trk[n].holder = holder;
          deliver_snp.push_back(s);
          deliver_snp_at.push_back(cycle + 1);
          trk[n].step = 1;
        end else if (is_read(trk[n].op)) begin
          if (!move_read(n)) trk[n].wake = cycle + 1;
        end else if (trk[n].op == `CHX_OP_EVICT) begin
          core_rsp_flit.push_back(rsp(`CHX_RSP_COMP, trk[n].agent, trk[n].txnid, n, 0, 0, 0));
          trk[n].step = 3;
        end else if (trk[n].op == `CHX_OP_WRITE_BACK) begin
          core_rsp_flit.push_back(rsp(`CHX_RSP_COMP_DBID_RESP, trk[n].agent, trk[n].txnid, n, 0, 0,
                                      0));
          trk[n].step = 4;
        end else begin
          core_rsp_flit.push_back(rsp(`CHX_RSP_DBID_RESP, trk[n].agent, trk[n].txnid, n, 0, 0, 0));
          trk[n].step = 5;
        end
      end
      1: begin
        // forwarding snoop answered?
        if (snoop_answer[n] == 2) trk[n].step = 2;
        else if (snoop_answer[n] == 1) begin
          if (!move_read(n)) trk[n].wake = cycle + 1;
        end
      end
      2: if (!op_ack(trk[n].op, trk[n].ordered) || acked[n]) release_trk(n);
      6: release_trk(n);
      3: release_trk(n);
      4: if (data_in[n] >= 2) release_trk(n);
      5: begin
        if (data_in[n] >= 2) begin
          core_rsp_flit.push_back(rsp(`CHX_RSP_COMP, trk[n].agent, trk[n].txnid, n, 0, 0, 0));
          trk[n].step = 2;
        end
      end
      default: ;
    endcase
  endfunction

  logic [`CHX_SNP_W-1:0] deliver_snp[$];
  int deliver_snp_at[$];

  // Read queue of the abstract core: a read that goes to memory moves there with its requester,
  // its tracker is released at least one cycle later, and the entry ends after its CompData (and
  // its CompAck when one is due)
  typedef struct {
    bit live;
    int agent;
    int txnid;
    bit ack;
    int step;
    int due;
  } rdq_t;

  rdq_t rdq[RDQ_DEPTH];
  bit rdq_acked[RDQ_DEPTH];

  function automatic bit move_read(int n);
    int q = -1;
    if (cmp_move_valid) return 0;
    foreach (rdq[i]) if (!rdq[i].live && q < 0) q = i;
    if (q < 0) return 0;
    rdq[q].live = 1;
    rdq[q].agent = trk[n].agent;
    rdq[q].txnid = trk[n].txnid;
    rdq[q].ack = op_ack(trk[n].op, trk[n].ordered);
    rdq[q].step = 0;
    rdq[q].due = cycle + $urandom_range(mem_min, MEM_BOUND);
    rdq_acked[q] = 0;
    cmp_move_valid = 1;
    cmp_move_trk = 6'(n);
    cmp_move_rdq = 6'(q);
    cmp_move_agent = 4'(trk[n].agent);
    cmp_move_txnid = 8'(trk[n].txnid);
    cmp_move_ack = rdq[q].ack;
    trk[n].step = 6;
    trk[n].wake = cycle + $urandom_range(1, 3);
    return 1;
  endfunction

  function automatic void rdq_step();
    foreach (rdq[q]) begin
      if (!rdq[q].live) continue;
      if (rdq[q].step == 0 && rdq[q].due <= cycle) begin
        core_dat_q.push_back(dat(`CHX_DAT_COMP_DATA, rdq[q].agent, rdq[q].txnid, NUM_TRK + q, 0, 0));
        core_dat_q.push_back(dat(`CHX_DAT_COMP_DATA, rdq[q].agent, rdq[q].txnid, NUM_TRK + q, 1, 0));
        rdq_beats[q] = 2;
        rdq[q].step = 1;
      end else if (rdq[q].step == 1 && rdq_beats[q] == 0 && (!rdq[q].ack || rdq_acked[q]) &&
                   !cmp_rdq_rel_valid) begin
        rdq[q].live = 0;
        cmp_rdq_rel_valid = 1;
        cmp_rdq_rel_idx = 6'(q);
      end
    end
  endfunction

  function automatic void release_trk(int n);
    if (cmp_rel_valid) return;
    trk[n].live = 0;
    cmp_rel_valid = 1;
    cmp_rel_trk = 6'(n);
  endfunction

  // The core watches its own inbound flits before the fault
  function automatic void core_sees(int kind, logic [`CHX_DAT_W-1:0] f);
    if (kind == 0) begin
      core_buf.push_back(key(f[`CHX_REQ_SRCID], f[`CHX_REQ_TXNID]));
      core_buf_at.push_back(cycle + 3);
      core_buf_resend.push_back(!f[`CHX_REQ_ALLOWRETRY]);
    end else if (kind == 1) begin
      int n = f[`CHX_RSP_TXNID] % NUM_TRK;
      int op = f[`CHX_RSP_OPCODE];
      if (f[`CHX_RSP_TXNID] >= NUM_TRK) begin
        if (op == `CHX_RSP_COMP_ACK && f[`CHX_RSP_TXNID] < NUM_TRK + RDQ_DEPTH)
          rdq_acked[f[`CHX_RSP_TXNID] - NUM_TRK] = 1;
        return;
      end
      if (op == `CHX_RSP_SNP_RESP) snoop_answer[n] = 1;
      if (op == `CHX_RSP_SNP_RESP_FWDED) snoop_answer[n] = 2;
      if (op == `CHX_RSP_COMP_ACK) acked[n] = 1;
    end else begin
      data_in[f[`CHX_DAT_TXNID] % NUM_TRK]++;
    end
  endfunction

  // One cycle of the environment: inputs of this cycle, then the agents see the slice's flits
  int lane_next;

  task automatic drive();
    int rsp_lane_used = 0;
    s_req_valid = 0;
    s_rsp_valid = 2'b00;
    s_dat_valid = 0;
    m_rsp_crd = 0;
    m_dat_crd = 0;

    // flits that reach the slice this cycle, one per channel and lane, with a credit
    for (int i = 0; i < in_q.size(); i++) begin
      if (in_due[i] > cycle) continue;
      case (in_q[i].kind)
        0: if (!s_req_valid && req_credits > 0) begin
          s_req_valid = 1;
          s_req_flit = in_q[i].flit[`CHX_REQ_W-1:0];
          req_credits--;
          req_queued--;
          begin
            int k = key(s_req_flit[`CHX_REQ_SRCID], s_req_flit[`CHX_REQ_TXNID]);
            reqs[k].sent = cycle;
            reqs[k].granted = 0;
            if (reqs[k].first_sent < 0) reqs[k].first_sent = cycle;
          end
          if (!faulted) core_sees(0, in_q[i].flit);
          in_q.delete(i);
          in_due.delete(i);
          i--;
        end
        1: if (rsp_lane_used < 2 && rsp_credits[rsp_lane_used] > 0) begin
          s_rsp_valid[rsp_lane_used] = 1;
          s_rsp_flit[rsp_lane_used*`CHX_RSP_W+:`CHX_RSP_W] = in_q[i].flit[`CHX_RSP_W-1:0];
          rsp_credits[rsp_lane_used]--;
          rsp_lane_used++;
          if (!faulted) core_sees(1, in_q[i].flit);
          in_q.delete(i);
          in_due.delete(i);
          i--;
        end
        2: if (!s_dat_valid && dat_credits > 0) begin
          s_dat_valid = 1;
          s_dat_flit = in_q[i].flit;
          dat_credits--;
          if (!faulted) core_sees(2, in_q[i].flit);
          in_q.delete(i);
          in_due.delete(i);
          i--;
        end
        default: ;
      endcase
    end

    // the agents' buffers return m_rsp and m_dat credits, m_rsp not while a stall lasts
    if (crd_rsp_due.size() > 0 && crd_rsp_due[0] <= cycle && cycle >= rsp_stall_until) begin
      void'(crd_rsp_due.pop_front());
      m_rsp_crd = 1;
      rsp_room++;
    end
    if (crd_dat_due.size() > 0 && crd_dat_due[0] <= cycle) begin
      void'(crd_dat_due.pop_front());
      m_dat_crd = 1;
      dat_room++;
    end

    // forwarded data reaches its requester directly
    while (fwd_at.size() > 0 && fwd_at[0] <= cycle) begin
      int k = fwd_due.pop_front();
      void'(fwd_at.pop_front());
      if (reqs.exists(k)) finish(k, wants_ack(reqs[k]));
    end
    while (deliver_snp_at.size() > 0 && deliver_snp_at[0] <= cycle) begin
      void'(deliver_snp_at.pop_front());
      agent_snoop(deliver_snp.pop_front());
    end

    core_step();
    if (cmp_rsp_valid) rsp_room--;
    if (cmp_dat_valid) dat_room--;

    // AXI: AW and W buffers of the shell, memory with random ready
    aw_handshake = 0;
    w_handshake = 0;
    if (!faulted && status_ready && $urandom_range(9) == 0 && aw_buf < 4 && w_buf < 7) begin
      aw_buf++;
      w_buf += 2;
    end
    // The AW at the port is decided first, because a buffered W beat may go once its AW is
    // presented. The W side follows in drive_w, after the fault manager has seen the AW.
    aw_valid = (aw_buf > 0) && (!safe || aw_kept);
    if (aw_valid) begin
      aw_handshake = $urandom_range(2) == 0;
      aw_kept = !aw_handshake;
    end else aw_kept = 0;
  endtask

  task automatic drive_w();
    w_buf_valid = (w_buf > 0) && ((!safe && fm_w_open) || w_kept);
    if (w_buf_valid && w_sent >= 2 * aw_sent) w_ahead_cycles++;
    if (aw_handshake) begin
      aw_buf--;
      aw_sent++;
    end
  endtask

  task automatic sample();
    // W port: the buffer's beat or the fault manager's zero-strobe beat
    if (w_buf_valid || fm_w_valid) begin
      w_handshake = $urandom_range(2) == 0;
      if (w_buf_valid && fm_w_valid) error("two W sources");
      if (fm_w_valid && !w_buf_valid) begin
        if (fm_w_last != (w_sent % 2 == 1)) error("WLAST of a zero-strobe beat");
        if (w_handshake) w_pad_beats++;
      end
      if (w_buf_valid && w_handshake) w_buf--;
      w_kept = w_buf_valid && !w_handshake;
      if (w_handshake) w_sent++;
    end else w_kept = 0;
    // a W beat may go ahead of its AW's handshake only while that AW is presented
    if (w_sent > 2 * aw_sent + (aw_valid && !aw_handshake ? 2 : 0)) error("W beat ahead of its AW");

    // port flits of the fault manager, seen by the agents after the link
    if (fm_rsp_valid) begin
      if (!safe) error("m_rsp before the fence");
      if (rsp_room <= 0) error("m_rsp without a credit");
      rsp_room--;
      deliver_rsp.push_back(fm_rsp_flit);
      deliver_rsp_at.push_back(cycle + 1 + LINK);
    end
    if (fm_dat_valid) begin
      if (fm_dat_flit[`CHX_DAT_BEAT] && !dut.beat1_reg) cut_finished++;
      if (dat_room <= 0) error("m_dat without a credit");
      dat_room--;
      deliver_dat.push_back(fm_dat_flit);
      deliver_dat_at.push_back(cycle + 1 + LINK);
    end
    if (cmp_rsp_valid) begin
      deliver_rsp.push_back(cmp_rsp_flit);
      deliver_rsp_at.push_back(cycle + 1 + LINK);
    end
    if (cmp_dat_valid) begin
      deliver_dat.push_back(cmp_dat_flit);
      deliver_dat_at.push_back(cycle + 1 + LINK);
    end
    if (fm_req_crd || cmp_req_crd) req_credits_due.push_back(cycle + 1 + LINK);
    if (fm_rsp_crd[0] || cmp_rsp_crd[0]) rsp0_due.push_back(cycle + 1 + LINK);
    if (fm_rsp_crd[1] || cmp_rsp_crd[1]) rsp1_due.push_back(cycle + 1 + LINK);
    if (fm_dat_crd || cmp_dat_crd) dat_due.push_back(cycle + 1 + LINK);
    if (safe && fm_rready !== 1'b1 && cycle > fault_cycle + 1) error("RREADY low in the safe state");
  endtask

  logic [`CHX_RSP_W-1:0] deliver_rsp[$];
  int deliver_rsp_at[$];
  logic [`CHX_DAT_W-1:0] deliver_dat[$];
  int deliver_dat_at[$];
  int req_credits_due[$];
  int rsp0_due[$];
  int rsp1_due[$];
  int dat_due[$];

  // Credits and flits reach the agents
  task automatic arrive();
    while (deliver_rsp_at.size() > 0 && deliver_rsp_at[0] <= cycle) begin
      void'(deliver_rsp_at.pop_front());
      agent_rsp(deliver_rsp.pop_front());
    end
    while (deliver_dat_at.size() > 0 && deliver_dat_at[0] <= cycle) begin
      void'(deliver_dat_at.pop_front());
      agent_dat(deliver_dat.pop_front(), 1);
    end
    while (req_credits_due.size() > 0 && req_credits_due[0] <= cycle) begin
      void'(req_credits_due.pop_front());
      req_credits++;
    end
    while (rsp0_due.size() > 0 && rsp0_due[0] <= cycle) begin
      void'(rsp0_due.pop_front());
      rsp_credits[0]++;
    end
    while (rsp1_due.size() > 0 && rsp1_due[0] <= cycle) begin
      void'(rsp1_due.pop_front());
      rsp_credits[1]++;
    end
    while (dat_due.size() > 0 && dat_due[0] <= cycle) begin
      void'(dat_due.pop_front());
      dat_credits++;
    end
    if (req_credits > `CHX_REQ_DEPTH) error("agents hold more s_req credits than the buffer");
    if (rsp_credits[0] > `CHX_RSP_DEPTH || rsp_credits[1] > `CHX_RSP_DEPTH)
      error("agents hold more s_rsp credits than the buffer");
    if (dat_credits > `CHX_DAT_DEPTH) error("agents hold more s_dat credits than the buffer");
  endtask

  bit running = 0;

  always @(posedge clk) begin
    if (rst_n && int'(dut.u_ledger.mirror_count) > mirror_max) mirror_max = int'(dut.u_ledger.mirror_count);
    if (rst_n && dut.u_ledger.mirror_overflow === 1'b1) error("request mirror overflow");
    if ($test$plusargs("show_mirror") && running && cycle % 50 == 0)
      $display("[%0d] mirror %0d buf %0d agent credits %0d queued %0d out %0d/%0d retries %0d",
               cycle, dut.u_ledger.mirror_count, core_buf.size(), req_credits, req_queued,
               core_out[0], core_out[1], core_retries);
  end

  always @(posedge clk) begin
    #1;
    if (running) begin
      arrive();
      if (status_ready && $urandom_range(99) < new_pct) new_request();
      begin
        bit fire;
        fire = !faulted && status_ready && cycle == fault_at;
        if (cut_beat >= 0) begin
          fire = !faulted && status_ready && cycle >= fault_at && core_dat_q.size() > 0 &&
              dat_room > 0 && core_dat_q[0][`CHX_DAT_BEAT] == 1'(cut_beat);
          if (fire) begin
            cut_key = key(core_dat_q[0][`CHX_DAT_AGENT], core_dat_q[0][`CHX_DAT_TXNID]);
            cut_seen++;
          end
          // no CompData for a long time: fault anyway, and the count of cuts fails the test
          if (!faulted && status_ready && cycle == fault_at + 5000) fire = 1;
        end
        divergence = fire && fault_kind == 0;
        fatal_data_ue = fire && fault_kind == 1;
        fatal_data_addr = fire && fault_kind == 2;
      end
      if (divergence || fatal_data_ue || fatal_data_addr) begin
        faulted = 1;
        fault_cycle = cycle;
        foreach (reqs[k]) begin
          reqs[k].in_flight = reqs[k].sent >= 0 && !reqs[k].retried && reqs[k].finals == 0;
          reqs[k].at_fault = reqs[k].finals != 0 ? 0 : reqs[k].in_flight ? 1 :
              (reqs[k].retried || reqs[k].granted) ? 2 : 0;
        end
      end
      drive();
      #1;
      drive_w();
      #1;
      sample();
    end
    cycle++;
  end

  // The agents' buffers start with their full depth of m_rsp and m_dat credits
  task automatic reset_env();
    in_q.delete();
    in_due.delete();
    core_buf.delete();
    core_buf_at.delete();
    core_buf_resend.delete();
    crd_lane_due[0].delete();
    crd_lane_due[1].delete();
    crd_data_due.delete();
    core_retries = 0;
    req_queued = 0;
    crd_out_due.delete();
    core_rsp_flit.delete();
    core_dat_q.delete();
    deliver_rsp.delete();
    deliver_rsp_at.delete();
    deliver_dat.delete();
    deliver_dat_at.delete();
    deliver_snp.delete();
    deliver_snp_at.delete();
    fwd_due.delete();
    fwd_at.delete();
    req_credits_due.delete();
    rsp0_due.delete();
    rsp1_due.delete();
    dat_due.delete();
    crd_rsp_due.delete();
    crd_dat_due.delete();
    reqs.delete();
    foreach (trk[i]) trk[i].live = 0;
    foreach (rdq[i]) rdq[i].live = 0;
    cmp_move_valid = 0;
    cmp_rdq_rel_valid = 0;
    for (int a = 0; a < AGENTS; a++) begin
      next_txnid[a] = $urandom_range(255);
      outstanding[a] = 0;
      core_owed[a][0] = 0;
      core_owed[a][1] = 0;
      retried_list[a][0].delete();
      retried_list[a][1].delete();
    end
    core_promised = 0;
    core_out[0] = 0;
    core_out[1] = 0;
    grant_next[0] = 0;
    grant_next[1] = 0;
    req_credits = 0;
    rsp_credits[0] = 0;
    rsp_credits[1] = 0;
    dat_credits = 0;
    rsp_room = 0;
    dat_room = 0;
    faulted = 0;
    fault_cycle = -1;
    aw_buf = 0;
    w_buf = 0;
    aw_sent = 0;
    w_sent = 0;
    w_kept = 0;
    aw_kept = 0;
    w_pad_beats = 0;
    divergence = 0;
    fatal_data_ue = 0;
    fatal_data_addr = 0;
    cut_key = -1;
    status_ready = 0;
    cmp_snp_valid = 0;
    cmp_rsp_valid = 0;
    cmp_dat_valid = 0;
    cmp_acc_valid = 0;
    cmp_rel_valid = 0;
    cmp_req_crd = 0;
    cmp_rsp_crd = 0;
    cmp_dat_crd = 0;
    s_req_valid = 0;
    s_rsp_valid = 0;
    s_dat_valid = 0;
    m_rsp_crd = 0;
    m_dat_crd = 0;
    aw_valid = 0;
    aw_bad = 0;
    aw_handshake = 0;
    w_handshake = 0;
    w_buf_valid = 0;
    w_bad = 0;
  endtask

  task automatic start();
    running = 0;
    reset_env();
    rst_n = 0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1;
    running = 1;
    @(posedge clk);
    #1;
    status_ready = 1;
    rsp_stall_until = cycle + rsp_stall_for;
    // the slice and the agents return their buffer depths after the sweep
    for (int i = 0; i < `CHX_REQ_DEPTH; i++) crd_out_due.push_back(cycle + i);
    for (int i = 0; i < 8; i++) begin
      crd_rsp_due.push_back(cycle + i);
      crd_dat_due.push_back(cycle + i);
      crd_lane_due[0].push_back(cycle + i);
      crd_lane_due[1].push_back(cycle + i);
      crd_data_due.push_back(cycle + i);
    end
  endtask

  // One round: traffic, a divergence, then every request must end exactly once
  task automatic round(int run_cycles, int tail);
    int live_at_fault;
    int queued_at_fault;
    int late;
    int retried_at_fault = 0;
    start();
    fault_at = cycle + run_cycles;
    wait (faulted);
    live_at_fault = 0;
    foreach (trk[i]) if (trk[i].live) live_at_fault++;
    queued_at_fault = 0;
    foreach (rdq[i]) if (rdq[i].live) queued_at_fault++;
    if (queued_at_fault > queued_max) queued_max = queued_at_fault;
    repeat (tail) @(posedge clk);
    new_pct = 0;
    repeat (800) @(posedge clk);
    if (!fault) error("fault line low");
    if (int'(fault_cause) != 1 << (fault_kind == 0 ? `CHX_CAUSE_DIVERGE :
                                   fault_kind == 1 ? `CHX_CAUSE_DATA_UE : `CHX_CAUSE_DATA_ADDR))
      error($sformatf("FAULT_CAUSE %b", fault_cause));
    if (cut_beat == 1 && (!reqs.exists(cut_key) || reqs[cut_key].beats != 2))
      error($sformatf("cut CompData of agent %0d txn %0d ended with %0d beats", cut_key / 256,
                      cut_key % 256, reqs.exists(cut_key) ? reqs[cut_key].beats : -1));
    if (!drained)
      error($sformatf("not drained: busy %b mirror %b grants %0d beat1 %0d balance %0d aw_buf %0d w_buf %0d",
                      dut.u_ledger.t_busy, dut.u_ledger.m_valid_reg, dut.u_ledger.grant_found,
                      dut.beat1_reg, dut.balance_reg, aw_buf, w_buf));
    if (!drained) begin
      $display("active %0d grant_take %0d rsp_take %0d credits: fm rsp %0d dat %0d, tb rsp %0d dat %0d", dut.active, dut.grant_take, dut.rsp_take, dut.rsp_avail_reg, dut.dat_avail_reg,
               rsp_room, dat_room);
      for (int i = 0; i < NUM_TRK; i++)
        if (dut.u_ledger.t_busy[i])
          $display("  trk %0d final %0d fwd %b ack_wait %0d agent %0d txn %0d read %0d ack %0d step %0d",
                   i, dut.u_ledger.t_final_reg[i], dut.u_ledger.t_fwd_reg[i*8+:8],
                   dut.u_ledger.t_ack_wait_reg[i], dut.u_ledger.t_agent_reg[i*4+:4],
                   dut.u_ledger.t_txnid_reg[i*8+:8], dut.u_ledger.t_read_reg[i],
                   dut.u_ledger.t_ack_reg[i], trk[i].step);
    end
    if (w_sent != 2 * aw_sent) error($sformatf("%0d W beats for %0d AWs", w_sent, aw_sent));
    late = 0;
    foreach (reqs[k]) begin
      int done;
      if (reqs[k].finals != 1) begin
        error($sformatf("agent %0d txn %0d op %0d ended %0d times (retried %0d, at the port in %0d, fault in %0d)",
                        reqs[k].agent, reqs[k].txnid, reqs[k].op, reqs[k].finals, reqs[k].retried,
                        reqs[k].sent, fault_cycle));
        continue;
      end
      done = reqs[k].final_cycle - fault_cycle;
      if (reqs[k].in_flight && done > worst_done) worst_done = done;
      if (reqs[k].at_fault == 2 && done > worst_retry) worst_retry = done;
      if (reqs[k].at_fault == 2) retried_at_fault++;
      if (reqs[k].at_fault == 0 && reqs[k].first_sent >= fault_cycle &&
          reqs[k].final_cycle - reqs[k].first_sent > worst_new)
        worst_new = reqs[k].final_cycle - reqs[k].first_sent;
      if (reqs[k].in_flight && done > 60 && $test$plusargs("show_late"))
        $display("  late: agent %0d txn %0d op %0d at the port %0d, ended %0d after the fault",
                 reqs[k].agent, reqs[k].txnid, reqs[k].op, reqs[k].sent - fault_cycle, done);
    end
    $display("round: %0d trackers live, %0d reads queued and %0d retries out at the fault, %0d requests, worst termination %0d cycles in flight, %0d retried",
             live_at_fault, queued_at_fault, retried_at_fault, reqs.size(), worst_done, worst_retry);
  endtask

  initial begin
    worst_done = 0;
    worst_retry = 0;
    worst_new = 0;
    writes_only = 0;

    // Light traffic, short holds
    test_name = "safe_state_light";
    errors = 0;
    hold_min = 5;
    hold_max = 40;
    for (int r = 0; r < 4; r++) begin
      new_pct = 20;
      round($urandom_range(300, 800), 40);
    end
    if (errors == 0) begin
      passed++;
      $display("PASS %s", test_name);
    end else failed++;

    // Heavy traffic with long holds, so trackers run out and retries and grants are owed
    test_name = "safe_state_full";
    errors = 0;
    hold_min = 200;
    hold_max = 600;
    for (int r = 0; r < 4; r++) begin
      new_pct = 70;
      round($urandom_range(600, 1200), 120);
    end
    if (errors == 0) begin
      passed++;
      $display("PASS %s", test_name);
    end else failed++;

    $display("worst termination after the fault: %0d cycles for requests in flight, %0d for retries out",
             worst_done, worst_retry);
    $display("worst answer to a request sent after the fault: %0d cycles after it reached the slice",
             worst_new);
    if (worst_done > 64 + SNOOP_MAX + 2 * LINK || worst_retry > 64 + SNOOP_MAX + 2 * LINK) begin
      $display("FAIL termination bound");
      failed++;
    end

    // Only writes and copy-backs, so every answer and grant takes m_rsp. The figure is held to
    // 64 cycles plus the 120-cycle memory latency of the reference traffic, which the
    // specification's termination figure assumes, and not to this testbench's snoop bound.
    test_name = "safe_state_writes";
    errors = 0;
    worst_done = 0;
    worst_retry = 0;
    worst_new = 0;
    writes_only = 1;
    hold_min = 200;
    hold_max = 600;
    for (int r = 0; r < 4; r++) begin
      new_pct = 90;
      round($urandom_range(600, 1200), 120);
    end
    writes_only = 0;
    if (errors == 0) begin
      passed++;
      $display("PASS %s", test_name);
    end else failed++;
    $display("writes only: worst termination %0d cycles for requests in flight, %0d for retries out",
             worst_done, worst_retry);
    $display("writes only: worst answer to a request sent after the fault: %0d cycles after it reached the slice",
             worst_new);
    if (worst_done > 64 + MEM_BOUND || worst_retry > 64 + MEM_BOUND) begin
      $display("FAIL termination bound with writes only");
      failed++;
    end
    // Every read goes to memory at the full latency, so the read queue is full at the fault and
    // further reads wait in their trackers. The queued reads take m_dat beside the trackers.
    test_name = "safe_state_queued_reads";
    errors = 0;
    worst_done = 0;
    worst_retry = 0;
    queued_max = 0;
    fwd_pct = 0;
    reads_only = 1;
    mem_min = MEM_BOUND - 10;
    hold_min = 5;
    hold_max = 20;
    for (int r = 0; r < 4; r++) begin
      new_pct = 95;
      round($urandom_range(600, 1200), 120);
    end
    fwd_pct = 50;
    reads_only = 0;
    mem_min = 20;
    if (queued_max < RDQ_DEPTH * 3 / 4) error($sformatf("at most %0d reads queued at a fault", queued_max));
    if (worst_done > 64 + MEM_BOUND) error($sformatf("termination %0d cycles", worst_done));
    if (errors == 0) begin
      passed++;
      $display("PASS %s", test_name);
    end else failed++;
    $display("queued reads: at most %0d queued at the fault, worst termination %0d cycles", queued_max,
             worst_done);

    // Every tracker busy and RetryAcks stuck behind withheld m_rsp credits, with a core whose
    // RetryAck queue can hold every retry out and its grants. The agents refill the buffer with the credits of
    // the retried requests, so the mirror reaches its size of 16 requests and 8 retries.
    test_name = "mirror_full";
    errors = 0;
    worst_done = 0;
    worst_retry = 0;
    retry_queue = 4 * RETRY_OUT;
    rsp_stall_for = 400;
    hold_min = 600;
    hold_max = 900;
    mirror_max = 0;
    writes_only = 1;
    for (int r = 0; r < 2; r++) begin
      new_pct = 90;
      round(500, 120);
    end
    writes_only = 0;
    retry_queue = 4;
    rsp_stall_for = 0;
    if (mirror_max != `CHX_REQ_DEPTH + 2 * RETRY_OUT)
      error($sformatf("mirror held at most %0d requests", mirror_max));
    if (errors == 0) begin
      passed++;
      $display("PASS %s", test_name);
    end else failed++;
    $display("mirror_full: at most %0d mirrored requests, worst termination %0d cycles", mirror_max,
             worst_done);

    // A CompData from the read queue cut by the fault: the fault comes in the compare cycle of its
    // beat 0, so the requester gets a whole error completion, or of its beat 1, so the fault
    // manager sends beat 1 alone. The fault is a divergence or one of the line-data causes.
    test_name = "cut_compdata";
    errors = 0;
    worst_done = 0;
    worst_retry = 0;
    cut_seen = 0;
    cut_finished = 0;
    fwd_pct = 0;
    reads_only = 1;
    hold_min = 5;
    hold_max = 20;
    for (int r = 0; r < 12; r++) begin
      cut_beat = r % 2;
      fault_kind = (r / 2) % 3;
      new_pct = 60;
      round($urandom_range(300, 600), 60);
    end
    cut_beat = -1;
    fault_kind = 0;
    fwd_pct = 50;
    reads_only = 0;
    if (cut_seen != 12) error($sformatf("%0d of 12 faults met a CompData beat", cut_seen));
    if (cut_finished < 6) error($sformatf("%0d lone beats 1 sent for 6 cuts", cut_finished));
    if (worst_done > 64 + MEM_BOUND) error($sformatf("termination %0d cycles", worst_done));
    if (errors == 0) begin
      passed++;
      $display("PASS %s", test_name);
    end else failed++;
    $display("cut_compdata: worst termination %0d cycles, %0d CompData finished with beat 1 alone",
             worst_done, cut_finished);

    // W beats presented with their AW still at the port, over every test above
    if (w_ahead_cycles == 0) begin
      $display("FAIL no W beat was presented ahead of its AW handshake");
      failed++;
    end else $display("W beats presented ahead of their AW handshake in %0d cycles", w_ahead_cycles);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "fault manager test failed");
    $finish;
  end

endmodule
