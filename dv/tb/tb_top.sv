// Top-level testbench of chx_hn

`include "chx_defines.vh"

module tb_top;
  import chx_tb_pkg::*;

  logic clk = 0;
  logic rst_n = 1;
  always #1 clk = ~clk;

  chx_slice_if sif[4] (
      .clk  (clk),
      .rst_n(rst_n)
  );
  chx_obs_if obs[4] (.clk(clk));
  chx_apb_if apb (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // flattened per-slice buses
  logic [                  3:0] s_req_valid;
  logic [     4*`CHX_REQ_W-1:0] s_req_flit;
  logic [                  3:0] s_req_crd;
  logic [                  7:0] s_rsp_valid;
  logic [     8*`CHX_RSP_W-1:0] s_rsp_flit;
  logic [                  7:0] s_rsp_crd;
  logic [                  3:0] s_dat_valid;
  logic [     4*`CHX_DAT_W-1:0] s_dat_flit;
  logic [                  3:0] s_dat_crd;
  logic [                  3:0] m_snp_valid;
  logic [     4*`CHX_SNP_W-1:0] m_snp_flit;
  logic [                  3:0] m_snp_crd;
  logic [                  3:0] m_rsp_valid;
  logic [     4*`CHX_RSP_W-1:0] m_rsp_flit;
  logic [                  3:0] m_rsp_crd;
  logic [                  3:0] m_dat_valid;
  logic [     4*`CHX_DAT_W-1:0] m_dat_flit;
  logic [                  3:0] m_dat_crd;
  logic [                  3:0] arvalid;
  logic [                  3:0] arready;
  logic [    4*`CHX_ARID_W-1:0] arid;
  logic [4*`CHX_AXI_ADDR_W-1:0] araddr;
  logic [              4*8-1:0] arlen;
  logic [              4*3-1:0] arsize;
  logic [              4*2-1:0] arburst;
  logic [                  3:0] awvalid;
  logic [                  3:0] awready;
  logic [    4*`CHX_AWID_W-1:0] awid;
  logic [4*`CHX_AXI_ADDR_W-1:0] awaddr;
  logic [              4*8-1:0] awlen;
  logic [              4*3-1:0] awsize;
  logic [              4*2-1:0] awburst;
  logic [                  3:0] wvalid;
  logic [                  3:0] wready;
  logic [    4*`CHX_DATA_W-1:0] wdata;
  logic [      4*`CHX_BE_W-1:0] wstrb;
  logic [                  3:0] wlast;
  logic [                  3:0] rvalid;
  logic [                  3:0] rready;
  logic [    4*`CHX_ARID_W-1:0] rid;
  logic [    4*`CHX_DATA_W-1:0] rdata;
  logic [              4*2-1:0] rresp;
  logic [                  3:0] rlast;
  logic [                  3:0] bvalid;
  logic [                  3:0] bready;
  logic [    4*`CHX_AWID_W-1:0] bid;
  logic [              4*2-1:0] bresp;
  logic [                  3:0] fault;
  logic [                  3:0] irq;

  chx_hn u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_req_valid  (s_req_valid),
      .s_req_flit   (s_req_flit),
      .s_req_crd    (s_req_crd),
      .s_rsp_valid  (s_rsp_valid),
      .s_rsp_flit   (s_rsp_flit),
      .s_rsp_crd    (s_rsp_crd),
      .s_dat_valid  (s_dat_valid),
      .s_dat_flit   (s_dat_flit),
      .s_dat_crd    (s_dat_crd),
      .m_snp_valid  (m_snp_valid),
      .m_snp_flit   (m_snp_flit),
      .m_snp_crd    (m_snp_crd),
      .m_rsp_valid  (m_rsp_valid),
      .m_rsp_flit   (m_rsp_flit),
      .m_rsp_crd    (m_rsp_crd),
      .m_dat_valid  (m_dat_valid),
      .m_dat_flit   (m_dat_flit),
      .m_dat_crd    (m_dat_crd),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_arid   (arid),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .m_axi_arsize (arsize),
      .m_axi_arburst(arburst),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready),
      .m_axi_rid    (rid),
      .m_axi_rdata  (rdata),
      .m_axi_rresp  (rresp),
      .m_axi_rlast  (rlast),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready),
      .m_axi_bid    (bid),
      .m_axi_bresp  (bresp),
      .s_apb_psel   (apb.psel),
      .s_apb_penable(apb.penable),
      .s_apb_pwrite (apb.pwrite),
      .s_apb_paddr  (apb.paddr),
      .s_apb_pwdata (apb.pwdata),
      .s_apb_pstrb  (apb.pstrb),
      .s_apb_prdata (apb.prdata),
      .s_apb_pready (apb.pready),
      .s_apb_pslverr(apb.pslverr),
      .fault        (fault),
      .irq          (irq)
  );

  // slice k on bits [k*W +: W]
  for (genvar k = 0; k < 4; k++) begin : g_port
    assign s_req_valid[k] = sif[k].s_req_valid;
    assign s_req_flit[k*`CHX_REQ_W+:`CHX_REQ_W] = sif[k].s_req_flit;
    assign sif[k].s_req_crd = s_req_crd[k];
    assign s_rsp_valid[k*2+:2] = sif[k].s_rsp_valid;
    assign s_rsp_flit[k*2*`CHX_RSP_W+:2*`CHX_RSP_W] = sif[k].s_rsp_flit;
    assign sif[k].s_rsp_crd = s_rsp_crd[k*2+:2];
    assign s_dat_valid[k] = sif[k].s_dat_valid;
    assign s_dat_flit[k*`CHX_DAT_W+:`CHX_DAT_W] = sif[k].s_dat_flit;
    assign sif[k].s_dat_crd = s_dat_crd[k];
    assign sif[k].m_snp_valid = m_snp_valid[k];
    assign sif[k].m_snp_flit = m_snp_flit[k*`CHX_SNP_W+:`CHX_SNP_W];
    assign m_snp_crd[k] = sif[k].m_snp_crd;
    assign sif[k].m_rsp_valid = m_rsp_valid[k];
    assign sif[k].m_rsp_flit = m_rsp_flit[k*`CHX_RSP_W+:`CHX_RSP_W];
    assign m_rsp_crd[k] = sif[k].m_rsp_crd;
    assign sif[k].m_dat_valid = m_dat_valid[k];
    assign sif[k].m_dat_flit = m_dat_flit[k*`CHX_DAT_W+:`CHX_DAT_W];
    assign m_dat_crd[k] = sif[k].m_dat_crd;
    assign sif[k].arvalid = arvalid[k];
    assign arready[k] = sif[k].arready;
    assign sif[k].arid = arid[k*`CHX_ARID_W+:`CHX_ARID_W];
    assign sif[k].araddr = araddr[k*`CHX_AXI_ADDR_W+:`CHX_AXI_ADDR_W];
    assign sif[k].arlen = arlen[k*8+:8];
    assign sif[k].arsize = arsize[k*3+:3];
    assign sif[k].arburst = arburst[k*2+:2];
    assign sif[k].awvalid = awvalid[k];
    assign awready[k] = sif[k].awready;
    assign sif[k].awid = awid[k*`CHX_AWID_W+:`CHX_AWID_W];
    assign sif[k].awaddr = awaddr[k*`CHX_AXI_ADDR_W+:`CHX_AXI_ADDR_W];
    assign sif[k].awlen = awlen[k*8+:8];
    assign sif[k].awsize = awsize[k*3+:3];
    assign sif[k].awburst = awburst[k*2+:2];
    assign sif[k].wvalid = wvalid[k];
    assign wready[k] = sif[k].wready;
    assign sif[k].wdata = wdata[k*`CHX_DATA_W+:`CHX_DATA_W];
    assign sif[k].wstrb = wstrb[k*`CHX_BE_W+:`CHX_BE_W];
    assign sif[k].wlast = wlast[k];
    assign rvalid[k] = sif[k].rvalid;
    assign sif[k].rready = rready[k];
    assign rid[k*`CHX_ARID_W+:`CHX_ARID_W] = sif[k].rid;
    assign rdata[k*`CHX_DATA_W+:`CHX_DATA_W] = sif[k].rdata;
    assign rresp[k*2+:2] = sif[k].rresp;
    assign rlast[k] = sif[k].rlast;
    assign bvalid[k] = sif[k].bvalid;
    assign sif[k].bready = bready[k];
    assign bid[k*`CHX_AWID_W+:`CHX_AWID_W] = sif[k].bid;
    assign bresp[k*2+:2] = sif[k].bresp;
    assign sif[k].fault = fault[k];
    assign sif[k].irq = irq[k];

    // observation points inside the slice
    assign obs[k].acc_valid = u_dut.g_slice[k].u_slice.u_core_main.acc_valid;
    assign obs[k].acc_trk = 8'(u_dut.g_slice[k].u_slice.u_core_main.acc_trk);
    assign obs[k].acc_agent = 4'(u_dut.g_slice[k].u_slice.u_core_main.acc_agent);
    assign obs[k].acc_txnid = 8'(u_dut.g_slice[k].u_slice.u_core_main.acc_txnid);
    assign obs[k].rel_valid = u_dut.g_slice[k].u_slice.u_core_main.rel_valid;
    assign obs[k].rel_trk = 8'(u_dut.g_slice[k].u_slice.u_core_main.rel_trk);
    assign obs[k].core_ready = u_dut.g_slice[k].u_slice.u_core_main.core_ready;
    assign obs[k].move_valid = u_dut.g_slice[k].u_slice.u_core_main.ev_move_valid;
    assign obs[k].move_trk = 8'(u_dut.g_slice[k].u_slice.u_core_main.ev_move_trk);
    assign obs[k].move_rdq = 8'(u_dut.g_slice[k].u_slice.u_core_main.ev_move_rdq);
    assign obs[k].move_agent = 4'(u_dut.g_slice[k].u_slice.u_core_main.ev_move_agent);
    assign obs[k].move_txnid = 8'(u_dut.g_slice[k].u_slice.u_core_main.ev_move_txnid);
    assign obs[k].move_ack = u_dut.g_slice[k].u_slice.u_core_main.ev_move_ack;
    assign obs[k].rdq_rel_valid = u_dut.g_slice[k].u_slice.u_core_main.rdq_rel_valid;
    assign obs[k].rdq_rel_idx = 8'(u_dut.g_slice[k].u_slice.u_core_main.rdq_rel_idx);
    assign obs[k].rdq_count = 8'(u_dut.g_slice[k].u_slice.u_core_main.rdq_count);
    assign obs[k].rid_count = 8'(u_dut.g_slice[k].u_slice.u_core_main.rid_count);
    assign obs[k].wbq_count = 8'(u_dut.g_slice[k].u_slice.u_core_main.wbq_count);
    assign obs[k].divergence = u_dut.g_slice[k].u_slice.u_lockstep.divergence;
    assign obs[k].fatal = u_dut.g_slice[k].u_slice.u_fault_mgr.fatal;
`ifndef CHX_NO_LINE_DATA
    assign obs[k].dbw_valid = u_dut.g_slice[k].u_slice.u_core_main.dbw_valid;
    assign obs[k].dbw_line = 8'(u_dut.g_slice[k].u_slice.u_core_main.dbw_line);
    assign obs[k].dbw_beat = u_dut.g_slice[k].u_slice.u_core_main.dbw_beat;
    assign obs[k].dbw_gen = 2'(u_dut.g_slice[k].u_slice.u_core_main.dbw_gen);
    assign obs[k].dbw_addr = u_dut.g_slice[k].u_slice.u_core_main.dbw_addr;
    assign obs[k].w_valid = u_dut.g_slice[k].u_slice.u_core_main.w_valid;
    assign obs[k].w_line = 8'(u_dut.g_slice[k].u_slice.u_core_main.w_line);
    assign obs[k].w_beat = u_dut.g_slice[k].u_slice.u_core_main.w_beat;
    assign obs[k].w_addr = u_dut.g_slice[k].u_slice.u_core_main.w_addr;
    assign obs[k].mdat_valid = u_dut.g_slice[k].u_slice.u_core_main.m_dat_valid;
    assign obs[k].mdat_slot = 5'(u_dut.g_slice[k].u_slice.u_core_main.m_dat_slot);
    assign obs[k].mdat_addr = u_dut.g_slice[k].u_slice.u_core_main.m_dat_addr;
`else
    assign obs[k].dbw_valid = 0;
    assign obs[k].dbw_line = '0;
    assign obs[k].dbw_beat = 0;
    assign obs[k].dbw_gen = '0;
    assign obs[k].dbw_addr = '0;
    assign obs[k].w_valid = 0;
    assign obs[k].w_line = '0;
    assign obs[k].w_beat = 0;
    assign obs[k].w_addr = '0;
    assign obs[k].mdat_valid = 0;
    assign obs[k].mdat_slot = '0;
    assign obs[k].mdat_addr = '0;
`endif
  end

  // divergence injection into one shadow input
  `include "tb_inject.svh"

  chx_env   env;
  chx_tests tests;

`ifdef CHX_COVERAGE
  `include "chx_coverage.svh"
`endif

  // Bound checkers start once the first reset has been held for a few cycles
  bit asserts_on;

  initial $assertoff;

  task automatic clock_env();
    forever begin
      @(negedge clk);
`ifdef CHX_COVERAGE
      cover_sample();
`endif
      env.tick();
      rst_n <= env.rst_drive;
      if (!asserts_on && env.rst_low >= 3) begin
        $asserton;
        asserts_on = 1;
      end
    end
  endtask

  task automatic clock_edge();
    forever begin
      @(posedge clk);
      env.edge_check();
    end
  endtask

  task automatic watch_inject();
    forever begin
      @(posedge clk);
      if (env.inject_slice >= 0) begin
        int slice = env.inject_slice;
        env.inject_slice = -1;
        inject_shadow(slice);
      end
    end
  endtask

  initial begin
    chx_cfg cfg = new;
    virtual chx_slice_if vifs[4];
    virtual chx_obs_if obsv[4];
    string name = "smoke";
    int seed = 1;
    void'($value$plusargs("test=%s", name));
    void'($value$plusargs("seed=%d", seed));
    if ($test$plusargs("verbose")) chx_log::verbose = 1;
    void'($urandom(seed));
    vifs[0] = sif[0];
    vifs[1] = sif[1];
    vifs[2] = sif[2];
    vifs[3] = sif[3];
    obsv[0] = obs[0];
    obsv[1] = obs[1];
    obsv[2] = obs[2];
    obsv[3] = obs[3];
    env = new(cfg, vifs, apb, obsv);
    env.chk.seed = seed;
    begin
      static chx_ref_pkg::chx_scoreboard sb = new;
      env.set_scoreboard(sb);
    end
    fork
      clock_env();
      clock_edge();
      watch_inject();
    join_none
    tests = new(env, name, seed);
    tests.run();
    $finish;
  end
endmodule
