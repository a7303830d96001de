// Tag RAM of one slice: four banks selected by the low set bits, each three 256x256 macros side
// by side. A bank does one access per cycle. The issue stage never schedules a read into the
// bank that receives a compared row write in the same cycle, and if it ever did the write wins.
// Read data is valid in the cycle after the read and is taken from the bank that was read.

`include "chx_defines.vh"

module chx_tag_ram (
    input  wire                    clk,
    input  wire                    rd_en,
    input  wire [ `CHX_BANK_W-1:0] rd_bank,
    input  wire [`CHX_INDEX_W-1:0] rd_index,
    output wire [  `CHX_RAM_W-1:0] rd_data,
    input  wire                    wr_en,
    input  wire [ `CHX_BANK_W-1:0] wr_bank,
    input  wire [`CHX_INDEX_W-1:0] wr_index,
    input  wire [  `CHX_RAM_W-1:0] wr_data
);

  localparam NUM_BANKS = 1 << `CHX_BANK_W;

  wire [ `CHX_RAM_W-1:0] bank_rdata  [0:NUM_BANKS-1];
  reg  [`CHX_BANK_W-1:0] rd_bank_reg;

  genvar b;
  genvar m;
  generate
    for (b = 0; b < NUM_BANKS; b = b + 1) begin : g_bank
      wire bank_rd = rd_en && (rd_bank == b);
      wire bank_wr = wr_en && (wr_bank == b);
      wire [`CHX_INDEX_W-1:0] bank_addr = bank_wr ? wr_index : rd_index;

      for (m = 0; m < `CHX_MACROS; m = m + 1) begin : g_macro
        chx_ram_sp_256x256 u_ram (
            .clk  (clk),
            .ce   (bank_rd | bank_wr),
            .we   (bank_wr),
            .addr (bank_addr),
            .wdata(wr_data[m*`CHX_MACRO_W+:`CHX_MACRO_W]),
            .rdata(bank_rdata[b][m*`CHX_MACRO_W+:`CHX_MACRO_W])
        );
      end
    end
  endgenerate

  // Read bank select. It is loaded by every read, including one in a reset cycle, so it carries
  // no reset.
  always @(posedge clk) begin
    if (rd_en) begin
      rd_bank_reg <= rd_bank;
    end
  end

  assign rd_data = bank_rdata[rd_bank_reg];

endmodule
