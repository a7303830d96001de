// Fence proof harness: the lockstep shell and the fault manager, with both cores' outputs, the
// port inputs and the tag-RAM read data left free

`include "chx_defines.vh"

module fv_fence #(
    parameter NUM_TRK   = 8,
    parameter TRK_W     = 3,
    parameter SET_W     = 2,
    parameter WAY_W     = 4,
    parameter REQ_DEPTH = `CHX_REQ_DEPTH,
    parameter RDQ_DEPTH = 4,
    parameter RDQ_W     = 2
) (
    input wire clk,
    input wire rst_n,
    input wire s_req_valid,
    input wire [`CHX_REQ_W-1:0] s_req_flit,
    input wire [1:0] s_rsp_valid,
    input wire [2*`CHX_RSP_W-1:0] s_rsp_flit,
    input wire s_dat_valid,
    input wire [`CHX_DAT_W-1:0] s_dat_flit,
    input wire m_snp_crd,
    input wire m_rsp_crd,
    input wire m_dat_crd,
    input wire m_axi_arready,
    input wire m_axi_awready,
    input wire m_axi_wready,
    input wire m_axi_rvalid,
    input wire [`CHX_ARID_W-1:0] m_axi_rid,
    input wire [`CHX_DATA_W-1:0] m_axi_rdata,
    input wire [1:0] m_axi_rresp,
    input wire m_axi_rlast,
    input wire m_axi_bvalid,
    input wire [`CHX_AWID_W-1:0] m_axi_bid,
    input wire [1:0] m_axi_bresp,
    input wire main_s_req_crd,
    input wire [1:0] main_s_rsp_crd,
    input wire main_s_dat_crd,
    input wire main_m_snp_valid,
    input wire [`CHX_SNP_W-1:0] main_m_snp_flit,
    input wire main_m_rsp_valid,
    input wire [`CHX_RSP_W-1:0] main_m_rsp_flit,
    input wire main_m_dat_valid,
    input wire [`CHX_DATH_W-1:0] main_m_dat_flit,
    input wire [`CHX_RDF_W+1:0] main_m_dat_slot,
    input wire [`CHX_LINE_W-1:0] main_m_dat_addr,
    input wire main_ar_valid,
    input wire [`CHX_ARID_W-1:0] main_ar_id,
    input wire [`CHX_LINE_W-1:0] main_ar_line,
    input wire main_aw_valid,
    input wire [`CHX_AWID_W-1:0] main_aw_id,
    input wire [`CHX_LINE_W-1:0] main_aw_line,
    input wire main_w_valid,
    input wire [`CHX_DBL_W-1:0] main_w_line,
    input wire main_w_beat,
    input wire [1:0] main_w_gen,
    input wire [`CHX_BE_W-1:0] main_w_strb,
    input wire main_w_last,
    input wire [`CHX_LINE_W-1:0] main_w_addr,
    input wire main_dbw_valid,
    input wire [`CHX_DBL_W-1:0] main_dbw_line,
    input wire main_dbw_beat,
    input wire [1:0] main_dbw_gen,
    input wire [`CHX_BE_W-1:0] main_dbw_take,
    input wire [`CHX_DB_WORDS-1:0] main_dbw_merge,
    input wire [`CHX_LINE_W-1:0] main_dbw_addr,
    input wire main_rready,
    input wire main_bready,
    input wire main_ram_rd_en,
    input wire [`CHX_BANK_W-1:0] main_ram_rd_bank,
    input wire [`CHX_INDEX_W-1:0] main_ram_rd_index,
    input wire main_ram_wr_en,
    input wire [`CHX_BANK_W-1:0] main_ram_wr_bank,
    input wire [`CHX_INDEX_W-1:0] main_ram_wr_index,
    input wire [`CHX_RAM_W-1:0] main_ram_wr_data,
    input wire main_acc_valid,
    input wire [TRK_W-1:0] main_acc_trk,
    input wire [`CHX_AGENT_W-1:0] main_acc_agent,
    input wire [`CHX_TXNID_W-1:0] main_acc_txnid,
    input wire main_rel_valid,
    input wire [TRK_W-1:0] main_rel_trk,
    input wire main_ev_ecc_ce_valid,
    input wire main_ev_ecc_ue_valid,
    input wire [SET_W-1:0] main_ev_ecc_set,
    input wire [WAY_W-1:0] main_ev_ecc_way,
    input wire [`CHX_ECC_W-1:0] main_ev_ecc_syndrome,
    input wire main_ev_ecc_index_err,
    input wire main_ev_axi_err_valid,
    input wire main_ev_axi_err_write,
    input wire main_ev_proto_err_valid,
    input wire [`CHX_ARID_W-1:0] main_ev_axi_err_id,
    input wire [1:0] main_ev_axi_err_resp,
    input wire main_ev_proto_err_more,
    input wire [`CHX_AGENT_W-1:0] main_ev_proto_err_agent,
    input wire [`CHX_PCHAN_W-1:0] main_ev_proto_err_chan,
    input wire [2:0] main_ev_proto_err_opcode,
    input wire [`CHX_PERR_W-1:0] main_ev_proto_err_reason,
    input wire main_ev_quar_overflow,
    input wire main_ev_move_valid,
    input wire [TRK_W-1:0] main_ev_move_trk,
    input wire [RDQ_W-1:0] main_ev_move_rdq,
    input wire [`CHX_AGENT_W-1:0] main_ev_move_agent,
    input wire [`CHX_TXNID_W-1:0] main_ev_move_txnid,
    input wire main_ev_move_ack,
    input wire main_rdq_rel_valid,
    input wire [RDQ_W-1:0] main_rdq_rel_idx,
    input wire [WAY_W-1:0] main_ev_ecc_ce_way,
    input wire [`CHX_ECC_W-1:0] main_ev_ecc_ce_syndrome,
    input wire [WAY_W:0] main_ev_ecc_ce_count,
    input wire [WAY_W:0] main_ev_ecc_ue_count,
    input wire [`CHX_QUAR_DEPTH-1:0] main_quar_valid,
    input wire [`CHX_QUAR_DEPTH*SET_W-1:0] main_quar_set,
    input wire [`CHX_QUAR_DEPTH-1:0] main_quar_rebuild,
    input wire main_core_ready,
    input wire shadow_s_req_crd,
    input wire [1:0] shadow_s_rsp_crd,
    input wire shadow_s_dat_crd,
    input wire shadow_m_snp_valid,
    input wire [`CHX_SNP_W-1:0] shadow_m_snp_flit,
    input wire shadow_m_rsp_valid,
    input wire [`CHX_RSP_W-1:0] shadow_m_rsp_flit,
    input wire shadow_m_dat_valid,
    input wire [`CHX_DATH_W-1:0] shadow_m_dat_flit,
    input wire [`CHX_RDF_W+1:0] shadow_m_dat_slot,
    input wire [`CHX_LINE_W-1:0] shadow_m_dat_addr,
    input wire shadow_ar_valid,
    input wire [`CHX_ARID_W-1:0] shadow_ar_id,
    input wire [`CHX_LINE_W-1:0] shadow_ar_line,
    input wire shadow_aw_valid,
    input wire [`CHX_AWID_W-1:0] shadow_aw_id,
    input wire [`CHX_LINE_W-1:0] shadow_aw_line,
    input wire shadow_w_valid,
    input wire [`CHX_DBL_W-1:0] shadow_w_line,
    input wire shadow_w_beat,
    input wire [1:0] shadow_w_gen,
    input wire [`CHX_BE_W-1:0] shadow_w_strb,
    input wire shadow_w_last,
    input wire [`CHX_LINE_W-1:0] shadow_w_addr,
    input wire shadow_dbw_valid,
    input wire [`CHX_DBL_W-1:0] shadow_dbw_line,
    input wire shadow_dbw_beat,
    input wire [1:0] shadow_dbw_gen,
    input wire [`CHX_BE_W-1:0] shadow_dbw_take,
    input wire [`CHX_DB_WORDS-1:0] shadow_dbw_merge,
    input wire [`CHX_LINE_W-1:0] shadow_dbw_addr,
    input wire shadow_rready,
    input wire shadow_bready,
    input wire shadow_ram_rd_en,
    input wire [`CHX_BANK_W-1:0] shadow_ram_rd_bank,
    input wire [`CHX_INDEX_W-1:0] shadow_ram_rd_index,
    input wire shadow_ram_wr_en,
    input wire [`CHX_BANK_W-1:0] shadow_ram_wr_bank,
    input wire [`CHX_INDEX_W-1:0] shadow_ram_wr_index,
    input wire [`CHX_RAM_W-1:0] shadow_ram_wr_data,
    input wire shadow_acc_valid,
    input wire [TRK_W-1:0] shadow_acc_trk,
    input wire [`CHX_AGENT_W-1:0] shadow_acc_agent,
    input wire [`CHX_TXNID_W-1:0] shadow_acc_txnid,
    input wire shadow_rel_valid,
    input wire [TRK_W-1:0] shadow_rel_trk,
    input wire shadow_ev_ecc_ce_valid,
    input wire shadow_ev_ecc_ue_valid,
    input wire [SET_W-1:0] shadow_ev_ecc_set,
    input wire [WAY_W-1:0] shadow_ev_ecc_way,
    input wire [`CHX_ECC_W-1:0] shadow_ev_ecc_syndrome,
    input wire shadow_ev_ecc_index_err,
    input wire shadow_ev_axi_err_valid,
    input wire shadow_ev_axi_err_write,
    input wire shadow_ev_proto_err_valid,
    input wire [`CHX_ARID_W-1:0] shadow_ev_axi_err_id,
    input wire [1:0] shadow_ev_axi_err_resp,
    input wire shadow_ev_proto_err_more,
    input wire [`CHX_AGENT_W-1:0] shadow_ev_proto_err_agent,
    input wire [`CHX_PCHAN_W-1:0] shadow_ev_proto_err_chan,
    input wire [2:0] shadow_ev_proto_err_opcode,
    input wire [`CHX_PERR_W-1:0] shadow_ev_proto_err_reason,
    input wire shadow_ev_quar_overflow,
    input wire shadow_ev_move_valid,
    input wire [TRK_W-1:0] shadow_ev_move_trk,
    input wire [RDQ_W-1:0] shadow_ev_move_rdq,
    input wire [`CHX_AGENT_W-1:0] shadow_ev_move_agent,
    input wire [`CHX_TXNID_W-1:0] shadow_ev_move_txnid,
    input wire shadow_ev_move_ack,
    input wire shadow_rdq_rel_valid,
    input wire [RDQ_W-1:0] shadow_rdq_rel_idx,
    input wire [WAY_W-1:0] shadow_ev_ecc_ce_way,
    input wire [`CHX_ECC_W-1:0] shadow_ev_ecc_ce_syndrome,
    input wire [WAY_W:0] shadow_ev_ecc_ce_count,
    input wire [WAY_W:0] shadow_ev_ecc_ue_count,
    input wire [`CHX_QUAR_DEPTH-1:0] shadow_quar_valid,
    input wire [`CHX_QUAR_DEPTH*SET_W-1:0] shadow_quar_set,
    input wire [`CHX_QUAR_DEPTH-1:0] shadow_quar_rebuild,
    input wire shadow_core_ready,
    input wire [`CHX_RAM_W-1:0] ram_rd_data,
    input wire cfg_scrub_en,
    input wire [15:0] cfg_scrub_interval,
    input wire cfg_parity_err,
    input wire [`CHX_DATA_W-1:0] md_data,
    input wire md_ue,
    input wire md_mismatch,
    input wire wq_valid,
    input wire [`CHX_DCODE_W-1:0] wq_code,
    input wire [`CHX_DBL_W+2:0] wq_fold,
    input wire [`CHX_BE_W-1:0] wq_strb,
    input wire [`CHX_DB_WORDS-1:0] wq_row_mismatch,
    input wire wq_last,
    input wire [`CHX_LINE_W-1:0] wq_addr
);

  // compared line-data commands and the R push
  wire r_push;
  wire cmp_dbw_valid;
  wire cmp_wrd_valid;
  wire cmp_md_valid;

  // shell outputs
  wire s_req_crd;
  wire [1:0] s_rsp_crd;
  wire s_dat_crd;
  wire m_snp_valid;
  wire [`CHX_SNP_W-1:0] m_snp_flit;
  wire m_rsp_valid;
  wire [`CHX_RSP_W-1:0] m_rsp_flit;
  wire m_dat_valid;
  wire [`CHX_DAT_W-1:0] m_dat_flit;
  wire m_axi_arvalid;
  wire [`CHX_ARID_W-1:0] m_axi_arid;
  wire [`CHX_AXI_ADDR_W-1:0] m_axi_araddr;
  wire [7:0] m_axi_arlen;
  wire [2:0] m_axi_arsize;
  wire [1:0] m_axi_arburst;
  wire m_axi_awvalid;
  wire [`CHX_AWID_W-1:0] m_axi_awid;
  wire [`CHX_AXI_ADDR_W-1:0] m_axi_awaddr;
  wire [7:0] m_axi_awlen;
  wire [2:0] m_axi_awsize;
  wire [1:0] m_axi_awburst;
  wire m_axi_wvalid;
  wire [`CHX_DATA_W-1:0] m_axi_wdata;
  wire [`CHX_BE_W-1:0] m_axi_wstrb;
  wire m_axi_wlast;
  wire m_axi_rready;
  wire m_axi_bready;
  wire main_s_req_valid;
  wire [`CHX_REQ_W-1:0] main_s_req_flit;
  wire [1:0] main_s_rsp_valid;
  wire [2*`CHX_RSP_W-1:0] main_s_rsp_flit;
  wire main_s_dat_valid;
  wire [`CHX_DATH_W-1:0] main_s_dat_flit;
  wire main_m_snp_crd;
  wire main_m_rsp_crd;
  wire main_m_dat_crd;
  wire main_ar_crd;
  wire main_aw_crd;
  wire main_w_crd;
  wire main_r_event;
  wire [`CHX_ARID_W-1:0] main_r_id;
  wire [`CHX_DATA_W-1:0] main_r_data;
  wire [1:0] main_r_resp;
  wire main_r_last;
  wire main_b_event;
  wire [`CHX_AWID_W-1:0] main_b_id;
  wire [1:0] main_b_resp;
  wire [`CHX_RAM_W-1:0] main_ram_rd_data;
  wire main_cfg_scrub_en;
  wire [15:0] main_cfg_scrub_interval;
  wire shadow_rst_n;
  wire shadow_s_req_valid;
  wire [`CHX_REQ_W-1:0] shadow_s_req_flit;
  wire [1:0] shadow_s_rsp_valid;
  wire [2*`CHX_RSP_W-1:0] shadow_s_rsp_flit;
  wire shadow_s_dat_valid;
  wire [`CHX_DATH_W-1:0] shadow_s_dat_flit;
  wire shadow_m_snp_crd;
  wire shadow_m_rsp_crd;
  wire shadow_m_dat_crd;
  wire shadow_ar_crd;
  wire shadow_aw_crd;
  wire shadow_w_crd;
  wire shadow_r_event;
  wire [`CHX_ARID_W-1:0] shadow_r_id;
  wire [`CHX_DATA_W-1:0] shadow_r_data;
  wire [1:0] shadow_r_resp;
  wire shadow_r_last;
  wire shadow_b_event;
  wire [`CHX_AWID_W-1:0] shadow_b_id;
  wire [1:0] shadow_b_resp;
  wire [`CHX_RAM_W-1:0] shadow_ram_rd_data;
  wire shadow_cfg_scrub_en;
  wire [15:0] shadow_cfg_scrub_interval;
  wire ram_wr_en;
  wire [`CHX_BANK_W-1:0] ram_wr_bank;
  wire [`CHX_INDEX_W-1:0] ram_wr_index;
  wire [`CHX_RAM_W-1:0] ram_wr_data;
  wire status_ready;
  wire divergence;
  wire buf_error;
  wire quar_overflow;
  wire cmp_en;
  wire cmp_snp_valid;
  wire [`CHX_SNP_W-1:0] cmp_snp_flit;
  wire cmp_rsp_valid;
  wire [`CHX_RSP_W-1:0] cmp_rsp_flit;
  wire cmp_dat_valid;
  wire [`CHX_DATH_W-1:0] cmp_dat_flit;
  wire cmp_req_crd;
  wire [1:0] cmp_rsp_crd;
  wire cmp_dat_crd;
  wire cmp_acc_valid;
  wire [TRK_W-1:0] cmp_acc_trk;
  wire [`CHX_AGENT_W-1:0] cmp_acc_agent;
  wire [`CHX_TXNID_W-1:0] cmp_acc_txnid;
  wire cmp_rel_valid;
  wire [TRK_W-1:0] cmp_rel_trk;
  wire cmp_ecc_ce_valid;
  wire cmp_ecc_ue_valid;
  wire [SET_W-1:0] cmp_ecc_set;
  wire [WAY_W-1:0] cmp_ecc_way;
  wire [`CHX_ECC_W-1:0] cmp_ecc_syndrome;
  wire cmp_ecc_index_err;
  wire cmp_axi_err_valid;
  wire cmp_axi_err_write;
  wire [`CHX_ARID_W-1:0] cmp_axi_err_id;
  wire [1:0] cmp_axi_err_resp;
  wire cmp_proto_err_valid;
  wire cmp_proto_err_more;
  wire [`CHX_AGENT_W-1:0] cmp_proto_err_agent;
  wire [`CHX_PCHAN_W-1:0] cmp_proto_err_chan;
  wire [2:0] cmp_proto_err_opcode;
  wire [`CHX_PERR_W-1:0] cmp_proto_err_reason;
  wire [`CHX_QUAR_DEPTH-1:0] cmp_quar_valid;
  wire [`CHX_QUAR_DEPTH*SET_W-1:0] cmp_quar_set;
  wire [`CHX_QUAR_DEPTH-1:0] cmp_quar_rebuild;
  wire w_buf_valid;
  wire [`CHX_CMP_GROUPS-1:0] group_quiet;
  wire cmp_test_seen;

  // fault manager outputs
  wire fatal;
  wire safe;
  wire fm_req_crd;
  wire [1:0] fm_rsp_crd;
  wire fm_dat_crd;
  wire fm_rsp_valid;
  wire [`CHX_RSP_W-1:0] fm_rsp_flit;
  wire fm_dat_valid;
  wire [`CHX_DAT_W-1:0] fm_dat_flit;
  wire fm_rready;
  wire fm_bready;
  wire fm_w_open;
  wire fm_w_strip;
  wire aw_bad;
  wire w_bad;
  wire cmp_move_valid;
  wire [TRK_W-1:0] cmp_move_trk;
  wire [RDQ_W-1:0] cmp_move_rdq;
  wire [`CHX_AGENT_W-1:0] cmp_move_agent;
  wire [`CHX_TXNID_W-1:0] cmp_move_txnid;
  wire cmp_move_ack;
  wire cmp_rdq_rel_valid;
  wire [RDQ_W-1:0] cmp_rdq_rel_idx;
  wire fm_w_valid;
  wire fm_w_last;
  wire fault;
  wire [`CHX_CAUSE_W-1:0] fault_cause;
  wire drained;
  wire ev_retry_valid;

  chx_lockstep #(
      .TRK_W(TRK_W),
      .RDQ_W(RDQ_W),
      .SET_W(SET_W),
      .WAY_W(WAY_W)
  ) u_lockstep (
      .clk(clk),
      .rst_n(rst_n),
      .s_req_valid(s_req_valid),
      .s_req_flit(s_req_flit),
      .s_req_crd(s_req_crd),
      .s_rsp_valid(s_rsp_valid),
      .s_rsp_flit(s_rsp_flit),
      .s_rsp_crd(s_rsp_crd),
      .s_dat_valid(s_dat_valid),
      .s_dat_flit(s_dat_flit[`CHX_DATH_W-1:0]),
      .s_dat_crd(s_dat_crd),
      .m_snp_valid(m_snp_valid),
      .m_snp_flit(m_snp_flit),
      .m_snp_crd(m_snp_crd),
      .m_rsp_valid(m_rsp_valid),
      .m_rsp_flit(m_rsp_flit),
      .m_rsp_crd(m_rsp_crd),
      .m_dat_valid(m_dat_valid),
      .m_dat_flit(m_dat_flit),
      .m_dat_crd(m_dat_crd),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .main_s_req_valid(main_s_req_valid),
      .main_s_req_flit(main_s_req_flit),
      .main_s_rsp_valid(main_s_rsp_valid),
      .main_s_rsp_flit(main_s_rsp_flit),
      .main_s_dat_valid(main_s_dat_valid),
      .main_s_dat_flit(main_s_dat_flit),
      .main_m_snp_crd(main_m_snp_crd),
      .main_m_rsp_crd(main_m_rsp_crd),
      .main_m_dat_crd(main_m_dat_crd),
      .main_ar_crd(main_ar_crd),
      .main_aw_crd(main_aw_crd),
      .main_w_crd(main_w_crd),
      .main_r_event(main_r_event),
      .main_r_id(main_r_id),
      .main_r_resp(main_r_resp),
      .main_r_last(main_r_last),
      .main_b_event(main_b_event),
      .main_b_id(main_b_id),
      .main_b_resp(main_b_resp),
      .main_ram_rd_data(main_ram_rd_data),
      .main_cfg_scrub_en(main_cfg_scrub_en),
      .main_cfg_scrub_interval(main_cfg_scrub_interval),
      .main_s_req_crd(main_s_req_crd),
      .main_s_rsp_crd(main_s_rsp_crd),
      .main_s_dat_crd(main_s_dat_crd),
      .main_m_snp_valid(main_m_snp_valid),
      .main_m_snp_flit(main_m_snp_flit),
      .main_m_rsp_valid(main_m_rsp_valid),
      .main_m_rsp_flit(main_m_rsp_flit),
      .main_m_dat_valid(main_m_dat_valid),
      .main_m_dat_flit(main_m_dat_flit),
      .main_m_dat_slot(main_m_dat_slot),
      .main_m_dat_addr(main_m_dat_addr),
      .main_ar_valid(main_ar_valid),
      .main_ar_id(main_ar_id),
      .main_ar_line(main_ar_line),
      .main_aw_valid(main_aw_valid),
      .main_aw_id(main_aw_id),
      .main_aw_line(main_aw_line),
      .main_w_valid(main_w_valid),
      .main_w_line(main_w_line),
      .main_w_beat(main_w_beat),
      .main_w_gen(main_w_gen),
      .main_w_strb(main_w_strb),
      .main_w_last(main_w_last),
      .main_w_addr(main_w_addr),
      .main_dbw_valid(main_dbw_valid),
      .main_dbw_line(main_dbw_line),
      .main_dbw_beat(main_dbw_beat),
      .main_dbw_gen(main_dbw_gen),
      .main_dbw_take(main_dbw_take),
      .main_dbw_merge(main_dbw_merge),
      .main_dbw_addr(main_dbw_addr),
      .main_rready(main_rready),
      .main_bready(main_bready),
      .main_ram_rd_en(main_ram_rd_en),
      .main_ram_rd_bank(main_ram_rd_bank),
      .main_ram_rd_index(main_ram_rd_index),
      .main_ram_wr_en(main_ram_wr_en),
      .main_ram_wr_bank(main_ram_wr_bank),
      .main_ram_wr_index(main_ram_wr_index),
      .main_ram_wr_data(main_ram_wr_data),
      .main_acc_valid(main_acc_valid),
      .main_acc_trk(main_acc_trk),
      .main_acc_agent(main_acc_agent),
      .main_acc_txnid(main_acc_txnid),
      .main_rel_valid(main_rel_valid),
      .main_rel_trk(main_rel_trk),
      .main_ev_ecc_ce_valid(main_ev_ecc_ce_valid),
      .main_ev_ecc_ue_valid(main_ev_ecc_ue_valid),
      .main_ev_ecc_set(main_ev_ecc_set),
      .main_ev_ecc_way(main_ev_ecc_way),
      .main_ev_ecc_syndrome(main_ev_ecc_syndrome),
      .main_ev_ecc_index_err(main_ev_ecc_index_err),
      .main_ev_axi_err_valid(main_ev_axi_err_valid),
      .main_ev_axi_err_write(main_ev_axi_err_write),
      .main_ev_proto_err_valid(main_ev_proto_err_valid),
      .main_ev_axi_err_id(main_ev_axi_err_id),
      .main_ev_axi_err_resp(main_ev_axi_err_resp),
      .main_ev_proto_err_more(main_ev_proto_err_more),
      .main_ev_proto_err_agent(main_ev_proto_err_agent),
      .main_ev_proto_err_chan(main_ev_proto_err_chan),
      .main_ev_proto_err_opcode(main_ev_proto_err_opcode),
      .main_ev_proto_err_reason(main_ev_proto_err_reason),
      .main_ev_quar_overflow(main_ev_quar_overflow),
      .main_ev_move_valid(main_ev_move_valid),
      .main_ev_move_trk(main_ev_move_trk),
      .main_ev_move_rdq(main_ev_move_rdq),
      .main_ev_move_agent(main_ev_move_agent),
      .main_ev_move_txnid(main_ev_move_txnid),
      .main_ev_move_ack(main_ev_move_ack),
      .main_rdq_rel_valid(main_rdq_rel_valid),
      .main_rdq_rel_idx(main_rdq_rel_idx),
      .main_ev_ecc_ce_way(main_ev_ecc_ce_way),
      .main_ev_ecc_ce_syndrome(main_ev_ecc_ce_syndrome),
      .main_ev_ecc_ce_count(main_ev_ecc_ce_count),
      .main_ev_ecc_ue_count(main_ev_ecc_ue_count),
      .main_quar_valid(main_quar_valid),
      .main_quar_set(main_quar_set),
      .main_quar_rebuild(main_quar_rebuild),
      .main_core_ready(main_core_ready),
      .shadow_rst_n(shadow_rst_n),
      .shadow_s_req_valid(shadow_s_req_valid),
      .shadow_s_req_flit(shadow_s_req_flit),
      .shadow_s_rsp_valid(shadow_s_rsp_valid),
      .shadow_s_rsp_flit(shadow_s_rsp_flit),
      .shadow_s_dat_valid(shadow_s_dat_valid),
      .shadow_s_dat_flit(shadow_s_dat_flit),
      .shadow_m_snp_crd(shadow_m_snp_crd),
      .shadow_m_rsp_crd(shadow_m_rsp_crd),
      .shadow_m_dat_crd(shadow_m_dat_crd),
      .shadow_ar_crd(shadow_ar_crd),
      .shadow_aw_crd(shadow_aw_crd),
      .shadow_w_crd(shadow_w_crd),
      .shadow_r_event(shadow_r_event),
      .shadow_r_id(shadow_r_id),
      .shadow_r_resp(shadow_r_resp),
      .shadow_r_last(shadow_r_last),
      .shadow_b_event(shadow_b_event),
      .shadow_b_id(shadow_b_id),
      .shadow_b_resp(shadow_b_resp),
      .shadow_ram_rd_data(shadow_ram_rd_data),
      .shadow_cfg_scrub_en(shadow_cfg_scrub_en),
      .shadow_cfg_scrub_interval(shadow_cfg_scrub_interval),
      .shadow_s_req_crd(shadow_s_req_crd),
      .shadow_s_rsp_crd(shadow_s_rsp_crd),
      .shadow_s_dat_crd(shadow_s_dat_crd),
      .shadow_m_snp_valid(shadow_m_snp_valid),
      .shadow_m_snp_flit(shadow_m_snp_flit),
      .shadow_m_rsp_valid(shadow_m_rsp_valid),
      .shadow_m_rsp_flit(shadow_m_rsp_flit),
      .shadow_m_dat_valid(shadow_m_dat_valid),
      .shadow_m_dat_flit(shadow_m_dat_flit),
      .shadow_m_dat_slot(shadow_m_dat_slot),
      .shadow_m_dat_addr(shadow_m_dat_addr),
      .shadow_ar_valid(shadow_ar_valid),
      .shadow_ar_id(shadow_ar_id),
      .shadow_ar_line(shadow_ar_line),
      .shadow_aw_valid(shadow_aw_valid),
      .shadow_aw_id(shadow_aw_id),
      .shadow_aw_line(shadow_aw_line),
      .shadow_w_valid(shadow_w_valid),
      .shadow_w_line(shadow_w_line),
      .shadow_w_beat(shadow_w_beat),
      .shadow_w_gen(shadow_w_gen),
      .shadow_w_strb(shadow_w_strb),
      .shadow_w_last(shadow_w_last),
      .shadow_w_addr(shadow_w_addr),
      .shadow_dbw_valid(shadow_dbw_valid),
      .shadow_dbw_line(shadow_dbw_line),
      .shadow_dbw_beat(shadow_dbw_beat),
      .shadow_dbw_gen(shadow_dbw_gen),
      .shadow_dbw_take(shadow_dbw_take),
      .shadow_dbw_merge(shadow_dbw_merge),
      .shadow_dbw_addr(shadow_dbw_addr),
      .shadow_rready(shadow_rready),
      .shadow_bready(shadow_bready),
      .shadow_ram_rd_en(shadow_ram_rd_en),
      .shadow_ram_rd_bank(shadow_ram_rd_bank),
      .shadow_ram_rd_index(shadow_ram_rd_index),
      .shadow_ram_wr_en(shadow_ram_wr_en),
      .shadow_ram_wr_bank(shadow_ram_wr_bank),
      .shadow_ram_wr_index(shadow_ram_wr_index),
      .shadow_ram_wr_data(shadow_ram_wr_data),
      .shadow_acc_valid(shadow_acc_valid),
      .shadow_acc_trk(shadow_acc_trk),
      .shadow_acc_agent(shadow_acc_agent),
      .shadow_acc_txnid(shadow_acc_txnid),
      .shadow_rel_valid(shadow_rel_valid),
      .shadow_rel_trk(shadow_rel_trk),
      .shadow_ev_ecc_ce_valid(shadow_ev_ecc_ce_valid),
      .shadow_ev_ecc_ue_valid(shadow_ev_ecc_ue_valid),
      .shadow_ev_ecc_set(shadow_ev_ecc_set),
      .shadow_ev_ecc_way(shadow_ev_ecc_way),
      .shadow_ev_ecc_syndrome(shadow_ev_ecc_syndrome),
      .shadow_ev_ecc_index_err(shadow_ev_ecc_index_err),
      .shadow_ev_axi_err_valid(shadow_ev_axi_err_valid),
      .shadow_ev_axi_err_write(shadow_ev_axi_err_write),
      .shadow_ev_proto_err_valid(shadow_ev_proto_err_valid),
      .shadow_ev_axi_err_id(shadow_ev_axi_err_id),
      .shadow_ev_axi_err_resp(shadow_ev_axi_err_resp),
      .shadow_ev_proto_err_more(shadow_ev_proto_err_more),
      .shadow_ev_proto_err_agent(shadow_ev_proto_err_agent),
      .shadow_ev_proto_err_chan(shadow_ev_proto_err_chan),
      .shadow_ev_proto_err_opcode(shadow_ev_proto_err_opcode),
      .shadow_ev_proto_err_reason(shadow_ev_proto_err_reason),
      .shadow_ev_quar_overflow(shadow_ev_quar_overflow),
      .shadow_ev_move_valid(shadow_ev_move_valid),
      .shadow_ev_move_trk(shadow_ev_move_trk),
      .shadow_ev_move_rdq(shadow_ev_move_rdq),
      .shadow_ev_move_agent(shadow_ev_move_agent),
      .shadow_ev_move_txnid(shadow_ev_move_txnid),
      .shadow_ev_move_ack(shadow_ev_move_ack),
      .shadow_rdq_rel_valid(shadow_rdq_rel_valid),
      .shadow_rdq_rel_idx(shadow_rdq_rel_idx),
      .shadow_ev_ecc_ce_way(shadow_ev_ecc_ce_way),
      .shadow_ev_ecc_ce_syndrome(shadow_ev_ecc_ce_syndrome),
      .shadow_ev_ecc_ce_count(shadow_ev_ecc_ce_count),
      .shadow_ev_ecc_ue_count(shadow_ev_ecc_ue_count),
      .shadow_quar_valid(shadow_quar_valid),
      .shadow_quar_set(shadow_quar_set),
      .shadow_quar_rebuild(shadow_quar_rebuild),
      .shadow_core_ready(shadow_core_ready),
      .ram_rd_data(ram_rd_data),
      .ram_wr_en(ram_wr_en),
      .ram_wr_bank(ram_wr_bank),
      .ram_wr_index(ram_wr_index),
      .ram_wr_data(ram_wr_data),
      .cfg_scrub_en(cfg_scrub_en),
      .cfg_scrub_interval(cfg_scrub_interval),
      .status_ready(status_ready),
      .divergence(divergence),
      .buf_error(buf_error),
      .quar_overflow(quar_overflow),
      .cmp_en(cmp_en),
      .cmp_snp_valid(cmp_snp_valid),
      .cmp_snp_flit(cmp_snp_flit),
      .cmp_rsp_valid(cmp_rsp_valid),
      .cmp_rsp_flit(cmp_rsp_flit),
      .cmp_dat_valid(cmp_dat_valid),
      .cmp_dat_flit(cmp_dat_flit),
      .cmp_req_crd(cmp_req_crd),
      .cmp_rsp_crd(cmp_rsp_crd),
      .cmp_dat_crd(cmp_dat_crd),
      .cmp_acc_valid(cmp_acc_valid),
      .cmp_acc_trk(cmp_acc_trk),
      .cmp_acc_agent(cmp_acc_agent),
      .cmp_acc_txnid(cmp_acc_txnid),
      .cmp_rel_valid(cmp_rel_valid),
      .cmp_rel_trk(cmp_rel_trk),
      .cmp_ecc_ce_valid(cmp_ecc_ce_valid),
      .cmp_ecc_ue_valid(cmp_ecc_ue_valid),
      .cmp_ecc_set(cmp_ecc_set),
      .cmp_ecc_way(cmp_ecc_way),
      .cmp_ecc_syndrome(cmp_ecc_syndrome),
      .cmp_ecc_index_err(cmp_ecc_index_err),
      .cmp_axi_err_valid(cmp_axi_err_valid),
      .cmp_axi_err_write(cmp_axi_err_write),
      .cmp_axi_err_id(cmp_axi_err_id),
      .cmp_axi_err_resp(cmp_axi_err_resp),
      .cmp_proto_err_valid(cmp_proto_err_valid),
      .cmp_proto_err_more(cmp_proto_err_more),
      .cmp_proto_err_agent(cmp_proto_err_agent),
      .cmp_proto_err_chan(cmp_proto_err_chan),
      .cmp_proto_err_opcode(cmp_proto_err_opcode),
      .cmp_proto_err_reason(cmp_proto_err_reason),
      .cmp_quar_valid(cmp_quar_valid),
      .cmp_quar_set(cmp_quar_set),
      .cmp_quar_rebuild(cmp_quar_rebuild),
      .fatal(fatal),
      .safe(safe),
      .fm_req_crd(fm_req_crd),
      .fm_rsp_crd(fm_rsp_crd),
      .fm_dat_crd(fm_dat_crd),
      .fm_rsp_valid(fm_rsp_valid),
      .fm_rsp_flit(fm_rsp_flit),
      .fm_dat_valid(fm_dat_valid),
      .fm_dat_flit(fm_dat_flit),
      .fm_rready(fm_rready),
      .fm_bready(fm_bready),
      .fm_w_open(fm_w_open),
      .fm_w_strip(fm_w_strip),
      .cmp_move_valid(cmp_move_valid),
      .cmp_move_trk(cmp_move_trk),
      .cmp_move_rdq(cmp_move_rdq),
      .cmp_move_agent(cmp_move_agent),
      .cmp_move_txnid(cmp_move_txnid),
      .cmp_move_ack(cmp_move_ack),
      .cmp_rdq_rel_valid(cmp_rdq_rel_valid),
      .cmp_rdq_rel_idx(cmp_rdq_rel_idx),
      .cmp_ecc_ce_way(),
      .cmp_ecc_ce_syndrome(),
      .cmp_ecc_ce_count(),
      .cmp_ecc_ue_count(),
      .fm_w_valid(fm_w_valid),
      .fm_w_last(fm_w_last),
      .w_buf_valid(w_buf_valid),
      .aw_bad(aw_bad),
      .w_bad(w_bad),
      .cmp_invert({`CHX_CMP_GROUPS{1'b0}}),
      .cmp_test_nofence(1'b0),
      .group_quiet(group_quiet),
      .cmp_test_seen(cmp_test_seen),
      .pipe_flip_main(1'b0),
      .pipe_flip_shadow(1'b0),
      .pipe_flip_bit({`CHX_PIPE_BIT_W{1'b0}}),
      .data_fence(),
      .r_push(r_push),
      .cmp_dbw_valid(cmp_dbw_valid),
      .cmp_dbw_line(),
      .cmp_dbw_beat(),
      .cmp_dbw_gen(),
      .cmp_dbw_take(),
      .cmp_dbw_merge(),
      .cmp_dbw_addr(),
      .cmp_wrd_valid(cmp_wrd_valid),
      .cmp_wrd_line(),
      .cmp_wrd_beat(),
      .cmp_wrd_gen(),
      .cmp_wrd_strb(),
      .cmp_wrd_last(),
      .cmp_wrd_addr(),
      .cmp_md_valid(cmp_md_valid),
      .cmp_md_slot(),
      .cmp_md_beat(),
      .cmp_md_addr(),
      .md_data(md_data),
      .md_ue(md_ue),
      .md_mismatch(md_mismatch),
      .wq_valid(wq_valid),
      .wq_code(wq_code),
      .wq_fold(wq_fold),
      .wq_strb(wq_strb),
      .wq_row_mismatch(wq_row_mismatch),
      .wq_last(wq_last),
      .wq_addr(wq_addr),
      .w_data_ue(),
      .w_data_mismatch(),
      .wp_valid(),
      .wp_ce(),
      .wp_ue(),
      .wp_mismatch(),
      .wp_syndrome(),
      .wp_addr(),
      .wp_beat()
  );

  chx_fault_mgr #(
      .NUM_TRK  (NUM_TRK),
      .TRK_W    (TRK_W),
      .REQ_DEPTH(REQ_DEPTH),
      .RDQ_DEPTH(RDQ_DEPTH),
      .RDQ_W    (RDQ_W)
  ) u_fault_mgr (
      .clk              (clk),
      .rst_n            (rst_n),
      .divergence       (divergence),
      .buf_error        (buf_error),
      .cfg_parity_err   (cfg_parity_err),
      .quar_overflow    (quar_overflow),
      .fatal_data_ue    (1'b0),
      .fatal_data_addr  (1'b0),
      .status_ready     (status_ready),
      .cmp_snp_valid    (cmp_snp_valid),
      .cmp_snp_flit     (cmp_snp_flit),
      .cmp_rsp_valid    (cmp_rsp_valid),
      .cmp_rsp_flit     (cmp_rsp_flit),
      .cmp_dat_valid    (cmp_dat_valid),
      .cmp_dat_flit     (cmp_dat_flit),
      .cmp_req_crd      (cmp_req_crd),
      .cmp_rsp_crd      (cmp_rsp_crd),
      .cmp_dat_crd      (cmp_dat_crd),
      .cmp_acc_valid    (cmp_acc_valid),
      .cmp_acc_trk      (cmp_acc_trk),
      .cmp_acc_agent    (cmp_acc_agent),
      .cmp_acc_txnid    (cmp_acc_txnid),
      .cmp_rel_valid    (cmp_rel_valid),
      .cmp_rel_trk      (cmp_rel_trk),
      .s_req_valid      (s_req_valid),
      .s_req_flit       (s_req_flit),
      .s_rsp_valid      (s_rsp_valid),
      .s_rsp_flit       (s_rsp_flit),
      .s_dat_valid      (s_dat_valid),
      .s_dat_flit       (s_dat_flit),
      .m_rsp_crd        (m_rsp_crd),
      .m_dat_crd        (m_dat_crd),
      .aw_valid         (m_axi_awvalid),
      .aw_bad           (aw_bad),
      .aw_handshake     (m_axi_awvalid && m_axi_awready),
      .w_handshake      (m_axi_wvalid && m_axi_wready),
      .w_buf_valid      (w_buf_valid),
      .w_bad            (w_bad),
      .fatal            (fatal),
      .safe             (safe),
      .fault            (fault),
      .fault_cause      (fault_cause),
      .drained          (drained),
      .ev_retry_valid   (ev_retry_valid),
      .fm_req_crd       (fm_req_crd),
      .fm_rsp_crd       (fm_rsp_crd),
      .fm_dat_crd       (fm_dat_crd),
      .fm_rsp_valid     (fm_rsp_valid),
      .fm_rsp_flit      (fm_rsp_flit),
      .fm_dat_valid     (fm_dat_valid),
      .fm_dat_flit      (fm_dat_flit),
      .fm_rready        (fm_rready),
      .fm_bready        (fm_bready),
      .fm_w_open        (fm_w_open),
      .fm_w_strip       (fm_w_strip),
      .cmp_move_valid   (cmp_move_valid),
      .cmp_move_trk     (cmp_move_trk),
      .cmp_move_rdq     (cmp_move_rdq),
      .cmp_move_agent   (cmp_move_agent),
      .cmp_move_txnid   (cmp_move_txnid),
      .cmp_move_ack     (cmp_move_ack),
      .cmp_rdq_rel_valid(cmp_rdq_rel_valid),
      .cmp_rdq_rel_idx  (cmp_rdq_rel_idx),
      .fm_w_valid       (fm_w_valid),
      .fm_w_last        (fm_w_last)
  );

  `include "fv_groups.svh"

  // The difference is computed here from the two streams, apart from the shell's comparators.
  reg en_stage1_reg;
  reg compare_reg;
  reg late_compare_reg;
  reg diverged_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      en_stage1_reg    <= 1'b0;
      compare_reg      <= 1'b0;
      late_compare_reg <= 1'b0;
    end else begin
      en_stage1_reg    <= 1'b1;
      compare_reg      <= en_stage1_reg;
      late_compare_reg <= compare_reg;
    end
  end

  wire ctrl_agree = (((ctrl_stage2_reg ^ shadow_ctrl) & ~late_ctrl_mask) == {CTRL_W{1'b0}});
  wire data_agree = (((data_stage2_reg ^ shadow_data) & data_mask & ~late_data_mask) ==
      {DATA_W{1'b0}});
  wire difference = rst_n && compare_reg &&
      (!(ctrl_agree && data_agree) || (late_compare_reg && late_read_differs));

  always @(posedge clk) begin
    if (!rst_n) begin
      diverged_reg <= 1'b0;
    end else if (difference) begin
      diverged_reg <= 1'b1;
    end
  end

  // everything that leaves through the fence in the compare cycle
  wire passed = cmp_snp_valid || cmp_rsp_valid || cmp_dat_valid || cmp_req_crd || (|cmp_rsp_crd)
      || cmp_dat_crd || ram_wr_en || cmp_acc_valid || cmp_rel_valid || cmp_ecc_ce_valid
      || cmp_ecc_ue_valid || cmp_axi_err_valid || cmp_proto_err_valid || cmp_proto_err_more
      || (|cmp_quar_valid) || (|cmp_quar_rebuild) || u_lockstep.u_ar_buf.push_valid
      || u_lockstep.u_aw_buf.push_valid || cmp_wrd_valid || cmp_dbw_valid || cmp_md_valid
      || r_push;

  // port outputs that must be low in the cycle after the first difference
  wire ports_busy = m_snp_valid || m_rsp_valid || m_dat_valid || s_req_crd || (|s_rsp_crd)
      || s_dat_crd || m_axi_rready || m_axi_bready;

`ifdef FORMAL
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always @(*) begin
    if (!started_reg) assume (!rst_n);
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_blocked : assert (!((difference || diverged_reg) && passed));
      a_fenced : assert (!diverged_reg || safe);
    end
    if (started_reg && rst_n && $past(rst_n)) begin
      if ($past(difference)) begin
        a_fault_rises : assert (fault);
      end
      if ($past(fault)) begin
        a_fault_stays : assert (fault);
      end
      if ($past(difference && !safe)) begin
        a_ports_quiet : assert (!ports_busy);
        a_axi_kept :
        assert ((!m_axi_arvalid || $past(
            m_axi_arvalid && !m_axi_arready
        )) && (!m_axi_awvalid || $past(
            m_axi_awvalid && !m_axi_awready
        )) && (!m_axi_wvalid || $past(
            m_axi_wvalid && !m_axi_wready
        )));
      end
    end
  end
`endif

endmodule
