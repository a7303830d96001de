// Register-file macro for the buffer proofs: ports only, read data free

module fakeregfile_128x64 (
    input  wire        rclk,
    input  wire        wclk,
    output wire [63:0] rdata_out,
    input  wire        wen_in,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

endmodule
