// Divergence injection: invert one bit of a shadow-core input for one cycle

  logic inject_bit_value;

`ifdef CHX_SHADOW_INPUT
  task automatic inject_shadow(input int slice);
    @(negedge clk);
    if (slice != 0) chx_log::error("divergence injection is wired for slice 0 only");
    inject_bit_value = u_dut.g_slice[0].u_slice.u_core_shadow.`CHX_SHADOW_INPUT;
    force u_dut.g_slice[0].u_slice.u_core_shadow.`CHX_SHADOW_INPUT = ~inject_bit_value;
    @(negedge clk);
    release u_dut.g_slice[0].u_slice.u_core_shadow.`CHX_SHADOW_INPUT;
  endtask
`else
  // The specification names no shadow-core input, so the injection cannot run and the test fails.
  task automatic inject_shadow(input int slice);
    chx_log::error("no shadow-core input is named for divergence injection (define CHX_SHADOW_INPUT)");
  endtask
`endif
