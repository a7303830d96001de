// Port trace of slice 0 for the fault simulation, one line per cycle

module chx_kyupy_probe #(
    parameter SLICE_ID = 0,
    parameter IN_W     = 1,
    parameter OUT_W    = 1
) (
    input wire             clk,
    input wire [ IN_W-1:0] port_in,
    input wire [OUT_W-1:0] port_out
);

  integer file = 0;
  string  path;

  initial begin
    if (SLICE_ID == 0 && $value$plusargs("kyupy_trace=%s", path)) begin
      file = $fopen(path, "w");
      $fwrite(file, "%0d %0d\n", IN_W, OUT_W);
    end
  end

  // The testbench drives on the falling edge, so the rising edge sees the values of the cycle
  // that it ends.
  always @(posedge clk) begin
    if (file != 0) begin
      $fwrite(file, "%h %h\n", port_in, port_out);
    end
  end

  final begin
    if (file != 0) begin
      $fclose(file);
    end
  end

endmodule

`define CHX_KYUPY_IN {rst_n, s_req_valid, s_req_flit, s_rsp_valid, s_rsp_flit, s_dat_valid, \
    s_dat_flit, m_snp_crd, m_rsp_crd, m_dat_crd, m_axi_arready, m_axi_awready, m_axi_wready, \
    m_axi_rvalid, m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast, m_axi_bvalid, m_axi_bid, \
    m_axi_bresp, s_apb_psel, s_apb_penable, s_apb_pwrite, s_apb_paddr, s_apb_pwdata, s_apb_pstrb}

`define CHX_KYUPY_OUT {s_req_crd, s_rsp_crd, s_dat_crd, m_snp_valid, m_snp_flit, m_rsp_valid, \
    m_rsp_flit, m_dat_valid, m_dat_flit, m_axi_arvalid, m_axi_arid, m_axi_araddr, m_axi_arlen, \
    m_axi_arsize, m_axi_arburst, m_axi_awvalid, m_axi_awid, m_axi_awaddr, m_axi_awlen, \
    m_axi_awsize, m_axi_awburst, m_axi_wvalid, m_axi_wdata, m_axi_wstrb, m_axi_wlast, \
    m_axi_rready, m_axi_bready, s_apb_prdata, s_apb_pready, s_apb_pslverr, fault, irq}

bind chx_slice chx_kyupy_probe #(
    .SLICE_ID(SLICE_ID),
    .IN_W    ($bits(`CHX_KYUPY_IN)),
    .OUT_W   ($bits(`CHX_KYUPY_OUT))
) u_kyupy_probe (
    .clk     (clk),
    .port_in (`CHX_KYUPY_IN),
    .port_out(`CHX_KYUPY_OUT)
);
