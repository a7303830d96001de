// Core checkers of a fenced slice

// Once a slice is fenced its cores are never trusted again, and the fault manager spends the
// m_rsp and m_dat credits that the cores still count, so their credit checkers would fire on a
// correct slice. We switch them off from the fence on. The unit testbenches of the same units
// have no slice around them, so the checkers take the fence as a port tied low in their bind,
// and this module forces it. A pipeline injection flips an input of one core on purpose, so
// that core's agent-side ingress checks stop from the cycle the injection fires.
module chx_slice_fence_sva;

  logic injected_reg;

  always_ff @(posedge u_fault_inject.clk) begin
    if (!u_fault_inject.rst_n) injected_reg <= 1'b0;
    else if (u_fault_inject.pipe_fire) injected_reg <= 1'b1;
  end

  initial begin
    force u_core_main.u_snoop.u_snoop_sva.fenced = u_fault_mgr.safe;
    force u_core_shadow.u_snoop.u_snoop_sva.fenced = u_fault_mgr.safe;
    force u_core_main.u_ingress.u_ingress_sva.fenced = u_fault_mgr.safe || injected_reg ||
        u_fault_inject.pipe_fire;
    force u_core_shadow.u_ingress.u_ingress_sva.fenced = u_fault_mgr.safe || injected_reg ||
        u_fault_inject.pipe_fire;
  end

endmodule

bind chx_slice chx_slice_fence_sva u_slice_fence_sva ();
