// Tag RAM ports on the routed RAM block, for the tag-RAM unit testbench

`include "chx_defines.vh"

module chx_tag_ram (
    input  logic                    clk,
    input  logic                    rd_en,
    input  logic [ `CHX_BANK_W-1:0] rd_bank,
    input  logic [`CHX_INDEX_W-1:0] rd_index,
    output logic [  `CHX_RAM_W-1:0] rd_data,
    input  logic                    wr_en,
    input  logic [ `CHX_BANK_W-1:0] wr_bank,
    input  logic [`CHX_INDEX_W-1:0] wr_index,
    input  logic [  `CHX_RAM_W-1:0] wr_data
);

  // The testbench changes its inputs on the falling edge, where the block captures the write.
  // We clock the netlist a little later, so that the capture sees the new inputs as a register
  // launched on the rising edge would present them.
  logic block_clk;

  assign #(`CHX_GATES_CLOCK_LAG) block_clk = clk;

  chx_ram_block_netlist u_netlist (
      .clk            (block_clk),
      .rst_n          (1'b0),
      .tag_rd_en      (rd_en),
      .tag_rd_bank    (rd_bank),
      .tag_rd_index   (rd_index),
      .tag_rd_data    (rd_data),
      .tag_wr_en      (wr_en),
      .tag_wr_bank    (wr_bank),
      .tag_wr_index   (wr_index),
      .tag_wr_data    (wr_data),
      .fence          (1'b1),
      .s_dat_valid    (1'b0),
      .s_dat_data     ('0),
      .dbw_valid      (1'b0),
      .dbw_line       ('0),
      .dbw_beat       (1'b0),
      .dbw_gen        ('0),
      .dbw_take       ('0),
      .dbw_merge      ('0),
      .dbw_addr       ('0),
      .wrd_valid      (1'b0),
      .wrd_line       ('0),
      .wrd_beat       (1'b0),
      .wrd_gen        ('0),
      .wrd_strb       ('0),
      .wrd_last       (1'b0),
      .wrd_addr       ('0),
      .wq_valid       (),
      .wq_code        (),
      .wq_fold        (),
      .wq_strb        (),
      .wq_row_mismatch(),
      .wq_last        (),
      .wq_addr        (),
      .wp_valid       (1'b0),
      .wp_ce          ('0),
      .wp_ue          ('0),
      .wp_mismatch    ('0),
      .wp_syndrome    ('0),
      .wp_addr        ('0),
      .wp_beat        (1'b0),
      .r_push         (1'b0),
      .r_data         ('0),
      .md_valid       (1'b0),
      .md_slot        ('0),
      .md_beat        (1'b0),
      .md_addr        ('0),
      .md_data        (),
      .md_ce          (),
      .md_ue          (),
      .md_mismatch    (),
      .test_start     (1'b0),
      .test_double    (1'b0),
      .test_bit0      ('0),
      .test_bit1      ('0),
      .test_beat      (1'b0),
      .test_busy      (),
      .test_done      (),
      .ev_dce_valid   (),
      .ev_due_valid   (),
      .ev_d_mismatch  (),
      .ev_d_port      (),
      .ev_d_addr      (),
      .ev_d_beat      (),
      .ev_d_word      (),
      .ev_d_syndrome  (),
      .ev_dce_word    (),
      .ev_dce_syndrome(),
      .ev_dce_count   (),
      .ev_due_count   (),
      .fatal_data_ue  (),
      .fatal_data_addr()
  );

endmodule
