// ECC proof harness: each code's encoder, and decoders on a clean, a single-error and a
// double-error word, plus a line-data word read with one folded bit different

`include "chx_defines.vh"
`include "chx_hsiao72.vh"

module fv_ecc (
    input wire                    clk,
    input wire [  `CHX_DIR_W-1:0] data,
    input wire [             5:0] first_bit,
    input wire [             5:0] second_bit,
    input wire [`CHX_DWORD_W-1:0] word,
    input wire [`CHX_DFOLD_W-1:0] word_fold,
    input wire [             6:0] word_first_bit,
    input wire [             6:0] word_second_bit,
    input wire [             3:0] fold_bit
);

  wire [`CHX_ECC_W-1:0] check;

  chx_ecc_enc u_enc (
      .data (data),
      .check(check)
  );

  // error patterns
  wire [`CHX_CW_W-1:0] clean = {check, data};
  wire [`CHX_CW_W-1:0] first_mask = {{(`CHX_CW_W - 1) {1'b0}}, 1'b1} << first_bit;
  wire [`CHX_CW_W-1:0] second_mask = {{(`CHX_CW_W - 1) {1'b0}}, 1'b1} << second_bit;
  wire                 positions_legal = (first_bit < `CHX_CW_W) && (second_bit < `CHX_CW_W)
                                       && (first_bit != second_bit);

  wire [`CHX_DIR_W-1:0] clean_data;
  wire [`CHX_DIR_W-1:0] single_data;
  wire [`CHX_DIR_W-1:0] double_data;
  wire [`CHX_ECC_W-1:0] clean_syndrome;
  wire [`CHX_ECC_W-1:0] single_syndrome;
  wire [`CHX_ECC_W-1:0] double_syndrome;
  wire                  clean_corrected;
  wire                  single_corrected;
  wire                  double_corrected;
  wire                  clean_uncorrectable;
  wire                  single_uncorrectable;
  wire                  double_uncorrectable;

  chx_ecc_dec u_clean (
      .codeword     (clean),
      .data         (clean_data),
      .syndrome     (clean_syndrome),
      .corrected    (clean_corrected),
      .uncorrectable(clean_uncorrectable)
  );

  chx_ecc_dec u_single (
      .codeword     (clean ^ first_mask),
      .data         (single_data),
      .syndrome     (single_syndrome),
      .corrected    (single_corrected),
      .uncorrectable(single_uncorrectable)
  );

  chx_ecc_dec u_double (
      .codeword     (clean ^ first_mask ^ second_mask),
      .data         (double_data),
      .syndrome     (double_syndrome),
      .corrected    (double_corrected),
      .uncorrectable(double_uncorrectable)
  );

  // line-data code
  localparam WORD_CW_W = `CHX_DWORD_W + `CHX_DCHK_W;

  wire [ `CHX_DCHK_W-1:0] word_data_check;
  wire [ `CHX_DCHK_W-1:0] word_fold_check;

  chx_ecc72_enc u_word_enc (
      .data (word),
      .check(word_data_check)
  );

  chx_ecc72_fold u_word_fold (
      .fold (word_fold),
      .check(word_fold_check)
  );

  wire [    WORD_CW_W-1:0] word_clean = {word_data_check ^ word_fold_check, word};
  wire [    WORD_CW_W-1:0] word_first_mask = {{(WORD_CW_W - 1) {1'b0}}, 1'b1} << word_first_bit;
  wire [    WORD_CW_W-1:0] word_second_mask = {{(WORD_CW_W - 1) {1'b0}}, 1'b1} << word_second_bit;
  wire [    WORD_CW_W-1:0] word_single = word_clean ^ word_first_mask;
  wire [    WORD_CW_W-1:0] word_double = word_clean ^ word_first_mask ^ word_second_mask;
  wire [`CHX_DFOLD_W-1:0] other_fold = word_fold ^ ({{(`CHX_DFOLD_W - 1) {1'b0}}, 1'b1} << fold_bit);
  wire                    word_positions_legal = (word_first_bit < WORD_CW_W)
                                               && (word_second_bit < WORD_CW_W)
                                               && (word_first_bit != word_second_bit)
                                               && (fold_bit < `CHX_DFOLD_W);

  wire [`CHX_DWORD_W-1:0] word_clean_data;
  wire [`CHX_DWORD_W-1:0] word_single_data;
  wire [`CHX_DWORD_W-1:0] word_double_data;
  wire [`CHX_DWORD_W-1:0] word_moved_data;
  wire [ `CHX_DCHK_W-1:0] word_clean_syndrome;
  wire [ `CHX_DCHK_W-1:0] word_single_syndrome;
  wire [ `CHX_DCHK_W-1:0] word_double_syndrome;
  wire [ `CHX_DCHK_W-1:0] word_moved_syndrome;
  wire                    word_clean_ce;
  wire                    word_single_ce;
  wire                    word_double_ce;
  wire                    word_moved_ce;
  wire                    word_clean_ue;
  wire                    word_single_ue;
  wire                    word_double_ue;
  wire                    word_moved_ue;
  wire                    word_clean_mismatch;
  wire                    word_single_mismatch;
  wire                    word_double_mismatch;
  wire                    word_moved_mismatch;

  chx_ecc72_dec u_word_clean (
      .data    (word_clean[`CHX_DWORD_W-1:0]),
      .check   (word_clean[WORD_CW_W-1:`CHX_DWORD_W]),
      .fold    (word_fold),
      .data_out(word_clean_data),
      .syndrome(word_clean_syndrome),
      .ce      (word_clean_ce),
      .ue      (word_clean_ue),
      .mismatch(word_clean_mismatch)
  );

  chx_ecc72_dec u_word_single (
      .data    (word_single[`CHX_DWORD_W-1:0]),
      .check   (word_single[WORD_CW_W-1:`CHX_DWORD_W]),
      .fold    (word_fold),
      .data_out(word_single_data),
      .syndrome(word_single_syndrome),
      .ce      (word_single_ce),
      .ue      (word_single_ue),
      .mismatch(word_single_mismatch)
  );

  chx_ecc72_dec u_word_double (
      .data    (word_double[`CHX_DWORD_W-1:0]),
      .check   (word_double[WORD_CW_W-1:`CHX_DWORD_W]),
      .fold    (word_fold),
      .data_out(word_double_data),
      .syndrome(word_double_syndrome),
      .ce      (word_double_ce),
      .ue      (word_double_ue),
      .mismatch(word_double_mismatch)
  );

  // the word was written under word_fold and is read expecting other_fold
  chx_ecc72_dec u_word_moved (
      .data    (word_clean[`CHX_DWORD_W-1:0]),
      .check   (word_clean[WORD_CW_W-1:`CHX_DWORD_W]),
      .fold    (other_fold),
      .data_out(word_moved_data),
      .syndrome(word_moved_syndrome),
      .ce      (word_moved_ce),
      .ue      (word_moved_ue),
      .mismatch(word_moved_mismatch)
  );

`ifdef FORMAL
  always @(*) begin
    assume (positions_legal);
    assume (word_positions_legal);
  end

  always @(*) begin
    a_clean : assert (clean_data == data && !clean_corrected && !clean_uncorrectable);
    a_single : assert (single_data == data && single_corrected && !single_uncorrectable);
    a_double : assert (double_uncorrectable && !double_corrected);
    a_word_clean :
    assert (word_clean_data == word && word_clean_syndrome == {`CHX_DCHK_W{1'b0}}
            && !word_clean_ce && !word_clean_ue && !word_clean_mismatch);
    a_word_single :
    assert (word_single_data == word && word_single_ce && !word_single_ue && !word_single_mismatch);
    a_word_double : assert (word_double_ue && !word_double_ce && !word_double_mismatch);
    a_word_moved : assert (word_moved_mismatch && !word_moved_ce && !word_moved_ue);
  end
`endif

endmodule
