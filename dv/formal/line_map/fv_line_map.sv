// Line-map proof harness: allocations, swaps, buffer write commands and W decisions from free
// inputs, with one tracked buffer line whose write commands are timed

`include "chx_defines.vh"

module fv_line_map #(
    parameter NUM_TRK   = 4,
    parameter TRK_W     = 2,
    parameter WBQ_DEPTH = 2,
    parameter WBQ_W     = 1
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire [   NUM_TRK-1:0] alloc,
    input wire                  swap_valid,
    input wire [     TRK_W-1:0] swap_trk,
    input wire [     WBQ_W-1:0] swap_wbq,
    input wire                  dbw_valid,
    input wire [`CHX_DBL_W-1:0] dbw_line,
    input wire [     WBQ_W-1:0] wbq_idx,
    input wire [`CHX_DBL_W-1:0] track_line
);

  localparam OWNERS = NUM_TRK + WBQ_DEPTH;
  localparam GAP = `CHX_DB_GAP;

  wire [`CHX_DBL_W-1:0] wbq_line;
  wire                  wbq_ready;

  chx_line_map #(
      .NUM_TRK  (NUM_TRK),
      .TRK_W    (TRK_W),
      .WBQ_DEPTH(WBQ_DEPTH),
      .WBQ_W    (WBQ_W)
  ) u_map (
      .clk       (clk),
      .rst_n     (rst_n),
      .alloc     (alloc),
      .swap_valid(swap_valid),
      .swap_trk  (swap_trk),
      .swap_wbq  (swap_wbq),
      .dbw_valid (dbw_valid),
      .dbw_line  (dbw_line),
      .trk_idx   ({TRK_W{1'b0}}),
      .trk_line  (),
      .trk_gen   (),
      .wbq_idx   (wbq_idx),
      .wbq_line  (wbq_line),
      .wbq_gen   (),
      .wbq_ready (wbq_ready)
  );

  // owner lines, trackers first
  wire [OWNERS*`CHX_DBL_W-1:0] owner_line;

  genvar t;
  genvar q;
  generate
    for (t = 0; t < NUM_TRK; t = t + 1) begin : g_trk
      assign owner_line[t*`CHX_DBL_W+:`CHX_DBL_W] = u_map.trk_line_reg[t];
    end
    for (q = 0; q < WBQ_DEPTH; q = q + 1) begin : g_wbq
      assign owner_line[(NUM_TRK+q)*`CHX_DBL_W+:`CHX_DBL_W] = u_map.wbq_line_reg[q];
    end
  endgenerate

  // Every owner holds a line below the spare line and no two owners hold the same one, so each
  // of the OWNERS lines has exactly one owner.
  reg owners_in_range;
  reg owners_distinct;
  integer a;
  integer b;

  always @(*) begin
    owners_in_range = 1'b1;
    owners_distinct = 1'b1;
    for (a = 0; a < OWNERS; a = a + 1) begin
      if (owner_line[a*`CHX_DBL_W+:`CHX_DBL_W] >= OWNERS) owners_in_range = 1'b0;
      for (b = a + 1; b < OWNERS; b = b + 1) begin
        if (owner_line[a*`CHX_DBL_W+:`CHX_DBL_W] == owner_line[b*`CHX_DBL_W+:`CHX_DBL_W]) begin
          owners_distinct = 1'b0;
        end
      end
    end
  end

  // cycles since the last write command to the tracked line, saturating at the gap
  reg [2:0] track_age_reg;
  wire track_cmd = dbw_valid && dbw_line == track_line;
  wire [2:0] track_age = track_cmd ? 3'd0 : track_age_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      track_age_reg <= GAP;
    end else if (track_cmd) begin
      track_age_reg <= 3'd1;
    end else if (track_age_reg < GAP) begin
      track_age_reg <= track_age_reg + 3'd1;
    end
  end

  // The queue registers its W command, which leaves the core one cycle after the decision that
  // reads wbq_ready, so a ready decision must come at least GAP-1 cycles after the last command.
  wire track_ready = wbq_ready && wbq_line == track_line;
  wire ready_after_gap = !track_ready || track_age >= GAP - 1;

`ifdef FORMAL
  reg started_reg = 1'b0;

  always @(posedge clk) started_reg <= 1'b1;

  // reset first, one tracked line, indices in range
  always @(*) begin
    if (!started_reg) assume (!rst_n);
    assume (swap_trk < NUM_TRK);
    assume (swap_wbq < WBQ_DEPTH);
    assume (wbq_idx < WBQ_DEPTH);
  end

  always @(posedge clk) begin
    if (started_reg) assume (track_line == $past(track_line));
  end

  always @(posedge clk) begin
    if (started_reg && rst_n) begin
      a_owners_in_range : assert (owners_in_range);
      a_owners_distinct : assert (owners_distinct);
      a_ready_after_gap : assert (ready_after_gap);
    end
  end
`endif

endmodule
