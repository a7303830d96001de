// Random words and error positions for the ECC harness

`include "chx_defines.vh"

module tb_fv_ecc;

  localparam CYCLES = 200000;

  logic                  clk = 1'b0;
  logic [`CHX_DIR_W-1:0] data;
  logic [           5:0] first_bit;
  logic [           5:0] second_bit;

  fv_ecc u_fv_ecc (
      .clk       (clk),
      .data      (data),
      .first_bit (first_bit),
      .second_bit(second_bit)
  );

  always #5 clk = ~clk;

  initial begin
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      data = `CHX_DIR_W'({$urandom, $urandom});
      first_bit = 6'($urandom_range(`CHX_CW_W - 1));
      do second_bit = 6'($urandom_range(`CHX_CW_W - 1)); while (second_bit == first_bit);
    end
    @(negedge clk);
    $display("fv_ecc: %0d cycles", CYCLES);
    $finish;
  end

endmodule
