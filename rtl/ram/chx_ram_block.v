// RAM block of one slice: the tag RAM and the line-data buffer with its read-data FIFO, laid out
// as one unit. The compared tag-RAM write (bank, index and data) is captured on the falling edge
// ahead of the macros, so it reaches them half a cycle after the launching register instead of a
// hold time after the macros' own late clock. The write enable and the read request come straight
// from their sources, as the read is picked late in stage I.

`include "chx_defines.vh"

module chx_ram_block #(
    parameter SPARE_LINE = `CHX_NUM_TRK + `CHX_WBQ_DEPTH
) (
    input wire clk,
    input wire rst_n,

    // tag RAM read, from the main core's issue stage
    input  wire                    tag_rd_en,
    input  wire [ `CHX_BANK_W-1:0] tag_rd_bank,
    input  wire [`CHX_INDEX_W-1:0] tag_rd_index,
    output wire [  `CHX_RAM_W-1:0] tag_rd_data,

    // compared tag RAM write
    input wire                    tag_wr_en,
    input wire [ `CHX_BANK_W-1:0] tag_wr_bank,
    input wire [`CHX_INDEX_W-1:0] tag_wr_index,
    input wire [  `CHX_RAM_W-1:0] tag_wr_data,

    // line-data buffer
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
    output wire                   fatal_data_ue,
    output wire                   fatal_data_addr
);

  // Falling-edge capture of the tag RAM write
  reg [ `CHX_BANK_W-1:0] tag_wr_bank_reg;
  reg [`CHX_INDEX_W-1:0] tag_wr_index_reg;
  reg [  `CHX_RAM_W-1:0] tag_wr_data_reg;

  always @(negedge clk) begin
    tag_wr_bank_reg  <= tag_wr_bank;
    tag_wr_index_reg <= tag_wr_index;
    tag_wr_data_reg  <= tag_wr_data;
  end

  // Tag RAM
  chx_tag_ram u_tag_ram (
      .clk     (clk),
      .rd_en   (tag_rd_en),
      .rd_bank (tag_rd_bank),
      .rd_index(tag_rd_index),
      .rd_data (tag_rd_data),
      .wr_en   (tag_wr_en),
      .wr_bank (tag_wr_bank_reg),
      .wr_index(tag_wr_index_reg),
      .wr_data (tag_wr_data_reg)
  );

  // Line-data buffer and read-data FIFO
  chx_data_buf #(
      .SPARE_LINE(SPARE_LINE)
  ) u_data_buf (
      .clk            (clk),
      .rst_n          (rst_n),
      .fence          (fence),
      .s_dat_valid    (s_dat_valid),
      .s_dat_data     (s_dat_data),
      .dbw_valid      (dbw_valid),
      .dbw_line       (dbw_line),
      .dbw_beat       (dbw_beat),
      .dbw_gen        (dbw_gen),
      .dbw_take       (dbw_take),
      .dbw_merge      (dbw_merge),
      .dbw_addr       (dbw_addr),
      .wrd_valid      (wrd_valid),
      .wrd_line       (wrd_line),
      .wrd_beat       (wrd_beat),
      .wrd_gen        (wrd_gen),
      .wrd_strb       (wrd_strb),
      .wrd_last       (wrd_last),
      .wrd_addr       (wrd_addr),
      .wq_valid       (wq_valid),
      .wq_code        (wq_code),
      .wq_fold        (wq_fold),
      .wq_strb        (wq_strb),
      .wq_row_mismatch(wq_row_mismatch),
      .wq_last        (wq_last),
      .wq_addr        (wq_addr),
      .wp_valid       (wp_valid),
      .wp_ce          (wp_ce),
      .wp_ue          (wp_ue),
      .wp_mismatch    (wp_mismatch),
      .wp_syndrome    (wp_syndrome),
      .wp_addr        (wp_addr),
      .wp_beat        (wp_beat),
      .r_push         (r_push),
      .r_data         (r_data),
      .md_valid       (md_valid),
      .md_slot        (md_slot),
      .md_beat        (md_beat),
      .md_addr        (md_addr),
      .md_data        (md_data),
      .md_ce          (md_ce),
      .md_ue          (md_ue),
      .md_mismatch    (md_mismatch),
      .test_start     (test_start),
      .test_double    (test_double),
      .test_bit0      (test_bit0),
      .test_bit1      (test_bit1),
      .test_beat      (test_beat),
      .test_busy      (test_busy),
      .test_done      (test_done),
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
      .ev_due_count   (ev_due_count),
      .fatal_data_ue  (fatal_data_ue),
      .fatal_data_addr(fatal_data_addr)
  );

endmodule
