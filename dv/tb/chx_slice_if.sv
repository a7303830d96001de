// Port signals of one slice, as seen by the testbench

`include "chx_defines.vh"

interface chx_slice_if (
    input logic clk,
    input logic rst_n
);
  // requester inbound
  logic                       s_req_valid;
  logic [     `CHX_REQ_W-1:0] s_req_flit;
  logic                       s_req_crd;
  logic [                1:0] s_rsp_valid;
  logic [   2*`CHX_RSP_W-1:0] s_rsp_flit;
  logic [                1:0] s_rsp_crd;
  logic                       s_dat_valid;
  logic [     `CHX_DAT_W-1:0] s_dat_flit;
  logic                       s_dat_crd;

  // requester outbound
  logic                       m_snp_valid;
  logic [     `CHX_SNP_W-1:0] m_snp_flit;
  logic                       m_snp_crd;
  logic                       m_rsp_valid;
  logic [     `CHX_RSP_W-1:0] m_rsp_flit;
  logic                       m_rsp_crd;
  logic                       m_dat_valid;
  logic [     `CHX_DAT_W-1:0] m_dat_flit;
  logic                       m_dat_crd;

  // AXI4 manager
  logic                       arvalid;
  logic                       arready;
  logic [    `CHX_ARID_W-1:0] arid;
  logic [`CHX_AXI_ADDR_W-1:0] araddr;
  logic [                7:0] arlen;
  logic [                2:0] arsize;
  logic [                1:0] arburst;
  logic                       awvalid;
  logic                       awready;
  logic [    `CHX_AWID_W-1:0] awid;
  logic [`CHX_AXI_ADDR_W-1:0] awaddr;
  logic [                7:0] awlen;
  logic [                2:0] awsize;
  logic [                1:0] awburst;
  logic                       wvalid;
  logic                       wready;
  logic [    `CHX_DATA_W-1:0] wdata;
  logic [      `CHX_BE_W-1:0] wstrb;
  logic                       wlast;
  logic                       rvalid;
  logic                       rready;
  logic [    `CHX_ARID_W-1:0] rid;
  logic [    `CHX_DATA_W-1:0] rdata;
  logic [                1:0] rresp;
  logic                       rlast;
  logic                       bvalid;
  logic                       bready;
  logic [    `CHX_AWID_W-1:0] bid;
  logic [                1:0] bresp;

  // safety outputs
  logic                       fault;
  logic                       irq;
endinterface

// APB4 port of the node
interface chx_apb_if (
    input logic clk,
    input logic rst_n
);
  logic                       psel;
  logic                       penable;
  logic                       pwrite;
  logic [`CHX_APB_ADDR_W-1:0] paddr;
  logic [`CHX_APB_DATA_W-1:0] pwdata;
  logic [                3:0] pstrb;
  logic [`CHX_APB_DATA_W-1:0] prdata;
  logic                       pready;
  logic                       pslverr;
endinterface
