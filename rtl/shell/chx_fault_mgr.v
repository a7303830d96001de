// Fault manager of one slice. It classifies the fatal events, holds the fence and the fault line,
// and keeps a ledger of what every agent has seen, built only from compared flits and events and
// from port inputs, which follows every read from its tracker to the read queue. Once fenced it
// never trusts the cores again: from the cycle after the fence it drives the ports itself,
// answering every owed transaction with an error completion, finishing a CompData cut between its
// beats, sending owed PCrdGrants, returning credits and completing every AXI write burst with
// WSTRB zero. It also counts the W beats owed to accepted AWs, which paces the W port buffer and
// decides when a W beat loses its strobes.

`include "chx_defines.vh"

module chx_fault_mgr #(
    parameter NUM_TRK   = `CHX_NUM_TRK,
    parameter TRK_W     = 6,
    parameter RDQ_DEPTH = `CHX_RDQ_DEPTH,
    parameter RDQ_W     = `CHX_RDQ_W,
    parameter REQ_DEPTH = `CHX_REQ_DEPTH,
    // retries out per class (owed or granted, not yet resent): the ingress's limit at full size
    parameter RETRY_OUT = 4
) (
    input wire clk,
    input wire rst_n,

    // fatal events
    input wire divergence,
    input wire buf_error,
    input wire cfg_parity_err,
    input wire quar_overflow,
    input wire fatal_data_ue,
    input wire fatal_data_addr,
    input wire status_ready,

    // compared flits, credits and events that passed the fence
    input wire                    cmp_snp_valid,
    input wire [  `CHX_SNP_W-1:0] cmp_snp_flit,
    input wire                    cmp_rsp_valid,
    input wire [  `CHX_RSP_W-1:0] cmp_rsp_flit,
    input wire                    cmp_dat_valid,
    input wire [ `CHX_DATH_W-1:0] cmp_dat_flit,
    input wire                    cmp_req_crd,
    input wire [             1:0] cmp_rsp_crd,
    input wire                    cmp_dat_crd,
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
    input wire                    m_rsp_crd,
    input wire                    m_dat_crd,
    input wire                    aw_valid,
    input wire                    aw_bad,
    input wire                    aw_handshake,
    input wire                    w_handshake,
    input wire                    w_buf_valid,
    input wire                    w_bad,

    // state
    output wire                    fatal,
    output wire                    safe,
    output wire                    fault,
    output wire [`CHX_CAUSE_W-1:0] fault_cause,
    output wire                    drained,
    output wire                    ev_retry_valid,

    // port drive in the safe state, registered by the shell's port registers
    output wire                  fm_req_crd,
    output wire [           1:0] fm_rsp_crd,
    output wire                  fm_dat_crd,
    output wire                  fm_rsp_valid,
    output wire [`CHX_RSP_W-1:0] fm_rsp_flit,
    output wire                  fm_dat_valid,
    output wire [`CHX_DAT_W-1:0] fm_dat_flit,
    output wire                  fm_rready,
    output wire                  fm_bready,
    output wire                  fm_w_open,
    output wire                  fm_w_strip,
    output wire                  fm_w_valid,
    output wire                  fm_w_last
);

  // A mirrored request holds an s_req credit or one of the retries out, so the mirror is sized
  // from those two and cannot overflow.
  localparam MIRROR = REQ_DEPTH + 2 * RETRY_OUT;
  localparam MIRROR_W = $clog2(MIRROR);
  localparam CRD_W = `CHX_OUT_CRD_W;
  localparam BAL_W = 7;
  localparam [CRD_W-1:0] CRD_TWO = 2;
  localparam SUM_W = MIRROR_W + 2;
  localparam [SUM_W-1:0] REQ_LIMIT = REQ_DEPTH;
  localparam [CRD_W-1:0] RSP_FULL = `CHX_RSP_DEPTH;
  localparam [CRD_W-1:0] DAT_FULL = `CHX_DAT_DEPTH;

  // Classification, fence and fault line
  reg fence_reg;
  reg fault_reg;
  reg ready_seen_reg;
  reg [`CHX_CAUSE_W-1:0] cause_reg;

  assign fatal = divergence || buf_error || cfg_parity_err || quar_overflow || fatal_data_ue ||
      fatal_data_addr;

  always @(posedge clk) begin
    if (!rst_n) begin
      fence_reg      <= 1'b0;
      fault_reg      <= 1'b0;
      ready_seen_reg <= 1'b0;
      cause_reg      <= {`CHX_CAUSE_W{1'b0}};
    end else begin
      fence_reg <= fence_reg || fatal;
      fault_reg <= fault_reg || fatal;
      if (!fence_reg) begin
        ready_seen_reg                  <= ready_seen_reg || (status_ready && !fatal);
        cause_reg[`CHX_CAUSE_DIVERGE]   <= divergence;
        cause_reg[`CHX_CAUSE_PORTBUF]   <= buf_error;
        cause_reg[`CHX_CAUSE_CFGPAR]    <= cfg_parity_err;
        cause_reg[`CHX_CAUSE_QUAR_OVF]  <= quar_overflow;
        cause_reg[`CHX_CAUSE_DATA_UE]   <= fatal_data_ue;
        cause_reg[`CHX_CAUSE_DATA_ADDR] <= fatal_data_addr;
      end
    end
  end

  assign safe        = fence_reg;
  assign fault       = fault_reg;
  assign fault_cause = cause_reg;

  // The fault manager answers only for a slice that finished its sweep. Port registers add a
  // cycle to its flits and credits, but its AXI controls reach the ports directly, so they wait
  // one cycle more to keep the first fenced cycle quiet.
  reg settled_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      settled_reg <= 1'b0;
    end else begin
      settled_reg <= fence_reg;
    end
  end

  wire active = fence_reg && ready_seen_reg;
  wire axi_active = active && settled_reg;

  // Ledger
  wire rsp_item_valid;
  wire [`CHX_AGENT_W-1:0] rsp_item_agent;
  wire [`CHX_TXNID_W-1:0] rsp_item_txnid;
  wire [`CHX_DBID_W-1:0] rsp_item_dbid;
  wire dat_item_valid;
  wire [`CHX_AGENT_W-1:0] dat_item_agent;
  wire [`CHX_TXNID_W-1:0] dat_item_txnid;
  wire [`CHX_DBID_W-1:0] dat_item_dbid;
  wire dat_item_cut;
  wire grant_valid;
  wire [`CHX_AGENT_W-1:0] grant_agent;
  wire grant_class;
  wire [MIRROR_W:0] mirror_count;
  wire ledger_idle;
  wire unused_mirror_overflow;

  wire rsp_take;
  wire dat_take;
  wire grant_take;

  chx_fault_mgr_ledger #(
      .NUM_TRK  (NUM_TRK),
      .TRK_W    (TRK_W),
      .RDQ_DEPTH(RDQ_DEPTH),
      .RDQ_W    (RDQ_W),
      .MIRROR   (MIRROR),
      .MIRROR_W (MIRROR_W)
  ) u_ledger (
      .clk              (clk),
      .rst_n            (rst_n),
      .safe             (active),
      .cmp_snp_valid    (cmp_snp_valid),
      .cmp_snp_flit     (cmp_snp_flit),
      .cmp_rsp_valid    (cmp_rsp_valid),
      .cmp_rsp_flit     (cmp_rsp_flit),
      .cmp_dat_valid    (cmp_dat_valid),
      .cmp_dat_flit     (cmp_dat_flit),
      .cmp_acc_valid    (cmp_acc_valid),
      .cmp_acc_trk      (cmp_acc_trk),
      .cmp_acc_agent    (cmp_acc_agent),
      .cmp_acc_txnid    (cmp_acc_txnid),
      .cmp_rel_valid    (cmp_rel_valid),
      .cmp_rel_trk      (cmp_rel_trk),
      .cmp_move_valid   (cmp_move_valid),
      .cmp_move_trk     (cmp_move_trk),
      .cmp_move_rdq     (cmp_move_rdq),
      .cmp_move_agent   (cmp_move_agent),
      .cmp_move_txnid   (cmp_move_txnid),
      .cmp_move_ack     (cmp_move_ack),
      .cmp_rdq_rel_valid(cmp_rdq_rel_valid),
      .cmp_rdq_rel_idx  (cmp_rdq_rel_idx),
      .s_req_valid      (s_req_valid),
      .s_req_flit       (s_req_flit),
      .s_rsp_valid      (s_rsp_valid),
      .s_rsp_flit       (s_rsp_flit),
      .s_dat_valid      (s_dat_valid),
      .s_dat_flit       (s_dat_flit),
      .rsp_item_valid   (rsp_item_valid),
      .rsp_item_agent   (rsp_item_agent),
      .rsp_item_txnid   (rsp_item_txnid),
      .rsp_item_dbid    (rsp_item_dbid),
      .rsp_take         (rsp_take),
      .dat_item_valid   (dat_item_valid),
      .dat_item_agent   (dat_item_agent),
      .dat_item_txnid   (dat_item_txnid),
      .dat_item_dbid    (dat_item_dbid),
      .dat_item_cut     (dat_item_cut),
      .dat_take         (dat_take),
      .grant_valid      (grant_valid),
      .grant_agent      (grant_agent),
      .grant_class      (grant_class),
      .grant_take       (grant_take),
      .mirror_count     (mirror_count),
      .ledger_idle      (ledger_idle),
      .mirror_overflow  (unused_mirror_overflow)
  );

  // Outbound credits, returned at the ports minus flits sent
  reg  [CRD_W-1:0] rsp_avail_reg;
  reg  [CRD_W-1:0] dat_avail_reg;

  wire             dat_beat1;
  wire             rsp_sent = cmp_rsp_valid || fm_rsp_valid;
  wire             dat_sent = cmp_dat_valid || fm_dat_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_avail_reg <= {CRD_W{1'b0}};
      dat_avail_reg <= {CRD_W{1'b0}};
    end else begin
      rsp_avail_reg <= rsp_avail_reg + {{(CRD_W - 1) {1'b0}}, m_rsp_crd} -
          {{(CRD_W - 1) {1'b0}}, rsp_sent};
      dat_avail_reg <= dat_avail_reg + {{(CRD_W - 1) {1'b0}}, m_dat_crd} -
          {{(CRD_W - 1) {1'b0}}, dat_sent};
    end
  end

  // m_rsp: the owed grants first, so that the agents' resends travel while the other items are
  // answered, then Comp FAULT to the highest pending item
  wire rsp_credit = (rsp_avail_reg != {CRD_W{1'b0}});

  assign grant_take = active && rsp_credit && grant_valid;
  assign rsp_take   = active && rsp_credit && !grant_take && rsp_item_valid;

  wire [`CHX_RSP_W-1:0] grant_flit = {
    {(`CHX_CLASS_W - 1) {1'b0}},
    grant_class,
    `CHX_ERR_OK,
    `CHX_ST_I,
    {`CHX_DBID_W{1'b0}},
    {`CHX_TXNID_W{1'b0}},
    grant_agent,
    `CHX_RSP_PCRD_GRANT
  };

  wire [`CHX_RSP_W-1:0] comp_flit = {
    {`CHX_CLASS_W{1'b0}},
    `CHX_ERR_FAULT,
    `CHX_ST_I,
    rsp_item_dbid,
    rsp_item_txnid,
    rsp_item_agent,
    `CHX_RSP_COMP
  };

  assign fm_rsp_valid = grant_take || rsp_take;
  assign fm_rsp_flit  = grant_take ? grant_flit : comp_flit;

  // m_dat: two CompData FAULT beats in consecutive cycles, started only with two credits. A
  // CompData whose beat 0 left before the fence gets only its beat 1, which needs one credit.
  reg beat1_reg;
  reg [`CHX_AGENT_W-1:0] beat1_agent_reg;
  reg [`CHX_TXNID_W-1:0] beat1_txnid_reg;
  reg [`CHX_DBID_W-1:0] beat1_dbid_reg;

  wire dat_credit = dat_item_cut ? (dat_avail_reg != {CRD_W{1'b0}}) : (dat_avail_reg >= CRD_TWO);

  assign dat_take  = active && !beat1_reg && dat_credit && dat_item_valid;
  assign dat_beat1 = beat1_reg || dat_item_cut;

  always @(posedge clk) begin
    if (!rst_n) begin
      beat1_reg <= 1'b0;
    end else begin
      beat1_reg <= dat_take && !dat_item_cut;
    end
  end

  always @(posedge clk) begin
    if (dat_take) begin
      beat1_agent_reg <= dat_item_agent;
      beat1_txnid_reg <= dat_item_txnid;
      beat1_dbid_reg  <= dat_item_dbid;
    end
  end

  wire [`CHX_AGENT_W-1:0] dat_agent = beat1_reg ? beat1_agent_reg : dat_item_agent;
  wire [`CHX_TXNID_W-1:0] dat_txnid = beat1_reg ? beat1_txnid_reg : dat_item_txnid;
  wire [ `CHX_DBID_W-1:0] dat_dbid = beat1_reg ? beat1_dbid_reg : dat_item_dbid;

  assign fm_dat_valid = dat_take || beat1_reg;
  assign fm_dat_flit = {
    {`CHX_DATA_W{1'b0}},
    {`CHX_BE_W{1'b1}},
    dat_beat1,
    `CHX_ERR_FAULT,
    `CHX_ST_I,
    dat_dbid,
    dat_txnid,
    dat_agent,
    `CHX_DAT_COMP_DATA
  };

  // Inbound credits held by the agents
  reg [CRD_W-1:0] req_held_reg;
  reg [CRD_W-1:0] rsp_held_reg[0:1];
  reg [CRD_W-1:0] dat_held_reg;

  // s_req credits out plus requests still owed an answer never exceed the buffer depth
  wire [SUM_W-1:0] req_owed = {{(SUM_W - CRD_W) {1'b0}}, req_held_reg} +
      {{(SUM_W - MIRROR_W - 1) {1'b0}}, mirror_count};

  assign fm_req_crd = active && (req_owed < REQ_LIMIT);
  assign fm_rsp_crd[0] = active && (rsp_held_reg[0] < RSP_FULL);
  assign fm_rsp_crd[1] = active && (rsp_held_reg[1] < RSP_FULL);
  assign fm_dat_crd = active && (dat_held_reg < DAT_FULL);

  wire       req_returned = cmp_req_crd || fm_req_crd;
  wire [1:0] rsp_returned = cmp_rsp_crd | fm_rsp_crd;
  wire       dat_returned = cmp_dat_crd || fm_dat_crd;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_held_reg    <= {CRD_W{1'b0}};
      rsp_held_reg[0] <= {CRD_W{1'b0}};
      rsp_held_reg[1] <= {CRD_W{1'b0}};
      dat_held_reg    <= {CRD_W{1'b0}};
    end else begin
      req_held_reg <= req_held_reg + {{(CRD_W - 1) {1'b0}}, req_returned} -
          {{(CRD_W - 1) {1'b0}}, s_req_valid};
      rsp_held_reg[0] <= rsp_held_reg[0] + {{(CRD_W - 1) {1'b0}}, rsp_returned[0]} -
          {{(CRD_W - 1) {1'b0}}, s_rsp_valid[0]};
      rsp_held_reg[1] <= rsp_held_reg[1] + {{(CRD_W - 1) {1'b0}}, rsp_returned[1]} -
          {{(CRD_W - 1) {1'b0}}, s_rsp_valid[1]};
      dat_held_reg <= dat_held_reg + {{(CRD_W - 1) {1'b0}}, dat_returned} -
          {{(CRD_W - 1) {1'b0}}, s_dat_valid};
    end
  end

  // AXI writes: W beats owed to handshaken AWs, negative while beats run ahead of the AW at the
  // port
  reg signed [BAL_W-1:0] balance_reg;
  reg second_beat_reg;
  reg strip_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      balance_reg     <= {BAL_W{1'b0}};
      second_beat_reg <= 1'b0;
    end else begin
      balance_reg <= balance_reg + (aw_handshake ? 7'sd2 : 7'sd0) - (w_handshake ? 7'sd1 : 7'sd0);
      if (w_handshake) begin
        second_beat_reg <= !second_beat_reg;
      end
    end
  end

  // The W buffer presents a beat once its AW is at the port or accepted. With nothing owed to
  // accepted AWs, the head beat belongs to the AW at the port, which covers two beats.
  wire w_of_port_aw = (balance_reg <= 7'sd0);

  assign fm_w_open = (balance_reg > 7'sd0) || (aw_valid && (balance_reg > -7'sd2));

  // A presented beat loses its strobes when its own check fails or the AW at the port that it
  // belongs to fails. The fence follows in the same cycle, so the rest of the burst comes from
  // the zero-strobe beats below and the mark can stay until reset.
  wire strip_now = w_buf_valid && (w_bad || (aw_valid && aw_bad && w_of_port_aw));

  always @(posedge clk) begin
    if (!rst_n) begin
      strip_reg <= 1'b0;
    end else if (strip_now) begin
      strip_reg <= 1'b1;
    end
  end

  assign fm_w_strip = strip_now || strip_reg;
  assign fm_w_valid = axi_active && (balance_reg > 7'sd0) && !w_buf_valid;
  assign fm_w_last = second_beat_reg;
  assign fm_rready = active;
  assign fm_bready = active;

  assign drained = active && ledger_idle && !beat1_reg && (balance_reg == 0);

  // RetryAcks that left the slice, for the registers
  assign ev_retry_valid = cmp_rsp_valid && (cmp_rsp_flit[`CHX_RSP_OPCODE] == `CHX_RSP_RETRY_ACK);

endmodule
