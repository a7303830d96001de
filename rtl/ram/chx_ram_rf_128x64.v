// 128x64 register-file wrapper on the ASAP7 fakeregfile macro, bit write mask

module chx_ram_rf_128x64 (
    input  wire        clk,
    input  wire        rd_en,
    input  wire [ 6:0] rd_row,
    output wire [63:0] rd_data,
    input  wire        wr_en,
    input  wire [ 6:0] wr_row,
    input  wire [63:0] wr_data,
    input  wire [63:0] wr_mask
);

  fakeregfile_128x64 u_macro (
      .rclk     (clk),
      .wclk     (clk),
      .rdata_out(rd_data),
      .wen_in   (wr_en),
      .ren_in   (rd_en),
      .raddr_in (rd_row),
      .waddr_in (wr_row),
      .wdata_in (wr_data),
      .wmask_in (wr_mask)
  );

endmodule
