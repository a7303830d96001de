// Front of the line-data buffer's write path. An s_dat beat is encoded at the port and waits in a
// shift register for its compared write command. The command and its payload then pass write
// stage 1, where a merge reads the macros, and stage 2, where the merge words are corrected.

`include "chx_defines.vh"

module chx_data_cmd (
    input wire clk,
    input wire rst_n,

    input wire                   s_dat_valid,
    input wire [`CHX_DATA_W-1:0] s_dat_data,

    input wire                     cmd_accept,
    input wire [   `CHX_DBL_W-1:0] dbw_line,
    input wire                     dbw_beat,
    input wire [              1:0] dbw_gen,
    input wire [    `CHX_BE_W-1:0] dbw_take,
    input wire [`CHX_DB_WORDS-1:0] dbw_merge,
    input wire [  `CHX_LINE_W-1:0] dbw_addr,

    output reg                     mrg_valid_reg,
    output reg [   `CHX_DBL_W-1:0] mrg_line_reg,
    output reg                     mrg_beat_reg,
    output reg [   `CHX_DBL_W+2:0] mrg_place_reg,
    output reg [    `CHX_BE_W-1:0] mrg_take_reg,
    output reg [`CHX_DB_WORDS-1:0] mrg_merge_reg,
    output reg [  `CHX_LINE_W-1:0] mrg_addr_reg,
    output reg [ `CHX_DCODE_W-1:0] mrg_code_reg
);

  // port cycle of an s_dat beat to the compare cycle of its command
  localparam PAYLOAD_DELAY = `CHX_DBW_LAT + 2;

  localparam WORDS = `CHX_DB_WORDS;
  localparam WORD_W = 64;
  localparam CODE_WORD_W = WORD_W + `CHX_DCHK_W;
  localparam PLACE_W = `CHX_DBL_W + 3;

  genvar w;
  integer i;

  // Payload delay line

  reg [`CHX_DATA_W-1:0] sdat_in_reg;
  wire [`CHX_DCODE_W-1:0] in_code;
  reg [`CHX_DCODE_W-1:0] payload_reg[0:PAYLOAD_DELAY-2];

  always @(posedge clk) begin
    if (s_dat_valid) begin
      sdat_in_reg <= s_dat_data;
    end
  end

  generate
    for (w = 0; w < WORDS; w = w + 1) begin : g_in_enc
      assign in_code[w*CODE_WORD_W+:WORD_W] = sdat_in_reg[w*WORD_W+:WORD_W];

      chx_ecc72_enc u_enc (
          .data (sdat_in_reg[w*WORD_W+:WORD_W]),
          .check(in_code[w*CODE_WORD_W+WORD_W+:`CHX_DCHK_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    payload_reg[0] <= in_code;
    for (i = 1; i < PAYLOAD_DELAY - 1; i = i + 1) begin
      payload_reg[i] <= payload_reg[i-1];
    end
  end

  wire [`CHX_DCODE_W-1:0] payload = payload_reg[PAYLOAD_DELAY-2];

  // Write stage 1

  reg                     cmd_valid_reg;
  reg  [  `CHX_DBL_W-1:0] cmd_line_reg;
  reg                     cmd_beat_reg;
  reg  [     PLACE_W-1:0] cmd_place_reg;
  reg  [   `CHX_BE_W-1:0] cmd_take_reg;
  reg  [       WORDS-1:0] cmd_merge_reg;
  reg  [ `CHX_LINE_W-1:0] cmd_addr_reg;
  reg  [`CHX_DCODE_W-1:0] cmd_code_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid_reg <= 1'b0;
    end else begin
      cmd_valid_reg <= cmd_accept;
    end
    if (cmd_accept) begin
      cmd_line_reg  <= dbw_line;
      cmd_beat_reg  <= dbw_beat;
      cmd_place_reg <= {dbw_gen, dbw_beat, dbw_line};
      cmd_take_reg  <= dbw_take;
      cmd_merge_reg <= dbw_merge;
      cmd_addr_reg  <= dbw_addr;
      cmd_code_reg  <= payload;
    end
  end

  // Write stage 2

  always @(posedge clk) begin
    if (!rst_n) begin
      mrg_valid_reg <= 1'b0;
    end else begin
      mrg_valid_reg <= cmd_valid_reg;
    end
    if (cmd_valid_reg) begin
      mrg_line_reg  <= cmd_line_reg;
      mrg_beat_reg  <= cmd_beat_reg;
      mrg_place_reg <= cmd_place_reg;
      mrg_take_reg  <= cmd_take_reg;
      mrg_merge_reg <= cmd_merge_reg;
      mrg_addr_reg  <= cmd_addr_reg;
      mrg_code_reg  <= cmd_code_reg;
    end
  end

endmodule
