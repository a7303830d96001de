// Simulation model of the ASAP7 fakeram7_256x256 macro (single port, 256 words of 256 bits)

module fakeram7_256x256 (
    output reg  [255:0] rd_out,
    input  wire [  7:0] addr_in,
    input  wire         we_in,
    input  wire [255:0] wd_in,
    input  wire         clk,
    input  wire         ce_in
);

  reg [255:0] mem[0:255];

  // Row-address fault injection. A testbench forces this net to a nonzero mask, which is
  // XORed into the address of every access, as a stuck or bridged row decoder would do.
  wire [7:0] addr_fault = 8'h00;
  wire [7:0] row_addr = addr_in ^ addr_fault;

  // read-first, whole-word write
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[row_addr] <= wd_in;
      end
      rd_out <= mem[row_addr];
    end
  end

endmodule
