// Read port of the line-data buffer: merge reads, W reads and the array test read, one per
// cycle. The row goes to the macros in the cycle after the compare, and the beat's fold, strobes
// and address follow it into the cycle in which the macros return the data.

`include "chx_defines.vh"

module chx_data_read #(
    parameter SPARE_LINE = `CHX_NUM_TRK + `CHX_WBQ_DEPTH
) (
    input wire clk,
    input wire rst_n,

    input wire                  merge_accept,
    input wire [`CHX_DBL_W-1:0] dbw_line,
    input wire                  dbw_beat,
    input wire [           1:0] dbw_gen,

    input wire                   w_accept,
    input wire [ `CHX_DBL_W-1:0] wrd_line,
    input wire                   wrd_beat,
    input wire [            1:0] wrd_gen,
    input wire [  `CHX_BE_W-1:0] wrd_strb,
    input wire                   wrd_last,
    input wire [`CHX_LINE_W-1:0] wrd_addr,

    input wire test_grant,
    input wire test_beat,

    // macro read port
    output wire [           1:0] bank_rd_en,
    output reg  [`CHX_DBL_W-1:0] rd_line_reg,

    // read data cycle
    output reg                   rdo_valid_reg,
    output reg                   rdo_w_reg,
    output reg                   rdo_merge_reg,
    output reg                   rdo_test_reg,
    output reg                   rdo_beat_reg,
    output reg [ `CHX_DBL_W-1:0] rdo_line_reg,
    output reg [ `CHX_DBL_W+2:0] rdo_place_reg,
    output reg [ `CHX_DBL_W+2:0] rdo_w_place_reg,
    output reg [  `CHX_BE_W-1:0] rdo_strb_reg,
    output reg                   rdo_last_reg,
    output reg [`CHX_LINE_W-1:0] rdo_addr_reg
);

  localparam [`CHX_DBL_W-1:0] SPARE = SPARE_LINE[`CHX_DBL_W-1:0];

  reg                   rd_valid_reg;
  reg                   rd_w_reg;
  reg                   rd_merge_reg;
  reg                   rd_test_reg;
  reg                   rd_beat_reg;
  reg [ `CHX_DBL_W+2:0] rd_place_reg;
  reg [ `CHX_DBL_W+2:0] rd_w_place_reg;
  reg [  `CHX_BE_W-1:0] rd_strb_reg;
  reg                   rd_last_reg;
  reg [`CHX_LINE_W-1:0] rd_addr_reg;

  // A merge wins the read port over a W command in the same cycle, which breaks a core rule and
  // is fatal. The W beat still goes to the port buffer, where its fold no longer matches.
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg <= 1'b0;
      rd_w_reg     <= 1'b0;
      rd_merge_reg <= 1'b0;
      rd_test_reg  <= 1'b0;
    end else begin
      rd_valid_reg <= merge_accept | w_accept | test_grant;
      rd_w_reg     <= w_accept;
      rd_merge_reg <= merge_accept;
      rd_test_reg  <= test_grant;
    end
    if (merge_accept) begin
      rd_line_reg  <= dbw_line;
      rd_beat_reg  <= dbw_beat;
      rd_place_reg <= {dbw_gen, dbw_beat, dbw_line};
    end else if (w_accept) begin
      rd_line_reg  <= wrd_line;
      rd_beat_reg  <= wrd_beat;
      rd_place_reg <= {wrd_gen, wrd_beat, wrd_line};
    end else if (test_grant) begin
      rd_line_reg  <= SPARE;
      rd_beat_reg  <= test_beat;
      rd_place_reg <= {2'b00, test_beat, SPARE};
    end
    if (w_accept) begin
      rd_w_place_reg <= {wrd_gen, wrd_beat, wrd_line};
      rd_strb_reg    <= wrd_strb;
      rd_last_reg    <= wrd_last;
      rd_addr_reg    <= wrd_addr;
    end
  end

  assign bank_rd_en = {2{rd_valid_reg}} & {rd_beat_reg, ~rd_beat_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      rdo_valid_reg <= 1'b0;
      rdo_w_reg     <= 1'b0;
      rdo_merge_reg <= 1'b0;
      rdo_test_reg  <= 1'b0;
    end else begin
      rdo_valid_reg <= rd_valid_reg;
      rdo_w_reg     <= rd_w_reg;
      rdo_merge_reg <= rd_merge_reg;
      rdo_test_reg  <= rd_test_reg;
    end
    if (rd_valid_reg) begin
      rdo_beat_reg  <= rd_beat_reg;
      rdo_line_reg  <= rd_line_reg;
      rdo_place_reg <= rd_place_reg;
    end
    if (rd_w_reg) begin
      rdo_w_place_reg <= rd_w_place_reg;
      rdo_strb_reg    <= rd_strb_reg;
      rdo_last_reg    <= rd_last_reg;
      rdo_addr_reg    <= rd_addr_reg;
    end
  end

endmodule
