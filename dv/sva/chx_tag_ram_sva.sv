// Bound checkers for the tag RAM

`include "chx_defines.vh"

module chx_tag_ram_sva (
    input logic                    clk,
    input logic                    rd_en,
    input logic [ `CHX_BANK_W-1:0] rd_bank,
    input logic                    wr_en,
    input logic [ `CHX_BANK_W-1:0] wr_bank,
    input logic [  `CHX_RAM_W-1:0] wr_data,
    input logic [`CHX_INDEX_W-1:0] wr_index
);

  // One access per bank and cycle
  a_bank_conflict :
  assert property (@(posedge clk) rd_en && wr_en |-> rd_bank != wr_bank);

  // Every macro word carries the set index of its row
  a_write_set_index :
  assert property (@(posedge clk)
                   wr_en |-> wr_data[`CHX_RAM_M0_SET] == {wr_index, wr_bank} &&
                   wr_data[`CHX_RAM_M1_SET] == {wr_index, wr_bank} &&
                   wr_data[`CHX_RAM_M2_SET] == {wr_index, wr_bank});

endmodule

bind chx_tag_ram chx_tag_ram_sva u_tag_ram_sva (
    .clk     (clk),
    .rd_en   (rd_en),
    .rd_bank (rd_bank),
    .wr_en   (wr_en),
    .wr_bank (wr_bank),
    .wr_data (wr_data),
    .wr_index(wr_index)
);
