// Chuxiong-HN top level: four address-interleaved slices, the APB decoder and the per-slice
// fault and interrupt lines. Per-slice buses are flattened, slice k in bits [k*W +: W].

`include "chx_defines.vh"

module chx_hn #(
    parameter NUM_TRK    = `CHX_NUM_TRK,
    parameter TRK_W      = 6,
    parameter NUM_SETS   = `CHX_NUM_SETS,
    parameter SET_W      = `CHX_SET_W,
    parameter NUM_WAYS   = `CHX_NUM_WAYS,
    parameter WAY_W      = 4,
    parameter REQ_DEPTH  = `CHX_REQ_DEPTH,
    parameter AXI_RD_IDS = `CHX_AXI_RD_IDS,
    parameter AXI_WR_IDS = `CHX_AXI_WR_IDS
) (
    input wire clk,
    input wire rst_n,

    input  wire [                `CHX_NUM_SLICES-1:0] s_req_valid,
    input  wire [     `CHX_NUM_SLICES*`CHX_REQ_W-1:0] s_req_flit,
    output wire [                `CHX_NUM_SLICES-1:0] s_req_crd,
    input  wire [              `CHX_NUM_SLICES*2-1:0] s_rsp_valid,
    input  wire [   `CHX_NUM_SLICES*2*`CHX_RSP_W-1:0] s_rsp_flit,
    output wire [              `CHX_NUM_SLICES*2-1:0] s_rsp_crd,
    input  wire [                `CHX_NUM_SLICES-1:0] s_dat_valid,
    input  wire [     `CHX_NUM_SLICES*`CHX_DAT_W-1:0] s_dat_flit,
    output wire [                `CHX_NUM_SLICES-1:0] s_dat_crd,
    output wire [                `CHX_NUM_SLICES-1:0] m_snp_valid,
    output wire [     `CHX_NUM_SLICES*`CHX_SNP_W-1:0] m_snp_flit,
    input  wire [                `CHX_NUM_SLICES-1:0] m_snp_crd,
    output wire [                `CHX_NUM_SLICES-1:0] m_rsp_valid,
    output wire [     `CHX_NUM_SLICES*`CHX_RSP_W-1:0] m_rsp_flit,
    input  wire [                `CHX_NUM_SLICES-1:0] m_rsp_crd,
    output wire [                `CHX_NUM_SLICES-1:0] m_dat_valid,
    output wire [     `CHX_NUM_SLICES*`CHX_DAT_W-1:0] m_dat_flit,
    input  wire [                `CHX_NUM_SLICES-1:0] m_dat_crd,
    output wire [                `CHX_NUM_SLICES-1:0] m_axi_arvalid,
    input  wire [                `CHX_NUM_SLICES-1:0] m_axi_arready,
    output wire [    `CHX_NUM_SLICES*`CHX_ARID_W-1:0] m_axi_arid,
    output wire [`CHX_NUM_SLICES*`CHX_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [              `CHX_NUM_SLICES*8-1:0] m_axi_arlen,
    output wire [              `CHX_NUM_SLICES*3-1:0] m_axi_arsize,
    output wire [              `CHX_NUM_SLICES*2-1:0] m_axi_arburst,
    output wire [                `CHX_NUM_SLICES-1:0] m_axi_awvalid,
    input  wire [                `CHX_NUM_SLICES-1:0] m_axi_awready,
    output wire [    `CHX_NUM_SLICES*`CHX_AWID_W-1:0] m_axi_awid,
    output wire [`CHX_NUM_SLICES*`CHX_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [              `CHX_NUM_SLICES*8-1:0] m_axi_awlen,
    output wire [              `CHX_NUM_SLICES*3-1:0] m_axi_awsize,
    output wire [              `CHX_NUM_SLICES*2-1:0] m_axi_awburst,
    output wire [                `CHX_NUM_SLICES-1:0] m_axi_wvalid,
    input  wire [                `CHX_NUM_SLICES-1:0] m_axi_wready,
    output wire [    `CHX_NUM_SLICES*`CHX_DATA_W-1:0] m_axi_wdata,
    output wire [      `CHX_NUM_SLICES*`CHX_BE_W-1:0] m_axi_wstrb,
    output wire [                `CHX_NUM_SLICES-1:0] m_axi_wlast,
    input  wire [                `CHX_NUM_SLICES-1:0] m_axi_rvalid,
    output wire [                `CHX_NUM_SLICES-1:0] m_axi_rready,
    input  wire [    `CHX_NUM_SLICES*`CHX_ARID_W-1:0] m_axi_rid,
    input  wire [    `CHX_NUM_SLICES*`CHX_DATA_W-1:0] m_axi_rdata,
    input  wire [              `CHX_NUM_SLICES*2-1:0] m_axi_rresp,
    input  wire [                `CHX_NUM_SLICES-1:0] m_axi_rlast,
    input  wire [                `CHX_NUM_SLICES-1:0] m_axi_bvalid,
    output wire [                `CHX_NUM_SLICES-1:0] m_axi_bready,
    input  wire [    `CHX_NUM_SLICES*`CHX_AWID_W-1:0] m_axi_bid,
    input  wire [              `CHX_NUM_SLICES*2-1:0] m_axi_bresp,
    // APB4 subordinate
    input  wire                                       s_apb_psel,
    input  wire                                       s_apb_penable,
    input  wire                                       s_apb_pwrite,
    input  wire [                `CHX_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [                `CHX_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [                                3:0] s_apb_pstrb,
    output wire [                `CHX_APB_DATA_W-1:0] s_apb_prdata,
    output wire                                       s_apb_pready,
    output wire                                       s_apb_pslverr,

    // safety outputs
    output wire [`CHX_NUM_SLICES-1:0] fault,
    output wire [`CHX_NUM_SLICES-1:0] irq
);

  localparam SLICE_W = 2;

  // APB decoder
  wire [SLICE_W-1:0] apb_slice = s_apb_paddr[`CHX_APB_SLICE];
  wire [`CHX_NUM_SLICES*`CHX_APB_DATA_W-1:0] slice_prdata;
  wire [`CHX_NUM_SLICES-1:0] slice_pready;
  wire [`CHX_NUM_SLICES-1:0] slice_pslverr;

  assign s_apb_prdata  = slice_prdata[apb_slice*`CHX_APB_DATA_W+:`CHX_APB_DATA_W];
  assign s_apb_pready  = slice_pready[apb_slice];
  assign s_apb_pslverr = slice_pslverr[apb_slice];

  // Slices
  genvar k;
  generate
    for (k = 0; k < `CHX_NUM_SLICES; k = k + 1) begin : g_slice
      chx_slice #(
          .SLICE_ID  (k),
          .NUM_TRK   (NUM_TRK),
          .TRK_W     (TRK_W),
          .NUM_SETS  (NUM_SETS),
          .SET_W     (SET_W),
          .NUM_WAYS  (NUM_WAYS),
          .WAY_W     (WAY_W),
          .REQ_DEPTH (REQ_DEPTH),
          .AXI_RD_IDS(AXI_RD_IDS),
          .AXI_WR_IDS(AXI_WR_IDS)
      ) u_slice (
          .clk(clk),
          .rst_n(rst_n),
          .s_req_valid(s_req_valid[k]),
          .s_req_flit(s_req_flit[k*(`CHX_REQ_W)+:`CHX_REQ_W]),
          .s_req_crd(s_req_crd[k]),
          .s_rsp_valid(s_rsp_valid[k*(2)+:2]),
          .s_rsp_flit(s_rsp_flit[k*(2*`CHX_RSP_W)+:2*`CHX_RSP_W]),
          .s_rsp_crd(s_rsp_crd[k*(2)+:2]),
          .s_dat_valid(s_dat_valid[k]),
          .s_dat_flit(s_dat_flit[k*(`CHX_DAT_W)+:`CHX_DAT_W]),
          .s_dat_crd(s_dat_crd[k]),
          .m_snp_valid(m_snp_valid[k]),
          .m_snp_flit(m_snp_flit[k*(`CHX_SNP_W)+:`CHX_SNP_W]),
          .m_snp_crd(m_snp_crd[k]),
          .m_rsp_valid(m_rsp_valid[k]),
          .m_rsp_flit(m_rsp_flit[k*(`CHX_RSP_W)+:`CHX_RSP_W]),
          .m_rsp_crd(m_rsp_crd[k]),
          .m_dat_valid(m_dat_valid[k]),
          .m_dat_flit(m_dat_flit[k*(`CHX_DAT_W)+:`CHX_DAT_W]),
          .m_dat_crd(m_dat_crd[k]),
          .m_axi_arvalid(m_axi_arvalid[k]),
          .m_axi_arready(m_axi_arready[k]),
          .m_axi_arid(m_axi_arid[k*(`CHX_ARID_W)+:`CHX_ARID_W]),
          .m_axi_araddr(m_axi_araddr[k*(`CHX_AXI_ADDR_W)+:`CHX_AXI_ADDR_W]),
          .m_axi_arlen(m_axi_arlen[k*(8)+:8]),
          .m_axi_arsize(m_axi_arsize[k*(3)+:3]),
          .m_axi_arburst(m_axi_arburst[k*(2)+:2]),
          .m_axi_awvalid(m_axi_awvalid[k]),
          .m_axi_awready(m_axi_awready[k]),
          .m_axi_awid(m_axi_awid[k*(`CHX_AWID_W)+:`CHX_AWID_W]),
          .m_axi_awaddr(m_axi_awaddr[k*(`CHX_AXI_ADDR_W)+:`CHX_AXI_ADDR_W]),
          .m_axi_awlen(m_axi_awlen[k*(8)+:8]),
          .m_axi_awsize(m_axi_awsize[k*(3)+:3]),
          .m_axi_awburst(m_axi_awburst[k*(2)+:2]),
          .m_axi_wvalid(m_axi_wvalid[k]),
          .m_axi_wready(m_axi_wready[k]),
          .m_axi_wdata(m_axi_wdata[k*(`CHX_DATA_W)+:`CHX_DATA_W]),
          .m_axi_wstrb(m_axi_wstrb[k*(`CHX_BE_W)+:`CHX_BE_W]),
          .m_axi_wlast(m_axi_wlast[k]),
          .m_axi_rvalid(m_axi_rvalid[k]),
          .m_axi_rready(m_axi_rready[k]),
          .m_axi_rid(m_axi_rid[k*(`CHX_ARID_W)+:`CHX_ARID_W]),
          .m_axi_rdata(m_axi_rdata[k*(`CHX_DATA_W)+:`CHX_DATA_W]),
          .m_axi_rresp(m_axi_rresp[k*(2)+:2]),
          .m_axi_rlast(m_axi_rlast[k]),
          .m_axi_bvalid(m_axi_bvalid[k]),
          .m_axi_bready(m_axi_bready[k]),
          .m_axi_bid(m_axi_bid[k*(`CHX_AWID_W)+:`CHX_AWID_W]),
          .m_axi_bresp(m_axi_bresp[k*(2)+:2]),
          .s_apb_psel(s_apb_psel && (apb_slice == k)),
          .s_apb_penable(s_apb_penable),
          .s_apb_pwrite(s_apb_pwrite),
          .s_apb_paddr(s_apb_paddr[11:0]),
          .s_apb_pwdata(s_apb_pwdata),
          .s_apb_pstrb(s_apb_pstrb),
          .s_apb_prdata(slice_prdata[k*`CHX_APB_DATA_W+:`CHX_APB_DATA_W]),
          .s_apb_pready(slice_pready[k]),
          .s_apb_pslverr(slice_pslverr[k]),
          .fault(fault[k]),
          .irq(irq[k])
      );
    end
  endgenerate


endmodule
