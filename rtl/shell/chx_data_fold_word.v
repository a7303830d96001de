// Folded bits of one word: F[6:0] line or slot, F[7] beat, F[8] generation bit 0, F[10:9] word,
// F[11] generation bit 1

`include "chx_defines.vh"

module chx_data_fold_word #(
    parameter WORD = 0
) (
    input  wire [  `CHX_DBL_W+2:0] place,
    output wire [`CHX_DFOLD_W-1:0] fold
);

  localparam [1:0] WORD_INDEX = WORD;

  assign fold = {place[`CHX_DBL_W+2], WORD_INDEX, place[`CHX_DBL_W+1:0]};

endmodule
