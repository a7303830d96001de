// Snoop dispatcher, response collector and the m_rsp and m_dat channels.
//
// Stage I reserves an m_snp credit for every pass that could send a first snoop, so the first
// snoop from stage D always goes straight into the m_snp register. Tracker snoops are held in one
// register and take the cycles and credits that first snoops leave free. Inbound responses become
// tracker events one cycle later, data beats the tracker matched are entered into the byte
// masks of chx_snoop_slots and become buffer write commands, and CompData is built from the AXI
// manager's read-data FIFO headers, each beat naming the FIFO slot that holds its payload.

`include "chx_defines.vh"

module chx_snoop #(
    parameter NUM_TRK   = `CHX_NUM_TRK,
    parameter TRK_W     = 6,
    parameter RDQ_DEPTH = `CHX_RDQ_DEPTH,
    parameter RDQ_W     = `CHX_RDQ_W
) (
    input wire clk,
    input wire rst_n,
    input wire sweep_done,

    // requester inbound
    input  wire [             1:0] s_rsp_valid,
    input  wire [2*`CHX_RSP_W-1:0] s_rsp_flit,
    output wire [             1:0] s_rsp_crd,
    input  wire                    s_dat_valid,
    input  wire [ `CHX_DATH_W-1:0] s_dat_flit,
    output wire                    s_dat_crd,

    // requester outbound
    output wire                   m_snp_valid,
    output wire [ `CHX_SNP_W-1:0] m_snp_flit,
    input  wire                   m_snp_crd,
    output wire                   m_rsp_valid,
    output wire [ `CHX_RSP_W-1:0] m_rsp_flit,
    input  wire                   m_rsp_crd,
    output wire                   m_dat_valid,
    output wire [`CHX_DATH_W-1:0] m_dat_flit,
    output wire [ `CHX_RDF_W+1:0] m_dat_slot,
    output wire [`CHX_LINE_W-1:0] m_dat_addr,
    input  wire                   m_dat_crd,

    // first snoop of a pass and its reservation
    input  wire                  iss_snp_rsv,
    input  wire                  d_snp_valid,
    input  wire [`CHX_SNP_W-1:0] d_snp_flit,
    output wire                  snp_room,
    output wire                  snp_room_early,
    output wire                  snp_room_two,
    output wire                  snp_age_hold,

    // tracker and ingress traffic
    input  wire                  trk_snp_valid,
    input  wire [`CHX_SNP_W-1:0] trk_snp_flit,
    output wire                  trk_snp_ready,
    input  wire                  trk_rsp_valid,
    input  wire [`CHX_RSP_W-1:0] trk_rsp_flit,
    output wire                  trk_rsp_ready,
    input  wire                  ing_rsp_valid,
    input  wire [`CHX_RSP_W-1:0] ing_rsp_flit,
    output wire                  ing_rsp_ready,

    // byte masks and buffer write commands
    input  wire                     slot_wr_valid,
    input  wire                     slot_wr_snoop,
    input  wire [  `CHX_LINE_W-1:0] slot_wr_addr,
    input  wire                     slot_clr_valid,
    input  wire [        TRK_W-1:0] slot_clr_trk,
    input  wire [        TRK_W-1:0] slot_rd_trk,
    output wire [  2*`CHX_BE_W-1:0] slot_rd_mask,
    output wire [        TRK_W-1:0] map_trk,
    input  wire [   `CHX_DBL_W-1:0] map_line,
    input  wire [              1:0] map_gen,
    output wire                     dbw_valid,
    output wire [   `CHX_DBL_W-1:0] dbw_line,
    output wire                     dbw_beat,
    output wire [              1:0] dbw_gen,
    output wire [    `CHX_BE_W-1:0] dbw_take,
    output wire [`CHX_DB_WORDS-1:0] dbw_merge,
    output wire [  `CHX_LINE_W-1:0] dbw_addr,
    output wire                     merge_hold,

    // read-queue fields for CompData
    output wire [       RDQ_W-1:0] info_rdq,
    input  wire [ `CHX_LINE_W-1:0] info_line,
    input  wire [`CHX_AGENT_W-1:0] info_agent,
    input  wire [`CHX_TXNID_W-1:0] info_txnid,
    input  wire [   `CHX_ST_W-1:0] info_state,

    // read data from memory
    input  wire                  rdf_valid,
    input  wire [     RDQ_W-1:0] rdf_rdq,
    input  wire                  rdf_beat,
    input  wire [`CHX_RDF_W+1:0] rdf_slot,
    input  wire                  rdf_err,
    output wire                  rdf_pop,

    // events into the tracker
    output wire [                1:0] ev_rsp_valid,
    output wire [ 2*`CHX_TXNID_W-1:0] ev_rsp_hid,
    output wire [2*`CHX_RSP_OP_W-1:0] ev_rsp_op,
    output wire [    2*`CHX_ST_W-1:0] ev_rsp_state,
    output wire [   2*`CHX_ERR_W-1:0] ev_rsp_err,
    output wire                       ev_cdat_valid,
    output wire [          RDQ_W-1:0] ev_cdat_rdq
);

  localparam CRD_W = `CHX_OUT_CRD_W;
  localparam RSV_W = 3;
  localparam AGE_W = $clog2(`CHX_SNP_AGE_LIMIT);
  localparam integer LAST_AGE = `CHX_SNP_AGE_LIMIT - 1;
  localparam integer ONE = 1;
  localparam integer HID_COUNT = NUM_TRK + RDQ_DEPTH;
  localparam [`CHX_TXNID_W:0] TXNID_LIMIT = HID_COUNT[`CHX_TXNID_W:0];
  localparam [`CHX_DBID_W-1:0] RDQ_BASE = NUM_TRK[`CHX_DBID_W-1:0];
  localparam [AGE_W-1:0] AGE_LAST = LAST_AGE[AGE_W-1:0];
  localparam [CRD_W-1:0] CRD_ONE = ONE[CRD_W-1:0];

  // m_snp credits
  // A returned credit is used in the cycle it arrives. With the registered count alone the loop
  // is one cycle longer than the agents' buffers cover.
  reg [CRD_W-1:0] snp_crd_reg;
  wire [CRD_W:0] snp_credits = {1'b0, snp_crd_reg} + {{CRD_W{1'b0}}, m_snp_crd};

  // reservations of the passes in stages A to D, index 3 in D
  reg [3:0] rsv_pipe_reg;
  wire [RSV_W-1:0] rsv_count = {2'b00, rsv_pipe_reg[0]} + {2'b00, rsv_pipe_reg[1]}
                             + {2'b00, rsv_pipe_reg[2]} + {2'b00, rsv_pipe_reg[3]};
  wire [CRD_W:0] rsv_wide = {{(CRD_W + 1 - RSV_W) {1'b0}}, rsv_count};

  always @(posedge clk) begin
    if (!rst_n) begin
      rsv_pipe_reg <= 4'd0;
    end else begin
      rsv_pipe_reg <= {rsv_pipe_reg[2:0], iss_snp_rsv};
    end
  end

  // held tracker snoop and the age of its wait
  reg held_valid_reg;
  reg [`CHX_SNP_W-1:0] held_flit_reg;
  reg [AGE_W-1:0] held_age_reg;
  reg age_hold_reg;

  // A deferred snoop takes only a credit that no pass holds. Stage I may reserve one more in
  // this cycle, so we need two spare credits, or one while the age hold keeps stage I from
  // reserving.
  wire spare_one = snp_credits > rsv_wide;
  wire spare_two = snp_credits > rsv_wide + {{CRD_W{1'b0}}, 1'b1};

  // m_snp choice, the first snoop of a pass always goes
  wire send_first = d_snp_valid;
  wire send_held = ~d_snp_valid & held_valid_reg & (spare_two | (spare_one & age_hold_reg));
  wire snp_send = send_first | send_held;
  wire held_take = trk_snp_valid & ~held_valid_reg;

  reg m_snp_valid_reg;
  reg [`CHX_SNP_W-1:0] m_snp_flit_reg;

  assign trk_snp_ready = ~held_valid_reg;
  assign snp_room = spare_one;

  // Rooms from the registered count alone, for stage I's urgent request: one credit, and two
  // beyond the one a held snoop may take in this cycle.
  wire [CRD_W:0] rsv_held = rsv_wide + {{CRD_W{1'b0}}, 1'b1} + {{CRD_W{1'b0}}, held_valid_reg};
  assign snp_room_early = {1'b0, snp_crd_reg} > rsv_wide;
  assign snp_room_two = {1'b0, snp_crd_reg} > rsv_held;
  assign snp_age_hold = age_hold_reg;
  assign m_snp_valid = m_snp_valid_reg;
  assign m_snp_flit = m_snp_flit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_snp_valid_reg <= 1'b0;
      m_snp_flit_reg  <= {`CHX_SNP_W{1'b0}};
    end else begin
      m_snp_valid_reg <= snp_send;
      if (send_first) begin
        m_snp_flit_reg <= d_snp_flit;
      end else if (send_held) begin
        m_snp_flit_reg <= held_flit_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      snp_crd_reg <= {CRD_W{1'b0}};
    end else if (m_snp_crd & ~snp_send) begin
      snp_crd_reg <= snp_crd_reg + CRD_ONE;
    end else if (~m_snp_crd & snp_send) begin
      snp_crd_reg <= snp_crd_reg - CRD_ONE;
    end
  end

  // Once the held snoop has waited 32 cycles, the age hold keeps stage I from issuing any pass
  // that could send a first snoop until it has gone. Stage D is then free of first snoops within
  // four cycles and the credits that come back are left to the held snoop.
  wire held_waiting = held_valid_reg & ~send_held;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_valid_reg <= 1'b0;
    end else if (held_take) begin
      held_valid_reg <= 1'b1;
    end else if (send_held) begin
      held_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      held_age_reg <= {AGE_W{1'b0}};
      age_hold_reg <= 1'b0;
    end else begin
      age_hold_reg <= held_waiting & (age_hold_reg | (held_age_reg == AGE_LAST));
      if (held_waiting && held_age_reg != AGE_LAST) begin
        held_age_reg <= held_age_reg + 1'b1;
      end else if (!held_waiting) begin
        held_age_reg <= {AGE_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (held_take) begin
      held_flit_reg <= trk_snp_flit;
    end
  end

  // m_rsp arbitration
  reg  [     CRD_W-1:0] rsp_crd_reg;
  reg                   rsp_tracker_first_reg;
  reg                   m_rsp_valid_reg;
  reg  [`CHX_RSP_W-1:0] m_rsp_flit_reg;

  wire                  rsp_crd_ok = rsp_crd_reg != {CRD_W{1'b0}};
  wire                  pick_tracker = trk_rsp_valid & (rsp_tracker_first_reg | ~ing_rsp_valid);
  wire                  pick_ingress = ing_rsp_valid & ~pick_tracker;
  wire                  rsp_send = rsp_crd_ok & (trk_rsp_valid | ing_rsp_valid);

  assign trk_rsp_ready = rsp_crd_ok & pick_tracker;
  assign ing_rsp_ready = rsp_crd_ok & pick_ingress;
  assign m_rsp_valid   = m_rsp_valid_reg;
  assign m_rsp_flit    = m_rsp_flit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_rsp_valid_reg <= 1'b0;
      m_rsp_flit_reg <= {`CHX_RSP_W{1'b0}};
      rsp_tracker_first_reg <= 1'b0;
    end else begin
      m_rsp_valid_reg <= rsp_send;
      if (rsp_send) begin
        m_rsp_flit_reg <= pick_tracker ? trk_rsp_flit : ing_rsp_flit;
        rsp_tracker_first_reg <= ~pick_tracker;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_crd_reg <= {CRD_W{1'b0}};
    end else if (m_rsp_crd & ~rsp_send) begin
      rsp_crd_reg <= rsp_crd_reg + CRD_ONE;
    end else if (~m_rsp_crd & rsp_send) begin
      rsp_crd_reg <= rsp_crd_reg - CRD_ONE;
    end
  end

  // CompData from memory
  reg                    m_dat_valid_reg;
  reg  [`CHX_DATH_W-1:0] m_dat_flit_reg;
  reg  [ `CHX_RDF_W+1:0] m_dat_slot_reg;
  reg  [`CHX_LINE_W-1:0] m_dat_addr_reg;
  reg  [      CRD_W-1:0] dat_crd_reg;
  reg                    ev_cdat_valid_reg;
  reg  [      RDQ_W-1:0] ev_cdat_rdq_reg;
  reg  [`CHX_DATH_W-1:0] comp_data_flit;

  wire                   dat_crd_ok = dat_crd_reg != {CRD_W{1'b0}};

  assign rdf_pop       = rdf_valid & dat_crd_ok;
  assign info_rdq      = rdf_rdq;
  assign m_dat_valid   = m_dat_valid_reg;
  assign m_dat_flit    = m_dat_flit_reg;
  assign m_dat_slot    = m_dat_slot_reg;
  assign m_dat_addr    = m_dat_addr_reg;
  assign ev_cdat_valid = ev_cdat_valid_reg;
  assign ev_cdat_rdq   = ev_cdat_rdq_reg;

  always @* begin
    comp_data_flit = {`CHX_DATH_W{1'b0}};
    comp_data_flit[`CHX_DAT_OPCODE] = `CHX_DAT_COMP_DATA;
    comp_data_flit[`CHX_DAT_AGENT] = info_agent;
    comp_data_flit[`CHX_DAT_TXNID] = info_txnid;
    comp_data_flit[`CHX_DAT_DBID] = RDQ_BASE + {{(`CHX_DBID_W - RDQ_W) {1'b0}}, rdf_rdq};
    comp_data_flit[`CHX_DAT_STATE] = info_state;
    comp_data_flit[`CHX_DAT_ERR] = rdf_err ? `CHX_ERR_FAULT : `CHX_ERR_OK;
    comp_data_flit[`CHX_DAT_BEAT] = rdf_beat;
    comp_data_flit[`CHX_DAT_BE] = {`CHX_BE_W{1'b1}};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_dat_valid_reg <= 1'b0;
      m_dat_flit_reg <= {`CHX_DATH_W{1'b0}};
      m_dat_slot_reg <= {(`CHX_RDF_W + 2) {1'b0}};
      m_dat_addr_reg <= {`CHX_LINE_W{1'b0}};
      ev_cdat_valid_reg <= 1'b0;
      ev_cdat_rdq_reg <= {RDQ_W{1'b0}};
    end else begin
      m_dat_valid_reg   <= rdf_pop;
      ev_cdat_valid_reg <= rdf_pop & rdf_beat;
      if (rdf_pop) begin
        m_dat_flit_reg  <= comp_data_flit;
        m_dat_slot_reg  <= rdf_slot;
        m_dat_addr_reg  <= info_line;
        ev_cdat_rdq_reg <= rdf_rdq;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      dat_crd_reg <= {CRD_W{1'b0}};
    end else if (m_dat_crd & ~rdf_pop) begin
      dat_crd_reg <= dat_crd_reg + CRD_ONE;
    end else if (~m_dat_crd & rdf_pop) begin
      dat_crd_reg <= dat_crd_reg - CRD_ONE;
    end
  end

  // response events
  reg  [                1:0] ev_rsp_valid_reg;
  reg  [ 2*`CHX_TXNID_W-1:0] ev_rsp_hid_reg;
  reg  [2*`CHX_RSP_OP_W-1:0] ev_rsp_op_reg;
  reg  [    2*`CHX_ST_W-1:0] ev_rsp_state_reg;
  reg  [   2*`CHX_ERR_W-1:0] ev_rsp_err_reg;
  wire [                1:0] rsp_hit;

  assign ev_rsp_valid = ev_rsp_valid_reg;
  assign ev_rsp_hid   = ev_rsp_hid_reg;
  assign ev_rsp_op    = ev_rsp_op_reg;
  assign ev_rsp_state = ev_rsp_state_reg;
  assign ev_rsp_err   = ev_rsp_err_reg;

  genvar lane;
  generate
    for (lane = 0; lane < 2; lane = lane + 1) begin : g_rsp_lane
      // lint_off: the source agent, DBID and PCrdType of an inbound response are not needed here
      /* verilator lint_off UNUSEDSIGNAL */
      wire [  `CHX_RSP_W-1:0] flit = s_rsp_flit[lane*`CHX_RSP_W+:`CHX_RSP_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [`CHX_TXNID_W-1:0] txnid = flit[`CHX_RSP_TXNID];

      // A TxnID that names no tracker or read-queue entry matches nothing, so the flit is dropped
      // here. Any status
      // other than OK makes the response malformed, and it is passed on as FAULT.
      assign rsp_hit[lane] = s_rsp_valid[lane] & ({1'b0, txnid} < TXNID_LIMIT);

      always @(posedge clk) begin
        if (!rst_n) begin
          ev_rsp_valid_reg[lane] <= 1'b0;
        end else begin
          ev_rsp_valid_reg[lane] <= rsp_hit[lane];
        end
      end

      always @(posedge clk) begin
        if (rsp_hit[lane]) begin
          ev_rsp_hid_reg[lane*`CHX_TXNID_W+:`CHX_TXNID_W] <= txnid;
          ev_rsp_op_reg[lane*`CHX_RSP_OP_W+:`CHX_RSP_OP_W] <= flit[`CHX_RSP_OPCODE];
          ev_rsp_state_reg[lane*`CHX_ST_W+:`CHX_ST_W] <= flit[`CHX_RSP_STATE];
          ev_rsp_err_reg[lane*`CHX_ERR_W+:`CHX_ERR_W] <= (flit[`CHX_RSP_ERR] == `CHX_ERR_OK) ?
              `CHX_ERR_OK : `CHX_ERR_FAULT;
        end
      end

      chx_snoop_credit #(
          .DEPTH(`CHX_RSP_DEPTH)
      ) u_rsp_credit (
          .clk       (clk),
          .rst_n     (rst_n),
          .sweep_done(sweep_done),
          .flit_in   (s_rsp_valid[lane]),
          .crd       (s_rsp_crd[lane])
      );
    end
  endgenerate

  // data beats and byte masks
  chx_snoop_credit #(
      .DEPTH(`CHX_DAT_DEPTH)
  ) u_dat_credit (
      .clk       (clk),
      .rst_n     (rst_n),
      .sweep_done(sweep_done),
      .flit_in   (s_dat_valid),
      .crd       (s_dat_crd)
  );

  chx_snoop_slots #(
      .NUM_TRK(NUM_TRK),
      .TRK_W  (TRK_W)
  ) u_slots (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_dat_valid   (s_dat_valid),
      .s_dat_flit    (s_dat_flit),
      .slot_wr_valid (slot_wr_valid),
      .slot_wr_snoop (slot_wr_snoop),
      .slot_wr_addr  (slot_wr_addr),
      .map_trk       (map_trk),
      .map_line      (map_line),
      .map_gen       (map_gen),
      .slot_clr_valid(slot_clr_valid),
      .slot_clr_trk  (slot_clr_trk),
      .slot_rd_trk   (slot_rd_trk),
      .slot_rd_mask  (slot_rd_mask),
      .dbw_valid     (dbw_valid),
      .dbw_line      (dbw_line),
      .dbw_beat      (dbw_beat),
      .dbw_gen       (dbw_gen),
      .dbw_take      (dbw_take),
      .dbw_merge     (dbw_merge),
      .dbw_addr      (dbw_addr),
      .merge_hold    (merge_hold)
  );

endmodule
