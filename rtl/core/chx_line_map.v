// Ownership of the shell's line-data buffer lines, with a 2-bit generation per line.
//
// Every tracker and every write-back queue entry owns exactly one buffer line. When a write moves
// from a tracker into a queue entry the two swap lines in that cycle, so no data is copied. We keep
// each line's generation beside its owner, so it moves with the line, and advance it in Gray order
// (00, 01, 11, 10) when the owning tracker is allocated. The spare line is never owned. Each queue
// entry also keeps a ready time, and its W commands wait until CHX_DB_GAP cycles have passed since
// the last buffer write command of its line, in whatever order the beats came.

`include "chx_defines.vh"

module chx_line_map #(
    parameter NUM_TRK   = `CHX_NUM_TRK,
    parameter TRK_W     = 6,
    parameter WBQ_DEPTH = `CHX_WBQ_DEPTH,
    parameter WBQ_W     = `CHX_WBQ_W
) (
    input wire clk,
    input wire rst_n,

    // trackers allocated in this cycle
    input wire [NUM_TRK-1:0] alloc,

    // a write moving into the queue
    input wire             swap_valid,
    input wire [TRK_W-1:0] swap_trk,
    input wire [WBQ_W-1:0] swap_wbq,

    // buffer write command at the core output
    input wire                  dbw_valid,
    input wire [`CHX_DBL_W-1:0] dbw_line,

    // lookups
    input  wire [     TRK_W-1:0] trk_idx,
    output wire [`CHX_DBL_W-1:0] trk_line,
    output wire [           1:0] trk_gen,
    input  wire [     WBQ_W-1:0] wbq_idx,
    output wire [`CHX_DBL_W-1:0] wbq_line,
    output wire [           1:0] wbq_gen,
    output wire                  wbq_ready
);

  localparam LINE_W = `CHX_DBL_W;
  localparam GAP = `CHX_DB_GAP;
  localparam WAIT_W = $clog2(GAP);
  localparam [WAIT_W-1:0] WAIT_ONE = 1;

  integer i;

  reg [LINE_W-1:0] trk_line_reg[0:NUM_TRK-1];
  reg [2*NUM_TRK-1:0] trk_gen_reg;
  reg [LINE_W-1:0] wbq_line_reg[0:WBQ_DEPTH-1];
  reg [2*WBQ_DEPTH-1:0] wbq_gen_reg;

  wire [LINE_W-1:0] swap_trk_line = trk_line_reg[swap_trk];
  wire [1:0] swap_trk_gen = trk_gen_reg[2*swap_trk+:2];
  wire [LINE_W-1:0] swap_wbq_line = wbq_line_reg[swap_wbq];
  wire [1:0] swap_wbq_gen = wbq_gen_reg[2*swap_wbq+:2];

  // next generation of every tracker's line
  reg [2*NUM_TRK-1:0] trk_gen_next;

  always @* begin
    for (i = 0; i < NUM_TRK; i = i + 1) begin
      trk_gen_next[2*i+:2] = alloc[i] ? {trk_gen_reg[2*i], ~trk_gen_reg[2*i+1]} :
          trk_gen_reg[2*i+:2];
    end
  end

  // A tracker that hands over its write is running, so it is never allocated in the same cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_TRK; i = i + 1) begin
        trk_line_reg[i] <= i[LINE_W-1:0];
      end
      for (i = 0; i < WBQ_DEPTH; i = i + 1) begin
        wbq_line_reg[i] <= NUM_TRK[LINE_W-1:0] + i[LINE_W-1:0];
      end
      trk_gen_reg <= {(2 * NUM_TRK) {1'b0}};
      wbq_gen_reg <= {(2 * WBQ_DEPTH) {1'b0}};
    end else begin
      trk_gen_reg <= trk_gen_next;
      if (swap_valid) begin
        trk_line_reg[swap_trk]     <= swap_wbq_line;
        trk_gen_reg[2*swap_trk+:2] <= swap_wbq_gen;
        wbq_line_reg[swap_wbq]     <= swap_trk_line;
        wbq_gen_reg[2*swap_wbq+:2] <= swap_trk_gen;
      end
    end
  end

  // Write commands of the last GAP-1 cycles, this one first. A tracker judges its last beat before
  // its write moves into the queue, so a command for the line can be at the output in the cycle of
  // the move or before it, and we look it up in this history. A command that comes out later still
  // finds the line in the queue entry and restarts the entry's wait.
  reg  [           GAP-3:0] recent_valid_reg;
  reg  [(GAP-2)*LINE_W-1:0] recent_line_reg;
  wire [           GAP-2:0] history_valid = {recent_valid_reg, dbw_valid};
  wire [(GAP-1)*LINE_W-1:0] history_line = {recent_line_reg, dbw_line};

  always @(posedge clk) begin
    if (!rst_n) begin
      recent_valid_reg <= {(GAP - 2) {1'b0}};
    end else begin
      recent_valid_reg <= history_valid[GAP-3:0];
    end
  end

  always @(posedge clk) begin
    recent_line_reg <= history_line[(GAP-2)*LINE_W-1:0];
  end

  // cycles the moving write still waits
  reg [WAIT_W-1:0] swap_wait;
  integer age;

  always @* begin
    swap_wait = {WAIT_W{1'b0}};
    for (age = GAP - 2; age >= 0; age = age - 1) begin
      if (history_valid[age] && history_line[age*LINE_W+:LINE_W] == swap_trk_line) begin
        swap_wait = GAP[WAIT_W-1:0] - WAIT_ONE - WAIT_ONE - age[WAIT_W-1:0];
      end
    end
  end

  // ready time of every queue entry, as cycles left
  reg [WAIT_W-1:0] wbq_wait_reg[0:WBQ_DEPTH-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < WBQ_DEPTH; i = i + 1) begin
        wbq_wait_reg[i] <= {WAIT_W{1'b0}};
      end
    end else begin
      for (i = 0; i < WBQ_DEPTH; i = i + 1) begin
        if (swap_valid && swap_wbq == i[WBQ_W-1:0]) begin
          wbq_wait_reg[i] <= swap_wait;
        end else if (dbw_valid && dbw_line == wbq_line_reg[i]) begin
          wbq_wait_reg[i] <= GAP[WAIT_W-1:0] - WAIT_ONE - WAIT_ONE;
        end else if (wbq_wait_reg[i] != {WAIT_W{1'b0}}) begin
          wbq_wait_reg[i] <= wbq_wait_reg[i] - WAIT_ONE;
        end
      end
    end
  end

  assign trk_line = trk_line_reg[trk_idx];
  assign trk_gen = trk_gen_reg[2*trk_idx+:2];
  assign wbq_line = wbq_line_reg[wbq_idx];
  assign wbq_gen = wbq_gen_reg[2*wbq_idx+:2];
  assign wbq_ready = wbq_wait_reg[wbq_idx] == {WAIT_W{1'b0}} &&
      !(dbw_valid && dbw_line == wbq_line_reg[wbq_idx]);

endmodule
