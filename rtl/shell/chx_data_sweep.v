// Reset sweep of the line-data buffer. From reset on it writes the poison beat into one row of
// both banks and one FIFO slot per cycle, 128 cycles in all. A poison word has data zero and the
// fold of its own place with generation 00, plus check bits 0 and 2 inverted, so it reads as
// uncorrectable whatever generation a reader expects.

`include "chx_defines.vh"

module chx_data_sweep (
    input  wire                    clk,
    input  wire                    rst_n,
    output reg                     sweep_reg,
    output reg  [  `CHX_DBL_W-1:0] sweep_row_reg,
    output wire [`CHX_DCODE_W-1:0] poison_bank0,
    output wire [`CHX_DCODE_W-1:0] poison_bank1,
    output wire [`CHX_DCODE_W-1:0] poison_fifo
);

  localparam WORDS = `CHX_DB_WORDS;
  localparam WORD_W = 64;
  localparam CODE_WORD_W = WORD_W + `CHX_DCHK_W;
  localparam CHECKS_W = WORDS * `CHX_DCHK_W;
  localparam ROWS = 1 << `CHX_DBL_W;
  localparam [`CHX_DCHK_W-1:0] POISON = 8'h05;

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_reg     <= 1'b1;
      sweep_row_reg <= {`CHX_DBL_W{1'b0}};
    end else if (sweep_reg) begin
      sweep_row_reg <= sweep_row_reg + 1'b1;
      if (sweep_row_reg == ROWS - 1) sweep_reg <= 1'b0;
    end
  end

  wire [CHECKS_W-1:0] fold_bank0;
  wire [CHECKS_W-1:0] fold_bank1;
  wire [CHECKS_W-1:0] fold_fifo;

  chx_data_fold u_fold_bank0 (
      .place({2'b00, 1'b0, sweep_row_reg}),
      .check(fold_bank0)
  );

  chx_data_fold u_fold_bank1 (
      .place({2'b00, 1'b1, sweep_row_reg}),
      .check(fold_bank1)
  );

  chx_data_fold u_fold_fifo (
      .place({2'b00, 1'b0, {`CHX_DBL_W - `CHX_RDF_W{1'b0}}, sweep_row_reg[`CHX_RDF_W-1:0]}),
      .check(fold_fifo)
  );

  genvar w;
  generate
    for (w = 0; w < WORDS; w = w + 1) begin : g_word
      assign poison_bank0[w*CODE_WORD_W+:CODE_WORD_W] = {
        POISON ^ fold_bank0[w*`CHX_DCHK_W+:`CHX_DCHK_W], {WORD_W{1'b0}}
      };
      assign poison_bank1[w*CODE_WORD_W+:CODE_WORD_W] = {
        POISON ^ fold_bank1[w*`CHX_DCHK_W+:`CHX_DCHK_W], {WORD_W{1'b0}}
      };
      assign poison_fifo[w*CODE_WORD_W+:CODE_WORD_W] = {
        POISON ^ fold_fifo[w*`CHX_DCHK_W+:`CHX_DCHK_W], {WORD_W{1'b0}}
      };
    end
  endgenerate

endmodule
