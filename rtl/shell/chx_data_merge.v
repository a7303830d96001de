// Merge and write encoding of one beat in the last write stage. Taken bytes win over the old
// words, which come from the decoder or from a write of the last two edges, and merge words get
// new check bits. Other words keep the check bits made at the port.

`include "chx_defines.vh"

module chx_data_merge (
    input  wire [                `CHX_BE_W-1:0] take,
    input  wire [            `CHX_DB_WORDS-1:0] merge,
    input  wire [              `CHX_DATA_W-1:0] new_data,
    input  wire [`CHX_DB_WORDS*`CHX_DCHK_W-1:0] new_check,
    input  wire [              `CHX_DATA_W-1:0] old_data,
    input  wire [              `CHX_DATA_W-1:0] last_data,
    input  wire [              `CHX_DATA_W-1:0] prev_data,
    input  wire [            `CHX_DB_WORDS-1:0] from_last,
    input  wire [            `CHX_DB_WORDS-1:0] from_prev,
    input  wire [               `CHX_DBL_W+2:0] place,
    output wire [              `CHX_DATA_W-1:0] data,
    output wire [             `CHX_DCODE_W-1:0] code
);

  localparam WORD_W = 64;
  localparam CODE_WORD_W = WORD_W + `CHX_DCHK_W;

  wire [`CHX_DB_WORDS*`CHX_DCHK_W-1:0] fold_check;

  chx_data_fold u_fold (
      .place(place),
      .check(fold_check)
  );

  genvar w;
  genvar b;
  generate
    for (w = 0; w < `CHX_DB_WORDS; w = w + 1) begin : g_word
      wire [WORD_W-1:0] old_word = from_last[w] ? last_data[w*WORD_W+:WORD_W] :
          from_prev[w] ? prev_data[w*WORD_W+:WORD_W] : old_data[w*WORD_W+:WORD_W];
      wire [`CHX_DCHK_W-1:0] data_check;

      for (b = 0; b < WORD_W / 8; b = b + 1) begin : g_byte
        assign data[w*WORD_W+b*8+:8] = (take[w*8+b] | ~merge[w]) ?
            new_data[w*WORD_W+b*8+:8] : old_word[b*8+:8];
      end

      chx_ecc72_enc u_enc (
          .data (data[w*WORD_W+:WORD_W]),
          .check(data_check)
      );

      assign code[w*CODE_WORD_W+:CODE_WORD_W] = {
        fold_check[w*`CHX_DCHK_W+:`CHX_DCHK_W] ^
            (merge[w] ? data_check : new_check[w*`CHX_DCHK_W+:`CHX_DCHK_W]),
        data[w*WORD_W+:WORD_W]
      };
    end
  endgenerate

endmodule
