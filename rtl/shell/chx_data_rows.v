// Splits a bank read into the beat code and the row indices of its six macros, and flags every
// word with a bit in a macro whose stored index is not the row that was read.

`include "chx_defines.vh"

module chx_data_rows (
    input  wire [         6*64-1:0] bank_data,
    input  wire [   `CHX_DBL_W-1:0] line,
    output wire [ `CHX_DCODE_W-1:0] code,
    output wire [`CHX_DB_WORDS-1:0] row_mismatch
);

  localparam WORDS = `CHX_DB_WORDS;
  localparam CODE_WORD_W = 64 + `CHX_DCHK_W;
  localparam COLUMNS = 6;
  localparam COLUMN_W = 48;
  localparam MACRO_W = 64;

  genvar n;
  genvar w;

  wire [COLUMNS-1:0] column_mismatch;
  wire unused_bank_bits;

  generate
    for (n = 0; n < COLUMNS; n = n + 1) begin : g_column
      assign code[n*COLUMN_W+:COLUMN_W] = bank_data[n*MACRO_W+:COLUMN_W];
      assign column_mismatch[n] = bank_data[n*MACRO_W+COLUMN_W+:`CHX_DBL_W] != line;
    end

    for (w = 0; w < WORDS; w = w + 1) begin : g_word
      localparam FIRST = (w * CODE_WORD_W) / COLUMN_W;
      localparam LAST = (w * CODE_WORD_W + CODE_WORD_W - 1) / COLUMN_W;
      assign row_mismatch[w] = |column_mismatch[LAST:FIRST];
    end
  endgenerate

  assign unused_bank_bits = ^{
    bank_data[5*MACRO_W+COLUMN_W+`CHX_DBL_W+:9],
    bank_data[4*MACRO_W+COLUMN_W+`CHX_DBL_W+:9],
    bank_data[3*MACRO_W+COLUMN_W+`CHX_DBL_W+:9],
    bank_data[2*MACRO_W+COLUMN_W+`CHX_DBL_W+:9],
    bank_data[1*MACRO_W+COLUMN_W+`CHX_DBL_W+:9],
    bank_data[0*MACRO_W+COLUMN_W+`CHX_DBL_W+:9]
  };

endmodule
