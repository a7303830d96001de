// Check-bit contribution of the folded line, beat, generation and word bits

`include "chx_defines.vh"
`include "chx_hsiao72.vh"

module chx_ecc72_fold (
    input  wire [`CHX_DFOLD_W-1:0] fold,
    output wire [ `CHX_DCHK_W-1:0] check
);

  assign check[0] = ^(fold & `CHX_HSIAO72_FROW0);
  assign check[1] = ^(fold & `CHX_HSIAO72_FROW1);
  assign check[2] = ^(fold & `CHX_HSIAO72_FROW2);
  assign check[3] = ^(fold & `CHX_HSIAO72_FROW3);
  assign check[4] = ^(fold & `CHX_HSIAO72_FROW4);
  assign check[5] = ^(fold & `CHX_HSIAO72_FROW5);
  assign check[6] = ^(fold & `CHX_HSIAO72_FROW6);
  assign check[7] = ^(fold & `CHX_HSIAO72_FROW7);

endmodule
