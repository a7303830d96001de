// AXI4 memory manager of one slice core.
//
// Stage I reserves a read ID, an AR credit and a read-queue entry for every pass that could read
// memory, so the first read from stage D always goes straight to the AR register. The tracker's
// late reads take what no pass holds. Every AR moves its read into the read queue, which sends
// CompData and waits for the CompAck, so the tracker can be released. A write moves the
// tracker's strobes into the write-back queue and swaps its buffer line with the entry's. The
// queue waits for a write ID, sends AW and two W commands and holds the line until B. RREADY and
// BREADY stay low until the reset sweep is over.

`include "chx_defines.vh"

module chx_axi_mgr #(
    // lint_off: the slice number does not change this unit's logic
    /* verilator lint_off UNUSEDPARAM */
    parameter SLICE_ID   = 0,
    /* verilator lint_on UNUSEDPARAM */
    parameter NUM_TRK    = `CHX_NUM_TRK,
    parameter TRK_W      = 6,
    parameter SET_W      = `CHX_SET_W,
    parameter NUM_WAYS   = `CHX_NUM_WAYS,
    parameter WAY_W      = 4,
    parameter RDQ_DEPTH  = `CHX_RDQ_DEPTH,
    parameter RDQ_W      = `CHX_RDQ_W,
    parameter AXI_RD_IDS = `CHX_AXI_RD_IDS,
    parameter WBQ_DEPTH  = `CHX_WBQ_DEPTH,
    parameter WBQ_W      = `CHX_WBQ_W,
    parameter AXI_WR_IDS = `CHX_AXI_WR_IDS
) (
    input wire clk,
    input wire rst_n,
    input wire sweep_done,

    // stage D lookups of the write-back queue and the read queue
    input  wire [`CHX_LINE_W-1:0] d_look_line,
    input  wire [      SET_W-1:0] d_look_set,
    output wire                   wbq_hit,
    output wire [      WBQ_W-1:0] wbq_idx,
    output wire [   NUM_WAYS-1:0] wbq_ways,
    output wire                   rdq_hit,
    output wire [      RDQ_W-1:0] rdq_idx,
    output wire [   NUM_WAYS-1:0] rdq_ways,
    input  wire [      SET_W-1:0] reb_set,
    output wire                   wbq_reb_busy,
    output wire                   rdq_reb_busy,

    // first read of a pass and its reservation
    input  wire                 iss_rd_rsv,
    input  wire                 m_rd_unneeded,
    input  wire                 d_ar_valid,
    input  wire [    TRK_W-1:0] d_ar_trk,
    input  wire [`CHX_MV_W-1:0] d_ar_rec,
    output wire                 rd_room,
    output wire                 rd_room_early,
    output wire                 rd_room_two,
    output wire                 rd_age_hold,

    // tracker reads and writes
    input  wire                   trk_rd_valid,
    input  wire [      TRK_W-1:0] trk_rd_trk,
    input  wire [  `CHX_MV_W-1:0] trk_rd_rec,
    output wire                   trk_rd_ready,
    input  wire                   trk_wr_valid,
    input  wire [      TRK_W-1:0] trk_wr_trk,
    input  wire [`CHX_LINE_W-1:0] trk_wr_line,
    input  wire [      WAY_W-1:0] trk_wr_way,
    input  wire                   trk_wr_way_valid,
    output wire                   trk_wr_ready,

    // strobes of the write, and the buffer line swap
    output wire [      TRK_W-1:0] slot_rd_trk,
    input  wire [2*`CHX_BE_W-1:0] slot_rd_mask,
    output wire                   wr_move_valid,
    output wire [      TRK_W-1:0] wr_move_trk,
    output wire [      WBQ_W-1:0] wr_move_wbq,
    output wire [      WBQ_W-1:0] wbq_map_idx,
    input  wire [ `CHX_DBL_W-1:0] wbq_map_line,
    input  wire [            1:0] wbq_map_gen,
    input  wire                   wbq_map_ready,
    input  wire                   merge_hold,

    // events into the tracker
    output wire                 ev_wrq_valid,
    output wire [    TRK_W-1:0] ev_wrq_trk,
    output wire                 wbq_rel_valid,
    output wire [    WBQ_W-1:0] wbq_rel_idx,
    output wire [      WBQ_W:0] wbq_count,
    output wire [`CHX_AWID_W:0] wid_count,

    // the move, towards the tracker now and the shell one cycle later
    output wire                    rd_move_valid,
    output wire [       TRK_W-1:0] rd_move_trk,
    output wire [       RDQ_W-1:0] rd_move_idx,
    input  wire                    rd_move_ack,
    output reg                     ev_move_valid,
    output reg  [       TRK_W-1:0] ev_move_trk,
    output reg  [       RDQ_W-1:0] ev_move_rdq,
    output reg  [`CHX_AGENT_W-1:0] ev_move_agent,
    output reg  [`CHX_TXNID_W-1:0] ev_move_txnid,
    output reg                     ev_move_ack,

    // read-queue entries
    input  wire [          RDQ_W-1:0] info_rdq,
    output wire [    `CHX_LINE_W-1:0] info_line,
    output wire [   `CHX_AGENT_W-1:0] info_agent,
    output wire [   `CHX_TXNID_W-1:0] info_txnid,
    output wire [      `CHX_ST_W-1:0] info_state,
    input  wire                       ev_cdat_valid,
    input  wire [          RDQ_W-1:0] ev_cdat_rdq,
    input  wire [                1:0] rdq_rsp_valid,
    input  wire [ 2*`CHX_TXNID_W-1:0] rdq_rsp_hid,
    input  wire [2*`CHX_RSP_OP_W-1:0] rdq_rsp_op,
    input  wire [ 2*`CHX_AGENT_W-1:0] rdq_rsp_agent,
    output wire [                1:0] rdq_rsp_taken,
    output wire [                1:0] rdq_rsp_misfit,
    output wire                       rdq_end_valid,
    output wire [          RDQ_W-1:0] rdq_end_idx,
    output wire                       rdq_rel_valid,
    output wire [          RDQ_W-1:0] rdq_rel_idx,
    output wire [            RDQ_W:0] rdq_count,
    output wire [      `CHX_ARID_W:0] rid_count,

    // read data towards CompData
    output wire                  rdf_valid,
    output wire [     RDQ_W-1:0] rdf_rdq,
    output wire                  rdf_beat,
    output wire [`CHX_RDF_W+1:0] rdf_slot,
    output wire                  rdf_err,
    input  wire                  rdf_pop,

    // port buffers, seen as credits
    output wire                   ar_valid,
    output wire [`CHX_ARID_W-1:0] ar_id,
    output wire [`CHX_LINE_W-1:0] ar_line,
    input  wire                   ar_crd,
    output wire                   aw_valid,
    output wire [`CHX_AWID_W-1:0] aw_id,
    output wire [`CHX_LINE_W-1:0] aw_line,
    input  wire                   aw_crd,
    output wire                   w_valid,
    output wire [ `CHX_DBL_W-1:0] w_line,
    output wire                   w_beat,
    output wire [            1:0] w_gen,
    output wire [  `CHX_BE_W-1:0] w_strb,
    output wire                   w_last,
    output wire [`CHX_LINE_W-1:0] w_addr,
    input  wire                   w_crd,

    // R and B handshakes, one cycle after the port
    output wire                   rready,
    input  wire                   r_event,
    input  wire [`CHX_ARID_W-1:0] r_id,
    input  wire [            1:0] r_resp,
    input  wire                   r_last,
    output wire                   bready,
    input  wire                   b_event,
    input  wire [`CHX_AWID_W-1:0] b_id,
    input  wire [            1:0] b_resp,

    output wire                   ev_axi_err_valid,
    output wire                   ev_axi_err_write,
    output wire [`CHX_ARID_W-1:0] ev_axi_err_id,
    output wire [            1:0] ev_axi_err_resp
);

  localparam CRD_W = `CHX_OUT_CRD_W;
  localparam RID_W = `CHX_ARID_W;
  localparam WID_W = `CHX_AWID_W;
  localparam LINE_W = `CHX_LINE_W;
  localparam RSV_W = 3;
  localparam USED_W = RID_W + 1;
  localparam AGE_W = $clog2(`CHX_SNP_AGE_LIMIT);
  localparam integer LAST_AGE = `CHX_SNP_AGE_LIMIT - 1;
  localparam [AGE_W-1:0] AGE_LAST = LAST_AGE[AGE_W-1:0];
  localparam [CRD_W-1:0] CRD_ONE = 1;
  localparam [CRD_W-1:0] AR_CRD_RESET = `CHX_AR_BUF_DEPTH;
  localparam [USED_W-1:0] RD_IDS = AXI_RD_IDS;

  integer                  id;

  // read ID pool
  reg     [AXI_RD_IDS-1:0] rid_busy_reg;
  reg     [AXI_RD_IDS-1:0] rid_err_reg;
  reg     [AXI_RD_IDS-1:0] rid_report_reg;
  reg     [AXI_RD_IDS-1:0] rid_second_reg;
  reg     [     RDQ_W-1:0] rid_rdq_reg    [0:AXI_RD_IDS-1];
  reg     [    USED_W-1:0] rid_used_reg;
  reg     [     RID_W-1:0] rid_free;

  always @* begin
    rid_free = {RID_W{1'b0}};
    for (id = AXI_RD_IDS - 1; id >= 0; id = id - 1) begin
      if (!rid_busy_reg[id]) begin
        rid_free = id[RID_W-1:0];
      end
    end
  end

  // AR credits, a returned one usable in the cycle it arrives
  reg [CRD_W-1:0] ar_crd_reg;
  wire [CRD_W:0] ar_credits = {1'b0, ar_crd_reg} + {{CRD_W{1'b0}}, ar_crd};
  wire [USED_W-1:0] rid_spare = RD_IDS - rid_used_reg;
  wire [RDQ_W:0] rdq_free;

  // reservations of the passes in stages A to D, index 3 in D, dropped on the way into D by a
  // pass that stage M finds will not read
  reg [3:0] rsv_pipe_reg;
  wire [RSV_W-1:0] rsv_count = {2'b00, rsv_pipe_reg[0]} + {2'b00, rsv_pipe_reg[1]}
                             + {2'b00, rsv_pipe_reg[2]} + {2'b00, rsv_pipe_reg[3]};
  wire [CRD_W:0] rsv_crd = {{(CRD_W + 1 - RSV_W) {1'b0}}, rsv_count};
  wire [USED_W-1:0] rsv_ids = {{(USED_W - RSV_W) {1'b0}}, rsv_count};
  wire [RDQ_W:0] rsv_entries = {{(RDQ_W + 1 - RSV_W) {1'b0}}, rsv_count};

  always @(posedge clk) begin
    if (!rst_n) begin
      rsv_pipe_reg <= 4'd0;
    end else begin
      rsv_pipe_reg <= {rsv_pipe_reg[2] & ~m_rd_unneeded, rsv_pipe_reg[1:0], iss_rd_rsv};
    end
  end

  // A late read takes only an ID and an AR credit that no pass holds, with one more to spare for
  // the pass stage I may reserve in this cycle unless the age hold stops it.
  wire spare_one = (ar_credits > rsv_crd) & (rid_spare > rsv_ids) & (rdq_free > rsv_entries);
  wire spare_two = (ar_credits > rsv_crd + {{CRD_W{1'b0}}, 1'b1})
                 & (rid_spare > rsv_ids + {{(USED_W - 1) {1'b0}}, 1'b1})
                 & (rdq_free > rsv_entries + {{RDQ_W{1'b0}}, 1'b1});

  // held late read
  reg late_valid_reg;
  reg [TRK_W-1:0] late_trk_reg;
  reg [`CHX_MV_W-1:0] late_rec_reg;
  reg [AGE_W-1:0] late_age_reg;
  reg age_hold_reg;

  // AR choice, the first read of a pass always goes
  wire send_first = d_ar_valid;
  wire send_late = ~d_ar_valid & late_valid_reg & (spare_two | (spare_one & age_hold_reg));
  wire ar_send = send_first | send_late;
  wire late_take = trk_rd_valid & ~late_valid_reg;
  wire [TRK_W-1:0] send_trk = send_first ? d_ar_trk : late_trk_reg;
  reg [`CHX_MV_W-1:0] send_rec;

  // A first read's CompAck is due as planned. For a late read the tracker tells whether the
  // CompAck is still due, because it may have come in while the read waited here.
  always @* begin
    send_rec = send_first ? d_ar_rec : late_rec_reg;
    if (!send_first) send_rec[`CHX_MV_ACK] = rd_move_ack;
  end
  wire [LINE_W-1:0] send_line = send_rec[`CHX_MV_LINE];
  wire [ RDQ_W-1:0] send_rdq;

  // the move
  assign rd_move_valid = ar_send;
  assign rd_move_trk   = send_trk;
  assign rd_move_idx   = send_rdq;

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_move_valid <= 1'b0;
      ev_move_trk   <= {TRK_W{1'b0}};
      ev_move_rdq   <= {RDQ_W{1'b0}};
      ev_move_agent <= {`CHX_AGENT_W{1'b0}};
      ev_move_txnid <= {`CHX_TXNID_W{1'b0}};
      ev_move_ack   <= 1'b0;
    end else begin
      ev_move_valid <= ar_send;
      if (ar_send) begin
        ev_move_trk   <= send_trk;
        ev_move_rdq   <= send_rdq;
        ev_move_agent <= send_rec[`CHX_MV_AGENT];
        ev_move_txnid <= send_rec[`CHX_MV_TXNID];
        ev_move_ack   <= send_rec[`CHX_MV_ACK];
      end
    end
  end

  chx_axi_rdq #(
      .DEPTH   (RDQ_DEPTH),
      .IDX_W   (RDQ_W),
      .NUM_TRK (NUM_TRK),
      .SET_W   (SET_W),
      .NUM_WAYS(NUM_WAYS),
      .WAY_W   (WAY_W)
  ) u_rdq (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_valid(ar_send),
      .alloc_rec  (send_rec),
      .free_idx   (send_rdq),
      .free_count (rdq_free),
      .d_look_line(d_look_line),
      .d_look_set (d_look_set),
      .look_hit   (rdq_hit),
      .look_idx   (rdq_idx),
      .look_ways  (rdq_ways),
      .reb_set    (reb_set),
      .reb_busy   (rdq_reb_busy),
      .info_idx   (info_rdq),
      .info_line  (info_line),
      .info_agent (info_agent),
      .info_txnid (info_txnid),
      .info_state (info_state),
      .cdat_valid (ev_cdat_valid),
      .cdat_idx   (ev_cdat_rdq),
      .rsp_valid  (rdq_rsp_valid),
      .rsp_hid    (rdq_rsp_hid),
      .rsp_op     (rdq_rsp_op),
      .rsp_agent  (rdq_rsp_agent),
      .rsp_taken  (rdq_rsp_taken),
      .rsp_misfit (rdq_rsp_misfit),
      .end_valid  (rdq_end_valid),
      .end_idx    (rdq_end_idx),
      .rel_valid  (rdq_rel_valid),
      .rel_idx    (rdq_rel_idx),
      .count      (rdq_count)
  );

  assign trk_rd_ready = ~late_valid_reg;
  assign rid_count = rid_used_reg;
  assign rd_age_hold = age_hold_reg;

  // AR output
  reg              ar_valid_reg;
  reg [ RID_W-1:0] ar_id_reg;
  reg [LINE_W-1:0] ar_line_reg;

  assign ar_valid = ar_valid_reg;
  assign ar_id    = ar_id_reg;
  assign ar_line  = ar_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg <= 1'b0;
      ar_id_reg    <= {RID_W{1'b0}};
      ar_line_reg  <= {LINE_W{1'b0}};
    end else begin
      ar_valid_reg <= ar_send;
      if (ar_send) begin
        ar_id_reg   <= rid_free;
        ar_line_reg <= send_line;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_crd_reg <= AR_CRD_RESET;
    end else if (ar_crd & ~ar_send) begin
      ar_crd_reg <= ar_crd_reg + CRD_ONE;
    end else if (~ar_crd & ar_send) begin
      ar_crd_reg <= ar_crd_reg - CRD_ONE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      late_valid_reg <= 1'b0;
    end else if (late_take) begin
      late_valid_reg <= 1'b1;
    end else if (send_late) begin
      late_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (late_take) begin
      late_trk_reg <= trk_rd_trk;
      late_rec_reg <= trk_rd_rec;
    end
  end

  // Once the late read has waited 32 cycles, the age hold keeps stage I from reserving for
  // reads until it has gone, so first reads cannot starve it.
  wire late_waiting = late_valid_reg & ~send_late;

  always @(posedge clk) begin
    if (!rst_n) begin
      late_age_reg <= {AGE_W{1'b0}};
      age_hold_reg <= 1'b0;
    end else begin
      age_hold_reg <= late_waiting & (age_hold_reg | (late_age_reg == AGE_LAST));
      if (late_waiting && late_age_reg != AGE_LAST) begin
        late_age_reg <= late_age_reg + 1'b1;
      end else if (!late_waiting) begin
        late_age_reg <= {AGE_W{1'b0}};
      end
    end
  end

  // Read IDs are held from AR to the last R beat. An ID whose read failed stays busy until its
  // error event has gone out, so the event can still name it.
  wire r_done = r_event & r_last;
  wire r_beat_err = r_resp[1] | (r_last & rid_err_reg[r_id]);
  wire rd_err = r_done & r_beat_err;
  wire rd_free = r_done & ~r_beat_err;

  // Stage I may count an ID whose last R beat arrives in this cycle, because its reservation
  // takes an ID no earlier than stage D. A late read sent in this cycle cannot.
  wire [USED_W-1:0] rid_spare_early = rid_spare + {{(USED_W - 1) {1'b0}}, rd_free};
  assign rd_room = (ar_credits > rsv_crd) & (rid_spare_early > rsv_ids) & (rdq_free > rsv_entries);

  // Rooms from registered counts alone, for stage I's urgent request: one reservation, and two
  // beyond the one a held late read may take in this cycle.
  wire [CRD_W:0] ar_credits_early = {1'b0, ar_crd_reg};
  assign rd_room_early = (ar_credits_early > rsv_crd) & (rid_spare > rsv_ids)
                       & (rdq_free > rsv_entries);
  assign rd_room_two = (ar_credits_early > rsv_crd + {{CRD_W{1'b0}}, 1'b1}
                                          + {{CRD_W{1'b0}}, late_valid_reg})
                     & (rid_spare > rsv_ids + {{(USED_W - 1) {1'b0}}, 1'b1}
                                  + {{(USED_W - 1) {1'b0}}, late_valid_reg})
                     & (rdq_free > rsv_entries + {{RDQ_W{1'b0}}, 1'b1}
                                 + {{RDQ_W{1'b0}}, late_valid_reg});
  wire wr_err = b_event & b_resp[1];
  wire report_any = |rid_report_reg;
  wire report_fire = ~wr_err & report_any;
  reg [RID_W-1:0] report_id;

  // A read whose two beats both failed is reported twice, once per beat. The ID is freed with
  // the last report.
  wire rd_err_both = rd_err & rid_err_reg[r_id] & r_resp[1];
  wire report_last = report_fire & ~rid_second_reg[report_id];

  always @* begin
    report_id = {RID_W{1'b0}};
    for (id = AXI_RD_IDS - 1; id >= 0; id = id - 1) begin
      if (rid_report_reg[id]) begin
        report_id = id[RID_W-1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rid_busy_reg   <= {AXI_RD_IDS{1'b0}};
      rid_err_reg    <= {AXI_RD_IDS{1'b0}};
      rid_report_reg <= {AXI_RD_IDS{1'b0}};
      rid_second_reg <= {AXI_RD_IDS{1'b0}};
      rid_used_reg   <= {USED_W{1'b0}};
    end else begin
      rid_used_reg <= rid_used_reg + {{(USED_W - 1) {1'b0}}, ar_send}
                    - {{(USED_W - 1) {1'b0}}, rd_free} - {{(USED_W - 1) {1'b0}}, report_last};
      if (ar_send) begin
        rid_busy_reg[rid_free] <= 1'b1;
      end
      if (rd_free) begin
        rid_busy_reg[r_id] <= 1'b0;
      end
      if (rd_err) begin
        rid_report_reg[r_id] <= 1'b1;
        rid_second_reg[r_id] <= rd_err_both;
      end
      if (report_fire) begin
        rid_second_reg[report_id] <= 1'b0;
      end
      if (report_last) begin
        rid_busy_reg[report_id]   <= 1'b0;
        rid_report_reg[report_id] <= 1'b0;
      end
      if (r_event & ~r_last) begin
        rid_err_reg[r_id] <= r_resp[1];
      end
    end
  end

  // response of the failed beat to report next, and of beat 1 when both failed
  reg [1:0] rid_resp_reg [0:AXI_RD_IDS-1];
  reg [1:0] rid_resp1_reg[0:AXI_RD_IDS-1];

  always @(posedge clk) begin
    if (ar_send) begin
      rid_rdq_reg[rid_free] <= send_rdq;
    end
    if (r_event && (!r_last || !rid_err_reg[r_id])) begin
      rid_resp_reg[r_id] <= r_resp;
    end
    if (r_event && r_last) begin
      rid_resp1_reg[r_id] <= r_resp;
    end
    if (report_fire && rid_second_reg[report_id]) begin
      rid_resp_reg[report_id] <= rid_resp1_reg[report_id];
    end
  end

  // read data
  chx_axi_rdata #(
      .DEPTH(`CHX_RDATA_FIFO),
      .TRK_W(RDQ_W),
      .RID_W(RID_W)
  ) u_rdata (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(r_event),
      .push_rid  (r_id),
      .push_trk  (rid_rdq_reg[r_id]),
      .push_last (r_last),
      .push_err  (r_resp[1]),
      .rdf_valid (rdf_valid),
      .rdf_trk   (rdf_rdq),
      .rdf_beat  (rdf_beat),
      .rdf_slot  (rdf_slot),
      .rdf_err   (rdf_err),
      .rdf_pop   (rdf_pop),
      .enable    (sweep_done),
      .rready    (rready)
  );

  // write-back queue
  wire wbq_in_ready;

  assign trk_wr_ready  = wbq_in_ready;
  assign slot_rd_trk   = trk_wr_trk;
  assign wr_move_valid = trk_wr_valid & wbq_in_ready;
  assign wr_move_trk   = trk_wr_trk;

  chx_axi_wbq #(
      .DEPTH     (WBQ_DEPTH),
      .IDX_W     (WBQ_W),
      .AXI_WR_IDS(AXI_WR_IDS),
      .SET_W     (SET_W),
      .NUM_WAYS  (NUM_WAYS),
      .WAY_W     (WAY_W)
  ) u_wbq (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (trk_wr_valid),
      .in_line     (trk_wr_line),
      .in_way      (trk_wr_way),
      .in_way_valid(trk_wr_way_valid),
      .in_mask     (slot_rd_mask),
      .in_ready    (wbq_in_ready),
      .in_idx      (wr_move_wbq),
      .send_idx    (wbq_map_idx),
      .send_line   (wbq_map_line),
      .send_gen    (wbq_map_gen),
      .send_ready  (wbq_map_ready),
      .merge_hold  (merge_hold),
      .d_look_line (d_look_line),
      .d_look_set  (d_look_set),
      .look_hit    (wbq_hit),
      .look_idx    (wbq_idx),
      .look_ways   (wbq_ways),
      .reb_set     (reb_set),
      .reb_busy    (wbq_reb_busy),
      .aw_valid    (aw_valid),
      .aw_id       (aw_id),
      .aw_line     (aw_line),
      .aw_crd      (aw_crd),
      .w_valid     (w_valid),
      .w_line      (w_line),
      .w_beat      (w_beat),
      .w_gen       (w_gen),
      .w_strb      (w_strb),
      .w_last      (w_last),
      .w_addr      (w_addr),
      .w_crd       (w_crd),
      .b_event     (b_event),
      .b_id        (b_id),
      .rel_valid   (wbq_rel_valid),
      .rel_idx     (wbq_rel_idx),
      .count       (wbq_count),
      .wid_count   (wid_count)
  );

  // The tracker learns in the next cycle that its write is queued, and may then be released.
  reg             ev_wrq_valid_reg;
  reg [TRK_W-1:0] ev_wrq_trk_reg;

  assign ev_wrq_valid = ev_wrq_valid_reg;
  assign ev_wrq_trk   = ev_wrq_trk_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_wrq_valid_reg <= 1'b0;
      ev_wrq_trk_reg   <= {TRK_W{1'b0}};
    end else begin
      ev_wrq_valid_reg <= trk_wr_valid & wbq_in_ready;
      if (trk_wr_valid) begin
        ev_wrq_trk_reg <= trk_wr_trk;
      end
    end
  end

  // B handling
  reg bready_reg;

  assign bready = bready_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bready_reg <= 1'b0;
    end else begin
      bready_reg <= sweep_done;
    end
  end

  // AXI error events
  // Error events share one output. A write error goes out at once, and failed reads wait in
  // rid_report_reg behind it.
  reg             err_valid_reg;
  reg             err_write_reg;
  reg [RID_W-1:0] err_id_reg;
  reg [      1:0] err_resp_reg;

  assign ev_axi_err_valid = err_valid_reg;
  assign ev_axi_err_write = err_write_reg;
  assign ev_axi_err_id    = err_id_reg;
  assign ev_axi_err_resp  = err_resp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
      err_write_reg <= 1'b0;
      err_id_reg    <= {RID_W{1'b0}};
      err_resp_reg  <= 2'b00;
    end else begin
      err_valid_reg <= wr_err | report_fire;
      err_write_reg <= wr_err;
      if (wr_err) begin
        err_id_reg   <= {{(RID_W - WID_W) {1'b0}}, b_id};
        err_resp_reg <= b_resp;
      end else if (report_fire) begin
        err_id_reg   <= report_id;
        err_resp_reg <= rid_resp_reg[report_id];
      end
    end
  end

endmodule
