// Gate netlist of one slice started from X: reset, then idle ports

`include "chx_defines.vh"

module tb_netlist_reset;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  always #5 clk = ~clk;

  // idle inbound ports
  reg                        zero = 1'b0;
  wire                       s_req_crd;
  wire [                1:0] s_rsp_crd;
  wire                       s_dat_crd;
  wire                       m_snp_valid;
  wire                       m_rsp_valid;
  wire                       m_dat_valid;
  wire                       m_axi_arvalid;
  wire                       m_axi_awvalid;
  wire                       m_axi_wvalid;
  wire                       m_axi_rready;
  wire                       m_axi_bready;
  wire                       s_apb_pready;
  wire                       s_apb_pslverr;
  wire                       fault;
  wire                       irq;
  wire                       divergence;
  wire                       status_fence;

  // tag RAM outside the netlist
  wire                       ram_rd_en;
  wire [   `CHX_BANK_W-1:0]  ram_rd_bank;
  wire [  `CHX_INDEX_W-1:0]  ram_rd_index;
  wire [    `CHX_RAM_W-1:0]  ram_rd_data;
  wire                       ram_wr_en;
  wire [   `CHX_BANK_W-1:0]  ram_wr_bank;
  wire [  `CHX_INDEX_W-1:0]  ram_wr_index;
  wire [    `CHX_RAM_W-1:0]  ram_wr_data;

  chx_slice u_slice (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_req_valid         (zero),
      .s_req_flit          ({`CHX_REQ_W{zero}}),
      .s_req_crd           (s_req_crd),
      .s_rsp_valid         ({2{zero}}),
      .s_rsp_flit          ({2 * `CHX_RSP_W{zero}}),
      .s_rsp_crd           (s_rsp_crd),
      .s_dat_valid         (zero),
      .s_dat_flit          ({`CHX_DAT_W{zero}}),
      .s_dat_crd           (s_dat_crd),
      .m_snp_valid         (m_snp_valid),
      .m_snp_crd           (zero),
      .m_rsp_valid         (m_rsp_valid),
      .m_rsp_crd           (zero),
      .m_dat_valid         (m_dat_valid),
      .m_dat_crd           (zero),
      .m_axi_arvalid       (m_axi_arvalid),
      .m_axi_arready       (zero),
      .m_axi_awvalid       (m_axi_awvalid),
      .m_axi_awready       (zero),
      .m_axi_wvalid        (m_axi_wvalid),
      .m_axi_wready        (zero),
      .m_axi_rvalid        (zero),
      .m_axi_rready        (m_axi_rready),
      .m_axi_rid           ({`CHX_ARID_W{zero}}),
      .m_axi_rdata         ({`CHX_DATA_W{zero}}),
      .m_axi_rresp         ({2{zero}}),
      .m_axi_rlast         (zero),
      .m_axi_bvalid        (zero),
      .m_axi_bready        (m_axi_bready),
      .m_axi_bid           ({`CHX_AWID_W{zero}}),
      .m_axi_bresp         ({2{zero}}),
      .s_apb_psel          (zero),
      .s_apb_penable       (zero),
      .s_apb_pwrite        (zero),
      .s_apb_paddr         ({12{zero}}),
      .s_apb_pwdata        ({`CHX_APB_DATA_W{zero}}),
      .s_apb_pstrb         ({4{zero}}),
      .s_apb_pready        (s_apb_pready),
      .s_apb_pslverr       (s_apb_pslverr),
      .fault               (fault),
      .irq                 (irq),
      .divergence          (divergence),
      .status_fence        (status_fence),
      .\u_tag_ram.rd_en    (ram_rd_en),
      .\u_tag_ram.rd_bank  (ram_rd_bank),
      .\u_tag_ram.rd_index (ram_rd_index),
      .\u_tag_ram.rd_data  (ram_rd_data),
      .\u_tag_ram.wr_en    (ram_wr_en),
      .\u_tag_ram.wr_bank  (ram_wr_bank),
      .\u_tag_ram.wr_index (ram_wr_index),
      .\u_tag_ram.wr_data  (ram_wr_data)
  );

  chx_tag_ram u_tag_ram (
      .clk     (clk),
      .rd_en   (ram_rd_en),
      .rd_bank (ram_rd_bank),
      .rd_index(ram_rd_index),
      .rd_data (ram_rd_data),
      .wr_en   (ram_wr_en),
      .wr_bank (ram_wr_bank),
      .wr_index(ram_wr_index),
      .wr_data (ram_wr_data)
  );

  wire [16:0] control = {s_req_crd, s_rsp_crd, s_dat_crd, m_snp_valid, m_rsp_valid, m_dat_valid,
                         m_axi_arvalid, m_axi_awvalid, m_axi_wvalid, m_axi_rready, m_axi_bready,
                         s_apb_pready, s_apb_pslverr, fault, irq, status_fence};

  integer reset_cycles;
  integer run_cycles;
  integer cycle;
  integer errors = 0;
  integer credits = 0;

  // Checked on the falling edge, from the first cycle after reset
  initial begin
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 4;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 1500;
    repeat (reset_cycles) @(posedge clk);
    rst_n <= 1'b1;
    for (cycle = 1; cycle <= run_cycles; cycle = cycle + 1) begin
      @(negedge clk);
      if (divergence !== 1'b0) begin
        errors = errors + 1;
        if (errors <= 10) $display("ERROR cycle %0d: divergence is %b", cycle, divergence);
      end
      if (^control === 1'bx) begin
        errors = errors + 1;
        if (errors <= 10) $display("ERROR cycle %0d: unknown control output %b", cycle, control);
      end
      if (s_req_crd === 1'b1) credits = credits + 1;
    end
    if (credits == 0) begin
      errors = errors + 1;
      $display("ERROR no s_req credit within %0d cycles of reset", run_cycles);
    end
    if (errors == 0) $display("PASS netlist_reset_x (reset %0d cycles)", reset_cycles);
    else $display("FAIL netlist_reset_x: %0d errors", errors);
    $finish;
  end

endmodule
