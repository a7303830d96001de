// Line-data buffer and read-data FIFO of one slice, held once beside the two cores. An s_dat
// beat is encoded at the port and waits in a delay line for its compared write command, which
// then takes three fixed stages: merge read, correct, merge and write. W commands read a stored
// beat for the W port buffer, and R beats wait in an eight-slot FIFO until their CompData command
// decodes them onto m_dat. Every word carries a Hsiao code with its line, beat and generation (or
// FIFO slot and lap) folded in as unstored bits, and every macro word its own row index.

`include "chx_defines.vh"

module chx_data_buf #(
    parameter SPARE_LINE = `CHX_NUM_TRK + `CHX_WBQ_DEPTH
) (
    input wire clk,
    input wire rst_n,
    input wire fence,

    // s_dat payload at the port
    input wire                   s_dat_valid,
    input wire [`CHX_DATA_W-1:0] s_dat_data,

    // compared buffer write command
    input wire                     dbw_valid,
    input wire [   `CHX_DBL_W-1:0] dbw_line,
    input wire                     dbw_beat,
    input wire [              1:0] dbw_gen,
    input wire [    `CHX_BE_W-1:0] dbw_take,
    input wire [`CHX_DB_WORDS-1:0] dbw_merge,
    input wire [  `CHX_LINE_W-1:0] dbw_addr,

    // compared W command
    input wire                   wrd_valid,
    input wire [ `CHX_DBL_W-1:0] wrd_line,
    input wire                   wrd_beat,
    input wire [            1:0] wrd_gen,
    input wire [  `CHX_BE_W-1:0] wrd_strb,
    input wire                   wrd_last,
    input wire [`CHX_LINE_W-1:0] wrd_addr,

    // W port-buffer push
    output wire                     wq_valid,
    output wire [ `CHX_DCODE_W-1:0] wq_code,
    output wire [   `CHX_DBL_W+2:0] wq_fold,
    output wire [    `CHX_BE_W-1:0] wq_strb,
    output wire [`CHX_DB_WORDS-1:0] wq_row_mismatch,
    output wire                     wq_last,
    output wire [  `CHX_LINE_W-1:0] wq_addr,

    // W port decoder results
    input wire                                 wp_valid,
    input wire [            `CHX_DB_WORDS-1:0] wp_ce,
    input wire [            `CHX_DB_WORDS-1:0] wp_ue,
    input wire [            `CHX_DB_WORDS-1:0] wp_mismatch,
    input wire [`CHX_DB_WORDS*`CHX_DCHK_W-1:0] wp_syndrome,
    input wire [              `CHX_LINE_W-1:0] wp_addr,
    input wire                                 wp_beat,

    // R payload at the port
    input wire                   r_push,
    input wire [`CHX_DATA_W-1:0] r_data,

    // compared CompData command
    input  wire                   md_valid,
    input  wire [ `CHX_RDF_W+1:0] md_slot,
    input  wire                   md_beat,
    input  wire [`CHX_LINE_W-1:0] md_addr,
    output wire [`CHX_DATA_W-1:0] md_data,
    output wire                   md_ce,
    output wire                   md_ue,
    output wire                   md_mismatch,

    // array test of the spare line
    input  wire       test_start,
    input  wire       test_double,
    input  wire [8:0] test_bit0,
    input  wire [8:0] test_bit1,
    input  wire       test_beat,
    output wire       test_busy,
    output wire       test_done,

    // events and fatal causes
    output wire                   ev_dce_valid,
    output wire                   ev_due_valid,
    output wire                   ev_d_mismatch,
    output wire [            1:0] ev_d_port,
    output wire [`CHX_LINE_W-1:0] ev_d_addr,
    output wire                   ev_d_beat,
    output wire [            1:0] ev_d_word,
    output wire [            7:0] ev_d_syndrome,
    output wire [            1:0] ev_dce_word,
    output wire [            7:0] ev_dce_syndrome,
    output wire [            2:0] ev_dce_count,
    output wire [            2:0] ev_due_count,
    output reg                    fatal_data_ue,
    output wire                   fatal_data_addr
);

  // Cycles from the compare cycle of a write command to its write, and from a W command to its
  // port-buffer push. The stages below are built for these values. Only the bound checker reads
  // them, so lint of the RTL alone sees them unused.
  /* verilator lint_off UNUSEDPARAM */
  localparam CHX_DB_WR_LAT = 3;
  localparam CHX_WRD_LAT = 2;
  /* verilator lint_on UNUSEDPARAM */

  localparam WORDS = `CHX_DB_WORDS;
  localparam WORD_W = 64;
  localparam CODE_WORD_W = WORD_W + `CHX_DCHK_W;
  localparam CHECKS_W = WORDS * `CHX_DCHK_W;
  localparam PLACE_W = `CHX_DBL_W + 3;
  localparam COLUMNS = 6;
  localparam COLUMN_W = 48;
  localparam MACRO_W = 64;
  localparam BANK_W = COLUMNS * MACRO_W;
  localparam [7:0] TEST_PATTERN = 8'hA5;
  localparam [`CHX_DBL_W-1:0] SPARE = SPARE_LINE[`CHX_DBL_W-1:0];

  genvar w;
  genvar n;
  integer                    i;

  // Reset sweep
  wire                       sweeping;
  wire    [  `CHX_DBL_W-1:0] sweep_row;
  wire    [`CHX_DCODE_W-1:0] poison_code0;
  wire    [`CHX_DCODE_W-1:0] poison_code1;
  wire    [`CHX_DCODE_W-1:0] poison_code_fifo;

  chx_data_sweep u_sweep (
      .clk          (clk),
      .rst_n        (rst_n),
      .sweep_reg    (sweeping),
      .sweep_row_reg(sweep_row),
      .poison_bank0 (poison_code0),
      .poison_bank1 (poison_code1),
      .poison_fifo  (poison_code_fifo)
  );

  // Command acceptance

  wire cmd_accept = rst_n & dbw_valid & ~fence;
  wire merge_accept = cmd_accept & (|dbw_merge);
  wire w_accept = rst_n & wrd_valid;
  wire read_collision = merge_accept & w_accept;

  // array test slots
  wire test_write_req;
  wire test_read_req;
  wire test_beat_sel;
  wire [`CHX_DCODE_W-1:0] test_flip;
  wire mrg_valid;
  wire test_write_grant = test_write_req & ~mrg_valid & ~sweeping;
  wire test_read_grant = test_read_req & ~merge_accept & ~w_accept;
  wire rdo_valid;
  wire rdo_test;

  chx_data_test u_test (
      .clk        (clk),
      .rst_n      (rst_n),
      .test_start (test_start),
      .test_double(test_double),
      .test_bit0  (test_bit0),
      .test_bit1  (test_bit1),
      .test_beat  (test_beat),
      .test_busy  (test_busy),
      .test_done  (test_done),
      .write_req  (test_write_req),
      .write_grant(test_write_grant),
      .read_req   (test_read_req),
      .read_grant (test_read_grant),
      .read_back  (rdo_valid & rdo_test),
      .beat       (test_beat_sel),
      .flip       (test_flip)
  );

  // Payload delay line and write stages 1 and 2

  wire [  `CHX_DBL_W-1:0] mrg_line;
  wire                    mrg_beat;
  wire [     PLACE_W-1:0] mrg_place;
  wire [   `CHX_BE_W-1:0] mrg_take;
  wire [       WORDS-1:0] mrg_merge;
  wire [ `CHX_LINE_W-1:0] mrg_addr;
  wire [`CHX_DCODE_W-1:0] mrg_code;

  chx_data_cmd u_cmd (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_dat_valid  (s_dat_valid),
      .s_dat_data   (s_dat_data),
      .cmd_accept   (cmd_accept),
      .dbw_line     (dbw_line),
      .dbw_beat     (dbw_beat),
      .dbw_gen      (dbw_gen),
      .dbw_take     (dbw_take),
      .dbw_merge    (dbw_merge),
      .dbw_addr     (dbw_addr),
      .mrg_valid_reg(mrg_valid),
      .mrg_line_reg (mrg_line),
      .mrg_beat_reg (mrg_beat),
      .mrg_place_reg(mrg_place),
      .mrg_take_reg (mrg_take),
      .mrg_merge_reg(mrg_merge),
      .mrg_addr_reg (mrg_addr),
      .mrg_code_reg (mrg_code)
  );

  // Write stage 2: the stored merge words are corrected by the buffer read decoders, which the
  // array test shares
  wire [`CHX_DCODE_W-1:0] buf_code;
  wire [ `CHX_DATA_W-1:0] buf_data;
  wire [    CHECKS_W-1:0] buf_syndrome;
  wire [       WORDS-1:0] buf_ce;
  wire [       WORDS-1:0] buf_ue;
  wire [       WORDS-1:0] buf_mismatch;
  wire [       WORDS-1:0] row_mismatch;
  wire [     PLACE_W-1:0] rdo_place;
  wire                    rdo_merge;

  chx_data_check u_buf_check (
      .code    (buf_code),
      .place   (rdo_place),
      .data    (buf_data),
      .syndrome(buf_syndrome),
      .ce      (buf_ce),
      .ue      (buf_ue),
      .mismatch(buf_mismatch)
  );

  // A merge can follow the first write of its beat by one or two cycles, when the macro still
  // returns the old word. Such words come from the write in stage 3 or the write of the last
  // edge instead, and the decoder's verdict on them is ignored.
  reg wr_valid_reg;
  reg wr_test_reg;
  reg [`CHX_DBL_W-1:0] wr_line_reg;
  reg [`CHX_DBL_W-1:0] wr_line_copy_reg;
  reg wr_beat_reg;
  reg [`CHX_DBL_W-1:0] wr_fold_line_reg;
  reg wr_fold_beat_reg;
  reg [1:0] wr_fold_gen_reg;
  wire [PLACE_W-1:0] wr_place = {wr_fold_gen_reg, wr_fold_beat_reg, wr_fold_line_reg};
  wire [WORDS-1:0] wr_word_enable;
  reg last_valid_reg;
  reg [PLACE_W-1:0] last_place_reg;
  reg [WORDS-1:0] last_enable_reg;
  reg [`CHX_DATA_W-1:0] last_data_reg;
  reg [`CHX_DATA_W-1:0] prev_data_reg;

  wire forward_stage = wr_valid_reg & ~wr_test_reg & (wr_place == mrg_place);
  wire forward_last = last_valid_reg & (last_place_reg == mrg_place);
  wire [WORDS-1:0] from_stage = {WORDS{forward_stage}} & wr_word_enable;
  wire [WORDS-1:0] from_last = {WORDS{forward_last}} & last_enable_reg & ~from_stage;

  wire [WORDS-1:0] merge_read = {WORDS{rdo_valid & rdo_merge}} & mrg_merge &
      ~from_stage & ~from_last;
  wire [WORDS-1:0] merge_ue = merge_read & buf_ue & ~row_mismatch;
  wire [WORDS-1:0] merge_mismatch = merge_read & (buf_mismatch | row_mismatch);

  // Write stage 3: merge, re-encode and write

  reg [`CHX_BE_W-1:0] wr_take_reg;
  reg [WORDS-1:0] wr_merge_reg;
  reg [WORDS-1:0] wr_keep_reg;
  reg [WORDS-1:0] wr_from_last_reg;
  reg [WORDS-1:0] wr_from_prev_reg;
  reg [`CHX_DATA_W-1:0] wr_new_data_reg;
  reg [CHECKS_W-1:0] wr_new_check_reg;
  reg [`CHX_DATA_W-1:0] wr_old_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_reg     <= 1'b0;
      wr_test_reg      <= 1'b0;
      wr_line_reg      <= {`CHX_DBL_W{1'b0}};
      wr_line_copy_reg <= {`CHX_DBL_W{1'b0}};
    end else begin
      wr_valid_reg <= mrg_valid | test_write_grant;
      wr_test_reg  <= test_write_grant;
    end
    if (rst_n && mrg_valid) begin
      wr_line_reg                                           <= mrg_line;
      wr_line_copy_reg                                      <= mrg_line;
      wr_beat_reg                                           <= mrg_beat;
      {wr_fold_gen_reg, wr_fold_beat_reg, wr_fold_line_reg} <= mrg_place;
      wr_take_reg                                           <= mrg_take;
      wr_merge_reg                                          <= mrg_merge;
      wr_keep_reg                                           <= ~(merge_ue | merge_mismatch);
      wr_from_last_reg                                      <= from_stage;
      wr_from_prev_reg                                      <= from_last;
      wr_old_data_reg                                       <= buf_data;
      for (i = 0; i < WORDS; i = i + 1) begin
        wr_new_data_reg[i*WORD_W+:WORD_W] <= mrg_code[i*CODE_WORD_W+:WORD_W];
        wr_new_check_reg[i*`CHX_DCHK_W+:`CHX_DCHK_W] <= mrg_code[i*CODE_WORD_W+WORD_W+:`CHX_DCHK_W];
      end
    end else if (rst_n && test_write_grant) begin
      wr_line_reg                                           <= SPARE;
      wr_line_copy_reg                                      <= SPARE;
      wr_beat_reg                                           <= test_beat_sel;
      {wr_fold_gen_reg, wr_fold_beat_reg, wr_fold_line_reg} <= {2'b00, test_beat_sel, SPARE};
      wr_take_reg                                           <= {`CHX_BE_W{1'b1}};
      wr_merge_reg                                          <= {WORDS{1'b1}};
      wr_keep_reg                                           <= {WORDS{1'b1}};
      wr_from_last_reg                                      <= {WORDS{1'b0}};
      wr_from_prev_reg                                      <= {WORDS{1'b0}};
      wr_new_data_reg                                       <= {(`CHX_DATA_W / 8) {TEST_PATTERN}};
    end
  end

  wire [ `CHX_DATA_W-1:0] wr_data;
  wire [`CHX_DCODE_W-1:0] wr_code;

  chx_data_merge u_merge (
      .take     (wr_take_reg),
      .merge    (wr_merge_reg),
      .new_data (wr_new_data_reg),
      .new_check(wr_new_check_reg),
      .old_data (wr_old_data_reg),
      .last_data(last_data_reg),
      .prev_data(prev_data_reg),
      .from_last(wr_from_last_reg),
      .from_prev(wr_from_prev_reg),
      .place    (wr_place),
      .data     (wr_data),
      .code     (wr_code)
  );

  generate
    for (w = 0; w < WORDS; w = w + 1) begin : g_wr_enable
      assign wr_word_enable[w] = (|wr_take_reg[w*8+:8]) & wr_keep_reg[w];
    end
  endgenerate

  // words of the last two write edges
  always @(posedge clk) begin
    if (!rst_n) begin
      last_valid_reg <= 1'b0;
    end else begin
      last_valid_reg <= wr_valid_reg & ~wr_test_reg;
    end
    if (wr_valid_reg) begin
      last_place_reg  <= wr_place;
      last_enable_reg <= wr_word_enable;
      last_data_reg   <= wr_data;
    end
    prev_data_reg <= last_data_reg;
  end

  // Write port. The sweep owns it after reset, and the array test flips its bits after the
  // encoder, so the stored word carries the chosen error.
  wire [`CHX_DCODE_W-1:0] wr_code_mask;

  generate
    for (w = 0; w < WORDS; w = w + 1) begin : g_wr_mask
      assign wr_code_mask[w*CODE_WORD_W+:CODE_WORD_W] = {CODE_WORD_W{wr_word_enable[w]}};
    end
  endgenerate

  wire [`CHX_DCODE_W-1:0] wr_bank_code = wr_code ^ (test_flip & {`CHX_DCODE_W{wr_test_reg}});
  wire [1:0] bank_wr_en = {2{sweeping}} | ({2{wr_valid_reg}} & {wr_beat_reg, ~wr_beat_reg});
  wire [`CHX_DBL_W-1:0] wr_row = sweeping ? sweep_row : wr_line_reg;
  wire [`CHX_DBL_W-1:0] wr_index = sweeping ? sweep_row : wr_fold_line_reg;
  wire [BANK_W-1:0] bank0_wr_data;
  wire [BANK_W-1:0] bank1_wr_data;
  wire [BANK_W-1:0] bank_wr_mask;

  generate
    for (n = 0; n < COLUMNS; n = n + 1) begin : g_wr_column
      wire [COLUMN_W-1:0] code0 = sweeping ? poison_code0[n*COLUMN_W+:COLUMN_W] :
          wr_bank_code[n*COLUMN_W+:COLUMN_W];
      wire [COLUMN_W-1:0] code1 = sweeping ? poison_code1[n*COLUMN_W+:COLUMN_W] :
          wr_bank_code[n*COLUMN_W+:COLUMN_W];
      wire [COLUMN_W-1:0] mask = {COLUMN_W{sweeping}} | wr_code_mask[n*COLUMN_W+:COLUMN_W];

      assign bank0_wr_data[n*MACRO_W+:MACRO_W] = {9'd0, wr_index, code0};
      assign bank1_wr_data[n*MACRO_W+:MACRO_W] = {9'd0, wr_index, code1};
      assign bank_wr_mask[n*MACRO_W+:MACRO_W]  = {16'hffff, mask};
    end
  endgenerate

  // Read port
  wire [            1:0] bank_rd_en;
  wire [ `CHX_DBL_W-1:0] rd_line;
  wire                   rdo_w;
  wire                   rdo_beat;
  wire [ `CHX_DBL_W-1:0] rdo_line;
  wire [    PLACE_W-1:0] rdo_w_place;
  wire [  `CHX_BE_W-1:0] rdo_strb;
  wire                   rdo_last;
  wire [`CHX_LINE_W-1:0] rdo_addr;

  chx_data_read #(
      .SPARE_LINE(SPARE_LINE)
  ) u_read (
      .clk            (clk),
      .rst_n          (rst_n),
      .merge_accept   (merge_accept),
      .dbw_line       (dbw_line),
      .dbw_beat       (dbw_beat),
      .dbw_gen        (dbw_gen),
      .w_accept       (w_accept),
      .wrd_line       (wrd_line),
      .wrd_beat       (wrd_beat),
      .wrd_gen        (wrd_gen),
      .wrd_strb       (wrd_strb),
      .wrd_last       (wrd_last),
      .wrd_addr       (wrd_addr),
      .test_grant     (test_read_grant),
      .test_beat      (test_beat_sel),
      .bank_rd_en     (bank_rd_en),
      .rd_line_reg    (rd_line),
      .rdo_valid_reg  (rdo_valid),
      .rdo_w_reg      (rdo_w),
      .rdo_merge_reg  (rdo_merge),
      .rdo_test_reg   (rdo_test),
      .rdo_beat_reg   (rdo_beat),
      .rdo_line_reg   (rdo_line),
      .rdo_place_reg  (rdo_place),
      .rdo_w_place_reg(rdo_w_place),
      .rdo_strb_reg   (rdo_strb),
      .rdo_last_reg   (rdo_last),
      .rdo_addr_reg   (rdo_addr)
  );

  // Banks: beat 0 and beat 1, six macros each

  wire [BANK_W-1:0] bank0_rd_data;
  wire [BANK_W-1:0] bank1_rd_data;

  chx_ram_rf_128x64 u_bank0_w0 (
      .clk    (clk),
      .rd_en  (bank_rd_en[0]),
      .rd_row (rd_line),
      .rd_data(bank0_rd_data[0+:64]),
      .wr_en  (bank_wr_en[0]),
      .wr_row (wr_row),
      .wr_data(bank0_wr_data[0+:64]),
      .wr_mask(bank_wr_mask[0+:64])
  );

  chx_ram_rf_128x64 u_bank0_w1 (
      .clk    (clk),
      .rd_en  (bank_rd_en[0]),
      .rd_row (rd_line),
      .rd_data(bank0_rd_data[64+:64]),
      .wr_en  (bank_wr_en[0]),
      .wr_row (wr_row),
      .wr_data(bank0_wr_data[64+:64]),
      .wr_mask(bank_wr_mask[64+:64])
  );

  chx_ram_rf_128x64 u_bank0_w2 (
      .clk    (clk),
      .rd_en  (bank_rd_en[0]),
      .rd_row (rd_line),
      .rd_data(bank0_rd_data[128+:64]),
      .wr_en  (bank_wr_en[0]),
      .wr_row (wr_row),
      .wr_data(bank0_wr_data[128+:64]),
      .wr_mask(bank_wr_mask[128+:64])
  );

  chx_ram_rf_128x64 u_bank0_w3 (
      .clk    (clk),
      .rd_en  (bank_rd_en[0]),
      .rd_row (rd_line),
      .rd_data(bank0_rd_data[192+:64]),
      .wr_en  (bank_wr_en[0]),
      .wr_row (wr_row),
      .wr_data(bank0_wr_data[192+:64]),
      .wr_mask(bank_wr_mask[192+:64])
  );

  chx_ram_rf_128x64 u_bank0_w4 (
      .clk    (clk),
      .rd_en  (bank_rd_en[0]),
      .rd_row (rd_line),
      .rd_data(bank0_rd_data[256+:64]),
      .wr_en  (bank_wr_en[0]),
      .wr_row (wr_row),
      .wr_data(bank0_wr_data[256+:64]),
      .wr_mask(bank_wr_mask[256+:64])
  );

  chx_ram_rf_128x64 u_bank0_w5 (
      .clk    (clk),
      .rd_en  (bank_rd_en[0]),
      .rd_row (rd_line),
      .rd_data(bank0_rd_data[320+:64]),
      .wr_en  (bank_wr_en[0]),
      .wr_row (wr_row),
      .wr_data(bank0_wr_data[320+:64]),
      .wr_mask(bank_wr_mask[320+:64])
  );

  chx_ram_rf_128x64 u_bank1_w0 (
      .clk    (clk),
      .rd_en  (bank_rd_en[1]),
      .rd_row (rd_line),
      .rd_data(bank1_rd_data[0+:64]),
      .wr_en  (bank_wr_en[1]),
      .wr_row (wr_row),
      .wr_data(bank1_wr_data[0+:64]),
      .wr_mask(bank_wr_mask[0+:64])
  );

  chx_ram_rf_128x64 u_bank1_w1 (
      .clk    (clk),
      .rd_en  (bank_rd_en[1]),
      .rd_row (rd_line),
      .rd_data(bank1_rd_data[64+:64]),
      .wr_en  (bank_wr_en[1]),
      .wr_row (wr_row),
      .wr_data(bank1_wr_data[64+:64]),
      .wr_mask(bank_wr_mask[64+:64])
  );

  chx_ram_rf_128x64 u_bank1_w2 (
      .clk    (clk),
      .rd_en  (bank_rd_en[1]),
      .rd_row (rd_line),
      .rd_data(bank1_rd_data[128+:64]),
      .wr_en  (bank_wr_en[1]),
      .wr_row (wr_row),
      .wr_data(bank1_wr_data[128+:64]),
      .wr_mask(bank_wr_mask[128+:64])
  );

  chx_ram_rf_128x64 u_bank1_w3 (
      .clk    (clk),
      .rd_en  (bank_rd_en[1]),
      .rd_row (rd_line),
      .rd_data(bank1_rd_data[192+:64]),
      .wr_en  (bank_wr_en[1]),
      .wr_row (wr_row),
      .wr_data(bank1_wr_data[192+:64]),
      .wr_mask(bank_wr_mask[192+:64])
  );

  chx_ram_rf_128x64 u_bank1_w4 (
      .clk    (clk),
      .rd_en  (bank_rd_en[1]),
      .rd_row (rd_line),
      .rd_data(bank1_rd_data[256+:64]),
      .wr_en  (bank_wr_en[1]),
      .wr_row (wr_row),
      .wr_data(bank1_wr_data[256+:64]),
      .wr_mask(bank_wr_mask[256+:64])
  );

  chx_ram_rf_128x64 u_bank1_w5 (
      .clk    (clk),
      .rd_en  (bank_rd_en[1]),
      .rd_row (rd_line),
      .rd_data(bank1_rd_data[320+:64]),
      .wr_en  (bank_wr_en[1]),
      .wr_row (wr_row),
      .wr_data(bank1_wr_data[320+:64]),
      .wr_mask(bank_wr_mask[320+:64])
  );

  wire [BANK_W-1:0] rd_bank_data = rdo_beat ? bank1_rd_data : bank0_rd_data;

  chx_data_rows u_rows (
      .bank_data   (rd_bank_data),
      .line        (rdo_line),
      .code        (buf_code),
      .row_mismatch(row_mismatch)
  );

  // W port-buffer push
  assign wq_valid = rdo_valid & rdo_w;
  assign wq_code = buf_code;
  assign wq_fold = rdo_w_place;
  assign wq_row_mismatch = row_mismatch;
  assign wq_strb = rdo_strb;
  assign wq_last = rdo_last;
  assign wq_addr = rdo_addr;

  // Read-data FIFO

  localparam SLOTS = 1 << `CHX_RDF_W;
  localparam PTR_W = `CHX_RDF_W + 2;

  // push pointer {lap, slot}, kept twice
  reg  [      PTR_W-1:0] fifo_push_ptr_reg;
  reg  [      PTR_W-1:0] fifo_push_ptr_copy_reg;
  reg                    r_in_reg;
  reg  [`CHX_DATA_W-1:0] r_in_data_reg;
  reg  [      PTR_W-1:0] r_in_place_reg;
  wire                   r_accept = rst_n & r_push & ~fence;

  function [PTR_W-1:0] ptr_next;
    input [PTR_W-1:0] ptr;
    begin
      ptr_next[`CHX_RDF_W-1:0] = ptr[`CHX_RDF_W-1:0] + 1'b1;
      // the lap counts in Gray order 00 01 11 10
      if (&ptr[`CHX_RDF_W-1:0]) ptr_next[PTR_W-1:`CHX_RDF_W] = {ptr[`CHX_RDF_W], ~ptr[PTR_W-1]};
      else ptr_next[PTR_W-1:`CHX_RDF_W] = ptr[PTR_W-1:`CHX_RDF_W];
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      fifo_push_ptr_reg      <= {PTR_W{1'b0}};
      fifo_push_ptr_copy_reg <= {PTR_W{1'b0}};
      r_in_reg               <= 1'b0;
    end else begin
      if (r_accept) begin
        fifo_push_ptr_reg      <= ptr_next(fifo_push_ptr_reg);
        fifo_push_ptr_copy_reg <= ptr_next(fifo_push_ptr_copy_reg);
      end
      r_in_reg <= r_accept;
    end
    if (r_accept) begin
      r_in_data_reg  <= r_data;
      r_in_place_reg <= fifo_push_ptr_reg;
    end
  end

  wire [`CHX_DCODE_W-1:0] fifo_in_code;
  reg  [`CHX_DCODE_W-1:0] fifo_mem_reg [0:SLOTS-1];

  always @(posedge clk) begin
    if (sweeping) begin
      fifo_mem_reg[sweep_row[`CHX_RDF_W-1:0]] <= poison_code_fifo;
    end else if (r_in_reg) begin
      fifo_mem_reg[r_in_place_reg[`CHX_RDF_W-1:0]] <= fifo_in_code;
    end
  end

  // Push encoder and CompData decoders, the latter in the compare cycle
  wire [CHECKS_W-1:0] md_syndrome;
  wire [WORDS-1:0] md_word_ce;
  wire [WORDS-1:0] md_word_ue;
  wire [WORDS-1:0] md_word_mismatch;

  chx_data_fifo_code u_fifo_code (
      .push_data    (r_in_data_reg),
      .push_place   (r_in_place_reg),
      .push_code    (fifo_in_code),
      .read_code    (fifo_mem_reg[md_slot[`CHX_RDF_W-1:0]]),
      .read_place   (md_slot),
      .read_data    (md_data),
      .read_syndrome(md_syndrome),
      .read_ce      (md_word_ce),
      .read_ue      (md_word_ue),
      .read_mismatch(md_word_mismatch)
  );

  assign md_ce = md_valid & (|md_word_ce);
  assign md_ue = md_valid & (|md_word_ue);
  assign md_mismatch = md_valid & (|md_word_mismatch);

  // Events and fatal causes

  wire [WORDS-1:0] test_words = {WORDS{rdo_test}};
  wire [WORDS-1:0] buf_event_ce = (merge_read | test_words) & buf_ce & ~row_mismatch;
  wire [WORDS-1:0] buf_event_ue = merge_ue | (test_words & buf_ue & ~row_mismatch);
  wire [WORDS-1:0] buf_event_mismatch = merge_mismatch |
      (test_words & (buf_mismatch | row_mismatch));

  chx_data_events u_events (
      .clk            (clk),
      .rst_n          (rst_n),
      .src_valid      ({md_valid, rdo_valid & (rdo_merge | rdo_test), wp_valid}),
      .src_ce         ({md_word_ce, buf_event_ce, wp_ce}),
      .src_ue         ({md_word_ue, buf_event_ue, wp_ue}),
      .src_mismatch   ({md_word_mismatch, buf_event_mismatch, wp_mismatch}),
      .src_syndrome   ({md_syndrome, buf_syndrome, wp_syndrome}),
      .src_port       ({2'd1, rdo_test ? 2'd3 : 2'd2, 2'd0}),
      .src_addr       ({md_addr, rdo_test ? {`CHX_LINE_W{1'b0}} : mrg_addr, wp_addr}),
      .src_beat       ({md_beat, rdo_place[`CHX_DBL_W], wp_beat}),
      .ev_dce_valid   (ev_dce_valid),
      .ev_due_valid   (ev_due_valid),
      .ev_d_mismatch  (ev_d_mismatch),
      .ev_d_port      (ev_d_port),
      .ev_d_addr      (ev_d_addr),
      .ev_d_beat      (ev_d_beat),
      .ev_d_word      (ev_d_word),
      .ev_d_syndrome  (ev_d_syndrome),
      .ev_dce_word    (ev_dce_word),
      .ev_dce_syndrome(ev_dce_syndrome),
      .ev_dce_count   (ev_dce_count),
      .ev_due_count   (ev_due_count)
  );

  wire w_row_mismatch = rdo_valid & rdo_w & (|row_mismatch);
  wire row_pair_differ = wr_line_reg != wr_line_copy_reg;

  // The pointer pair is compared straight onto the output, so a disagreement is fatal in the
  // cycle in which it appears.
  wire ptr_pair_differ = rst_n & (fifo_push_ptr_reg != fifo_push_ptr_copy_reg);
  reg  fatal_addr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fatal_data_ue  <= 1'b0;
      fatal_addr_reg <= 1'b0;
    end else begin
      fatal_data_ue <= (|merge_ue) | (wp_valid & (|wp_ue));
      fatal_addr_reg <= (|merge_mismatch) | (wp_valid & (|wp_mismatch)) | md_mismatch |
          w_row_mismatch | read_collision | row_pair_differ;
    end
  end

  assign fatal_data_addr = fatal_addr_reg | ptr_pair_differ;

endmodule
