// Simulation model of the ASAP7 fakeregfile_128x64 macro (one read and one write port)

module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        wclk,
    output reg  [63:0] rdata_out,
    input  wire        wen_in,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  reg [63:0] mem[0:127];

  // Row-address fault injection. A testbench forces this net to a nonzero mask, which is
  // XORed into the read and the write row address, as a faulty row decoder would do.
  wire [6:0] row_fault = 7'h00;
  wire [6:0] read_row = raddr_in ^ row_fault;
  wire [6:0] write_row = waddr_in ^ row_fault;

  // A read of the row written in the same cycle returns the old word.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[read_row];
    end
  end

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[write_row] <= (mem[write_row] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

endmodule
