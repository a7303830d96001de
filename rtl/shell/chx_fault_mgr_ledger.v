// Transaction ledger of the fault manager. It follows what every agent has seen, using only
// compared events and flits and the slice's port inputs: one entry per live tracker, one per
// read-queue entry, a mirror of the request buffer and the retries owed per agent and class. A
// read's compared move hands its answer from the tracker entry to the read-queue entry, and a
// compared CompData beat 0 marks its entry as started. In the safe state the ledger offers the
// items still owed a final response to the two answer pickers and the owed grants to m_rsp. A
// started entry is offered only to m_dat, which finishes it with beat 1.

`include "chx_defines.vh"

module chx_fault_mgr_ledger #(
    parameter NUM_TRK   = `CHX_NUM_TRK,
    parameter TRK_W     = 6,
    parameter RDQ_DEPTH = `CHX_RDQ_DEPTH,
    parameter RDQ_W     = `CHX_RDQ_W,
    parameter MIRROR    = `CHX_REQ_DEPTH + 8,
    parameter MIRROR_W  = 5
) (
    input wire clk,
    input wire rst_n,
    input wire safe,

    // compared outbound flits and events, only those that passed the fence
    input wire                    cmp_snp_valid,
    input wire [  `CHX_SNP_W-1:0] cmp_snp_flit,
    input wire                    cmp_rsp_valid,
    input wire [  `CHX_RSP_W-1:0] cmp_rsp_flit,
    input wire                    cmp_dat_valid,
    input wire [ `CHX_DATH_W-1:0] cmp_dat_flit,
    input wire                    cmp_acc_valid,
    input wire [       TRK_W-1:0] cmp_acc_trk,
    input wire [`CHX_AGENT_W-1:0] cmp_acc_agent,
    input wire [`CHX_TXNID_W-1:0] cmp_acc_txnid,
    input wire                    cmp_rel_valid,
    input wire [       TRK_W-1:0] cmp_rel_trk,
    input wire                    cmp_move_valid,
    input wire [       TRK_W-1:0] cmp_move_trk,
    input wire [       RDQ_W-1:0] cmp_move_rdq,
    input wire [`CHX_AGENT_W-1:0] cmp_move_agent,
    input wire [`CHX_TXNID_W-1:0] cmp_move_txnid,
    input wire                    cmp_move_ack,
    input wire                    cmp_rdq_rel_valid,
    input wire [       RDQ_W-1:0] cmp_rdq_rel_idx,

    // port inputs
    input wire                    s_req_valid,
    input wire [  `CHX_REQ_W-1:0] s_req_flit,
    input wire [             1:0] s_rsp_valid,
    input wire [2*`CHX_RSP_W-1:0] s_rsp_flit,
    input wire                    s_dat_valid,
    input wire [  `CHX_DAT_W-1:0] s_dat_flit,

    // m_rsp picker: highest item owed an answer, one that only Comp can answer first
    output wire                    rsp_item_valid,
    output wire [`CHX_AGENT_W-1:0] rsp_item_agent,
    output wire [`CHX_TXNID_W-1:0] rsp_item_txnid,
    output wire [ `CHX_DBID_W-1:0] rsp_item_dbid,
    input  wire                    rsp_take,

    // m_dat picker: lowest read owed an answer, withheld while the m_rsp pick takes the same item,
    // and whether only its beat 1 is owed
    output wire                    dat_item_valid,
    output wire [`CHX_AGENT_W-1:0] dat_item_agent,
    output wire [`CHX_TXNID_W-1:0] dat_item_txnid,
    output wire [ `CHX_DBID_W-1:0] dat_item_dbid,
    output wire                    dat_item_cut,
    input  wire                    dat_take,

    // owed PCrdGrants
    output wire                    grant_valid,
    output wire [`CHX_AGENT_W-1:0] grant_agent,
    output wire                    grant_class,
    input  wire                    grant_take,

    output wire [MIRROR_W:0] mirror_count,
    output wire              ledger_idle,
    output wire              mirror_overflow
);

  localparam ITEMS = RDQ_DEPTH + NUM_TRK + MIRROR;
  localparam ITEM_W = $clog2(ITEMS);
  localparam SOURCES = 1 << `CHX_AGENT_W;
  localparam OWED_W = `CHX_TXNID_W + 1;
  localparam OWED_SLOTS = 2 * SOURCES;
  localparam OWED_IDX_W = `CHX_AGENT_W + 1;
  localparam TRK_HI_W = `CHX_DBID_W - TRK_W;
  localparam CLUSTER_W = 3;
  localparam [ITEM_W-1:0] MIRROR_ITEMS = MIRROR[ITEM_W-1:0];
  localparam TRK_END = MIRROR + NUM_TRK;
  localparam RDQ_ID = NUM_TRK;
  localparam MIRROR_ID = NUM_TRK + RDQ_DEPTH;
  localparam [ITEM_W-1:0] TRK_TOP = TRK_END[ITEM_W-1:0];
  // home IDs: trackers from 0, read-queue entries from NUM_TRK, mirror slots after both
  localparam [`CHX_DBID_W-1:0] RDQ_BASE = RDQ_ID[`CHX_DBID_W-1:0];
  localparam [`CHX_DBID_W-1:0] MIRROR_BASE = MIRROR_ID[`CHX_DBID_W-1:0];

  // Flit fields
  wire [`CHX_SNP_OP_W-1:0] snp_op = cmp_snp_flit[`CHX_SNP_OPCODE];
  wire [`CHX_PRES_W-1:0] snp_tgt = cmp_snp_flit[`CHX_SNP_TGTVEC];
  wire [`CHX_TXNID_W-1:0] snp_txnid = cmp_snp_flit[`CHX_SNP_TXNID];
  wire snp_fwd = cmp_snp_valid && ((snp_op == `CHX_SNP_SHARED_FWD) ||
      (snp_op == `CHX_SNP_UNIQUE_FWD) || (snp_op == `CHX_SNP_ONCE_FWD)) &&
      (snp_txnid[`CHX_TXNID_W-1:TRK_W] == {(`CHX_TXNID_W - TRK_W) {1'b0}});

  wire [`CHX_RSP_OP_W-1:0] rsp_op = cmp_rsp_flit[`CHX_RSP_OPCODE];
  wire [`CHX_AGENT_W-1:0] rsp_agent = cmp_rsp_flit[`CHX_RSP_AGENT];
  wire [`CHX_TXNID_W-1:0] rsp_txnid = cmp_rsp_flit[`CHX_RSP_TXNID];
  wire [`CHX_DBID_W-1:0] rsp_dbid = cmp_rsp_flit[`CHX_RSP_DBID];
  wire [`CHX_CLASS_W-1:0] rsp_class = cmp_rsp_flit[`CHX_RSP_PCRDTYPE];
  wire rsp_dbid_trk = (rsp_dbid[`CHX_DBID_W-1:TRK_W] == {TRK_HI_W{1'b0}});
  wire rsp_final = cmp_rsp_valid && rsp_dbid_trk &&
      ((rsp_op == `CHX_RSP_COMP) || (rsp_op == `CHX_RSP_COMP_DBID_RESP));
  wire rsp_fault = (cmp_rsp_flit[`CHX_RSP_ERR] == `CHX_ERR_FAULT);
  wire rsp_retry = cmp_rsp_valid && (rsp_op == `CHX_RSP_RETRY_ACK);
  wire rsp_grant = cmp_rsp_valid && (rsp_op == `CHX_RSP_PCRD_GRANT);
  wire rsp_class_ok = (rsp_class[`CHX_CLASS_W-1:1] == {(`CHX_CLASS_W - 1) {1'b0}});

  wire [`CHX_DBID_W-1:0] dat_dbid = cmp_dat_flit[`CHX_DAT_DBID];
  wire dat_compdata = cmp_dat_valid && (cmp_dat_flit[`CHX_DAT_OPCODE] == `CHX_DAT_COMP_DATA) &&
      (dat_dbid[`CHX_DBID_W-1:TRK_W] == {TRK_HI_W{1'b0}});
  wire dat_beat = cmp_dat_flit[`CHX_DAT_BEAT];
  wire dat_compdata_any = cmp_dat_valid && (cmp_dat_flit[`CHX_DAT_OPCODE] == `CHX_DAT_COMP_DATA);

  // Inbound answers: snoop responses and CompAck on both lanes, snoop data on s_dat
  wire [1:0] in_snp_answer;
  wire [1:0] in_snp_fwded;
  wire [1:0] in_compack;
  wire [2*`CHX_AGENT_W-1:0] in_agent;
  wire [2*`CHX_TXNID_W-1:0] in_txnid;

  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_lane
      wire [`CHX_RSP_W-1:0] flit = s_rsp_flit[lane*`CHX_RSP_W+:`CHX_RSP_W];
      wire [`CHX_RSP_OP_W-1:0] op = flit[`CHX_RSP_OPCODE];
      assign in_snp_answer[lane] = s_rsp_valid[lane] &&
          ((op == `CHX_RSP_SNP_RESP) || (op == `CHX_RSP_SNP_RESP_FWDED));
      assign in_snp_fwded[lane] = s_rsp_valid[lane] && (op == `CHX_RSP_SNP_RESP_FWDED);
      assign in_compack[lane] = s_rsp_valid[lane] && (op == `CHX_RSP_COMP_ACK);
      assign in_agent[lane*`CHX_AGENT_W+:`CHX_AGENT_W] = flit[`CHX_RSP_AGENT];
      assign in_txnid[lane*`CHX_TXNID_W+:`CHX_TXNID_W] = flit[`CHX_RSP_TXNID];
      wire unused_flit = ^flit;
    end
  endgenerate

  wire in_snp_data = s_dat_valid && (s_dat_flit[`CHX_DAT_OPCODE] == `CHX_DAT_SNP_RESP_DATA) &&
      s_dat_flit[`CHX_DAT_BEAT];
  wire [`CHX_AGENT_W-1:0] in_dat_agent = s_dat_flit[`CHX_DAT_AGENT];
  wire [`CHX_TXNID_W-1:0] in_dat_txnid = s_dat_flit[`CHX_DAT_TXNID];

  // Request classes
  function is_read;
    input [`CHX_REQ_OP_W-1:0] op;
    begin
      is_read = (op == `CHX_OP_READ_SHARED) || (op == `CHX_OP_READ_UNIQUE) ||
          (op == `CHX_OP_CLEAN_UNIQUE) || (op == `CHX_OP_READ_ONCE);
    end
  endfunction

  function wants_ack;
    input [`CHX_REQ_OP_W-1:0] op;
    input ordered;
    begin
      wants_ack = (op == `CHX_OP_READ_SHARED) || (op == `CHX_OP_READ_UNIQUE) ||
          (op == `CHX_OP_CLEAN_UNIQUE) || ((op == `CHX_OP_WRITE_UNIQUE) && ordered);
    end
  endfunction

  // Mirror of the request buffer
  reg  [             MIRROR-1:0] m_valid_reg;
  reg  [MIRROR*`CHX_AGENT_W-1:0] m_agent_reg;
  reg  [MIRROR*`CHX_TXNID_W-1:0] m_txnid_reg;
  reg  [             MIRROR-1:0] m_read_reg;
  reg  [             MIRROR-1:0] m_ack_reg;
  reg  [             MIRROR-1:0] m_old_reg;
  reg                            safe_seen_reg;

  wire [             MIRROR-1:0] m_acc_hit;
  wire [             MIRROR-1:0] m_retry_hit;
  wire [             MIRROR-1:0] m_taken;

  genvar m;
  generate
    for (m = 0; m < MIRROR; m = m + 1) begin : g_mirror_match
      wire [`CHX_AGENT_W-1:0] agent = m_agent_reg[m*`CHX_AGENT_W+:`CHX_AGENT_W];
      wire [`CHX_TXNID_W-1:0] txnid = m_txnid_reg[m*`CHX_TXNID_W+:`CHX_TXNID_W];
      assign m_acc_hit[m] = m_valid_reg[m] && cmp_acc_valid && (agent == cmp_acc_agent) &&
          (txnid == cmp_acc_txnid);
      assign m_retry_hit[m] = m_valid_reg[m] && rsp_retry && (agent == rsp_agent) &&
          (txnid == rsp_txnid);
    end
  endgenerate

  // request class of an accepted request, from its mirror entry
  reg acc_read;
  reg acc_ack;
  integer k;

  always @(*) begin
    acc_read = 1'b0;
    acc_ack  = 1'b0;
    for (k = 0; k < MIRROR; k = k + 1) begin
      if (m_acc_hit[k]) begin
        acc_read = m_read_reg[k];
        acc_ack  = m_ack_reg[k];
      end
    end
  end

  // free slot for an arriving request
  reg [MIRROR_W-1:0] free_slot;
  reg free_any;

  always @(*) begin
    free_slot = {MIRROR_W{1'b0}};
    free_any  = 1'b0;
    for (k = MIRROR - 1; k >= 0; k = k - 1) begin
      if (!m_valid_reg[k]) begin
        free_slot = k[MIRROR_W-1:0];
        free_any  = 1'b1;
      end
    end
  end

  wire [`CHX_REQ_OP_W-1:0] req_op = s_req_flit[`CHX_REQ_OPCODE];
  wire req_insert = s_req_valid && free_any;

  // Requests already buffered when the safe state begins are marked old, and are answered
  // together with the trackers. So are resends, which were owed at the fence. Later requests
  // wait until nothing old is left and then all become old together, so a request waits behind
  // at most one such batch.
  wire [MIRROR-1:0] m_keep = m_valid_reg & ~(m_acc_hit | m_retry_hit | m_taken);
  wire req_resend = !s_req_flit[`CHX_REQ_ALLOWRETRY];
  wire old_pending;
  wire batch_next = safe && (!safe_seen_reg || !old_pending);

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid_reg   <= {MIRROR{1'b0}};
      m_old_reg     <= {MIRROR{1'b0}};
      safe_seen_reg <= 1'b0;
    end else begin
      safe_seen_reg <= safe;
      m_valid_reg   <= m_keep;
      m_old_reg     <= batch_next ? m_keep : (m_old_reg & m_keep);
      if (req_insert) begin
        m_valid_reg[free_slot] <= 1'b1;
        m_old_reg[free_slot]   <= safe && req_resend;
      end
    end
  end

  always @(posedge clk) begin
    if (req_insert) begin
      m_agent_reg[free_slot*`CHX_AGENT_W+:`CHX_AGENT_W] <= s_req_flit[`CHX_REQ_SRCID];
      m_txnid_reg[free_slot*`CHX_TXNID_W+:`CHX_TXNID_W] <= s_req_flit[`CHX_REQ_TXNID];
      m_read_reg[free_slot] <= is_read(req_op);
      m_ack_reg[free_slot] <= wants_ack(req_op, s_req_flit[`CHX_REQ_ORDER]);
    end
  end

  assign mirror_overflow = s_req_valid && !free_any;

  // mirror occupancy
  reg [MIRROR_W:0] count;

  always @(*) begin
    count = {(MIRROR_W + 1) {1'b0}};
    for (k = 0; k < MIRROR; k = k + 1) begin
      count = count + {{MIRROR_W{1'b0}}, m_valid_reg[k]};
    end
  end

  assign mirror_count = count;

  // Tracker entries
  reg  [             NUM_TRK-1:0] t_live_reg;
  reg  [             NUM_TRK-1:0] t_final_reg;
  reg  [             NUM_TRK-1:0] t_started_reg;
  reg  [             NUM_TRK-1:0] t_fwded_reg;
  reg  [             NUM_TRK-1:0] t_ack_wait_reg;
  reg  [             NUM_TRK-1:0] t_acked_reg;
  reg  [             NUM_TRK-1:0] t_read_reg;
  reg  [             NUM_TRK-1:0] t_ack_reg;
  reg  [ NUM_TRK*`CHX_PRES_W-1:0] t_fwd_reg;
  reg  [NUM_TRK*`CHX_AGENT_W-1:0] t_agent_reg;
  reg  [NUM_TRK*`CHX_TXNID_W-1:0] t_txnid_reg;

  wire [             NUM_TRK-1:0] t_rsp_taken;
  wire [             NUM_TRK-1:0] t_dat_taken;
  wire [             NUM_TRK-1:0] t_pending;
  wire [             NUM_TRK-1:0] t_busy;

  genvar t;
  generate
    for (t = 0; t < NUM_TRK; t = t + 1) begin : g_trk
      localparam [TRK_W-1:0] IDX = t;

      wire [`CHX_AGENT_W-1:0] agent = t_agent_reg[t*`CHX_AGENT_W+:`CHX_AGENT_W];
      wire [`CHX_TXNID_W-1:0] txnid = t_txnid_reg[t*`CHX_TXNID_W+:`CHX_TXNID_W];
      wire [`CHX_PRES_W-1:0] fwd = t_fwd_reg[t*`CHX_PRES_W+:`CHX_PRES_W];

      wire acc_hit = cmp_acc_valid && (cmp_acc_trk == IDX);
      wire acc_new = acc_hit && (!t_live_reg[t] || (agent != cmp_acc_agent) ||
          (txnid != cmp_acc_txnid));
      wire rel_hit = cmp_rel_valid && (cmp_rel_trk == IDX);
      // after its move the tracker owes the agent nothing, the read-queue entry answers
      wire move_hit = cmp_move_valid && (cmp_move_trk == IDX);
      wire final_rsp = rsp_final && (rsp_dbid[TRK_W-1:0] == IDX);
      wire dat_hit = dat_compdata && (dat_dbid[TRK_W-1:0] == IDX);
      wire snp_hit = snp_fwd && (snp_txnid[TRK_W-1:0] == IDX);

      // answers to the forwarding snoop and the CompAck, from either lane or s_dat
      reg [`CHX_PRES_W-1:0] answered;
      reg fwded_now;
      reg ack_now;
      integer l;

      always @(*) begin
        answered  = {`CHX_PRES_W{1'b0}};
        fwded_now = 1'b0;
        ack_now   = 1'b0;
        for (l = 0; l < 2; l = l + 1) begin
          if (in_txnid[l*`CHX_TXNID_W+:`CHX_TXNID_W] ==
              {{(`CHX_TXNID_W - TRK_W) {1'b0}}, IDX}) begin
            if (in_snp_answer[l] &&
                (in_agent[l*`CHX_AGENT_W+:`CHX_AGENT_W] < `CHX_NUM_CLUSTERS)) begin
              answered[in_agent[l*`CHX_AGENT_W+:CLUSTER_W]] = 1'b1;
              if (in_snp_fwded[l] && fwd[in_agent[l*`CHX_AGENT_W+:CLUSTER_W]]) begin
                fwded_now = 1'b1;
              end
            end
            if (in_compack[l] && (in_agent[l*`CHX_AGENT_W+:`CHX_AGENT_W] == agent)) begin
              ack_now = 1'b1;
            end
          end
        end
        if (in_snp_data && (in_dat_txnid == {{(`CHX_TXNID_W - TRK_W) {1'b0}}, IDX}) &&
            (in_dat_agent < `CHX_NUM_CLUSTERS)) begin
          answered[in_dat_agent[CLUSTER_W-1:0]] = 1'b1;
        end
      end

      wire [`CHX_PRES_W-1:0] fwd_left = (fwd | (snp_hit ? snp_tgt : {`CHX_PRES_W{1'b0}})) &
          ~answered;
      wire fwd_done = (fwd != {`CHX_PRES_W{1'b0}}) && (fwd_left == {`CHX_PRES_W{1'b0}});
      wire fwded = t_fwded_reg[t] || fwded_now;

      assign t_pending[t] = t_live_reg[t] && !t_final_reg[t] && (fwd == {`CHX_PRES_W{1'b0}});
      assign t_busy[t] = t_live_reg[t] &&
          (!t_final_reg[t] || (fwd != {`CHX_PRES_W{1'b0}}) || t_ack_wait_reg[t]);

      always @(posedge clk) begin
        if (!rst_n) begin
          t_live_reg[t] <= 1'b0;
        end else if (acc_hit) begin
          t_live_reg[t] <= 1'b1;
        end else if (rel_hit) begin
          t_live_reg[t] <= 1'b0;
        end
      end

      wire final_seen = final_rsp || (dat_hit && dat_beat) || (fwd_done && fwded) || move_hit;
      wire ack_due = t_ack_reg[t] && (((final_rsp && !rsp_fault) || (dat_hit && dat_beat) ||
          (fwd_done && fwded)) || t_dat_taken[t]);

      always @(posedge clk) begin
        if (acc_new) begin
          t_agent_reg[t*`CHX_AGENT_W+:`CHX_AGENT_W] <= cmp_acc_agent;
          t_txnid_reg[t*`CHX_TXNID_W+:`CHX_TXNID_W] <= cmp_acc_txnid;
          t_read_reg[t] <= acc_read;
          t_ack_reg[t] <= acc_ack;
        end
      end

      always @(posedge clk) begin
        if (!rst_n || acc_new) begin
          t_final_reg[t] <= 1'b0;
          t_started_reg[t] <= 1'b0;
          t_fwded_reg[t] <= 1'b0;
          t_ack_wait_reg[t] <= 1'b0;
          t_acked_reg[t] <= 1'b0;
          t_fwd_reg[t*`CHX_PRES_W+:`CHX_PRES_W] <= {`CHX_PRES_W{1'b0}};
        end else begin
          t_fwd_reg[t*`CHX_PRES_W+:`CHX_PRES_W] <= fwd_left;
          if (fwd_done) begin
            t_fwded_reg[t] <= 1'b0;
          end else if (fwded_now) begin
            t_fwded_reg[t] <= 1'b1;
          end
          if (final_seen || t_rsp_taken[t] || t_dat_taken[t]) begin
            t_final_reg[t] <= 1'b1;
          end
          if (dat_hit) begin
            t_started_reg[t] <= !dat_beat;
          end
          // a CompAck can overtake the forwarder's SnpRespFwded
          if (ack_now) begin
            t_acked_reg[t] <= 1'b1;
          end
          if (ack_due && !t_acked_reg[t] && !ack_now) begin
            t_ack_wait_reg[t] <= 1'b1;
          end else if (ack_now) begin
            t_ack_wait_reg[t] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  // Read-queue entries, created by a compared move and ended by a compared entry release
  reg  [             RDQ_DEPTH-1:0] q_live_reg;
  reg  [             RDQ_DEPTH-1:0] q_final_reg;
  reg  [             RDQ_DEPTH-1:0] q_started_reg;
  reg  [             RDQ_DEPTH-1:0] q_ack_reg;
  reg  [             RDQ_DEPTH-1:0] q_ack_wait_reg;
  reg  [             RDQ_DEPTH-1:0] q_acked_reg;
  reg  [RDQ_DEPTH*`CHX_AGENT_W-1:0] q_agent_reg;
  reg  [RDQ_DEPTH*`CHX_TXNID_W-1:0] q_txnid_reg;

  wire [             RDQ_DEPTH-1:0] q_rsp_taken;
  wire [             RDQ_DEPTH-1:0] q_dat_taken;
  wire [             RDQ_DEPTH-1:0] q_pending;
  wire [             RDQ_DEPTH-1:0] q_busy;

  genvar q;
  generate
    for (q = 0; q < RDQ_DEPTH; q = q + 1) begin : g_rdq
      localparam [RDQ_W-1:0] IDX = q;
      localparam [`CHX_DBID_W-1:0] HOME_ID = RDQ_BASE + q;

      wire [`CHX_AGENT_W-1:0] agent = q_agent_reg[q*`CHX_AGENT_W+:`CHX_AGENT_W];
      wire move_hit = cmp_move_valid && (cmp_move_rdq == IDX);
      wire rel_hit = cmp_rdq_rel_valid && (cmp_rdq_rel_idx == IDX);
      wire dat_hit = dat_compdata_any && (dat_dbid == HOME_ID);

      reg ack_now;
      integer l;

      always @(*) begin
        ack_now = 1'b0;
        for (l = 0; l < 2; l = l + 1) begin
          if (in_compack[l] && (in_txnid[l*`CHX_TXNID_W+:`CHX_TXNID_W] == HOME_ID) &&
              (in_agent[l*`CHX_AGENT_W+:`CHX_AGENT_W] == agent)) begin
            ack_now = 1'b1;
          end
        end
      end

      wire final_seen = (dat_hit && dat_beat) || q_rsp_taken[q] || q_dat_taken[q];
      wire ack_due = q_ack_reg[q] && ((dat_hit && dat_beat) || q_dat_taken[q]);

      assign q_pending[q] = q_live_reg[q] && !q_final_reg[q];
      assign q_busy[q] = q_live_reg[q] && (!q_final_reg[q] || q_ack_wait_reg[q]);

      always @(posedge clk) begin
        if (!rst_n) begin
          q_live_reg[q] <= 1'b0;
        end else if (move_hit) begin
          q_live_reg[q] <= 1'b1;
        end else if (rel_hit) begin
          q_live_reg[q] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (move_hit) begin
          q_agent_reg[q*`CHX_AGENT_W+:`CHX_AGENT_W] <= cmp_move_agent;
          q_txnid_reg[q*`CHX_TXNID_W+:`CHX_TXNID_W] <= cmp_move_txnid;
          q_ack_reg[q] <= cmp_move_ack;
        end
      end

      always @(posedge clk) begin
        if (!rst_n || move_hit) begin
          q_final_reg[q]    <= 1'b0;
          q_started_reg[q]  <= 1'b0;
          q_ack_wait_reg[q] <= 1'b0;
          q_acked_reg[q]    <= 1'b0;
        end else begin
          if (final_seen) begin
            q_final_reg[q] <= 1'b1;
          end
          if (dat_hit) begin
            q_started_reg[q] <= !dat_beat;
          end
          if (ack_now) begin
            q_acked_reg[q] <= 1'b1;
          end
          if (ack_due && !q_acked_reg[q] && !ack_now) begin
            q_ack_wait_reg[q] <= 1'b1;
          end else if (ack_now) begin
            q_ack_wait_reg[q] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  // Answer pickers over the mirror (low items), the trackers and the read-queue entries (high
  // items). Trackers, queued reads and the requests buffered at the fence are urgent and go ahead
  // of requests that came later. m_rsp prefers an item that only it can answer, and m_dat takes
  // the reads. An entry whose CompData was cut after beat 0 is m_dat's alone, because a Comp
  // after that beat would be a second final response.
  wire [ITEMS-1:0] pending = safe ? {q_pending, t_pending, m_valid_reg} : {ITEMS{1'b0}};
  wire [ITEMS-1:0] urgent = pending & {{(RDQ_DEPTH + NUM_TRK) {1'b1}}, m_old_reg};
  wire [ITEMS-1:0] started = {q_started_reg, t_started_reg, {MIRROR{1'b0}}};

  assign old_pending = |urgent;
  wire [ITEMS-1:0] readable = {{RDQ_DEPTH{1'b1}}, t_read_reg | t_started_reg, m_read_reg};
  wire [ITEMS-1:0] rsp_pending = pending & ~started;
  wire [ITEMS-1:0] rsp_urgent_pending = urgent & ~started;

  // highest set bit of a vector
  function [ITEM_W:0] highest;
    input [ITEMS-1:0] vector;
    integer i;
    begin
      highest = {(ITEM_W + 1) {1'b0}};
      for (i = 0; i < ITEMS; i = i + 1) begin
        if (vector[i]) begin
          highest = {1'b1, i[ITEM_W-1:0]};
        end
      end
    end
  endfunction

  wire [ITEM_W:0] rsp_urgent_only = highest(urgent & ~readable);
  wire [ITEM_W:0] rsp_urgent = highest(rsp_urgent_pending);
  wire [ITEM_W:0] rsp_late_only = highest(pending & ~readable);
  wire [ITEM_W:0] rsp_late = highest(rsp_pending);
  wire [ITEM_W:0] rsp_choice = rsp_urgent_only[ITEM_W] ? rsp_urgent_only :
      (rsp_urgent[ITEM_W] ? rsp_urgent : (rsp_late_only[ITEM_W] ? rsp_late_only : rsp_late));
  wire [ITEM_W-1:0] rsp_pick = rsp_choice[ITEM_W-1:0];
  wire rsp_any = rsp_choice[ITEM_W];

  // lowest set bit of a vector
  function [ITEM_W:0] lowest;
    input [ITEMS-1:0] vector;
    integer i;
    begin
      lowest = {(ITEM_W + 1) {1'b0}};
      for (i = ITEMS - 1; i >= 0; i = i - 1) begin
        if (vector[i]) begin
          lowest = {1'b1, i[ITEM_W-1:0]};
        end
      end
    end
  endfunction

  // The m_dat picker runs beside the m_rsp picker rather than after it, to keep the two
  // priority chains off one path. It searches from the low end, so the two meet only on the last
  // readable item, and then m_dat waits a cycle.
  wire [ITEMS-1:0] rsp_onehot = {{(ITEMS - 1) {1'b0}}, rsp_take} << rsp_pick;
  wire [ITEMS-1:0] dat_pending = pending & readable;
  wire [ITEM_W:0] dat_urgent = lowest(dat_pending & urgent);
  wire [ITEM_W:0] dat_late = lowest(dat_pending);
  wire [ITEM_W:0] dat_choice = dat_urgent[ITEM_W] ? dat_urgent : dat_late;
  wire [ITEM_W-1:0] dat_pick = dat_choice[ITEM_W-1:0];
  wire dat_clash = rsp_take && (rsp_pick == dat_pick);
  wire dat_any = dat_choice[ITEM_W] && !dat_clash;

  wire [ITEMS-1:0] dat_onehot = {{(ITEMS - 1) {1'b0}}, dat_take} << dat_pick;

  assign q_rsp_taken = rsp_onehot[ITEMS-1:TRK_TOP];
  assign q_dat_taken = dat_onehot[ITEMS-1:TRK_TOP];
  assign t_rsp_taken = rsp_onehot[TRK_TOP-1:MIRROR];
  assign t_dat_taken = dat_onehot[TRK_TOP-1:MIRROR];
  assign m_taken = rsp_onehot[MIRROR-1:0] | dat_onehot[MIRROR-1:0];

  // agent, TxnID and DBID of an item: a tracker's and a read-queue entry's DBID are their home
  // IDs, a mirror slot's is the first ID above both plus the slot, so a CompAck that follows never
  // names a live tracker or entry
  function [`CHX_AGENT_W+`CHX_TXNID_W+`CHX_DBID_W-1:0] item_id;
    input [ITEM_W-1:0] item;
    input [NUM_TRK*`CHX_AGENT_W-1:0] trk_agent;
    input [NUM_TRK*`CHX_TXNID_W-1:0] trk_txnid;
    input [RDQ_DEPTH*`CHX_AGENT_W-1:0] rdq_agent;
    input [RDQ_DEPTH*`CHX_TXNID_W-1:0] rdq_txnid;
    input [MIRROR*`CHX_AGENT_W-1:0] req_agent;
    input [MIRROR*`CHX_TXNID_W-1:0] req_txnid;
    reg [ITEM_W-1:0] slot;
    begin
      if (item >= TRK_TOP) begin
        slot = item - TRK_TOP;
        item_id = {
          rdq_agent[slot*`CHX_AGENT_W+:`CHX_AGENT_W],
          rdq_txnid[slot*`CHX_TXNID_W+:`CHX_TXNID_W],
          RDQ_BASE + {{(`CHX_DBID_W - ITEM_W) {1'b0}}, slot}
        };
      end else if (item >= MIRROR_ITEMS) begin
        slot = item - MIRROR_ITEMS;
        item_id = {
          trk_agent[slot*`CHX_AGENT_W+:`CHX_AGENT_W],
          trk_txnid[slot*`CHX_TXNID_W+:`CHX_TXNID_W],
          {{(`CHX_DBID_W - ITEM_W) {1'b0}}, slot}
        };
      end else begin
        item_id = {
          req_agent[item*`CHX_AGENT_W+:`CHX_AGENT_W],
          req_txnid[item*`CHX_TXNID_W+:`CHX_TXNID_W],
          MIRROR_BASE + {{(`CHX_DBID_W - ITEM_W) {1'b0}}, item}
        };
      end
    end
  endfunction

  assign rsp_item_valid = rsp_any;
  assign {rsp_item_agent, rsp_item_txnid, rsp_item_dbid} = item_id(
      rsp_pick, t_agent_reg, t_txnid_reg, q_agent_reg, q_txnid_reg, m_agent_reg, m_txnid_reg
  );

  assign dat_item_valid = dat_any;
  assign dat_item_cut = started[dat_pick];
  assign {dat_item_agent, dat_item_txnid, dat_item_dbid} = item_id(
      dat_pick, t_agent_reg, t_txnid_reg, q_agent_reg, q_txnid_reg, m_agent_reg, m_txnid_reg
  );

  // Owed retries per agent and class
  reg [OWED_W-1:0] owed_reg[0:OWED_SLOTS-1];
  reg [OWED_SLOTS-1:0] owed_any;
  reg [OWED_IDX_W-1:0] grant_pick;
  reg grant_found;

  always @(*) begin
    grant_pick  = {OWED_IDX_W{1'b0}};
    grant_found = 1'b0;
    for (k = OWED_SLOTS - 1; k >= 0; k = k - 1) begin
      owed_any[k] = (owed_reg[k] != {OWED_W{1'b0}});
      if (owed_any[k]) begin
        grant_pick  = k[OWED_IDX_W-1:0];
        grant_found = 1'b1;
      end
    end
  end

  wire [OWED_IDX_W-1:0] rsp_slot = {rsp_agent, rsp_class[0]};

  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 0; k < OWED_SLOTS; k = k + 1) begin
        owed_reg[k] <= {OWED_W{1'b0}};
      end
    end else begin
      if (rsp_retry && rsp_class_ok) begin
        owed_reg[rsp_slot] <= owed_reg[rsp_slot] + 1'b1;
      end else if (rsp_grant && rsp_class_ok && owed_any[rsp_slot]) begin
        owed_reg[rsp_slot] <= owed_reg[rsp_slot] - 1'b1;
      end
      if (grant_take) begin
        owed_reg[grant_pick] <= owed_reg[grant_pick] - 1'b1;
      end
    end
  end

  assign grant_valid = safe && grant_found;
  assign grant_agent = grant_pick[OWED_IDX_W-1:1];
  assign grant_class = grant_pick[0];

  assign ledger_idle = !(|t_busy) && !(|q_busy) && !(|m_valid_reg) && !grant_found;

  // unused flit fields
  wire unused_fields = ^{cmp_snp_flit, cmp_rsp_flit, cmp_dat_flit, s_req_flit, s_rsp_flit,
                         s_dat_flit};

endmodule
