
  // In the RTL build both branches carry the same block name, so every slice is reached by one
  // path. The netlist gets a block name of its own because Verilator links a hierarchical name
  // into the last of two same-named blocks, where the netlist's bit-level nets do not exist.
`ifdef CHX_GATES_RTL
  if (SLICE_ID == 0) begin : g_body
    chx_slice #(
        .SLICE_ID  (SLICE_ID),
        .NUM_TRK   (NUM_TRK),
        .TRK_W     (TRK_W),
        .NUM_SETS  (NUM_SETS),
        .SET_W     (SET_W),
        .NUM_WAYS  (NUM_WAYS),
        .WAY_W     (WAY_W),
        .REQ_DEPTH (REQ_DEPTH),
        .AXI_RD_IDS(AXI_RD_IDS),
        .AXI_WR_IDS(AXI_WR_IDS),
        .RDQ_DEPTH (RDQ_DEPTH),
        .RDQ_W     (RDQ_W)
    ) u_slice (.*);
`else
  if (SLICE_ID == 0) begin : g_gates
    chx_gates_netlist u_slice (.*);
`endif
  end else begin : g_body
    chx_slice #(
        .SLICE_ID  (SLICE_ID),
        .NUM_TRK   (NUM_TRK),
        .TRK_W     (TRK_W),
        .NUM_SETS  (NUM_SETS),
        .SET_W     (SET_W),
        .NUM_WAYS  (NUM_WAYS),
        .WAY_W     (WAY_W),
        .REQ_DEPTH (REQ_DEPTH),
        .AXI_RD_IDS(AXI_RD_IDS),
        .AXI_WR_IDS(AXI_WR_IDS),
        .RDQ_DEPTH (RDQ_DEPTH),
        .RDQ_W     (RDQ_W)
    ) u_slice (.*);
  end

endmodule
