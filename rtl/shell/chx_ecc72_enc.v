// Hsiao (72,64) check bits of one line-data word, data part only

`include "chx_defines.vh"
`include "chx_hsiao72.vh"

module chx_ecc72_enc (
    input  wire [`CHX_DWORD_W-1:0] data,
    output wire [ `CHX_DCHK_W-1:0] check
);

  // Each row has 26 ones, so every check bit is a five-level XOR tree.
  assign check[0] = ^(data & `CHX_HSIAO72_ROW0);
  assign check[1] = ^(data & `CHX_HSIAO72_ROW1);
  assign check[2] = ^(data & `CHX_HSIAO72_ROW2);
  assign check[3] = ^(data & `CHX_HSIAO72_ROW3);
  assign check[4] = ^(data & `CHX_HSIAO72_ROW4);
  assign check[5] = ^(data & `CHX_HSIAO72_ROW5);
  assign check[6] = ^(data & `CHX_HSIAO72_ROW6);
  assign check[7] = ^(data & `CHX_HSIAO72_ROW7);

endmodule
