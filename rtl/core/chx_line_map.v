// Ownership of the shell's line-data buffer lines, with a generation bit per line.
//
// Every tracker and every write-back queue entry owns exactly one buffer line. When a write moves
// from a tracker into a queue entry the two swap lines in that cycle, so no data is copied. We keep
// each line's generation bit beside its owner, so the bit moves with the line, and toggle it when
// the owning tracker is allocated. The spare lines above the queue's are never owned.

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

    // lookups
    input  wire [     TRK_W-1:0] trk_idx,
    output wire [`CHX_DBL_W-1:0] trk_line,
    output wire                  trk_gen,
    input  wire [     WBQ_W-1:0] wbq_idx,
    output wire [`CHX_DBL_W-1:0] wbq_line,
    output wire                  wbq_gen
);

  localparam LINE_W = `CHX_DBL_W;

  integer i;

  reg [LINE_W-1:0] trk_line_reg[0:NUM_TRK-1];
  reg [NUM_TRK-1:0] trk_gen_reg;
  reg [LINE_W-1:0] wbq_line_reg[0:WBQ_DEPTH-1];
  reg [WBQ_DEPTH-1:0] wbq_gen_reg;

  wire [LINE_W-1:0] swap_trk_line = trk_line_reg[swap_trk];
  wire swap_trk_gen = trk_gen_reg[swap_trk];
  wire [LINE_W-1:0] swap_wbq_line = wbq_line_reg[swap_wbq];
  wire swap_wbq_gen = wbq_gen_reg[swap_wbq];

  // A tracker that hands over its write is running, so it is never allocated in the same cycle.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_TRK; i = i + 1) begin
        trk_line_reg[i] <= i[LINE_W-1:0];
      end
      for (i = 0; i < WBQ_DEPTH; i = i + 1) begin
        wbq_line_reg[i] <= NUM_TRK[LINE_W-1:0] + i[LINE_W-1:0];
      end
      trk_gen_reg <= {NUM_TRK{1'b0}};
      wbq_gen_reg <= {WBQ_DEPTH{1'b0}};
    end else begin
      trk_gen_reg <= trk_gen_reg ^ alloc;
      if (swap_valid) begin
        trk_line_reg[swap_trk] <= swap_wbq_line;
        trk_gen_reg[swap_trk]  <= swap_wbq_gen;
        wbq_line_reg[swap_wbq] <= swap_trk_line;
        wbq_gen_reg[swap_wbq]  <= swap_trk_gen;
      end
    end
  end

  assign trk_line = trk_line_reg[trk_idx];
  assign trk_gen  = trk_gen_reg[trk_idx];
  assign wbq_line = wbq_line_reg[wbq_idx];
  assign wbq_gen  = wbq_gen_reg[wbq_idx];

endmodule
