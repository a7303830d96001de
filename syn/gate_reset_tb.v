// Reset from X of a gate-level slice netlist, with every input idle after reset

`timescale 1ns / 1ps

`include "chx_defines.vh"

module chx_gate_reset_tb;

  localparam RUN_CYCLES = 1200;
  // The reset sweep lasts at least as long as the line-data buffer's sweep of its rows at every
  // size, and the first request credit comes after it and within the specification's bound.
  localparam DATA_ROWS = 1 << `CHX_DBL_W;
  localparam FIRST_CREDIT_LIMIT = 1100;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  integer reset_cycles = 4;

  always #1.25 clk = ~clk;

  // Every input other than the APB select and enable is X while reset is low, so the input
  // delay lines hold X, valids included, when reset rises.
  reg                            in_reset = 1'b1;
  wire                           req_valid = in_reset ? 1'bx : 1'b0;
  wire [                    1:0] rsp_valid = in_reset ? 2'bxx : 2'b00;
  wire                           dat_valid = in_reset ? 1'bx : 1'b0;
  wire                           in_credit = in_reset ? 1'bx : 1'b0;
  wire                           axi_ready = in_reset ? 1'bx : 1'b0;
  wire                           axi_valid = in_reset ? 1'bx : 1'b0;
  wire [                    1:0] axi_resp = in_reset ? 2'bxx : 2'b00;
  wire                           apb_write = in_reset ? 1'bx : 1'b0;
  wire [                   11:0] apb_addr = in_reset ? 12'hxxx : 12'h000;
  wire [    `CHX_APB_DATA_W-1:0] apb_wdata = in_reset ? {`CHX_APB_DATA_W{1'bx}} : {`CHX_APB_DATA_W{1'b0}};
  wire [                    3:0] apb_strb = in_reset ? 4'hx : 4'h0;
  wire [         `CHX_REQ_W-1:0] req_flit = in_reset ? {`CHX_REQ_W{1'bx}} : {`CHX_REQ_W{1'b0}};
  wire [     2 * `CHX_RSP_W-1:0] rsp_flit = in_reset ? {(2 * `CHX_RSP_W) {1'bx}} : {(2 * `CHX_RSP_W) {1'b0}};
  wire [         `CHX_DAT_W-1:0] dat_flit = in_reset ? {`CHX_DAT_W{1'bx}} : {`CHX_DAT_W{1'b0}};
  wire [        `CHX_ARID_W-1:0] rid = in_reset ? {`CHX_ARID_W{1'bx}} : {`CHX_ARID_W{1'b0}};
  wire [        `CHX_DATA_W-1:0] rdata = in_reset ? {`CHX_DATA_W{1'bx}} : {`CHX_DATA_W{1'b0}};
  wire [        `CHX_AWID_W-1:0] bid = in_reset ? {`CHX_AWID_W{1'bx}} : {`CHX_AWID_W{1'b0}};

  wire                           s_req_crd;
  wire [                    1:0] s_rsp_crd;
  wire                           s_dat_crd;
  wire                           m_snp_valid;
  wire [         `CHX_SNP_W-1:0] m_snp_flit;
  wire                           m_rsp_valid;
  wire [         `CHX_RSP_W-1:0] m_rsp_flit;
  wire                           m_dat_valid;
  wire [         `CHX_DAT_W-1:0] m_dat_flit;
  wire                           m_axi_arvalid;
  wire [        `CHX_ARID_W-1:0] m_axi_arid;
  wire [    `CHX_AXI_ADDR_W-1:0] m_axi_araddr;
  wire [                    7:0] m_axi_arlen;
  wire [                    2:0] m_axi_arsize;
  wire [                    1:0] m_axi_arburst;
  wire                           m_axi_awvalid;
  wire [        `CHX_AWID_W-1:0] m_axi_awid;
  wire [    `CHX_AXI_ADDR_W-1:0] m_axi_awaddr;
  wire [                    7:0] m_axi_awlen;
  wire [                    2:0] m_axi_awsize;
  wire [                    1:0] m_axi_awburst;
  wire                           m_axi_wvalid;
  wire [        `CHX_DATA_W-1:0] m_axi_wdata;
  wire [          `CHX_BE_W-1:0] m_axi_wstrb;
  wire                           m_axi_wlast;
  wire                           m_axi_rready;
  wire                           m_axi_bready;
  wire [    `CHX_APB_DATA_W-1:0] s_apb_prdata;
  wire                           s_apb_pready;
  wire                           s_apb_pslverr;
  wire                           fault;
  wire                           irq;

  chx_slice u_slice (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_req_valid  (req_valid),
      .s_req_flit   (req_flit),
      .s_req_crd    (s_req_crd),
      .s_rsp_valid  (rsp_valid),
      .s_rsp_flit   (rsp_flit),
      .s_rsp_crd    (s_rsp_crd),
      .s_dat_valid  (dat_valid),
      .s_dat_flit   (dat_flit),
      .s_dat_crd    (s_dat_crd),
      .m_snp_valid  (m_snp_valid),
      .m_snp_flit   (m_snp_flit),
      .m_snp_crd    (in_credit),
      .m_rsp_valid  (m_rsp_valid),
      .m_rsp_flit   (m_rsp_flit),
      .m_rsp_crd    (in_credit),
      .m_dat_valid  (m_dat_valid),
      .m_dat_flit   (m_dat_flit),
      .m_dat_crd    (in_credit),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(axi_ready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(axi_ready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (axi_ready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_rvalid (axi_valid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (rid),
      .m_axi_rdata  (rdata),
      .m_axi_rresp  (axi_resp),
      .m_axi_rlast  (axi_valid),
      .m_axi_bvalid (axi_valid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (bid),
      .m_axi_bresp  (axi_resp),
      .s_apb_psel   (1'b0),
      .s_apb_penable(1'b0),
      .s_apb_pwrite (apb_write),
      .s_apb_paddr  (apb_addr),
      .s_apb_pwdata (apb_wdata),
      .s_apb_pstrb  (apb_strb),
      .s_apb_prdata (s_apb_prdata),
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

  wire [`CHX_SNP_W + `CHX_RSP_W + `CHX_DAT_W - 1:0] flits = {m_snp_flit, m_rsp_flit, m_dat_flit};

  wire [2 * (`CHX_AXI_ADDR_W + 13) + `CHX_ARID_W + `CHX_AWID_W - 1:0] addresses = {
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst
  };

  wire [`CHX_DATA_W + `CHX_BE_W + `CHX_APB_DATA_W:0] payload = {
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    s_apb_prdata
  };

  integer cycle;
  integer errors = 0;
  integer first_credit = -1;
  integer unknown_control = 0;
  integer unknown_flits = 0;
  integer unknown_addresses = 0;
  integer unknown_payload = 0;
  integer fault_cycles = 0;

  task report(input [8*40-1:0] what);
    begin
      errors = errors + 1;
      if (errors <= 10) begin
        $display("cycle %0d after reset release: %0s", cycle - reset_cycles, what);
      end
    end
  endtask

  // The flops hold X until the first edge in reset, so the idle check starts at the fourth
  // reset cycle. Every output must be known from reset release on, and fault must stay low.
  initial begin
    if ($value$plusargs("reset_cycles=%d", reset_cycles)) begin
      $display("reset held for %0d cycles", reset_cycles);
    end
    for (cycle = 0; cycle < reset_cycles + RUN_CYCLES; cycle = cycle + 1) begin
      @(negedge clk);
      if (cycle == reset_cycles) begin
        rst_n = 1'b1;
        in_reset = 1'b0;
      end
      if (cycle >= 3 && cycle < reset_cycles && control !== 18'd0) begin
        report("output not idle in reset");
      end
      if (cycle >= reset_cycles) begin
        if (^control === 1'bx) begin
          unknown_control = unknown_control + 1;
          report("control output unknown");
        end
        if (^flits === 1'bx) begin
          unknown_flits = unknown_flits + 1;
          report("flit output unknown");
        end
        if (^addresses === 1'bx) begin
          unknown_addresses = unknown_addresses + 1;
          report("AR or AW output unknown");
        end
        if (^payload === 1'bx) begin
          unknown_payload = unknown_payload + 1;
          report("W or PRDATA output unknown");
        end
        if (fault !== 1'b0) begin
          fault_cycles = fault_cycles + 1;
          report("fault not low");
        end
      end
      if (first_credit < 0 && s_req_crd === 1'b1) begin
        first_credit = cycle - reset_cycles;
      end
    end
    $display("first s_req credit %0d cycles after reset release", first_credit);
    $display("cycles after release with an unknown output: control %0d, flits %0d, AR and AW %0d, W and PRDATA %0d",
             unknown_control, unknown_flits, unknown_addresses, unknown_payload);
    $display("cycles after release with fault not low: %0d of %0d", fault_cycles, RUN_CYCLES);
    if (first_credit < 0) begin
      $display("no s_req credit within %0d cycles", RUN_CYCLES);
      errors = errors + 1;
    end else if (first_credit <= DATA_ROWS || first_credit > FIRST_CREDIT_LIMIT) begin
      $display("first s_req credit outside %0d to %0d cycles after reset release", DATA_ROWS + 1,
               FIRST_CREDIT_LIMIT);
      errors = errors + 1;
    end
    if (errors == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL: %0d errors", errors);
    end
    $finish;
  end

endmodule
