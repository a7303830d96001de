// Two-copies proof harness: the proof script builds fv_twins_miter from chx_slice_core, two copies
// on shared inputs with every register exposed as an output, and we hold them equal from the start

module fv_twins (
    input wire clk
);

  wire differ;

  // The core's inputs are left open here. The script turns them into free values, which the two
  // copies share because the miter does, so the core's port list never appears in this proof.
  fv_twins_miter u_miter (
      .in_clk (clk),
      .trigger(differ)
  );

`ifdef FORMAL
  reg first_reg = 1'b1;

  always @(posedge clk) begin
    first_reg <= 1'b0;
  end

  always @(*) begin
    if (first_reg) assume (!differ);
    a_twins_agree : assert (!differ);
  end
`endif

endmodule
