// Simulation models of the KyuPy primitive cells, for the gate netlist in Icarus

module INV1 (input i0, output o);
  assign o = ~i0;
endmodule

module BUF1 (input i0, output o);
  assign o = i0;
endmodule

module AND2 (input i0, input i1, output o);
  assign o = i0 & i1;
endmodule

module NAND2 (input i0, input i1, output o);
  assign o = ~(i0 & i1);
endmodule

module OR2 (input i0, input i1, output o);
  assign o = i0 | i1;
endmodule

module NOR2 (input i0, input i1, output o);
  assign o = ~(i0 | i1);
endmodule

module XOR2 (input i0, input i1, output o);
  assign o = i0 ^ i1;
endmodule

module XNOR2 (input i0, input i1, output o);
  assign o = ~(i0 ^ i1);
endmodule

module MUX21 (input i0, input i1, input i2, output o);
  assign o = i2 ? i1 : i0;
endmodule

module AOI21 (input i0, input i1, input i2, output o);
  assign o = ~((i0 & i1) | i2);
endmodule

module OAI21 (input i0, input i1, input i2, output o);
  assign o = ~((i0 | i1) & i2);
endmodule

module AOI22 (input i0, input i1, input i2, input i3, output o);
  assign o = ~((i0 & i1) | (i2 & i3));
endmodule

module OAI22 (input i0, input i1, input i2, input i3, output o);
  assign o = ~((i0 | i1) & (i2 | i3));
endmodule

module DFF (input D, input CLK, output reg Q);
  always @(posedge CLK) Q <= D;
endmodule
