// Hsiao (42,35) check bits of one snoop-filter entry

`include "chx_defines.vh"
`include "chx_hsiao.vh"

module chx_ecc_enc (
    input  wire [`CHX_DIR_W-1:0] data,
    output wire [`CHX_ECC_W-1:0] check
);

  // Each row has 15 ones, so every check bit is a four-level XOR tree.
  assign check[0] = ^(data & `CHX_HSIAO_ROW0);
  assign check[1] = ^(data & `CHX_HSIAO_ROW1);
  assign check[2] = ^(data & `CHX_HSIAO_ROW2);
  assign check[3] = ^(data & `CHX_HSIAO_ROW3);
  assign check[4] = ^(data & `CHX_HSIAO_ROW4);
  assign check[5] = ^(data & `CHX_HSIAO_ROW5);
  assign check[6] = ^(data & `CHX_HSIAO_ROW6);

endmodule
