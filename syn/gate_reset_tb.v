// Reset from X of a gate-level slice netlist, with every input idle

`timescale 1ns / 1ps

`include "chx_defines.vh"

module chx_gate_reset_tb;

  localparam RESET_CYCLES = 8;
  localparam RUN_CYCLES = 1200;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #1.25 clk = ~clk;

  wire         s_req_crd;
  wire [  1:0] s_rsp_crd;
  wire         s_dat_crd;
  wire         m_snp_valid;
  wire         m_rsp_valid;
  wire         m_dat_valid;
  wire         m_axi_arvalid;
  wire         m_axi_awvalid;
  wire         m_axi_wvalid;
  wire         m_axi_rready;
  wire         m_axi_bready;
  wire         s_apb_pready;
  wire         s_apb_pslverr;
  wire         fault;
  wire         irq;

  chx_slice u_slice (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_req_valid  (1'b0),
      .s_req_flit   ({`CHX_REQ_W{1'b0}}),
      .s_req_crd    (s_req_crd),
      .s_rsp_valid  (2'b00),
      .s_rsp_flit   ({(2 * `CHX_RSP_W) {1'b0}}),
      .s_rsp_crd    (s_rsp_crd),
      .s_dat_valid  (1'b0),
      .s_dat_flit   ({`CHX_DAT_W{1'b0}}),
      .s_dat_crd    (s_dat_crd),
      .m_snp_valid  (m_snp_valid),
      .m_snp_flit   (),
      .m_snp_crd    (1'b0),
      .m_rsp_valid  (m_rsp_valid),
      .m_rsp_flit   (),
      .m_rsp_crd    (1'b0),
      .m_dat_valid  (m_dat_valid),
      .m_dat_flit   (),
      .m_dat_crd    (1'b0),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(1'b0),
      .m_axi_arid   (),
      .m_axi_araddr (),
      .m_axi_arlen  (),
      .m_axi_arsize (),
      .m_axi_arburst(),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(1'b0),
      .m_axi_awid   (),
      .m_axi_awaddr (),
      .m_axi_awlen  (),
      .m_axi_awsize (),
      .m_axi_awburst(),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (1'b0),
      .m_axi_wdata  (),
      .m_axi_wstrb  (),
      .m_axi_wlast  (),
      .m_axi_rvalid (1'b0),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    ({`CHX_ARID_W{1'b0}}),
      .m_axi_rdata  ({`CHX_DATA_W{1'b0}}),
      .m_axi_rresp  (2'b00),
      .m_axi_rlast  (1'b0),
      .m_axi_bvalid (1'b0),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    ({`CHX_AWID_W{1'b0}}),
      .m_axi_bresp  (2'b00),
      .s_apb_psel   (1'b0),
      .s_apb_penable(1'b0),
      .s_apb_pwrite (1'b0),
      .s_apb_paddr  (12'h000),
      .s_apb_pwdata ({`CHX_APB_DATA_W{1'b0}}),
      .s_apb_pstrb  (4'h0),
      .s_apb_prdata (),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .fault        (fault),
      .irq          (irq)
  );

  wire [17:0] control = {
    s_req_crd,
    s_rsp_crd,
    s_dat_crd,
    m_snp_valid,
    m_rsp_valid,
    m_dat_valid,
    m_axi_arvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_rready,
    m_axi_bready,
    s_apb_pready,
    s_apb_pslverr,
    fault,
    irq,
    2'b00
  };

  integer cycle;
  integer errors = 0;
  integer first_credit = -1;

  // The flops hold X until the first edge in reset, so checks start at the fourth reset cycle.
  initial begin
    for (cycle = 0; cycle < RESET_CYCLES + RUN_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (cycle == RESET_CYCLES) begin
        rst_n = 1'b1;
      end
      if (cycle >= 3 && ^control === 1'bx) begin
        errors = errors + 1;
        if (errors <= 10) begin
          $display("cycle %0d: control output unknown %b", cycle, control);
        end
      end
      if (cycle >= 3 && cycle < RESET_CYCLES && control !== 18'd0) begin
        errors = errors + 1;
        $display("cycle %0d: output not idle in reset %b", cycle, control);
      end
      if (first_credit < 0 && s_req_crd === 1'b1) begin
        first_credit = cycle - RESET_CYCLES;
      end
    end
    $display("first s_req credit %0d cycles after reset release", first_credit);
    if (errors == 0 && first_credit >= 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
