// Random words, folds and error positions for the ECC harness

`include "chx_defines.vh"
`include "chx_hsiao72.vh"

module tb_fv_ecc;

  localparam CYCLES = 200000;

  logic                    clk = 1'b0;
  logic [  `CHX_DIR_W-1:0] data;
  logic [             5:0] first_bit;
  logic [             5:0] second_bit;
  logic [`CHX_DWORD_W-1:0] word;
  logic [`CHX_DFOLD_W-1:0] word_fold;
  logic [             6:0] word_first_bit;
  logic [             6:0] word_second_bit;
  logic [             3:0] fold_bit;

  fv_ecc u_fv_ecc (
      .clk            (clk),
      .data           (data),
      .first_bit      (first_bit),
      .second_bit     (second_bit),
      .word           (word),
      .word_fold      (word_fold),
      .word_first_bit (word_first_bit),
      .word_second_bit(word_second_bit),
      .fold_bit       (fold_bit)
  );

  always #5 clk = ~clk;

  initial begin
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      data = `CHX_DIR_W'({$urandom, $urandom});
      first_bit = 6'($urandom_range(`CHX_CW_W - 1));
      do second_bit = 6'($urandom_range(`CHX_CW_W - 1)); while (second_bit == first_bit);
      word = {$urandom, $urandom};
      word_fold = `CHX_DFOLD_W'($urandom);
      word_first_bit = 7'($urandom_range(`CHX_DWORD_W + `CHX_DCHK_W - 1));
      do
      word_second_bit = 7'($urandom_range(`CHX_DWORD_W + `CHX_DCHK_W - 1));
      while (word_second_bit == word_first_bit);
      fold_bit = 4'($urandom_range(`CHX_DFOLD_W - 1));
    end
    @(negedge clk);
    $display("fv_ecc: %0d cycles", CYCLES);
    $finish;
  end

endmodule
