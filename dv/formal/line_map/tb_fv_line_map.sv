// Random allocations, swaps, write commands and W lookups for the line-map harness

`include "chx_defines.vh"

module tb_fv_line_map;

  localparam CYCLES = 200000;
  localparam NUM_TRK = 4;
  localparam WBQ_DEPTH = 2;

  logic                  clk = 1'b0;
  logic                  rst_n;
  logic [   NUM_TRK-1:0] alloc;
  logic                  swap_valid;
  logic [           1:0] swap_trk;
  logic                  swap_wbq;
  logic                  dbw_valid;
  logic [`CHX_DBL_W-1:0] dbw_line;
  logic                  wbq_idx;
  logic [`CHX_DBL_W-1:0] track_line;

  fv_line_map #(
      .NUM_TRK  (NUM_TRK),
      .TRK_W    (2),
      .WBQ_DEPTH(WBQ_DEPTH),
      .WBQ_W    (1)
  ) u_fv_line_map (
      .clk       (clk),
      .rst_n     (rst_n),
      .alloc     (alloc),
      .swap_valid(swap_valid),
      .swap_trk  (swap_trk),
      .swap_wbq  (swap_wbq),
      .dbw_valid (dbw_valid),
      .dbw_line  (dbw_line),
      .wbq_idx   (wbq_idx),
      .track_line(track_line)
  );

  always #5 clk = ~clk;

  // Write commands go to the six owned lines and the spare line, so that they meet the lines
  // being swapped, and the tracked line changes only in reset.
  initial begin
    rst_n = 1'b0;
    track_line = '0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle % 4000 < 4) begin
        rst_n = 1'b0;
        track_line = `CHX_DBL_W'($urandom_range(NUM_TRK + WBQ_DEPTH));
      end else begin
        rst_n = 1'b1;
      end
      alloc      = NUM_TRK'($urandom);
      swap_valid = $urandom_range(2) == 0;
      swap_trk   = 2'($urandom);
      swap_wbq   = 1'($urandom);
      dbw_valid  = $urandom_range(1) == 0;
      dbw_line   = `CHX_DBL_W'($urandom_range(NUM_TRK + WBQ_DEPTH));
      wbq_idx    = 1'($urandom);
    end
    @(negedge clk);
    $display("fv_line_map: %0d cycles", CYCLES);
    $finish;
  end

endmodule
