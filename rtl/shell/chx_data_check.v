// Decoders of one 288-bit line-data beat, one per 64-bit word, against the expected place of
// the beat ({gen[1:0], beat, line}, or {gen[1:0], 0, slot} for a FIFO slot)

`include "chx_defines.vh"

module chx_data_check (
    input  wire [             `CHX_DCODE_W-1:0] code,
    input  wire [               `CHX_DBL_W+2:0] place,
    output wire [              `CHX_DATA_W-1:0] data,
    output wire [`CHX_DB_WORDS*`CHX_DCHK_W-1:0] syndrome,
    output wire [            `CHX_DB_WORDS-1:0] ce,
    output wire [            `CHX_DB_WORDS-1:0] ue,
    output wire [            `CHX_DB_WORDS-1:0] mismatch
);

  localparam WORD_W = 64;
  localparam CODE_WORD_W = WORD_W + `CHX_DCHK_W;

  genvar w;
  generate
    for (w = 0; w < `CHX_DB_WORDS; w = w + 1) begin : g_word
      wire [ CODE_WORD_W-1:0] word_code = code[w*CODE_WORD_W+:CODE_WORD_W];
      wire [`CHX_DFOLD_W-1:0] fold;

      chx_data_fold_word #(
          .WORD(w)
      ) u_fold_word (
          .place(place),
          .fold (fold)
      );

      chx_ecc72_dec u_dec (
          .data    (word_code[WORD_W-1:0]),
          .check   (word_code[CODE_WORD_W-1:WORD_W]),
          .fold    (fold),
          .data_out(data[w*WORD_W+:WORD_W]),
          .syndrome(syndrome[w*`CHX_DCHK_W+:`CHX_DCHK_W]),
          .ce      (ce[w]),
          .ue      (ue[w]),
          .mismatch(mismatch[w])
      );
    end
  endgenerate

endmodule
