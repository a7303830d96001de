// ECC proof harness: one encoder, three decoders on a clean, a single-error and a double-error word

`include "chx_defines.vh"

module fv_ecc (
    input wire                  clk,
    input wire [`CHX_DIR_W-1:0] data,
    input wire [           5:0] first_bit,
    input wire [           5:0] second_bit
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

`ifdef FORMAL
  always @(*) begin
    assume (positions_legal);
  end

  always @(*) begin
    a_clean : assert (clean_data == data && !clean_corrected && !clean_uncorrectable);
    a_single : assert (single_data == data && single_corrected && !single_uncorrectable);
    a_double : assert (double_uncorrectable && !double_corrected);
  end
`endif

endmodule
