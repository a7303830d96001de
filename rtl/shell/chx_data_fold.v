// Check-bit contribution of the folded bits of the four words of a beat

`include "chx_defines.vh"

module chx_data_fold (
    input  wire [               `CHX_DBL_W+2:0] place,
    output wire [`CHX_DB_WORDS*`CHX_DCHK_W-1:0] check
);

  genvar w;
  generate
    for (w = 0; w < `CHX_DB_WORDS; w = w + 1) begin : g_word
      wire [`CHX_DFOLD_W-1:0] fold;

      chx_data_fold_word #(
          .WORD(w)
      ) u_fold_word (
          .place(place),
          .fold (fold)
      );

      chx_ecc72_fold u_fold (
          .fold (fold),
          .check(check[w*`CHX_DCHK_W+:`CHX_DCHK_W])
      );
    end
  endgenerate

endmodule
