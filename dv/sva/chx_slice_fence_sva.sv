// Core checkers of a fenced slice

// Once a slice is fenced its cores are never trusted again, and the fault manager spends the
// m_rsp and m_dat credits that the cores still count, so their checkers would fire on a correct
// slice. A pipeline injection flips an input of one core on purpose, which can break any input
// rule a core checker relies on. We switch every core checker off from the fence or from the
// cycle the injection fires. The unit testbenches of the same units have no slice around them,
// so the checkers take the gate as a port tied low in their bind, and this module forces it.
//
// The fence and the injection flag clear with the main reset, but the shadow core keeps its
// diverged state for two more cycles, until the tap's delayed reset reaches it. Each core's gate
// is therefore held until that core's own reset is low.
module chx_slice_fence_sva;

  logic injected_reg;
  logic gate;
  logic main_held_reg;
  logic shadow_held_reg;
  logic main_gate;
  logic shadow_gate;

  always_ff @(posedge u_fault_inject.clk) begin
    if (!u_fault_inject.rst_n) injected_reg <= 1'b0;
    else if (u_fault_inject.pipe_fire) injected_reg <= 1'b1;
  end

  assign gate = u_fault_mgr.safe || injected_reg || u_fault_inject.pipe_fire;

  always_ff @(posedge u_fault_inject.clk) begin
    if (!u_core_main.rst_n) main_held_reg <= 1'b0;
    else if (gate) main_held_reg <= 1'b1;
    if (!u_core_shadow.rst_n) shadow_held_reg <= 1'b0;
    else if (gate) shadow_held_reg <= 1'b1;
  end

  assign main_gate   = gate || main_held_reg;
  assign shadow_gate = gate || shadow_held_reg;

  initial begin
    force u_core_main.u_ingress.u_ingress_sva.fenced = main_gate;
    force u_core_shadow.u_ingress.u_ingress_sva.fenced = shadow_gate;
    force u_core_main.u_sf_pipe.u_sf_pipe_sva.fenced = main_gate;
    force u_core_shadow.u_sf_pipe.u_sf_pipe_sva.fenced = shadow_gate;
    force u_core_main.u_tracker.u_tracker_sva.fenced = main_gate;
    force u_core_shadow.u_tracker.u_tracker_sva.fenced = shadow_gate;
    force u_core_main.u_snoop.u_snoop_sva.fenced = main_gate;
    force u_core_shadow.u_snoop.u_snoop_sva.fenced = shadow_gate;
    force u_core_main.u_snoop.g_rsp_lane[0].u_rsp_credit.u_credit_sva.fenced = main_gate;
    force u_core_shadow.u_snoop.g_rsp_lane[0].u_rsp_credit.u_credit_sva.fenced = shadow_gate;
    force u_core_main.u_snoop.g_rsp_lane[1].u_rsp_credit.u_credit_sva.fenced = main_gate;
    force u_core_shadow.u_snoop.g_rsp_lane[1].u_rsp_credit.u_credit_sva.fenced = shadow_gate;
    force u_core_main.u_snoop.u_dat_credit.u_credit_sva.fenced = main_gate;
    force u_core_shadow.u_snoop.u_dat_credit.u_credit_sva.fenced = shadow_gate;
    force u_core_main.u_snoop.u_slots.u_slots_sva.fenced = main_gate;
    force u_core_shadow.u_snoop.u_slots.u_slots_sva.fenced = shadow_gate;
    force u_core_main.u_axi_mgr.u_axi_mgr_sva.fenced = main_gate;
    force u_core_shadow.u_axi_mgr.u_axi_mgr_sva.fenced = shadow_gate;
    force u_core_main.u_axi_mgr.u_rdata.u_rdata_sva.fenced = main_gate;
    force u_core_shadow.u_axi_mgr.u_rdata.u_rdata_sva.fenced = shadow_gate;
    force u_core_main.u_axi_mgr.u_rdq.u_rdq_sva.fenced = main_gate;
    force u_core_shadow.u_axi_mgr.u_rdq.u_rdq_sva.fenced = shadow_gate;
    force u_core_main.u_axi_mgr.u_wbq.u_wbq_sva.fenced = main_gate;
    force u_core_shadow.u_axi_mgr.u_wbq.u_wbq_sva.fenced = shadow_gate;
    force u_core_main.u_line_map.u_line_map_sva.fenced = main_gate;
    force u_core_shadow.u_line_map.u_line_map_sva.fenced = shadow_gate;
    force u_core_main.u_core_data_sva.fenced = main_gate;
    force u_core_shadow.u_core_data_sva.fenced = shadow_gate;
  end

endmodule

bind chx_slice chx_slice_fence_sva u_slice_fence_sva ();
