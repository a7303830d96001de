// AXI4 memory manager of one slice core.
//
// The first read of a pass comes from stage D and is never refused. It goes straight to the AR
// register when an AR credit and a read ID are free and nothing is queued, and otherwise joins
// the back of a short queue that drains ahead of the tracker's late reads. A write takes a write
// ID, records its line in the outstanding-write table and sends AW and two W beats read from the
// tracker's data slot. B frees both again.

`include "chx_defines.vh"

module chx_axi_mgr #(
    // lint_off: the slice number and tracker count do not change this unit's logic
    /* verilator lint_off UNUSEDPARAM */
    parameter SLICE_ID   = 0,
    parameter NUM_TRK    = `CHX_NUM_TRK,
    /* verilator lint_on UNUSEDPARAM */
    parameter TRK_W      = 6,
    parameter AXI_RD_IDS = `CHX_AXI_RD_IDS,
    parameter AXI_WR_IDS = `CHX_AXI_WR_IDS
) (
    input wire clk,
    input wire rst_n,

    // stage D lookup of the outstanding-write table
    input  wire [`CHX_LINE_W-1:0] d_look_line,
    output wire                   owt_hit,
    output wire [`CHX_AWID_W-1:0] owt_wid,

    // first read of a pass
    input  wire                   d_ar_valid,
    input  wire [      TRK_W-1:0] d_ar_trk,
    input  wire [`CHX_LINE_W-1:0] d_ar_line,
    output wire                   ar_hold,

    // tracker reads and writes
    input  wire                   trk_rd_valid,
    input  wire [      TRK_W-1:0] trk_rd_trk,
    input  wire [`CHX_LINE_W-1:0] trk_rd_line,
    output wire                   trk_rd_ready,
    input  wire                   trk_wr_valid,
    input  wire [      TRK_W-1:0] trk_wr_trk,
    input  wire [`CHX_LINE_W-1:0] trk_wr_line,
    output wire                   trk_wr_ready,

    // data slot read
    output wire [        TRK_W-1:0] slot_rd_trk,
    input  wire [2*`CHX_DATA_W-1:0] slot_rd_data,
    input  wire [  2*`CHX_BE_W-1:0] slot_rd_mask,

    // events into the tracker
    output wire                   ev_wrq_valid,
    output wire [      TRK_W-1:0] ev_wrq_trk,
    output wire                   ev_b_valid,
    output wire [`CHX_AWID_W-1:0] ev_b_wid,

    // read data towards CompData
    output wire                   rdf_valid,
    output wire [      TRK_W-1:0] rdf_trk,
    output wire                   rdf_beat,
    output wire [`CHX_DATA_W-1:0] rdf_data,
    output wire                   rdf_err,
    input  wire                   rdf_pop,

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
    output wire [`CHX_DATA_W-1:0] w_data,
    output wire [  `CHX_BE_W-1:0] w_strb,
    output wire                   w_last,
    input  wire                   w_crd,

    // R and B handshakes at the port
    output wire                   rready,
    input  wire                   r_event,
    input  wire [`CHX_ARID_W-1:0] r_id,
    input  wire [`CHX_DATA_W-1:0] r_data,
    // lint_off: EXOKAY is never asked for, so only the error bit of a response is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [            1:0] r_resp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                   r_last,
    output wire                   bready,
    input  wire                   b_event,
    input  wire [`CHX_AWID_W-1:0] b_id,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [            1:0] b_resp,
    /* verilator lint_on UNUSEDSIGNAL */

    output wire ev_axi_err_valid,
    output wire ev_axi_err_write
);

  localparam CRD_W = `CHX_OUT_CRD_W;
  localparam RID_W = `CHX_ARID_W;
  localparam WID_W = `CHX_AWID_W;
  localparam LINE_W = `CHX_LINE_W;
  localparam ARQ_DEPTH = `CHX_ARQ_DEPTH;
  localparam ARQ_PTR_W = $clog2(ARQ_DEPTH);
  localparam integer HOLD_LEVEL = ARQ_DEPTH - `CHX_STAGES_I_TO_D;
  localparam integer LAST_ENTRY = ARQ_DEPTH - 1;
  localparam [ARQ_PTR_W:0] ARQ_HOLD_LEVEL = HOLD_LEVEL[ARQ_PTR_W:0];
  localparam [ARQ_PTR_W-1:0] ARQ_LAST = LAST_ENTRY[ARQ_PTR_W-1:0];
  localparam [CRD_W-1:0] CRD_ONE = 1;
  localparam [CRD_W-1:0] AR_CRD_RESET = `CHX_AR_BUF_DEPTH;
  localparam [CRD_W-1:0] AW_CRD_RESET = `CHX_AW_BUF_DEPTH;
  localparam [CRD_W-1:0] W_CRD_RESET = `CHX_W_BUF_DEPTH;
  localparam ERR_CNT_W = RID_W + 1;
  localparam [ERR_CNT_W-1:0] ERR_ONE = 1;

  integer                  id;

  // read ID pool
  reg     [AXI_RD_IDS-1:0] rid_busy_reg;
  reg     [AXI_RD_IDS-1:0] rid_err_reg;
  reg     [     TRK_W-1:0] rid_trk_reg  [0:AXI_RD_IDS-1];
  reg                      rid_any_free;
  reg     [     RID_W-1:0] rid_free;

  always @* begin
    rid_any_free = 1'b0;
    rid_free = {RID_W{1'b0}};
    for (id = AXI_RD_IDS - 1; id >= 0; id = id - 1) begin
      if (!rid_busy_reg[id]) begin
        rid_any_free = 1'b1;
        rid_free = id[RID_W-1:0];
      end
    end
  end

  // AR credits
  reg  [    CRD_W-1:0] ar_crd_reg;
  wire                 ar_go = (ar_crd_reg != {CRD_W{1'b0}}) & rid_any_free;

  // first-read queue
  reg  [    TRK_W-1:0] arq_trk                                                      [0:ARQ_DEPTH-1];
  reg  [   LINE_W-1:0] arq_line                                                     [0:ARQ_DEPTH-1];
  reg  [ARQ_PTR_W-1:0] arq_head_reg;
  reg  [ARQ_PTR_W-1:0] arq_tail_reg;
  reg  [  ARQ_PTR_W:0] arq_count_reg;
  wire                 arq_empty = arq_count_reg == {(ARQ_PTR_W + 1) {1'b0}};

  // held late read
  reg                  late_valid_reg;
  reg  [    TRK_W-1:0] late_trk_reg;
  reg  [   LINE_W-1:0] late_line_reg;

  // AR choice, queued reads first
  wire                 send_first = d_ar_valid & ar_go & arq_empty;
  wire                 push_first = d_ar_valid & ~send_first;
  wire                 send_queued = ar_go & ~arq_empty;
  wire                 send_late = ar_go & ~d_ar_valid & arq_empty & late_valid_reg;
  wire                 ar_send = send_first | send_queued | send_late;
  wire                 late_take = trk_rd_valid & ~late_valid_reg;
  reg  [    TRK_W-1:0] send_trk;
  reg  [   LINE_W-1:0] send_line;

  always @* begin
    if (send_first) begin
      send_trk  = d_ar_trk;
      send_line = d_ar_line;
    end else if (send_queued) begin
      send_trk  = arq_trk[arq_head_reg];
      send_line = arq_line[arq_head_reg];
    end else begin
      send_trk  = late_trk_reg;
      send_line = late_line_reg;
    end
  end

  assign trk_rd_ready = ~late_valid_reg;
  assign ar_hold = arq_count_reg > ARQ_HOLD_LEVEL;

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

  // queue pointers
  always @(posedge clk) begin
    if (!rst_n) begin
      arq_head_reg  <= {ARQ_PTR_W{1'b0}};
      arq_tail_reg  <= {ARQ_PTR_W{1'b0}};
      arq_count_reg <= {(ARQ_PTR_W + 1) {1'b0}};
    end else begin
      if (push_first) begin
        arq_tail_reg <= (arq_tail_reg == ARQ_LAST) ? {ARQ_PTR_W{1'b0}} : arq_tail_reg + 1'b1;
      end
      if (send_queued) begin
        arq_head_reg <= (arq_head_reg == ARQ_LAST) ? {ARQ_PTR_W{1'b0}} : arq_head_reg + 1'b1;
      end
      if (push_first & ~send_queued) begin
        arq_count_reg <= arq_count_reg + 1'b1;
      end else if (~push_first & send_queued) begin
        arq_count_reg <= arq_count_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (push_first) begin
      arq_trk[arq_tail_reg]  <= d_ar_trk;
      arq_line[arq_tail_reg] <= d_ar_line;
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
      late_trk_reg  <= trk_rd_trk;
      late_line_reg <= trk_rd_line;
    end
  end

  // read IDs are held from AR to the last R beat
  wire r_done = r_event & r_last;
  wire r_beat_err = r_resp[1] | (r_last & rid_err_reg[r_id]);

  always @(posedge clk) begin
    if (!rst_n) begin
      rid_busy_reg <= {AXI_RD_IDS{1'b0}};
      rid_err_reg  <= {AXI_RD_IDS{1'b0}};
    end else begin
      if (ar_send) begin
        rid_busy_reg[rid_free] <= 1'b1;
      end
      if (r_done) begin
        rid_busy_reg[r_id] <= 1'b0;
      end
      if (r_event & ~r_last) begin
        rid_err_reg[r_id] <= r_resp[1];
      end
    end
  end

  always @(posedge clk) begin
    if (ar_send) begin
      rid_trk_reg[rid_free] <= send_trk;
    end
  end

  // read data
  chx_axi_rdata #(
      .DEPTH(`CHX_RDATA_FIFO),
      .TRK_W(TRK_W),
      .RID_W(RID_W)
  ) u_rdata (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(r_event),
      .push_rid  (r_id),
      .push_trk  (rid_trk_reg[r_id]),
      .push_last (r_last),
      .push_data (r_data),
      .push_err  (r_beat_err),
      .rdf_valid (rdf_valid),
      .rdf_trk   (rdf_trk),
      .rdf_beat  (rdf_beat),
      .rdf_data  (rdf_data),
      .rdf_err   (rdf_err),
      .rdf_pop   (rdf_pop),
      .rready    (rready)
  );

  // write ID pool and outstanding-write table
  reg [AXI_WR_IDS-1:0] wid_busy_reg;
  reg [    LINE_W-1:0] owt_line_reg  [0:AXI_WR_IDS-1];
  reg                  wid_any_free;
  reg [     WID_W-1:0] wid_free;
  reg [AXI_WR_IDS-1:0] owt_match;
  reg [     WID_W-1:0] owt_match_wid;

  always @* begin
    wid_any_free = 1'b0;
    wid_free = {WID_W{1'b0}};
    for (id = AXI_WR_IDS - 1; id >= 0; id = id - 1) begin
      if (!wid_busy_reg[id]) begin
        wid_any_free = 1'b1;
        wid_free = id[WID_W-1:0];
      end
    end
  end

  // At most one entry can match, because stage D never lets a second write to a line start
  // while one is in flight.
  always @* begin
    owt_match_wid = {WID_W{1'b0}};
    for (id = 0; id < AXI_WR_IDS; id = id + 1) begin
      owt_match[id] = wid_busy_reg[id] & (owt_line_reg[id] == d_look_line);
      if (owt_match[id]) begin
        owt_match_wid = id[WID_W-1:0];
      end
    end
  end

  assign owt_hit = |owt_match;
  assign owt_wid = owt_match_wid;

  // An eviction can write back a victim line whose earlier write has no B yet, because stage D
  // checks only the pass's own line. We hold such a write here so that writes to one line still
  // reach AXI one at a time.
  reg [AXI_WR_IDS-1:0] wr_line_match;

  always @* begin
    for (id = 0; id < AXI_WR_IDS; id = id + 1) begin
      wr_line_match[id] = wid_busy_reg[id] & (owt_line_reg[id] == trk_wr_line);
    end
  end

  wire wr_line_busy = |wr_line_match;

  // write in progress
  reg wr_busy_reg;
  reg [TRK_W-1:0] wr_trk_reg;
  reg [LINE_W-1:0] wr_line_reg;
  reg [WID_W-1:0] wr_wid_reg;
  reg wr_aw_done_reg;
  reg wr_beat_reg;
  reg [CRD_W-1:0] aw_crd_reg;
  reg [CRD_W-1:0] w_crd_reg;

  wire wr_take = trk_wr_valid & ~wr_busy_reg & wid_any_free & ~wr_line_busy;
  wire aw_send = wr_busy_reg & ~wr_aw_done_reg & (aw_crd_reg != {CRD_W{1'b0}});
  wire w_send = wr_busy_reg & (wr_aw_done_reg | aw_send) & (w_crd_reg != {CRD_W{1'b0}});
  wire wr_done = w_send & wr_beat_reg;

  assign trk_wr_ready = ~wr_busy_reg & wid_any_free & ~wr_line_busy;
  assign slot_rd_trk  = wr_trk_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_busy_reg    <= 1'b0;
      wr_aw_done_reg <= 1'b0;
      wr_beat_reg    <= 1'b0;
    end else begin
      if (wr_take) begin
        wr_busy_reg    <= 1'b1;
        wr_aw_done_reg <= 1'b0;
        wr_beat_reg    <= 1'b0;
      end else begin
        if (aw_send) begin
          wr_aw_done_reg <= 1'b1;
        end
        if (w_send) begin
          wr_beat_reg <= ~wr_beat_reg;
        end
        if (wr_done) begin
          wr_busy_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_trk_reg <= {TRK_W{1'b0}};
    end else if (wr_take) begin
      wr_trk_reg <= trk_wr_trk;
    end
  end

  always @(posedge clk) begin
    if (wr_take) begin
      wr_line_reg <= trk_wr_line;
      wr_wid_reg <= wid_free;
      owt_line_reg[wid_free] <= trk_wr_line;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wid_busy_reg <= {AXI_WR_IDS{1'b0}};
    end else begin
      if (wr_take) begin
        wid_busy_reg[wid_free] <= 1'b1;
      end
      if (b_event) begin
        wid_busy_reg[b_id] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_crd_reg <= AW_CRD_RESET;
    end else if (aw_crd & ~aw_send) begin
      aw_crd_reg <= aw_crd_reg + CRD_ONE;
    end else if (~aw_crd & aw_send) begin
      aw_crd_reg <= aw_crd_reg - CRD_ONE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      w_crd_reg <= W_CRD_RESET;
    end else if (w_crd & ~w_send) begin
      w_crd_reg <= w_crd_reg + CRD_ONE;
    end else if (~w_crd & w_send) begin
      w_crd_reg <= w_crd_reg - CRD_ONE;
    end
  end

  // AW and W outputs
  reg                   aw_valid_reg;
  reg [      WID_W-1:0] aw_id_reg;
  reg [     LINE_W-1:0] aw_line_reg;
  reg                   w_valid_reg;
  reg [`CHX_DATA_W-1:0] w_data_reg;
  reg [  `CHX_BE_W-1:0] w_strb_reg;
  reg                   w_last_reg;
  reg                   ev_wrq_valid_reg;
  reg [      TRK_W-1:0] ev_wrq_trk_reg;

  assign aw_valid     = aw_valid_reg;
  assign aw_id        = aw_id_reg;
  assign aw_line      = aw_line_reg;
  assign w_valid      = w_valid_reg;
  assign w_data       = w_data_reg;
  assign w_strb       = w_strb_reg;
  assign w_last       = w_last_reg;
  assign ev_wrq_valid = ev_wrq_valid_reg;
  assign ev_wrq_trk   = ev_wrq_trk_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_reg <= 1'b0;
      aw_id_reg <= {WID_W{1'b0}};
      aw_line_reg <= {LINE_W{1'b0}};
      w_valid_reg <= 1'b0;
      w_data_reg <= {`CHX_DATA_W{1'b0}};
      w_strb_reg <= {`CHX_BE_W{1'b0}};
      w_last_reg <= 1'b0;
      ev_wrq_valid_reg <= 1'b0;
      ev_wrq_trk_reg <= {TRK_W{1'b0}};
    end else begin
      aw_valid_reg <= aw_send;
      w_valid_reg <= w_send;
      ev_wrq_valid_reg <= wr_done;
      if (aw_send) begin
        aw_id_reg   <= wr_wid_reg;
        aw_line_reg <= wr_line_reg;
      end
      if (w_send) begin
        w_data_reg <= wr_beat_reg ? slot_rd_data[2*`CHX_DATA_W-1:`CHX_DATA_W] :
                                    slot_rd_data[`CHX_DATA_W-1:0];
        w_strb_reg <= wr_beat_reg ? slot_rd_mask[2*`CHX_BE_W-1:`CHX_BE_W] :
                                    slot_rd_mask[`CHX_BE_W-1:0];
        w_last_reg <= wr_beat_reg;
      end
      if (wr_done) begin
        ev_wrq_trk_reg <= wr_trk_reg;
      end
    end
  end

  // B handling
  reg             bready_reg;
  reg             ev_b_valid_reg;
  reg [WID_W-1:0] ev_b_wid_reg;

  assign bready     = bready_reg;
  assign ev_b_valid = ev_b_valid_reg;
  assign ev_b_wid   = ev_b_wid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bready_reg     <= 1'b0;
      ev_b_valid_reg <= 1'b0;
      ev_b_wid_reg   <= {WID_W{1'b0}};
    end else begin
      bready_reg     <= 1'b1;
      ev_b_valid_reg <= b_event;
      if (b_event) begin
        ev_b_wid_reg <= b_id;
      end
    end
  end

  // Error events share one output. A write error goes out at once and a read error that meets
  // it waits in a counter, which cannot overflow because it counts at most one per read ID.
  reg                  err_valid_reg;
  reg                  err_write_reg;
  reg  [ERR_CNT_W-1:0] rd_err_owed_reg;

  wire                 wr_err = b_event & b_resp[1];
  wire                 rd_err = r_done & r_beat_err;
  wire                 rd_err_send = ~wr_err & (rd_err | (rd_err_owed_reg != {ERR_CNT_W{1'b0}}));

  assign ev_axi_err_valid = err_valid_reg;
  assign ev_axi_err_write = err_write_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg   <= 1'b0;
      err_write_reg   <= 1'b0;
      rd_err_owed_reg <= {ERR_CNT_W{1'b0}};
    end else begin
      err_valid_reg <= wr_err | rd_err_send;
      err_write_reg <= wr_err;
      if (rd_err & ~rd_err_send) begin
        rd_err_owed_reg <= rd_err_owed_reg + ERR_ONE;
      end else if (~rd_err & rd_err_send) begin
        rd_err_owed_reg <= rd_err_owed_reg - ERR_ONE;
      end
    end
  end

endmodule
