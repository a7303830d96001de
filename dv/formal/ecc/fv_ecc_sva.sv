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
    input logic double_uncorrectable,
    input logic word_positions_legal,
    input logic word_clean_match,
    input logic word_single_match,
    input logic word_clean_ce,
    input logic word_clean_ue,
    input logic word_clean_mismatch,
    input logic word_single_ce,
    input logic word_single_ue,
    input logic word_single_mismatch,
    input logic word_double_ce,
    input logic word_double_ue,
    input logic word_double_mismatch,
    input logic word_moved_ce,
    input logic word_moved_ue,
    input logic word_moved_mismatch
);

  a_clean :
  assert property (@(posedge clk) data_match_clean && !clean_corrected && !clean_uncorrectable);

  a_single :
  assert property (@(posedge clk) positions_legal |-> data_match_single && single_corrected
                   && !single_uncorrectable);

  a_double :
  assert property (@(posedge clk) positions_legal |-> double_uncorrectable && !double_corrected);

  a_word_clean :
  assert property (@(posedge clk) word_clean_match && !word_clean_ce && !word_clean_ue
                   && !word_clean_mismatch);

  a_word_single :
  assert property (@(posedge clk) word_positions_legal |-> word_single_match && word_single_ce
                   && !word_single_ue && !word_single_mismatch);

  a_word_double :
  assert property (@(posedge clk) word_positions_legal |-> word_double_ue && !word_double_ce
                   && !word_double_mismatch);

  a_word_moved :
  assert property (@(posedge clk) word_positions_legal |-> word_moved_mismatch && !word_moved_ce
                   && !word_moved_ue);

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
    .double_uncorrectable(double_uncorrectable),
    .word_positions_legal(word_positions_legal),
    .word_clean_match    (word_clean_data == word && word_clean_syndrome == '0),
    .word_single_match   (word_single_data == word),
    .word_clean_ce       (word_clean_ce),
    .word_clean_ue       (word_clean_ue),
    .word_clean_mismatch (word_clean_mismatch),
    .word_single_ce      (word_single_ce),
    .word_single_ue      (word_single_ue),
    .word_single_mismatch(word_single_mismatch),
    .word_double_ce      (word_double_ce),
    .word_double_ue      (word_double_ue),
    .word_double_mismatch(word_double_mismatch),
    .word_moved_ce       (word_moved_ce),
    .word_moved_ue       (word_moved_ue),
    .word_moved_mismatch (word_moved_mismatch)
);
