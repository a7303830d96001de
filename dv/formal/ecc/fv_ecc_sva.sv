// Concurrent twins of the ECC proof, for simulation

module fv_ecc_sva (
    input logic clk,
    input logic positions_legal,
    input logic data_match_clean,
    input logic data_match_single,
    input logic clean_corrected,
    input logic clean_uncorrectable,
    input logic single_corrected,
    input logic single_uncorrectable,
    input logic double_corrected,
    input logic double_uncorrectable
);

  a_clean :
  assert property (@(posedge clk) data_match_clean && !clean_corrected && !clean_uncorrectable);

  a_single :
  assert property (@(posedge clk) positions_legal |-> data_match_single && single_corrected
                   && !single_uncorrectable);

  a_double :
  assert property (@(posedge clk) positions_legal |-> double_uncorrectable && !double_corrected);

endmodule

bind fv_ecc fv_ecc_sva u_fv_ecc_sva (
    .clk                 (clk),
    .positions_legal     (positions_legal),
    .data_match_clean    (clean_data == data),
    .data_match_single   (single_data == data),
    .clean_corrected     (clean_corrected),
    .clean_uncorrectable (clean_uncorrectable),
    .single_corrected    (single_corrected),
    .single_uncorrectable(single_uncorrectable),
    .double_corrected    (double_corrected),
    .double_uncorrectable(double_uncorrectable)
);
