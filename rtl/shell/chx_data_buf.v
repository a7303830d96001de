// Line-data buffer and read-data FIFO of one slice, held once beside the two cores. An s_dat
// beat is encoded at the port and waits in a delay line for its compared write command, which
// then takes three fixed stages: merge read, decode and merge, re-encode and write. W commands
// read a stored beat for the W port buffer, and R beats wait in an eight-slot FIFO until their
// CompData command decodes them onto m_dat. Every word carries a Hsiao code with its line, beat
// and generation (or FIFO slot and wrap bit) folded in as unstored bits.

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
    input wire                     dbw_gen,
    input wire [    `CHX_BE_W-1:0] dbw_take,
    input wire [`CHX_DB_WORDS-1:0] dbw_merge,
    input wire [  `CHX_LINE_W-1:0] dbw_addr,

    // compared W command
    input wire                   wrd_valid,
    input wire [ `CHX_DBL_W-1:0] wrd_line,
    input wire                   wrd_beat,
    input wire                   wrd_gen,
    input wire [  `CHX_BE_W-1:0] wrd_strb,
    input wire                   wrd_last,
    input wire [`CHX_LINE_W-1:0] wrd_addr,

    // W port-buffer push
    output wire                    wq_valid,
    output wire [`CHX_DCODE_W-1:0] wq_code,
    output wire [             8:0] wq_fold,
    output wire [   `CHX_BE_W-1:0] wq_strb,
    output wire                    wq_last,
    output wire [ `CHX_LINE_W-1:0] wq_addr,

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
    input  wire [   `CHX_RDF_W:0] md_slot,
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
    output reg                    fatal_data_ue,
    output reg                    fatal_data_addr
);

  // Cycles from the compare cycle of a write command to its write, and from a W command to its
  // port-buffer push. The stages below are built for these values. Only the bound checker reads
  // them, so lint of the RTL alone sees them unused.
  /* verilator lint_off UNUSEDPARAM */
  localparam CHX_DB_WR_LAT = 3;
  localparam CHX_WRD_LAT = 2;
  /* verilator lint_on UNUSEDPARAM */

  // port cycle of an s_dat beat to the compare cycle of its command
  localparam PAYLOAD_DELAY = `CHX_DBW_LAT + 2;

  localparam WORDS = `CHX_DB_WORDS;
  localparam WORD_W = 64;
  localparam CODE_WORD_W = WORD_W + `CHX_DCHK_W;
  localparam BYTES_PER_WORD = WORD_W / 8;
  localparam BANK_W = 5 * 64;
  localparam FOLD_W = 2 + `CHX_DBL_W;
  localparam [7:0] TEST_PATTERN = 8'hA5;
  localparam [`CHX_DBL_W-1:0] SPARE = SPARE_LINE;

  genvar w;
  integer                    i;

  // Payload delay line

  reg     [ `CHX_DATA_W-1:0] in_data_reg;
  wire    [`CHX_DCODE_W-1:0] in_code;
  reg     [`CHX_DCODE_W-1:0] payload_reg [0:PAYLOAD_DELAY-2];

  always @(posedge clk) begin
    if (s_dat_valid) begin
      in_data_reg <= s_dat_data;
    end
  end

  generate
    for (w = 0; w < WORDS; w = w + 1) begin : g_in_enc
      assign in_code[w*CODE_WORD_W+:WORD_W] = in_data_reg[w*WORD_W+:WORD_W];

      chx_ecc72_enc u_enc (
          .data (in_data_reg[w*WORD_W+:WORD_W]),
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

  // Command acceptance

  wire                    cmd_accept = rst_n & dbw_valid & ~fence;
  wire                    merge_accept = cmd_accept & (|dbw_merge);
  wire                    w_accept = rst_n & wrd_valid;
  wire                    read_collision = merge_accept & w_accept;

  // array test slots
  wire                    test_write_req;
  wire                    test_read_req;
  wire                    test_beat_sel;
  wire [`CHX_DCODE_W-1:0] test_flip;
  reg                     mrg_valid_reg;
  wire                    test_write_grant = test_write_req & ~mrg_valid_reg;
  wire                    test_read_grant = test_read_req & ~merge_accept & ~w_accept;
  reg                     rdo_valid_reg;
  reg                     rdo_test_reg;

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
      .read_back  (rdo_valid_reg & rdo_test_reg),
      .beat       (test_beat_sel),
      .flip       (test_flip)
  );

  // Write stage 1: merge read issued

  reg                    cmd_valid_reg;
  reg [  `CHX_DBL_W-1:0] cmd_line_reg;
  reg                    cmd_beat_reg;
  reg [      FOLD_W-1:0] cmd_fold_reg;
  reg [   `CHX_BE_W-1:0] cmd_take_reg;
  reg [       WORDS-1:0] cmd_merge_reg;
  reg [ `CHX_LINE_W-1:0] cmd_addr_reg;
  reg [`CHX_DCODE_W-1:0] cmd_code_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid_reg <= 1'b0;
    end else begin
      cmd_valid_reg <= cmd_accept;
    end
    if (cmd_accept) begin
      cmd_line_reg  <= dbw_line;
      cmd_beat_reg  <= dbw_beat;
      cmd_fold_reg  <= {dbw_gen, dbw_beat, dbw_line};
      cmd_take_reg  <= dbw_take;
      cmd_merge_reg <= dbw_merge;
      cmd_addr_reg  <= dbw_addr;
      cmd_code_reg  <= payload;
    end
  end

  // Write stage 2: decode and merge

  reg [  `CHX_DBL_W-1:0] mrg_line_reg;
  reg                    mrg_beat_reg;
  reg [      FOLD_W-1:0] mrg_fold_reg;
  reg [   `CHX_BE_W-1:0] mrg_take_reg;
  reg [       WORDS-1:0] mrg_merge_reg;
  reg [ `CHX_LINE_W-1:0] mrg_addr_reg;
  reg [`CHX_DCODE_W-1:0] mrg_code_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mrg_valid_reg <= 1'b0;
    end else begin
      mrg_valid_reg <= cmd_valid_reg;
    end
    if (cmd_valid_reg) begin
      mrg_line_reg  <= cmd_line_reg;
      mrg_beat_reg  <= cmd_beat_reg;
      mrg_fold_reg  <= cmd_fold_reg;
      mrg_take_reg  <= cmd_take_reg;
      mrg_merge_reg <= cmd_merge_reg;
      mrg_addr_reg  <= cmd_addr_reg;
      mrg_code_reg  <= cmd_code_reg;
    end
  end

  // buffer read decoders, shared by merges and the array test
  wire [`CHX_DCODE_W-1:0] buf_code;
  wire [`CHX_DATA_W-1:0] buf_data;
  wire [WORDS*`CHX_DCHK_W-1:0] buf_syndrome;
  wire [WORDS-1:0] buf_ce;
  wire [WORDS-1:0] buf_ue;
  wire [WORDS-1:0] buf_mismatch;
  reg [FOLD_W-1:0] rdo_fold_reg;
  reg rdo_merge_reg;

  chx_data_check u_buf_check (
      .code    (buf_code),
      .fold    (rdo_fold_reg),
      .data    (buf_data),
      .syndrome(buf_syndrome),
      .ce      (buf_ce),
      .ue      (buf_ue),
      .mismatch(buf_mismatch)
  );

  wire [WORDS-1:0] merge_read = {WORDS{rdo_valid_reg & rdo_merge_reg}} & mrg_merge_reg;
  wire [WORDS-1:0] merge_bad = merge_read & (buf_ue | buf_mismatch);
  wire [`CHX_DATA_W-1:0] merged_data;
  wire [WORDS-1:0] word_taken;

  generate
    for (w = 0; w < WORDS; w = w + 1) begin : g_merge
      wire [WORD_W-1:0] new_word = mrg_code_reg[w*CODE_WORD_W+:WORD_W];
      wire [WORD_W-1:0] old_word = buf_data[w*WORD_W+:WORD_W];
      wire [BYTES_PER_WORD-1:0] take = mrg_take_reg[w*BYTES_PER_WORD+:BYTES_PER_WORD];
      genvar b;
      for (b = 0; b < BYTES_PER_WORD; b = b + 1) begin : g_byte
        assign merged_data[w*WORD_W+b*8+:8] =
            (take[b] | ~mrg_merge_reg[w]) ? new_word[b*8+:8] : old_word[b*8+:8];
      end
      assign word_taken[w] = |take;
    end
  endgenerate

  // Write stage 3: re-encode and write

  reg                         wr_valid_reg;
  reg                         wr_test_reg;
  reg [       `CHX_DBL_W-1:0] wr_line_reg;
  reg                         wr_beat_reg;
  reg [       `CHX_DBL_W-1:0] wr_fold_line_reg;
  reg                         wr_fold_beat_reg;
  reg                         wr_fold_gen_reg;
  reg [            WORDS-1:0] wr_enable_reg;
  reg [            WORDS-1:0] wr_encode_reg;
  reg [      `CHX_DATA_W-1:0] wr_data_reg;
  reg [WORDS*`CHX_DCHK_W-1:0] wr_check_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_valid_reg <= 1'b0;
      wr_test_reg  <= 1'b0;
    end else begin
      wr_valid_reg <= mrg_valid_reg | test_write_grant;
      wr_test_reg  <= test_write_grant;
    end
    if (mrg_valid_reg) begin
      wr_line_reg <= mrg_line_reg;
      wr_beat_reg <= mrg_beat_reg;
      {wr_fold_gen_reg, wr_fold_beat_reg, wr_fold_line_reg} <= mrg_fold_reg;
      wr_enable_reg <= word_taken & ~merge_bad;
      wr_encode_reg <= mrg_merge_reg;
      wr_data_reg <= merged_data;
      for (i = 0; i < WORDS; i = i + 1) begin
        wr_check_reg[i*`CHX_DCHK_W+:`CHX_DCHK_W] <= mrg_code_reg[i*CODE_WORD_W+WORD_W+:`CHX_DCHK_W];
      end
    end else if (test_write_grant) begin
      wr_line_reg <= SPARE;
      wr_beat_reg <= test_beat_sel;
      {wr_fold_gen_reg, wr_fold_beat_reg, wr_fold_line_reg} <= {1'b0, test_beat_sel, SPARE};
      wr_enable_reg <= {WORDS{1'b1}};
      wr_encode_reg <= {WORDS{1'b1}};
      wr_data_reg <= {(`CHX_DATA_W / 8) {TEST_PATTERN}};
    end
  end

  wire [`CHX_DCODE_W-1:0] wr_code;
  wire [`CHX_DCODE_W-1:0] wr_code_mask;
  wire [FOLD_W-1:0] wr_fold = {wr_fold_gen_reg, wr_fold_beat_reg, wr_fold_line_reg};

  generate
    for (w = 0; w < WORDS; w = w + 1) begin : g_wr_enc
      wire [`CHX_DCHK_W-1:0] data_check;
      wire [`CHX_DCHK_W-1:0] fold_check;
      wire [1:0] word_index = w;

      chx_ecc72_enc u_enc (
          .data (wr_data_reg[w*WORD_W+:WORD_W]),
          .check(data_check)
      );

      chx_ecc72_fold u_fold (
          .fold ({word_index, wr_fold}),
          .check(fold_check)
      );

      assign wr_code[w*CODE_WORD_W+:CODE_WORD_W] = {
        fold_check ^ (wr_encode_reg[w] ? data_check : wr_check_reg[w*`CHX_DCHK_W+:`CHX_DCHK_W]),
        wr_data_reg[w*WORD_W+:WORD_W]
      };
      assign wr_code_mask[w*CODE_WORD_W+:CODE_WORD_W] = {CODE_WORD_W{wr_enable_reg[w]}};
    end
  endgenerate

  // Array test flips go in after the encoder, so the stored word carries the chosen error.
  wire [BANK_W-1:0] wr_bank_data = {
    {BANK_W - `CHX_DCODE_W{1'b0}}, wr_code ^ (test_flip & {`CHX_DCODE_W{wr_test_reg}})
  };
  wire [BANK_W-1:0] wr_bank_mask = {{BANK_W - `CHX_DCODE_W{1'b0}}, wr_code_mask};
  wire [1:0] bank_wr_en = {2{wr_valid_reg}} & {wr_beat_reg, ~wr_beat_reg};

  // Read port: merge reads, W reads and the array test read

  reg rd_valid_reg;
  reg rd_w_reg;
  reg rd_merge_reg;
  reg rd_test_reg;
  reg [`CHX_DBL_W-1:0] rd_line_reg;
  reg rd_beat_reg;
  reg [FOLD_W-1:0] rd_fold_reg;
  reg [FOLD_W-1:0] rd_w_fold_reg;
  reg [`CHX_BE_W-1:0] rd_strb_reg;
  reg rd_last_reg;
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
      rd_valid_reg <= merge_accept | w_accept | test_read_grant;
      rd_w_reg     <= w_accept;
      rd_merge_reg <= merge_accept;
      rd_test_reg  <= test_read_grant;
    end
    if (merge_accept) begin
      rd_line_reg <= dbw_line;
      rd_beat_reg <= dbw_beat;
      rd_fold_reg <= {dbw_gen, dbw_beat, dbw_line};
    end else if (w_accept) begin
      rd_line_reg <= wrd_line;
      rd_beat_reg <= wrd_beat;
      rd_fold_reg <= {wrd_gen, wrd_beat, wrd_line};
    end else if (test_read_grant) begin
      rd_line_reg <= SPARE;
      rd_beat_reg <= test_beat_sel;
      rd_fold_reg <= {1'b0, test_beat_sel, SPARE};
    end
    if (w_accept) begin
      rd_w_fold_reg <= {wrd_gen, wrd_beat, wrd_line};
      rd_strb_reg   <= wrd_strb;
      rd_last_reg   <= wrd_last;
      rd_addr_reg   <= wrd_addr;
    end
  end

  wire [            1:0] bank_rd_en = {2{rd_valid_reg}} & {rd_beat_reg, ~rd_beat_reg};

  // read data stage
  reg                    rdo_w_reg;
  reg                    rdo_beat_reg;
  reg  [     FOLD_W-1:0] rdo_w_fold_reg;
  reg  [  `CHX_BE_W-1:0] rdo_strb_reg;
  reg                    rdo_last_reg;
  reg  [`CHX_LINE_W-1:0] rdo_addr_reg;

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
      rdo_beat_reg <= rd_beat_reg;
      rdo_fold_reg <= rd_fold_reg;
    end
    if (rd_w_reg) begin
      rdo_w_fold_reg <= rd_w_fold_reg;
      rdo_strb_reg   <= rd_strb_reg;
      rdo_last_reg   <= rd_last_reg;
      rdo_addr_reg   <= rd_addr_reg;
    end
  end

  // Banks: beat 0 and beat 1, five macros each

  wire [BANK_W-1:0] bank0_rd_data;
  wire [BANK_W-1:0] bank1_rd_data;

  chx_ram_rf_128x64 u_bank0_w0 (
      .clk    (clk),
      .rd_en  (bank_rd_en[0]),
      .rd_row (rd_line_reg),
      .rd_data(bank0_rd_data[0+:64]),
      .wr_en  (bank_wr_en[0]),
      .wr_row (wr_line_reg),
      .wr_data(wr_bank_data[0+:64]),
      .wr_mask(wr_bank_mask[0+:64])
  );

  chx_ram_rf_128x64 u_bank0_w1 (
      .clk    (clk),
      .rd_en  (bank_rd_en[0]),
      .rd_row (rd_line_reg),
      .rd_data(bank0_rd_data[64+:64]),
      .wr_en  (bank_wr_en[0]),
      .wr_row (wr_line_reg),
      .wr_data(wr_bank_data[64+:64]),
      .wr_mask(wr_bank_mask[64+:64])
  );

  chx_ram_rf_128x64 u_bank0_w2 (
      .clk    (clk),
      .rd_en  (bank_rd_en[0]),
      .rd_row (rd_line_reg),
      .rd_data(bank0_rd_data[128+:64]),
      .wr_en  (bank_wr_en[0]),
      .wr_row (wr_line_reg),
      .wr_data(wr_bank_data[128+:64]),
      .wr_mask(wr_bank_mask[128+:64])
  );

  chx_ram_rf_128x64 u_bank0_w3 (
      .clk    (clk),
      .rd_en  (bank_rd_en[0]),
      .rd_row (rd_line_reg),
      .rd_data(bank0_rd_data[192+:64]),
      .wr_en  (bank_wr_en[0]),
      .wr_row (wr_line_reg),
      .wr_data(wr_bank_data[192+:64]),
      .wr_mask(wr_bank_mask[192+:64])
  );

  chx_ram_rf_128x64 u_bank0_w4 (
      .clk    (clk),
      .rd_en  (bank_rd_en[0]),
      .rd_row (rd_line_reg),
      .rd_data(bank0_rd_data[256+:64]),
      .wr_en  (bank_wr_en[0]),
      .wr_row (wr_line_reg),
      .wr_data(wr_bank_data[256+:64]),
      .wr_mask(wr_bank_mask[256+:64])
  );

  chx_ram_rf_128x64 u_bank1_w0 (
      .clk    (clk),
      .rd_en  (bank_rd_en[1]),
      .rd_row (rd_line_reg),
      .rd_data(bank1_rd_data[0+:64]),
      .wr_en  (bank_wr_en[1]),
      .wr_row (wr_line_reg),
      .wr_data(wr_bank_data[0+:64]),
      .wr_mask(wr_bank_mask[0+:64])
  );

  chx_ram_rf_128x64 u_bank1_w1 (
      .clk    (clk),
      .rd_en  (bank_rd_en[1]),
      .rd_row (rd_line_reg),
      .rd_data(bank1_rd_data[64+:64]),
      .wr_en  (bank_wr_en[1]),
      .wr_row (wr_line_reg),
      .wr_data(wr_bank_data[64+:64]),
      .wr_mask(wr_bank_mask[64+:64])
  );

  chx_ram_rf_128x64 u_bank1_w2 (
      .clk    (clk),
      .rd_en  (bank_rd_en[1]),
      .rd_row (rd_line_reg),
      .rd_data(bank1_rd_data[128+:64]),
      .wr_en  (bank_wr_en[1]),
      .wr_row (wr_line_reg),
      .wr_data(wr_bank_data[128+:64]),
      .wr_mask(wr_bank_mask[128+:64])
  );

  chx_ram_rf_128x64 u_bank1_w3 (
      .clk    (clk),
      .rd_en  (bank_rd_en[1]),
      .rd_row (rd_line_reg),
      .rd_data(bank1_rd_data[192+:64]),
      .wr_en  (bank_wr_en[1]),
      .wr_row (wr_line_reg),
      .wr_data(wr_bank_data[192+:64]),
      .wr_mask(wr_bank_mask[192+:64])
  );

  chx_ram_rf_128x64 u_bank1_w4 (
      .clk    (clk),
      .rd_en  (bank_rd_en[1]),
      .rd_row (rd_line_reg),
      .rd_data(bank1_rd_data[256+:64]),
      .wr_en  (bank_wr_en[1]),
      .wr_row (wr_line_reg),
      .wr_data(wr_bank_data[256+:64]),
      .wr_mask(wr_bank_mask[256+:64])
  );

  wire [BANK_W-1:0] rd_bank_data = rdo_beat_reg ? bank1_rd_data : bank0_rd_data;
  wire unused_bank_bits = ^rd_bank_data[BANK_W-1:`CHX_DCODE_W];

  assign buf_code = rd_bank_data[`CHX_DCODE_W-1:0];

  // W port-buffer push
  assign wq_valid = rdo_valid_reg & rdo_w_reg;
  assign wq_code  = buf_code;
  assign wq_fold  = rdo_w_fold_reg;
  assign wq_strb  = rdo_strb_reg;
  assign wq_last  = rdo_last_reg;
  assign wq_addr  = rdo_addr_reg;

  // Read-data FIFO

  localparam SLOTS = 1 << `CHX_RDF_W;

  reg                     fifo_in_valid_reg;
  reg  [ `CHX_DATA_W-1:0] fifo_in_data_reg;
  reg  [    `CHX_RDF_W:0] fifo_push_ptr_reg;
  reg  [    `CHX_RDF_W:0] fifo_push_ptr_copy_reg;
  reg  [`CHX_DCODE_W-1:0] fifo_mem_reg           [0:SLOTS-1];
  wire [`CHX_DCODE_W-1:0] fifo_in_code;

  always @(posedge clk) begin
    if (!rst_n) begin
      fifo_in_valid_reg <= 1'b0;
    end else begin
      fifo_in_valid_reg <= r_push & ~fence;
    end
    if (r_push) begin
      fifo_in_data_reg <= r_data;
    end
  end

  // The fold takes the pointer copy and the slot the main pointer, so a slip of either one is
  // seen at the read as well as by the pointer compare.
  wire [FOLD_W-1:0] fifo_in_fold = {
    fifo_push_ptr_copy_reg[`CHX_RDF_W],
    {FOLD_W - 1 - `CHX_RDF_W{1'b0}},
    fifo_push_ptr_copy_reg[`CHX_RDF_W-1:0]
  };

  generate
    for (w = 0; w < WORDS; w = w + 1) begin : g_fifo_enc
      wire [`CHX_DCHK_W-1:0] data_check;
      wire [`CHX_DCHK_W-1:0] fold_check;
      wire [1:0] word_index = w;

      chx_ecc72_enc u_enc (
          .data (fifo_in_data_reg[w*WORD_W+:WORD_W]),
          .check(data_check)
      );

      chx_ecc72_fold u_fold (
          .fold ({word_index, fifo_in_fold}),
          .check(fold_check)
      );

      assign fifo_in_code[w*CODE_WORD_W+:CODE_WORD_W] = {
        data_check ^ fold_check, fifo_in_data_reg[w*WORD_W+:WORD_W]
      };
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      fifo_push_ptr_reg      <= {(`CHX_RDF_W + 1) {1'b0}};
      fifo_push_ptr_copy_reg <= {(`CHX_RDF_W + 1) {1'b0}};
    end else if (fifo_in_valid_reg) begin
      fifo_push_ptr_reg      <= fifo_push_ptr_reg + 1'b1;
      fifo_push_ptr_copy_reg <= fifo_push_ptr_copy_reg + 1'b1;
    end
    if (fifo_in_valid_reg) begin
      fifo_mem_reg[fifo_push_ptr_reg[`CHX_RDF_W-1:0]] <= fifo_in_code;
    end
  end

  // CompData read, decoded in the compare cycle
  wire [WORDS*`CHX_DCHK_W-1:0] md_syndrome;
  wire [WORDS-1:0] md_word_ce;
  wire [WORDS-1:0] md_word_ue;
  wire [WORDS-1:0] md_word_mismatch;

  chx_data_check u_md_check (
      .code    (fifo_mem_reg[md_slot[`CHX_RDF_W-1:0]]),
      .fold    ({md_slot[`CHX_RDF_W], {FOLD_W - 1 - `CHX_RDF_W{1'b0}}, md_slot[`CHX_RDF_W-1:0]}),
      .data    (md_data),
      .syndrome(md_syndrome),
      .ce      (md_word_ce),
      .ue      (md_word_ue),
      .mismatch(md_word_mismatch)
  );

  assign md_ce = md_valid & (|md_word_ce);
  assign md_ue = md_valid & (|md_word_ue);
  assign md_mismatch = md_valid & (|md_word_mismatch);

  // Events and fatal causes

  wire [WORDS-1:0] buf_word_sel = rdo_test_reg ? {WORDS{1'b1}} : merge_read;

  chx_data_events u_events (
      .clk          (clk),
      .rst_n        (rst_n),
      .wp_valid     (wp_valid),
      .wp_ce        (wp_ce),
      .wp_ue        (wp_ue),
      .wp_mismatch  (wp_mismatch),
      .wp_syndrome  (wp_syndrome),
      .wp_addr      (wp_addr),
      .wp_beat      (wp_beat),
      .md_valid     (md_valid),
      .md_ce        (md_word_ce),
      .md_ue        (md_word_ue),
      .md_mismatch  (md_word_mismatch),
      .md_syndrome  (md_syndrome),
      .md_addr      (md_addr),
      .md_beat      (md_beat),
      .bf_valid     (rdo_valid_reg & (rdo_merge_reg | rdo_test_reg)),
      .bf_test      (rdo_test_reg),
      .bf_ce        (buf_ce & buf_word_sel),
      .bf_ue        (buf_ue & buf_word_sel),
      .bf_mismatch  (buf_mismatch & buf_word_sel),
      .bf_syndrome  (buf_syndrome),
      .bf_addr      (mrg_addr_reg),
      .bf_beat      (rdo_fold_reg[`CHX_DBL_W]),
      .ev_dce_valid (ev_dce_valid),
      .ev_due_valid (ev_due_valid),
      .ev_d_mismatch(ev_d_mismatch),
      .ev_d_port    (ev_d_port),
      .ev_d_addr    (ev_d_addr),
      .ev_d_beat    (ev_d_beat),
      .ev_d_word    (ev_d_word),
      .ev_d_syndrome(ev_d_syndrome)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      fatal_data_ue   <= 1'b0;
      fatal_data_addr <= 1'b0;
    end else begin
      fatal_data_ue <= (|(merge_read & buf_ue)) | (wp_valid & (|wp_ue));
      fatal_data_addr <= (|(merge_read & buf_mismatch)) | (wp_valid & (|wp_mismatch)) |
          md_mismatch | read_collision | (fifo_push_ptr_reg != fifo_push_ptr_copy_reg);
    end
  end

endmodule
