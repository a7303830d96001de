// Yosys gate cells onto the KyuPy primitive library

module \$_NOT_ (input A, output Y);
  INV1 _TECHMAP_REPLACE_ (.i0(A), .o(Y));
endmodule

module \$_BUF_ (input A, output Y);
  BUF1 _TECHMAP_REPLACE_ (.i0(A), .o(Y));
endmodule

module \$_AND_ (input A, input B, output Y);
  AND2 _TECHMAP_REPLACE_ (.i0(A), .i1(B), .o(Y));
endmodule

module \$_NAND_ (input A, input B, output Y);
  NAND2 _TECHMAP_REPLACE_ (.i0(A), .i1(B), .o(Y));
endmodule

module \$_OR_ (input A, input B, output Y);
  OR2 _TECHMAP_REPLACE_ (.i0(A), .i1(B), .o(Y));
endmodule

module \$_NOR_ (input A, input B, output Y);
  NOR2 _TECHMAP_REPLACE_ (.i0(A), .i1(B), .o(Y));
endmodule

module \$_XOR_ (input A, input B, output Y);
  XOR2 _TECHMAP_REPLACE_ (.i0(A), .i1(B), .o(Y));
endmodule

module \$_XNOR_ (input A, input B, output Y);
  XNOR2 _TECHMAP_REPLACE_ (.i0(A), .i1(B), .o(Y));
endmodule

module \$_MUX_ (input A, input B, input S, output Y);
  MUX21 _TECHMAP_REPLACE_ (.i0(A), .i1(B), .i2(S), .o(Y));
endmodule

module \$_AOI3_ (input A, input B, input C, output Y);
  AOI21 _TECHMAP_REPLACE_ (.i0(A), .i1(B), .i2(C), .o(Y));
endmodule

module \$_OAI3_ (input A, input B, input C, output Y);
  OAI21 _TECHMAP_REPLACE_ (.i0(A), .i1(B), .i2(C), .o(Y));
endmodule

module \$_AOI4_ (input A, input B, input C, input D, output Y);
  AOI22 _TECHMAP_REPLACE_ (.i0(A), .i1(B), .i2(C), .i3(D), .o(Y));
endmodule

module \$_OAI4_ (input A, input B, input C, input D, output Y);
  OAI22 _TECHMAP_REPLACE_ (.i0(A), .i1(B), .i2(C), .i3(D), .o(Y));
endmodule

module \$_DFF_P_ (input C, input D, output Q);
  DFF _TECHMAP_REPLACE_ (.D(D), .CLK(C), .Q(Q));
endmodule
