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
  wire [     `CHX_SNP_W-1:0] m_snp_flit;
  wire                       m_rsp_valid;
  wire [     `CHX_RSP_W-1:0] m_rsp_flit;
  wire                       m_dat_valid;
  wire [     `CHX_DAT_W-1:0] m_dat_flit;
  wire                       m_axi_arvalid;
  wire [    `CHX_ARID_W-1:0] m_axi_arid;
  wire [`CHX_AXI_ADDR_W-1:0] m_axi_araddr;
  wire [                7:0] m_axi_arlen;
  wire [                2:0] m_axi_arsize;
  wire [                1:0] m_axi_arburst;
  wire                       m_axi_awvalid;
  wire [    `CHX_AWID_W-1:0] m_axi_awid;
  wire [`CHX_AXI_ADDR_W-1:0] m_axi_awaddr;
  wire [                7:0] m_axi_awlen;
  wire [                2:0] m_axi_awsize;
  wire [                1:0] m_axi_awburst;
  wire                       m_axi_wvalid;
  wire [    `CHX_DATA_W-1:0] m_axi_wdata;
  wire [      `CHX_BE_W-1:0] m_axi_wstrb;
  wire                       m_axi_wlast;
  wire                       m_axi_rready;
  wire                       m_axi_bready;
  wire [`CHX_APB_DATA_W-1:0] s_apb_prdata;
  wire                       s_apb_pready;
  wire                       s_apb_pslverr;
  wire                       fault;
  wire                       irq;
  wire                       divergence;
  wire                       status_fence;

  // tag RAM outside the netlist
  wire                       ram_rd_en;
  wire [    `CHX_BANK_W-1:0] ram_rd_bank;
  wire [   `CHX_INDEX_W-1:0] ram_rd_index;
  wire [     `CHX_RAM_W-1:0] ram_rd_data;
  wire                       ram_wr_en;
  wire [    `CHX_BANK_W-1:0] ram_wr_bank;
  wire [   `CHX_INDEX_W-1:0] ram_wr_index;
  wire [     `CHX_RAM_W-1:0] ram_wr_data;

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
      .m_axi_arid          (m_axi_arid),
      .m_axi_araddr        (m_axi_araddr),
      .m_axi_arlen         (m_axi_arlen),
      .m_axi_arsize        (m_axi_arsize),
      .m_axi_arburst       (m_axi_arburst),
      .m_axi_arready       (zero),
      .m_axi_awvalid       (m_axi_awvalid),
      .m_axi_awid          (m_axi_awid),
      .m_axi_awaddr        (m_axi_awaddr),
      .m_axi_awlen         (m_axi_awlen),
      .m_axi_awsize        (m_axi_awsize),
      .m_axi_awburst       (m_axi_awburst),
      .m_axi_awready       (zero),
      .m_axi_wvalid        (m_axi_wvalid),
      .m_axi_wdata         (m_axi_wdata),
      .m_axi_wstrb         (m_axi_wstrb),
      .m_axi_wlast         (m_axi_wlast),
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
      .s_apb_prdata        (s_apb_prdata),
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

  wire [16:0] control = {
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
    status_fence
  };

  wire [`CHX_SNP_W+`CHX_RSP_W+`CHX_DAT_W-1:0] flits = {m_snp_flit, m_rsp_flit, m_dat_flit};

  wire [`CHX_ARID_W+`CHX_AWID_W+2*`CHX_AXI_ADDR_W+`CHX_DATA_W+`CHX_BE_W+26:0] axi_payload = {
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast
  };

  integer reset_cycles;
  integer run_cycles;
  integer cycle;
  integer errors = 0;
  integer credits = 0;
  integer unknown_cycles = 0;
  integer first_unknown = 0;
  reg unknown;

  function integer unknown_bits(input [`CHX_DAT_W-1:0] value);
    integer bit_index;
    begin
      unknown_bits = 0;
      for (bit_index = 0; bit_index < `CHX_DAT_W; bit_index = bit_index + 1)
      if (value[bit_index] === 1'bx || value[bit_index] === 1'bz) unknown_bits = unknown_bits + 1;
    end
  endfunction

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
      if (fault !== 1'b0) begin
        errors = errors + 1;
        if (errors <= 10) $display("ERROR cycle %0d: fault line is %b", cycle, fault);
      end
      if (^control === 1'bx) begin
        errors = errors + 1;
        if (errors <= 10) $display("ERROR cycle %0d: unknown control output %b", cycle, control);
      end

      // payloads count once per port group and cycle, so that the log stays short
      unknown = 1'b0;
      if (^flits === 1'bx) begin
        unknown = 1'b1;
        if (unknown_cycles < 3)
          $display(
              "ERROR cycle %0d: unknown flit bits, snoop %0d, response %0d, data %0d",
              cycle,
              unknown_bits(
                  m_snp_flit
              ),
              unknown_bits(
                  m_rsp_flit
              ),
              unknown_bits(
                  m_dat_flit
              )
          );
      end
      if (^axi_payload === 1'bx) begin
        unknown = 1'b1;
        if (unknown_cycles < 3)
          $display(
              "ERROR cycle %0d: unknown AXI payload bits, AR %0d, AW %0d, W %0d",
              cycle,
              unknown_bits(
                  {m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst}
              ),
              unknown_bits(
                  {m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst}
              ),
              unknown_bits(
                  {m_axi_wdata, m_axi_wstrb, m_axi_wlast}
              )
          );
      end
      if (^s_apb_prdata === 1'bx) begin
        unknown = 1'b1;
        if (unknown_cycles < 3) $display("ERROR cycle %0d: unknown PRDATA %h", cycle, s_apb_prdata);
      end
      if (unknown) begin
        if (unknown_cycles == 0) first_unknown = cycle;
        unknown_cycles = unknown_cycles + 1;
      end

      if (s_req_crd === 1'b1) credits = credits + 1;
    end
    if (unknown_cycles > 0) begin
      errors = errors + unknown_cycles;
      $display("ERROR unknown payload output in %0d cycles, the first %0d", unknown_cycles,
               first_unknown);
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
