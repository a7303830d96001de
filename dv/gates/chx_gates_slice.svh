
  // Both branches carry the same block name, so every slice is reached by one path
  if (SLICE_ID == 0) begin : g_body
`ifdef CHX_GATES_RTL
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
