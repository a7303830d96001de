// Lockstep shell of one slice. Every core input reaches the main core at once and the shadow two
// cycles later through the input tap. Main outputs are delayed two cycles and compared with the
// shadow's, group by group, and the first difference blocks every outbound valid, credit return
// and row write in that same cycle and fences the slice until reset, with the fault line one
// cycle later. AXI AR, AW and W leave through parity-protected port buffers seen as credits.

`include "chx_defines.vh"

module chx_lockstep #(
    parameter TRK_W = 6,
    parameter SET_W = `CHX_SET_W,
    parameter WAY_W = 4
) (
    input wire clk,
    input wire rst_n,

    // requester ports
    input  wire                    s_req_valid,
    input  wire [  `CHX_REQ_W-1:0] s_req_flit,
    output wire                    s_req_crd,
    input  wire [             1:0] s_rsp_valid,
    input  wire [2*`CHX_RSP_W-1:0] s_rsp_flit,
    output wire [             1:0] s_rsp_crd,
    input  wire                    s_dat_valid,
    input  wire [  `CHX_DAT_W-1:0] s_dat_flit,
    output wire                    s_dat_crd,
    output wire                    m_snp_valid,
    output wire [  `CHX_SNP_W-1:0] m_snp_flit,
    input  wire                    m_snp_crd,
    output wire                    m_rsp_valid,
    output wire [  `CHX_RSP_W-1:0] m_rsp_flit,
    input  wire                    m_rsp_crd,
    output wire                    m_dat_valid,
    output wire [  `CHX_DAT_W-1:0] m_dat_flit,
    input  wire                    m_dat_crd,

    // AXI4 manager port
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    output wire [    `CHX_ARID_W-1:0] m_axi_arid,
    output wire [`CHX_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                7:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [    `CHX_AWID_W-1:0] m_axi_awid,
    output wire [`CHX_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                7:0] m_axi_awlen,
    output wire [                2:0] m_axi_awsize,
    output wire [                1:0] m_axi_awburst,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    output wire [    `CHX_DATA_W-1:0] m_axi_wdata,
    output wire [      `CHX_BE_W-1:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,
    input  wire [    `CHX_ARID_W-1:0] m_axi_rid,
    input  wire [    `CHX_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                       m_axi_rlast,
    input  wire                       m_axi_bvalid,
    output wire                       m_axi_bready,
    input  wire [    `CHX_AWID_W-1:0] m_axi_bid,
    input  wire [                1:0] m_axi_bresp,

    // main core inputs
    output wire                    main_s_req_valid,
    output wire [  `CHX_REQ_W-1:0] main_s_req_flit,
    output wire [             1:0] main_s_rsp_valid,
    output wire [2*`CHX_RSP_W-1:0] main_s_rsp_flit,
    output wire                    main_s_dat_valid,
    output wire [  `CHX_DAT_W-1:0] main_s_dat_flit,
    output wire                    main_m_snp_crd,
    output wire                    main_m_rsp_crd,
    output wire                    main_m_dat_crd,
    output wire                    main_ar_crd,
    output wire                    main_aw_crd,
    output wire                    main_w_crd,
    output wire                    main_r_event,
    output wire [ `CHX_ARID_W-1:0] main_r_id,
    output wire [ `CHX_DATA_W-1:0] main_r_data,
    output wire [             1:0] main_r_resp,
    output wire                    main_r_last,
    output wire                    main_b_event,
    output wire [ `CHX_AWID_W-1:0] main_b_id,
    output wire [             1:0] main_b_resp,
    output wire [  `CHX_RAM_W-1:0] main_ram_rd_data,
    output wire                    main_cfg_scrub_en,
    output wire [            15:0] main_cfg_scrub_interval,

    // main core outputs
    input wire                    main_s_req_crd,
    input wire [             1:0] main_s_rsp_crd,
    input wire                    main_s_dat_crd,
    input wire                    main_m_snp_valid,
    input wire [  `CHX_SNP_W-1:0] main_m_snp_flit,
    input wire                    main_m_rsp_valid,
    input wire [  `CHX_RSP_W-1:0] main_m_rsp_flit,
    input wire                    main_m_dat_valid,
    input wire [  `CHX_DAT_W-1:0] main_m_dat_flit,
    input wire                    main_ar_valid,
    input wire [ `CHX_ARID_W-1:0] main_ar_id,
    input wire [ `CHX_LINE_W-1:0] main_ar_line,
    input wire                    main_aw_valid,
    input wire [ `CHX_AWID_W-1:0] main_aw_id,
    input wire [ `CHX_LINE_W-1:0] main_aw_line,
    input wire                    main_w_valid,
    input wire [ `CHX_DATA_W-1:0] main_w_data,
    input wire [   `CHX_BE_W-1:0] main_w_strb,
    input wire                    main_w_last,
    input wire                    main_rready,
    input wire                    main_bready,
    input wire                    main_ram_rd_en,
    input wire [ `CHX_BANK_W-1:0] main_ram_rd_bank,
    input wire [`CHX_INDEX_W-1:0] main_ram_rd_index,
    input wire                    main_ram_wr_en,
    input wire [ `CHX_BANK_W-1:0] main_ram_wr_bank,
    input wire [`CHX_INDEX_W-1:0] main_ram_wr_index,
    input wire [  `CHX_RAM_W-1:0] main_ram_wr_data,
    input wire                    main_acc_valid,
    input wire [       TRK_W-1:0] main_acc_trk,
    input wire [`CHX_AGENT_W-1:0] main_acc_agent,
    input wire [`CHX_TXNID_W-1:0] main_acc_txnid,
    input wire                    main_rel_valid,
    input wire [       TRK_W-1:0] main_rel_trk,
    input wire                    main_ev_ecc_ce_valid,
    input wire                    main_ev_ecc_ue_valid,
    input wire [       SET_W-1:0] main_ev_ecc_set,
    input wire [       WAY_W-1:0] main_ev_ecc_way,
    input wire [  `CHX_ECC_W-1:0] main_ev_ecc_syndrome,
    input wire                    main_ev_ecc_index_err,
    input wire                    main_ev_axi_err_valid,
    input wire                    main_ev_axi_err_write,
    input wire                    main_ev_proto_err_valid,
    input wire                    main_core_ready,

    // shadow core reset and inputs
    output wire                    shadow_rst_n,
    output wire                    shadow_s_req_valid,
    output wire [  `CHX_REQ_W-1:0] shadow_s_req_flit,
    output wire [             1:0] shadow_s_rsp_valid,
    output wire [2*`CHX_RSP_W-1:0] shadow_s_rsp_flit,
    output wire                    shadow_s_dat_valid,
    output wire [  `CHX_DAT_W-1:0] shadow_s_dat_flit,
    output wire                    shadow_m_snp_crd,
    output wire                    shadow_m_rsp_crd,
    output wire                    shadow_m_dat_crd,
    output wire                    shadow_ar_crd,
    output wire                    shadow_aw_crd,
    output wire                    shadow_w_crd,
    output wire                    shadow_r_event,
    output wire [ `CHX_ARID_W-1:0] shadow_r_id,
    output wire [ `CHX_DATA_W-1:0] shadow_r_data,
    output wire [             1:0] shadow_r_resp,
    output wire                    shadow_r_last,
    output wire                    shadow_b_event,
    output wire [ `CHX_AWID_W-1:0] shadow_b_id,
    output wire [             1:0] shadow_b_resp,
    output wire [  `CHX_RAM_W-1:0] shadow_ram_rd_data,
    output wire                    shadow_cfg_scrub_en,
    output wire [            15:0] shadow_cfg_scrub_interval,

    // shadow core outputs
    input wire                    shadow_s_req_crd,
    input wire [             1:0] shadow_s_rsp_crd,
    input wire                    shadow_s_dat_crd,
    input wire                    shadow_m_snp_valid,
    input wire [  `CHX_SNP_W-1:0] shadow_m_snp_flit,
    input wire                    shadow_m_rsp_valid,
    input wire [  `CHX_RSP_W-1:0] shadow_m_rsp_flit,
    input wire                    shadow_m_dat_valid,
    input wire [  `CHX_DAT_W-1:0] shadow_m_dat_flit,
    input wire                    shadow_ar_valid,
    input wire [ `CHX_ARID_W-1:0] shadow_ar_id,
    input wire [ `CHX_LINE_W-1:0] shadow_ar_line,
    input wire                    shadow_aw_valid,
    input wire [ `CHX_AWID_W-1:0] shadow_aw_id,
    input wire [ `CHX_LINE_W-1:0] shadow_aw_line,
    input wire                    shadow_w_valid,
    input wire [ `CHX_DATA_W-1:0] shadow_w_data,
    input wire [   `CHX_BE_W-1:0] shadow_w_strb,
    input wire                    shadow_w_last,
    input wire                    shadow_rready,
    input wire                    shadow_bready,
    input wire                    shadow_ram_rd_en,
    input wire [ `CHX_BANK_W-1:0] shadow_ram_rd_bank,
    input wire [`CHX_INDEX_W-1:0] shadow_ram_rd_index,
    input wire                    shadow_ram_wr_en,
    input wire [ `CHX_BANK_W-1:0] shadow_ram_wr_bank,
    input wire [`CHX_INDEX_W-1:0] shadow_ram_wr_index,
    input wire [  `CHX_RAM_W-1:0] shadow_ram_wr_data,
    input wire                    shadow_acc_valid,
    input wire [       TRK_W-1:0] shadow_acc_trk,
    input wire [`CHX_AGENT_W-1:0] shadow_acc_agent,
    input wire [`CHX_TXNID_W-1:0] shadow_acc_txnid,
    input wire                    shadow_rel_valid,
    input wire [       TRK_W-1:0] shadow_rel_trk,
    input wire                    shadow_ev_ecc_ce_valid,
    input wire                    shadow_ev_ecc_ue_valid,
    input wire [       SET_W-1:0] shadow_ev_ecc_set,
    input wire [       WAY_W-1:0] shadow_ev_ecc_way,
    input wire [  `CHX_ECC_W-1:0] shadow_ev_ecc_syndrome,
    input wire                    shadow_ev_ecc_index_err,
    input wire                    shadow_ev_axi_err_valid,
    input wire                    shadow_ev_axi_err_write,
    input wire                    shadow_ev_proto_err_valid,
    input wire                    shadow_core_ready,

    // tag RAM
    input  wire [  `CHX_RAM_W-1:0] ram_rd_data,
    output wire                    ram_wr_en,
    output wire [ `CHX_BANK_W-1:0] ram_wr_bank,
    output wire [`CHX_INDEX_W-1:0] ram_wr_index,
    output wire [  `CHX_RAM_W-1:0] ram_wr_data,

    // registers
    input  wire        cfg_scrub_en,
    input  wire [15:0] cfg_scrub_interval,
    input  wire        cfg_parity_err,
    output wire        status_ready,
    output wire        status_fence,
    output wire        status_fault,
    output wire [ 2:0] fault_cause
);

  // Group widths
  localparam STATUS_W = 8;
  localparam AR_W = `CHX_ARID_W + `CHX_LINE_W;
  localparam AW_W = `CHX_AWID_W + `CHX_LINE_W;
  localparam W_W = `CHX_DATA_W + `CHX_BE_W + 1;
  localparam RAM_RD_W = `CHX_BANK_W + `CHX_INDEX_W;
  localparam RAM_WR_W = `CHX_BANK_W + `CHX_INDEX_W + `CHX_RAM_W;
  localparam ACC_W = TRK_W + `CHX_AGENT_W + `CHX_TXNID_W;
  localparam ECC_W = SET_W + WAY_W + `CHX_ECC_W + 1;

  localparam GROUPS = 13;
  localparam GROUP_STATUS = 0;
  localparam GROUP_SNP = 1;
  localparam GROUP_RSP = 2;
  localparam GROUP_DAT = 3;
  localparam GROUP_AR = 4;
  localparam GROUP_AW = 5;
  localparam GROUP_W = 6;
  localparam GROUP_RAM_RD = 7;
  localparam GROUP_RAM_WR = 8;
  localparam GROUP_ACC = 9;
  localparam GROUP_REL = 10;
  localparam GROUP_ECC = 11;
  localparam GROUP_AXI_ERR = 12;

  localparam TAP_W = 1 + `CHX_REQ_W + 2 + 2 * `CHX_RSP_W + 1 + `CHX_DAT_W + 6 +
      1 + `CHX_ARID_W + `CHX_DATA_W + 2 + 1 + 1 + `CHX_AWID_W + 2 + `CHX_RAM_W + 1 + 16;

  localparam CAUSE_DIVERGENCE = 0;
  localparam CAUSE_PORT_BUF = 1;
  localparam CAUSE_CFG_PARITY = 2;

  // Fence and comparator state
  reg en_stage1_reg;
  reg cmp_en_reg;
  reg fence_reg;
  reg fault_reg;
  reg ready_reg;
  reg [2:0] cause_reg;

  wire [GROUPS-1:0] group_mismatch;
  wire divergence;
  wire buf_error;
  wire fatal_now;
  wire block;

  // Port registers
  reg s_req_crd_reg;
  reg [1:0] s_rsp_crd_reg;
  reg s_dat_crd_reg;
  reg m_snp_valid_reg;
  reg [`CHX_SNP_W-1:0] m_snp_flit_reg;
  reg m_rsp_valid_reg;
  reg [`CHX_RSP_W-1:0] m_rsp_flit_reg;
  reg m_dat_valid_reg;
  reg [`CHX_DAT_W-1:0] m_dat_flit_reg;
  reg rready_reg;
  reg bready_reg;

  // Input tap
  wire ar_handshake = m_axi_arvalid && m_axi_arready;
  wire aw_handshake = m_axi_awvalid && m_axi_awready;
  wire w_handshake = m_axi_wvalid && m_axi_wready;
  wire r_handshake = m_axi_rvalid && rready_reg;
  wire b_handshake = m_axi_bvalid && bready_reg;

  assign main_s_req_valid        = s_req_valid;
  assign main_s_req_flit         = s_req_flit;
  assign main_s_rsp_valid        = s_rsp_valid;
  assign main_s_rsp_flit         = s_rsp_flit;
  assign main_s_dat_valid        = s_dat_valid;
  assign main_s_dat_flit         = s_dat_flit;
  assign main_m_snp_crd          = m_snp_crd;
  assign main_m_rsp_crd          = m_rsp_crd;
  assign main_m_dat_crd          = m_dat_crd;
  assign main_ar_crd             = ar_handshake;
  assign main_aw_crd             = aw_handshake;
  assign main_w_crd              = w_handshake;
  assign main_r_event            = r_handshake;
  assign main_r_id               = m_axi_rid;
  assign main_r_data             = m_axi_rdata;
  assign main_r_resp             = m_axi_rresp;
  assign main_r_last             = m_axi_rlast;
  assign main_b_event            = b_handshake;
  assign main_b_id               = m_axi_bid;
  assign main_b_resp             = m_axi_bresp;
  assign main_ram_rd_data        = ram_rd_data;
  assign main_cfg_scrub_en       = cfg_scrub_en;
  assign main_cfg_scrub_interval = cfg_scrub_interval;

  wire [TAP_W-1:0] tap_main = {
    main_s_req_valid,
    main_s_req_flit,
    main_s_rsp_valid,
    main_s_rsp_flit,
    main_s_dat_valid,
    main_s_dat_flit,
    main_m_snp_crd,
    main_m_rsp_crd,
    main_m_dat_crd,
    main_ar_crd,
    main_aw_crd,
    main_w_crd,
    main_r_event,
    main_r_id,
    main_r_data,
    main_r_resp,
    main_r_last,
    main_b_event,
    main_b_id,
    main_b_resp,
    main_ram_rd_data,
    main_cfg_scrub_en,
    main_cfg_scrub_interval
  };
  wire [TAP_W-1:0] tap_shadow;

  chx_lockstep_tap #(
      .WIDTH(TAP_W)
  ) u_tap (
      .clk         (clk),
      .rst_n       (rst_n),
      .main_in     (tap_main),
      .shadow_in   (tap_shadow),
      .shadow_rst_n(shadow_rst_n)
  );

  assign {
    shadow_s_req_valid,
    shadow_s_req_flit,
    shadow_s_rsp_valid,
    shadow_s_rsp_flit,
    shadow_s_dat_valid,
    shadow_s_dat_flit,
    shadow_m_snp_crd,
    shadow_m_rsp_crd,
    shadow_m_dat_crd,
    shadow_ar_crd,
    shadow_aw_crd,
    shadow_w_crd,
    shadow_r_event,
    shadow_r_id,
    shadow_r_data,
    shadow_r_resp,
    shadow_r_last,
    shadow_b_event,
    shadow_b_id,
    shadow_b_resp,
    shadow_ram_rd_data,
    shadow_cfg_scrub_en,
    shadow_cfg_scrub_interval
  } = tap_shadow;

  // Credits, readies and status
  wire [STATUS_W-1:0] status_delayed;
  wire unused_status_data;

  chx_lockstep_cmp #(
      .CTRL_W(STATUS_W),
      .DATA_W(1)
  ) u_cmp_status (
      .clk(clk),
      .main_ctrl({
        main_s_req_crd,
        main_s_rsp_crd,
        main_s_dat_crd,
        main_rready,
        main_bready,
        main_ev_proto_err_valid,
        main_core_ready
      }),
      .main_data(1'b0),
      .shadow_ctrl({
        shadow_s_req_crd,
        shadow_s_rsp_crd,
        shadow_s_dat_crd,
        shadow_rready,
        shadow_bready,
        shadow_ev_proto_err_valid,
        shadow_core_ready
      }),
      .shadow_data(1'b0),
      .delayed_ctrl(status_delayed),
      .delayed_data(unused_status_data),
      .mismatch(group_mismatch[GROUP_STATUS])
  );

  wire s_req_crd_delayed;
  wire [1:0] s_rsp_crd_delayed;
  wire s_dat_crd_delayed;
  wire rready_delayed;
  wire bready_delayed;
  wire unused_proto_err;
  wire core_ready_delayed;

  assign {
    s_req_crd_delayed,
    s_rsp_crd_delayed,
    s_dat_crd_delayed,
    rready_delayed,
    bready_delayed,
    unused_proto_err,
    core_ready_delayed
  } = status_delayed;

  // Outbound flits
  wire                  snp_valid_delayed;
  wire [`CHX_SNP_W-1:0] snp_flit_delayed;
  wire                  rsp_valid_delayed;
  wire [`CHX_RSP_W-1:0] rsp_flit_delayed;
  wire                  dat_valid_delayed;
  wire [`CHX_DAT_W-1:0] dat_flit_delayed;

  chx_lockstep_cmp #(
      .CTRL_W(1),
      .DATA_W(`CHX_SNP_W)
  ) u_cmp_snp (
      .clk         (clk),
      .main_ctrl   (main_m_snp_valid),
      .main_data   (main_m_snp_flit),
      .shadow_ctrl (shadow_m_snp_valid),
      .shadow_data (shadow_m_snp_flit),
      .delayed_ctrl(snp_valid_delayed),
      .delayed_data(snp_flit_delayed),
      .mismatch    (group_mismatch[GROUP_SNP])
  );

  chx_lockstep_cmp #(
      .CTRL_W(1),
      .DATA_W(`CHX_RSP_W)
  ) u_cmp_rsp (
      .clk         (clk),
      .main_ctrl   (main_m_rsp_valid),
      .main_data   (main_m_rsp_flit),
      .shadow_ctrl (shadow_m_rsp_valid),
      .shadow_data (shadow_m_rsp_flit),
      .delayed_ctrl(rsp_valid_delayed),
      .delayed_data(rsp_flit_delayed),
      .mismatch    (group_mismatch[GROUP_RSP])
  );

  chx_lockstep_cmp #(
      .CTRL_W(1),
      .DATA_W(`CHX_DAT_W)
  ) u_cmp_dat (
      .clk         (clk),
      .main_ctrl   (main_m_dat_valid),
      .main_data   (main_m_dat_flit),
      .shadow_ctrl (shadow_m_dat_valid),
      .shadow_data (shadow_m_dat_flit),
      .delayed_ctrl(dat_valid_delayed),
      .delayed_data(dat_flit_delayed),
      .mismatch    (group_mismatch[GROUP_DAT])
  );

  // AXI requests
  wire ar_valid_delayed;
  wire [AR_W-1:0] ar_delayed;
  wire aw_valid_delayed;
  wire [AW_W-1:0] aw_delayed;
  wire w_valid_delayed;
  wire [W_W-1:0] w_delayed;

  chx_lockstep_cmp #(
      .CTRL_W(1),
      .DATA_W(AR_W)
  ) u_cmp_ar (
      .clk         (clk),
      .main_ctrl   (main_ar_valid),
      .main_data   ({main_ar_id, main_ar_line}),
      .shadow_ctrl (shadow_ar_valid),
      .shadow_data ({shadow_ar_id, shadow_ar_line}),
      .delayed_ctrl(ar_valid_delayed),
      .delayed_data(ar_delayed),
      .mismatch    (group_mismatch[GROUP_AR])
  );

  chx_lockstep_cmp #(
      .CTRL_W(1),
      .DATA_W(AW_W)
  ) u_cmp_aw (
      .clk         (clk),
      .main_ctrl   (main_aw_valid),
      .main_data   ({main_aw_id, main_aw_line}),
      .shadow_ctrl (shadow_aw_valid),
      .shadow_data ({shadow_aw_id, shadow_aw_line}),
      .delayed_ctrl(aw_valid_delayed),
      .delayed_data(aw_delayed),
      .mismatch    (group_mismatch[GROUP_AW])
  );

  chx_lockstep_cmp #(
      .CTRL_W(1),
      .DATA_W(W_W)
  ) u_cmp_w (
      .clk         (clk),
      .main_ctrl   (main_w_valid),
      .main_data   ({main_w_data, main_w_strb, main_w_last}),
      .shadow_ctrl (shadow_w_valid),
      .shadow_data ({shadow_w_data, shadow_w_strb, shadow_w_last}),
      .delayed_ctrl(w_valid_delayed),
      .delayed_data(w_delayed),
      .mismatch    (group_mismatch[GROUP_W])
  );

  // Tag-RAM read address, compared two cycles after it reached the RAM
  wire unused_ram_rd_en;
  wire [RAM_RD_W-1:0] unused_ram_rd;

  chx_lockstep_cmp #(
      .CTRL_W(1),
      .DATA_W(RAM_RD_W)
  ) u_cmp_ram_rd (
      .clk         (clk),
      .main_ctrl   (main_ram_rd_en),
      .main_data   ({main_ram_rd_bank, main_ram_rd_index}),
      .shadow_ctrl (shadow_ram_rd_en),
      .shadow_data ({shadow_ram_rd_bank, shadow_ram_rd_index}),
      .delayed_ctrl(unused_ram_rd_en),
      .delayed_data(unused_ram_rd),
      .mismatch    (group_mismatch[GROUP_RAM_RD])
  );

  // Row writes
  wire ram_wr_en_delayed;
  wire [RAM_WR_W-1:0] ram_wr_delayed;

  chx_lockstep_cmp #(
      .CTRL_W(1),
      .DATA_W(RAM_WR_W)
  ) u_cmp_ram_wr (
      .clk         (clk),
      .main_ctrl   (main_ram_wr_en),
      .main_data   ({main_ram_wr_bank, main_ram_wr_index, main_ram_wr_data}),
      .shadow_ctrl (shadow_ram_wr_en),
      .shadow_data ({shadow_ram_wr_bank, shadow_ram_wr_index, shadow_ram_wr_data}),
      .delayed_ctrl(ram_wr_en_delayed),
      .delayed_data(ram_wr_delayed),
      .mismatch    (group_mismatch[GROUP_RAM_WR])
  );

  // Events. No unit consumes the compared events at present, so only their mismatch is used.
  wire unused_acc_valid;
  wire [ACC_W-1:0] unused_acc;
  wire unused_rel_valid;
  wire [TRK_W-1:0] unused_rel;
  wire [1:0] unused_ecc_valid;
  wire [ECC_W-1:0] unused_ecc;
  wire unused_axi_err_valid;
  wire unused_axi_err;

  chx_lockstep_cmp #(
      .CTRL_W(1),
      .DATA_W(ACC_W)
  ) u_cmp_acc (
      .clk         (clk),
      .main_ctrl   (main_acc_valid),
      .main_data   ({main_acc_trk, main_acc_agent, main_acc_txnid}),
      .shadow_ctrl (shadow_acc_valid),
      .shadow_data ({shadow_acc_trk, shadow_acc_agent, shadow_acc_txnid}),
      .delayed_ctrl(unused_acc_valid),
      .delayed_data(unused_acc),
      .mismatch    (group_mismatch[GROUP_ACC])
  );

  chx_lockstep_cmp #(
      .CTRL_W(1),
      .DATA_W(TRK_W)
  ) u_cmp_rel (
      .clk         (clk),
      .main_ctrl   (main_rel_valid),
      .main_data   (main_rel_trk),
      .shadow_ctrl (shadow_rel_valid),
      .shadow_data (shadow_rel_trk),
      .delayed_ctrl(unused_rel_valid),
      .delayed_data(unused_rel),
      .mismatch    (group_mismatch[GROUP_REL])
  );

  chx_lockstep_cmp #(
      .CTRL_W(2),
      .DATA_W(ECC_W)
  ) u_cmp_ecc (
      .clk(clk),
      .main_ctrl({main_ev_ecc_ce_valid, main_ev_ecc_ue_valid}),
      .main_data({main_ev_ecc_set, main_ev_ecc_way, main_ev_ecc_syndrome, main_ev_ecc_index_err}),
      .shadow_ctrl({shadow_ev_ecc_ce_valid, shadow_ev_ecc_ue_valid}),
      .shadow_data({
        shadow_ev_ecc_set, shadow_ev_ecc_way, shadow_ev_ecc_syndrome, shadow_ev_ecc_index_err
      }),
      .delayed_ctrl(unused_ecc_valid),
      .delayed_data(unused_ecc),
      .mismatch(group_mismatch[GROUP_ECC])
  );

  chx_lockstep_cmp #(
      .CTRL_W(1),
      .DATA_W(1)
  ) u_cmp_axi_err (
      .clk         (clk),
      .main_ctrl   (main_ev_axi_err_valid),
      .main_data   (main_ev_axi_err_write),
      .shadow_ctrl (shadow_ev_axi_err_valid),
      .shadow_data (shadow_ev_axi_err_write),
      .delayed_ctrl(unused_axi_err_valid),
      .delayed_data(unused_axi_err),
      .mismatch    (group_mismatch[GROUP_AXI_ERR])
  );

  // Fence
  assign divergence = cmp_en_reg && (|group_mismatch);
  assign fatal_now = divergence || buf_error || cfg_parity_err;
  assign block = !rst_n || !cmp_en_reg || fence_reg || fatal_now;

  // The comparator is enabled two cycles after reset, when the shadow has left its own reset and
  // the main output delay holds only post-reset values.
  always @(posedge clk) begin
    if (!rst_n) begin
      en_stage1_reg <= 1'b0;
      cmp_en_reg    <= 1'b0;
      fence_reg     <= 1'b0;
      fault_reg     <= 1'b0;
      ready_reg     <= 1'b0;
      cause_reg     <= 3'b000;
    end else begin
      en_stage1_reg <= 1'b1;
      cmp_en_reg    <= en_stage1_reg;
      fence_reg     <= fence_reg || fatal_now;
      fault_reg     <= fault_reg || fatal_now;
      ready_reg     <= cmp_en_reg && core_ready_delayed;
      if (!fence_reg) begin
        cause_reg[CAUSE_DIVERGENCE] <= divergence;
        cause_reg[CAUSE_PORT_BUF]   <= buf_error;
        cause_reg[CAUSE_CFG_PARITY] <= cfg_parity_err;
      end
    end
  end

  // Outbound port registers
  wire pass = !block;

  always @(posedge clk) begin
    if (!rst_n) begin
      s_req_crd_reg   <= 1'b0;
      s_rsp_crd_reg   <= 2'b00;
      s_dat_crd_reg   <= 1'b0;
      m_snp_valid_reg <= 1'b0;
      m_rsp_valid_reg <= 1'b0;
      m_dat_valid_reg <= 1'b0;
      rready_reg      <= 1'b0;
      bready_reg      <= 1'b0;
    end else begin
      s_req_crd_reg   <= s_req_crd_delayed && pass;
      s_rsp_crd_reg   <= s_rsp_crd_delayed & {2{pass}};
      s_dat_crd_reg   <= s_dat_crd_delayed && pass;
      m_snp_valid_reg <= snp_valid_delayed && pass;
      m_rsp_valid_reg <= rsp_valid_delayed && pass;
      m_dat_valid_reg <= dat_valid_delayed && pass;
      rready_reg      <= rready_delayed && pass;
      bready_reg      <= bready_delayed && pass;
    end
  end

  always @(posedge clk) begin
    if (snp_valid_delayed && pass) begin
      m_snp_flit_reg <= snp_flit_delayed;
    end
    if (rsp_valid_delayed && pass) begin
      m_rsp_flit_reg <= rsp_flit_delayed;
    end
    if (dat_valid_delayed && pass) begin
      m_dat_flit_reg <= dat_flit_delayed;
    end
  end

  assign s_req_crd    = s_req_crd_reg;
  assign s_rsp_crd    = s_rsp_crd_reg;
  assign s_dat_crd    = s_dat_crd_reg;
  assign m_snp_valid  = m_snp_valid_reg;
  assign m_snp_flit   = m_snp_flit_reg;
  assign m_rsp_valid  = m_rsp_valid_reg;
  assign m_rsp_flit   = m_rsp_flit_reg;
  assign m_dat_valid  = m_dat_valid_reg;
  assign m_dat_flit   = m_dat_flit_reg;
  assign m_axi_rready = rready_reg;
  assign m_axi_bready = bready_reg;

  // AXI port buffers. A fenced slice drops its AXI valids, even before a handshake, because an
  // entry or pointer of a slice in an unknown state could send a write to any address.
  wire ar_error;
  wire aw_error;
  wire w_error;
  wire [`CHX_LINE_W-1:0] ar_port_line;
  wire [`CHX_LINE_W-1:0] aw_port_line;

  assign buf_error = ar_error || aw_error || w_error;

  chx_port_buf #(
      .WIDTH(AR_W),
      .DEPTH(`CHX_AR_BUF_DEPTH),
      .PTR_W($clog2(`CHX_AR_BUF_DEPTH))
  ) u_ar_buf (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ar_valid_delayed && pass),
      .push_data (ar_delayed),
      .hold      (fence_reg),
      .out_valid (m_axi_arvalid),
      .out_data  ({m_axi_arid, ar_port_line}),
      .out_ready (m_axi_arready),
      .error     (ar_error)
  );

  chx_port_buf #(
      .WIDTH(AW_W),
      .DEPTH(`CHX_AW_BUF_DEPTH),
      .PTR_W($clog2(`CHX_AW_BUF_DEPTH))
  ) u_aw_buf (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(aw_valid_delayed && pass),
      .push_data (aw_delayed),
      .hold      (fence_reg),
      .out_valid (m_axi_awvalid),
      .out_data  ({m_axi_awid, aw_port_line}),
      .out_ready (m_axi_awready),
      .error     (aw_error)
  );

  chx_port_buf #(
      .WIDTH(W_W),
      .DEPTH(`CHX_W_BUF_DEPTH),
      .PTR_W($clog2(`CHX_W_BUF_DEPTH))
  ) u_w_buf (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(w_valid_delayed && pass),
      .push_data (w_delayed),
      .hold      (fence_reg),
      .out_valid (m_axi_wvalid),
      .out_data  ({m_axi_wdata, m_axi_wstrb, m_axi_wlast}),
      .out_ready (m_axi_wready),
      .error     (w_error)
  );

  assign m_axi_araddr = {ar_port_line, {`CHX_OFFSET_W{1'b0}}};
  assign m_axi_arlen = `CHX_AXI_LEN;
  assign m_axi_arsize = `CHX_AXI_SIZE;
  assign m_axi_arburst = `CHX_AXI_BURST_INCR;
  assign m_axi_awaddr = {aw_port_line, {`CHX_OFFSET_W{1'b0}}};
  assign m_axi_awlen = `CHX_AXI_LEN;
  assign m_axi_awsize = `CHX_AXI_SIZE;
  assign m_axi_awburst = `CHX_AXI_BURST_INCR;

  // Compared row write, straight to the RAM in the compare cycle
  assign ram_wr_en = ram_wr_en_delayed && pass;
  assign {ram_wr_bank, ram_wr_index, ram_wr_data} = ram_wr_delayed;

  // Status
  assign status_ready = ready_reg;
  assign status_fence = fence_reg;
  assign status_fault = fault_reg;
  assign fault_cause = cause_reg;

endmodule
