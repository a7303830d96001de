// Lockstep shell of one slice. Every core input reaches the main core at once and the shadow two
// cycles later through the input tap (R and B after one more register). Main outputs are delayed
// two cycles and compared with the shadow's, group by group, and a fatal event blocks every
// outbound valid, credit return and row write in that same cycle. Once the fault manager has
// fenced the slice, the port registers take its answers instead. AXI AR, AW and W leave through
// port buffers seen as credits, and line data joins its compared command at the m_dat register
// and in the W buffer.

`include "chx_defines.vh"

module chx_lockstep #(
    parameter TRK_W = 6,
    parameter RDQ_W = `CHX_RDQ_W,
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
    input  wire [ `CHX_DATH_W-1:0] s_dat_flit,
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
    output wire [ `CHX_DATH_W-1:0] main_s_dat_flit,
    output wire                    main_m_snp_crd,
    output wire                    main_m_rsp_crd,
    output wire                    main_m_dat_crd,
    output wire                    main_ar_crd,
    output wire                    main_aw_crd,
    output wire                    main_w_crd,
    output wire                    main_r_event,
    output wire [ `CHX_ARID_W-1:0] main_r_id,
    output wire [             1:0] main_r_resp,
    output wire                    main_r_last,
    output wire                    main_b_event,
    output wire [ `CHX_AWID_W-1:0] main_b_id,
    output wire [             1:0] main_b_resp,
    output wire [  `CHX_RAM_W-1:0] main_ram_rd_data,
    output wire                    main_cfg_scrub_en,
    output wire [            15:0] main_cfg_scrub_interval,

    // main core outputs
    input wire                             main_s_req_crd,
    input wire [                      1:0] main_s_rsp_crd,
    input wire                             main_s_dat_crd,
    input wire                             main_m_snp_valid,
    input wire [           `CHX_SNP_W-1:0] main_m_snp_flit,
    input wire                             main_m_rsp_valid,
    input wire [           `CHX_RSP_W-1:0] main_m_rsp_flit,
    input wire                             main_m_dat_valid,
    input wire [          `CHX_DATH_W-1:0] main_m_dat_flit,
    input wire [           `CHX_RDF_W+1:0] main_m_dat_slot,
    input wire [          `CHX_LINE_W-1:0] main_m_dat_addr,
    input wire                             main_ar_valid,
    input wire [          `CHX_ARID_W-1:0] main_ar_id,
    input wire [          `CHX_LINE_W-1:0] main_ar_line,
    input wire                             main_aw_valid,
    input wire [          `CHX_AWID_W-1:0] main_aw_id,
    input wire [          `CHX_LINE_W-1:0] main_aw_line,
    input wire                             main_w_valid,
    input wire [           `CHX_DBL_W-1:0] main_w_line,
    input wire                             main_w_beat,
    input wire [                      1:0] main_w_gen,
    input wire [            `CHX_BE_W-1:0] main_w_strb,
    input wire                             main_w_last,
    input wire [          `CHX_LINE_W-1:0] main_w_addr,
    input wire                             main_dbw_valid,
    input wire [           `CHX_DBL_W-1:0] main_dbw_line,
    input wire                             main_dbw_beat,
    input wire [                      1:0] main_dbw_gen,
    input wire [            `CHX_BE_W-1:0] main_dbw_take,
    input wire [        `CHX_DB_WORDS-1:0] main_dbw_merge,
    input wire [          `CHX_LINE_W-1:0] main_dbw_addr,
    input wire                             main_rready,
    input wire                             main_bready,
    input wire                             main_ram_rd_en,
    input wire [          `CHX_BANK_W-1:0] main_ram_rd_bank,
    input wire [         `CHX_INDEX_W-1:0] main_ram_rd_index,
    input wire                             main_ram_wr_en,
    input wire [          `CHX_BANK_W-1:0] main_ram_wr_bank,
    input wire [         `CHX_INDEX_W-1:0] main_ram_wr_index,
    input wire [           `CHX_RAM_W-1:0] main_ram_wr_data,
    input wire                             main_acc_valid,
    input wire [                TRK_W-1:0] main_acc_trk,
    input wire [         `CHX_AGENT_W-1:0] main_acc_agent,
    input wire [         `CHX_TXNID_W-1:0] main_acc_txnid,
    input wire                             main_rel_valid,
    input wire [                TRK_W-1:0] main_rel_trk,
    input wire                             main_ev_move_valid,
    input wire [                TRK_W-1:0] main_ev_move_trk,
    input wire [                RDQ_W-1:0] main_ev_move_rdq,
    input wire [         `CHX_AGENT_W-1:0] main_ev_move_agent,
    input wire [         `CHX_TXNID_W-1:0] main_ev_move_txnid,
    input wire                             main_ev_move_ack,
    input wire                             main_rdq_rel_valid,
    input wire [                RDQ_W-1:0] main_rdq_rel_idx,
    input wire                             main_ev_ecc_ce_valid,
    input wire                             main_ev_ecc_ue_valid,
    input wire [                SET_W-1:0] main_ev_ecc_set,
    input wire [                WAY_W-1:0] main_ev_ecc_way,
    input wire [           `CHX_ECC_W-1:0] main_ev_ecc_syndrome,
    input wire                             main_ev_ecc_index_err,
    input wire [                WAY_W-1:0] main_ev_ecc_ce_way,
    input wire [           `CHX_ECC_W-1:0] main_ev_ecc_ce_syndrome,
    input wire [                  WAY_W:0] main_ev_ecc_ce_count,
    input wire [                  WAY_W:0] main_ev_ecc_ue_count,
    input wire                             main_ev_axi_err_valid,
    input wire                             main_ev_axi_err_write,
    input wire                             main_ev_proto_err_valid,
    input wire [          `CHX_ARID_W-1:0] main_ev_axi_err_id,
    input wire [                      1:0] main_ev_axi_err_resp,
    input wire                             main_ev_proto_err_more,
    input wire [         `CHX_AGENT_W-1:0] main_ev_proto_err_agent,
    input wire [         `CHX_PCHAN_W-1:0] main_ev_proto_err_chan,
    input wire [                      2:0] main_ev_proto_err_opcode,
    input wire [          `CHX_PERR_W-1:0] main_ev_proto_err_reason,
    input wire                             main_ev_quar_overflow,
    input wire [      `CHX_QUAR_DEPTH-1:0] main_quar_valid,
    input wire [`CHX_QUAR_DEPTH*SET_W-1:0] main_quar_set,
    input wire [      `CHX_QUAR_DEPTH-1:0] main_quar_rebuild,
    input wire                             main_core_ready,

    // shadow core reset and inputs
    output wire                    shadow_rst_n,
    output wire                    shadow_s_req_valid,
    output wire [  `CHX_REQ_W-1:0] shadow_s_req_flit,
    output wire [             1:0] shadow_s_rsp_valid,
    output wire [2*`CHX_RSP_W-1:0] shadow_s_rsp_flit,
    output wire                    shadow_s_dat_valid,
    output wire [ `CHX_DATH_W-1:0] shadow_s_dat_flit,
    output wire                    shadow_m_snp_crd,
    output wire                    shadow_m_rsp_crd,
    output wire                    shadow_m_dat_crd,
    output wire                    shadow_ar_crd,
    output wire                    shadow_aw_crd,
    output wire                    shadow_w_crd,
    output wire                    shadow_r_event,
    output wire [ `CHX_ARID_W-1:0] shadow_r_id,
    output wire [             1:0] shadow_r_resp,
    output wire                    shadow_r_last,
    output wire                    shadow_b_event,
    output wire [ `CHX_AWID_W-1:0] shadow_b_id,
    output wire [             1:0] shadow_b_resp,
    output wire [  `CHX_RAM_W-1:0] shadow_ram_rd_data,
    output wire                    shadow_cfg_scrub_en,
    output wire [            15:0] shadow_cfg_scrub_interval,

    // shadow core outputs
    input wire                             shadow_s_req_crd,
    input wire [                      1:0] shadow_s_rsp_crd,
    input wire                             shadow_s_dat_crd,
    input wire                             shadow_m_snp_valid,
    input wire [           `CHX_SNP_W-1:0] shadow_m_snp_flit,
    input wire                             shadow_m_rsp_valid,
    input wire [           `CHX_RSP_W-1:0] shadow_m_rsp_flit,
    input wire                             shadow_m_dat_valid,
    input wire [          `CHX_DATH_W-1:0] shadow_m_dat_flit,
    input wire [           `CHX_RDF_W+1:0] shadow_m_dat_slot,
    input wire [          `CHX_LINE_W-1:0] shadow_m_dat_addr,
    input wire                             shadow_ar_valid,
    input wire [          `CHX_ARID_W-1:0] shadow_ar_id,
    input wire [          `CHX_LINE_W-1:0] shadow_ar_line,
    input wire                             shadow_aw_valid,
    input wire [          `CHX_AWID_W-1:0] shadow_aw_id,
    input wire [          `CHX_LINE_W-1:0] shadow_aw_line,
    input wire                             shadow_w_valid,
    input wire [           `CHX_DBL_W-1:0] shadow_w_line,
    input wire                             shadow_w_beat,
    input wire [                      1:0] shadow_w_gen,
    input wire [            `CHX_BE_W-1:0] shadow_w_strb,
    input wire                             shadow_w_last,
    input wire [          `CHX_LINE_W-1:0] shadow_w_addr,
    input wire                             shadow_dbw_valid,
    input wire [           `CHX_DBL_W-1:0] shadow_dbw_line,
    input wire                             shadow_dbw_beat,
    input wire [                      1:0] shadow_dbw_gen,
    input wire [            `CHX_BE_W-1:0] shadow_dbw_take,
    input wire [        `CHX_DB_WORDS-1:0] shadow_dbw_merge,
    input wire [          `CHX_LINE_W-1:0] shadow_dbw_addr,
    input wire                             shadow_rready,
    input wire                             shadow_bready,
    input wire                             shadow_ram_rd_en,
    input wire [          `CHX_BANK_W-1:0] shadow_ram_rd_bank,
    input wire [         `CHX_INDEX_W-1:0] shadow_ram_rd_index,
    input wire                             shadow_ram_wr_en,
    input wire [          `CHX_BANK_W-1:0] shadow_ram_wr_bank,
    input wire [         `CHX_INDEX_W-1:0] shadow_ram_wr_index,
    input wire [           `CHX_RAM_W-1:0] shadow_ram_wr_data,
    input wire                             shadow_acc_valid,
    input wire [                TRK_W-1:0] shadow_acc_trk,
    input wire [         `CHX_AGENT_W-1:0] shadow_acc_agent,
    input wire [         `CHX_TXNID_W-1:0] shadow_acc_txnid,
    input wire                             shadow_rel_valid,
    input wire [                TRK_W-1:0] shadow_rel_trk,
    input wire                             shadow_ev_move_valid,
    input wire [                TRK_W-1:0] shadow_ev_move_trk,
    input wire [                RDQ_W-1:0] shadow_ev_move_rdq,
    input wire [         `CHX_AGENT_W-1:0] shadow_ev_move_agent,
    input wire [         `CHX_TXNID_W-1:0] shadow_ev_move_txnid,
    input wire                             shadow_ev_move_ack,
    input wire                             shadow_rdq_rel_valid,
    input wire [                RDQ_W-1:0] shadow_rdq_rel_idx,
    input wire                             shadow_ev_ecc_ce_valid,
    input wire                             shadow_ev_ecc_ue_valid,
    input wire [                SET_W-1:0] shadow_ev_ecc_set,
    input wire [                WAY_W-1:0] shadow_ev_ecc_way,
    input wire [           `CHX_ECC_W-1:0] shadow_ev_ecc_syndrome,
    input wire                             shadow_ev_ecc_index_err,
    input wire [                WAY_W-1:0] shadow_ev_ecc_ce_way,
    input wire [           `CHX_ECC_W-1:0] shadow_ev_ecc_ce_syndrome,
    input wire [                  WAY_W:0] shadow_ev_ecc_ce_count,
    input wire [                  WAY_W:0] shadow_ev_ecc_ue_count,
    input wire                             shadow_ev_axi_err_valid,
    input wire                             shadow_ev_axi_err_write,
    input wire                             shadow_ev_proto_err_valid,
    input wire [          `CHX_ARID_W-1:0] shadow_ev_axi_err_id,
    input wire [                      1:0] shadow_ev_axi_err_resp,
    input wire                             shadow_ev_proto_err_more,
    input wire [         `CHX_AGENT_W-1:0] shadow_ev_proto_err_agent,
    input wire [         `CHX_PCHAN_W-1:0] shadow_ev_proto_err_chan,
    input wire [                      2:0] shadow_ev_proto_err_opcode,
    input wire [          `CHX_PERR_W-1:0] shadow_ev_proto_err_reason,
    input wire                             shadow_ev_quar_overflow,
    input wire [      `CHX_QUAR_DEPTH-1:0] shadow_quar_valid,
    input wire [`CHX_QUAR_DEPTH*SET_W-1:0] shadow_quar_set,
    input wire [      `CHX_QUAR_DEPTH-1:0] shadow_quar_rebuild,
    input wire                             shadow_core_ready,

    // tag RAM
    input  wire [  `CHX_RAM_W-1:0] ram_rd_data,
    output wire                    ram_wr_en,
    output wire [ `CHX_BANK_W-1:0] ram_wr_bank,
    output wire [`CHX_INDEX_W-1:0] ram_wr_index,
    output wire [  `CHX_RAM_W-1:0] ram_wr_data,

    // registers
    input  wire        cfg_scrub_en,
    input  wire [15:0] cfg_scrub_interval,
    output wire        status_ready,

    // comparator results for the fault manager
    output wire divergence,
    output wire buf_error,
    output wire quar_overflow,
    output wire cmp_en,

    // compared flits, credits and events that passed the fence
    output wire                             cmp_snp_valid,
    output wire [           `CHX_SNP_W-1:0] cmp_snp_flit,
    output wire                             cmp_rsp_valid,
    output wire [           `CHX_RSP_W-1:0] cmp_rsp_flit,
    output wire                             cmp_dat_valid,
    output wire [          `CHX_DATH_W-1:0] cmp_dat_flit,
    output wire                             cmp_req_crd,
    output wire [                      1:0] cmp_rsp_crd,
    output wire                             cmp_dat_crd,
    output wire                             cmp_acc_valid,
    output wire [                TRK_W-1:0] cmp_acc_trk,
    output wire [         `CHX_AGENT_W-1:0] cmp_acc_agent,
    output wire [         `CHX_TXNID_W-1:0] cmp_acc_txnid,
    output wire                             cmp_rel_valid,
    output wire [                TRK_W-1:0] cmp_rel_trk,
    output wire                             cmp_move_valid,
    output wire [                TRK_W-1:0] cmp_move_trk,
    output wire [                RDQ_W-1:0] cmp_move_rdq,
    output wire [         `CHX_AGENT_W-1:0] cmp_move_agent,
    output wire [         `CHX_TXNID_W-1:0] cmp_move_txnid,
    output wire                             cmp_move_ack,
    output wire                             cmp_rdq_rel_valid,
    output wire [                RDQ_W-1:0] cmp_rdq_rel_idx,
    output wire                             cmp_ecc_ce_valid,
    output wire                             cmp_ecc_ue_valid,
    output wire [                SET_W-1:0] cmp_ecc_set,
    output wire [                WAY_W-1:0] cmp_ecc_way,
    output wire [           `CHX_ECC_W-1:0] cmp_ecc_syndrome,
    output wire                             cmp_ecc_index_err,
    output wire [                WAY_W-1:0] cmp_ecc_ce_way,
    output wire [           `CHX_ECC_W-1:0] cmp_ecc_ce_syndrome,
    output wire [                  WAY_W:0] cmp_ecc_ce_count,
    output wire [                  WAY_W:0] cmp_ecc_ue_count,
    output wire                             cmp_axi_err_valid,
    output wire                             cmp_axi_err_write,
    output wire [          `CHX_ARID_W-1:0] cmp_axi_err_id,
    output wire [                      1:0] cmp_axi_err_resp,
    output wire                             cmp_proto_err_valid,
    output wire                             cmp_proto_err_more,
    output wire [         `CHX_AGENT_W-1:0] cmp_proto_err_agent,
    output wire [         `CHX_PCHAN_W-1:0] cmp_proto_err_chan,
    output wire [                      2:0] cmp_proto_err_opcode,
    output wire [          `CHX_PERR_W-1:0] cmp_proto_err_reason,
    output wire [      `CHX_QUAR_DEPTH-1:0] cmp_quar_valid,
    output wire [`CHX_QUAR_DEPTH*SET_W-1:0] cmp_quar_set,
    output wire [      `CHX_QUAR_DEPTH-1:0] cmp_quar_rebuild,

    // fault manager
    input  wire                  fatal,
    input  wire                  safe,
    input  wire                  fm_req_crd,
    input  wire [           1:0] fm_rsp_crd,
    input  wire                  fm_dat_crd,
    input  wire                  fm_rsp_valid,
    input  wire [`CHX_RSP_W-1:0] fm_rsp_flit,
    input  wire                  fm_dat_valid,
    input  wire [`CHX_DAT_W-1:0] fm_dat_flit,
    input  wire                  fm_rready,
    input  wire                  fm_bready,
    input  wire                  fm_w_open,
    input  wire                  fm_w_strip,
    input  wire                  fm_w_valid,
    input  wire                  fm_w_last,
    output wire                  w_buf_valid,
    output wire                  aw_bad,
    output wire                  w_bad,

    // fault injection
    input  wire [`CHX_CMP_GROUPS-1:0] cmp_invert,
    input  wire                       cmp_test_nofence,
    output wire [`CHX_CMP_GROUPS-1:0] group_quiet,
    output wire                       cmp_test_seen,
    input  wire                       pipe_flip_main,
    input  wire                       pipe_flip_shadow,
    input  wire [`CHX_PIPE_BIT_W-1:0] pipe_flip_bit,

    // line-data buffer: compared commands, R payload push and the m_dat payload
    output wire                     data_fence,
    output wire                     r_push,
    output wire                     cmp_dbw_valid,
    output wire [   `CHX_DBL_W-1:0] cmp_dbw_line,
    output wire                     cmp_dbw_beat,
    output wire [              1:0] cmp_dbw_gen,
    output wire [    `CHX_BE_W-1:0] cmp_dbw_take,
    output wire [`CHX_DB_WORDS-1:0] cmp_dbw_merge,
    output wire [  `CHX_LINE_W-1:0] cmp_dbw_addr,
    output wire                     cmp_wrd_valid,
    output wire [   `CHX_DBL_W-1:0] cmp_wrd_line,
    output wire                     cmp_wrd_beat,
    output wire [              1:0] cmp_wrd_gen,
    output wire [    `CHX_BE_W-1:0] cmp_wrd_strb,
    output wire                     cmp_wrd_last,
    output wire [  `CHX_LINE_W-1:0] cmp_wrd_addr,
    output wire                     cmp_md_valid,
    output wire [   `CHX_RDF_W+1:0] cmp_md_slot,
    output wire                     cmp_md_beat,
    output wire [  `CHX_LINE_W-1:0] cmp_md_addr,
    input  wire [  `CHX_DATA_W-1:0] md_data,
    input  wire                     md_ue,
    input  wire                     md_mismatch,

    // W port-buffer push from the line-data buffer
    input wire                     wq_valid,
    input wire [ `CHX_DCODE_W-1:0] wq_code,
    input wire [   `CHX_DBL_W+2:0] wq_fold,
    input wire [    `CHX_BE_W-1:0] wq_strb,
    input wire [`CHX_DB_WORDS-1:0] wq_row_mismatch,
    input wire                     wq_last,
    input wire [  `CHX_LINE_W-1:0] wq_addr,

    // W port-buffer checks: fatal while a failing beat is presented, events as beats leave
    output wire                                 w_data_ue,
    output wire                                 w_data_mismatch,
    output wire                                 wp_valid,
    output wire [            `CHX_DB_WORDS-1:0] wp_ce,
    output wire [            `CHX_DB_WORDS-1:0] wp_ue,
    output wire [            `CHX_DB_WORDS-1:0] wp_mismatch,
    output wire [`CHX_DB_WORDS*`CHX_DCHK_W-1:0] wp_syndrome,
    output wire [              `CHX_LINE_W-1:0] wp_addr,
    output wire                                 wp_beat
);

  // Group widths
  localparam STATUS_W = 8;
  localparam AR_W = `CHX_ARID_W + `CHX_LINE_W;
  localparam AW_W = `CHX_AWID_W + `CHX_LINE_W;
  localparam DAT_CMP_W = `CHX_DATH_W + `CHX_RDF_W + 2 + `CHX_LINE_W;
  localparam W_W = `CHX_DBL_W + 3 + `CHX_BE_W + 1 + `CHX_LINE_W;
  localparam DBW_W = `CHX_DBL_W + 3 + `CHX_BE_W + `CHX_DB_WORDS + `CHX_LINE_W;
  localparam RAM_RD_W = `CHX_BANK_W + `CHX_INDEX_W;
  localparam RAM_WR_W = `CHX_BANK_W + `CHX_INDEX_W + `CHX_RAM_W;

  localparam GROUPS = `CHX_CMP_GROUPS;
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
  localparam GROUP_EVENTS = 11;
  localparam GROUP_DBW = 12;

  localparam TAP_W = 1 + `CHX_REQ_W + 2 + 2 * `CHX_RSP_W + 1 + `CHX_DATH_W + 6 +
      1 + `CHX_ARID_W + 2 + 1 + 1 + `CHX_AWID_W + 2 + `CHX_RAM_W + 1 + 16;

  // Comparator state
  reg en_stage1_reg;
  reg cmp_en_reg;
  reg late_en_reg;
  reg ready_reg;
  reg cmp_test_seen_reg;

  wire [GROUPS-1:0] group_mismatch;
  wire block;
  wire pass;
  wire data_block;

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

  // AXI handshakes at the port
  wire ar_handshake = m_axi_arvalid && m_axi_arready;
  wire aw_handshake = m_axi_awvalid && m_axi_awready;
  wire w_handshake = m_axi_wvalid && m_axi_wready;
  wire r_handshake = m_axi_rvalid && rready_reg;
  wire b_handshake = m_axi_bvalid && bready_reg;

  // R and B pass one register before the tap, so the main core sees a handshake of port cycle p
  // in p+1 and the shadow in p+3. Each copy has its own register fed from the port, so that one
  // upset reaches one copy only. RDATA goes to the line-data buffer instead.
  localparam RB_W = 1 + `CHX_ARID_W + 2 + 1 + 1 + `CHX_AWID_W + 2;

  wire [RB_W-1:0] rb_port = {
    m_axi_rlast, m_axi_rresp, m_axi_rid, m_axi_bresp, m_axi_bid, b_handshake, r_handshake
  };

  reg [RB_W-1:0] rb_main_reg;
  reg [RB_W-1:0] rb_shadow_reg;

  // Only the two handshake bits are reset, because the fields are read only with them
  always @(posedge clk) begin
    if (!rst_n) begin
      rb_main_reg[1:0]   <= 2'b00;
      rb_shadow_reg[1:0] <= 2'b00;
    end else begin
      rb_main_reg[1:0]   <= rb_port[1:0];
      rb_shadow_reg[1:0] <= rb_port[1:0];
    end
  end

  always @(posedge clk) begin
    rb_main_reg[RB_W-1:2]   <= rb_port[RB_W-1:2];
    rb_shadow_reg[RB_W-1:2] <= rb_port[RB_W-1:2];
  end

  assign r_push = r_handshake && !data_block;

  // Input tap. Small control inputs come first, so the pipeline test reaches them with a short
  // bit index. The R and B fields sit in two places of the vector (bits 10, 11 and 144 to 157).
  wire [TAP_W-1:0] tap_in_main;
  wire [TAP_W-1:0] tap_in_shadow;

  chx_lockstep_tap_vector u_vector_main (
      .s_req_valid       (s_req_valid),
      .s_req_flit        (s_req_flit),
      .s_rsp_valid       (s_rsp_valid),
      .s_rsp_flit        (s_rsp_flit),
      .s_dat_valid       (s_dat_valid),
      .s_dat_flit        (s_dat_flit),
      .m_snp_crd         (m_snp_crd),
      .m_rsp_crd         (m_rsp_crd),
      .m_dat_crd         (m_dat_crd),
      .ar_handshake      (ar_handshake),
      .aw_handshake      (aw_handshake),
      .w_handshake       (w_handshake),
      .rb                (rb_main_reg),
      .ram_rd_data       (ram_rd_data),
      .cfg_scrub_en      (cfg_scrub_en),
      .cfg_scrub_interval(cfg_scrub_interval),
      .tap               (tap_in_main)
  );

  chx_lockstep_tap_vector u_vector_shadow (
      .s_req_valid       (s_req_valid),
      .s_req_flit        (s_req_flit),
      .s_rsp_valid       (s_rsp_valid),
      .s_rsp_flit        (s_rsp_flit),
      .s_dat_valid       (s_dat_valid),
      .s_dat_flit        (s_dat_flit),
      .m_snp_crd         (m_snp_crd),
      .m_rsp_crd         (m_rsp_crd),
      .m_dat_crd         (m_dat_crd),
      .ar_handshake      (ar_handshake),
      .aw_handshake      (aw_handshake),
      .w_handshake       (w_handshake),
      .rb                (rb_shadow_reg),
      .ram_rd_data       (ram_rd_data),
      .cfg_scrub_en      (cfg_scrub_en),
      .cfg_scrub_interval(cfg_scrub_interval),
      .tap               (tap_in_shadow)
  );

  wire [TAP_W-1:0] tap_delayed;

  chx_lockstep_tap #(
      .WIDTH(TAP_W)
  ) u_tap (
      .clk         (clk),
      .rst_n       (rst_n),
      .main_in     (tap_in_shadow),
      .shadow_in   (tap_delayed),
      .shadow_rst_n(shadow_rst_n)
  );

  // pipeline test: one inverted input bit of one copy
  wire [TAP_W-1:0] flip_mask = {{(TAP_W - 1) {1'b0}}, 1'b1} << pipe_flip_bit;
  wire [TAP_W-1:0] tap_main = tap_in_main ^ (pipe_flip_main ? flip_mask : {TAP_W{1'b0}});
  wire [TAP_W-1:0] tap_shadow = tap_delayed ^ (pipe_flip_shadow ? flip_mask : {TAP_W{1'b0}});

  assign {
    main_ram_rd_data,
    main_s_dat_flit,
    main_r_last,
    main_r_resp,
    main_r_id,
    main_b_resp,
    main_b_id,
    main_s_rsp_flit,
    main_s_req_flit,
    main_cfg_scrub_interval,
    main_cfg_scrub_en,
    main_b_event,
    main_r_event,
    main_w_crd,
    main_aw_crd,
    main_ar_crd,
    main_m_dat_crd,
    main_m_rsp_crd,
    main_m_snp_crd,
    main_s_dat_valid,
    main_s_rsp_valid,
    main_s_req_valid
  } = tap_main;

  assign {
    shadow_ram_rd_data,
    shadow_s_dat_flit,
    shadow_r_last,
    shadow_r_resp,
    shadow_r_id,
    shadow_b_resp,
    shadow_b_id,
    shadow_s_rsp_flit,
    shadow_s_req_flit,
    shadow_cfg_scrub_interval,
    shadow_cfg_scrub_en,
    shadow_b_event,
    shadow_r_event,
    shadow_w_crd,
    shadow_aw_crd,
    shadow_ar_crd,
    shadow_m_dat_crd,
    shadow_m_rsp_crd,
    shadow_m_snp_crd,
    shadow_s_dat_valid,
    shadow_s_rsp_valid,
    shadow_s_req_valid
  } = tap_shadow;

  // Credits, readies and status
  wire [STATUS_W-1:0] status_delayed;
  wire unused_status_data;

  chx_lockstep_cmp #(
      .CTRL_W  (STATUS_W),
      .DATA_W  (1),
      .HAS_DATA(0)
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
      .invert(cmp_invert[GROUP_STATUS]),
      .delayed_ctrl(status_delayed),
      .delayed_data(unused_status_data),
      .mismatch(group_mismatch[GROUP_STATUS]),
      .quiet(group_quiet[GROUP_STATUS])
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
  wire                   snp_valid_delayed;
  wire [ `CHX_SNP_W-1:0] snp_flit_delayed;
  wire                   rsp_valid_delayed;
  wire [ `CHX_RSP_W-1:0] rsp_flit_delayed;
  wire                   dat_valid_delayed;
  wire [  DAT_CMP_W-1:0] dat_delayed;
  wire [`CHX_DATH_W-1:0] dat_flit_delayed;
  wire [ `CHX_RDF_W+1:0] dat_slot_delayed;
  wire [`CHX_LINE_W-1:0] dat_addr_delayed;

  chx_lockstep_cmp #(
      .CTRL_W(1),
      .DATA_W(`CHX_SNP_W)
  ) u_cmp_snp (
      .clk         (clk),
      .main_ctrl   (main_m_snp_valid),
      .main_data   (main_m_snp_flit),
      .shadow_ctrl (shadow_m_snp_valid),
      .shadow_data (shadow_m_snp_flit),
      .invert      (cmp_invert[GROUP_SNP]),
      .delayed_ctrl(snp_valid_delayed),
      .delayed_data(snp_flit_delayed),
      .mismatch    (group_mismatch[GROUP_SNP]),
      .quiet       (group_quiet[GROUP_SNP])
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
      .invert      (cmp_invert[GROUP_RSP]),
      .delayed_ctrl(rsp_valid_delayed),
      .delayed_data(rsp_flit_delayed),
      .mismatch    (group_mismatch[GROUP_RSP]),
      .quiet       (group_quiet[GROUP_RSP])
  );

  chx_lockstep_cmp #(
      .CTRL_W(1),
      .DATA_W(DAT_CMP_W)
  ) u_cmp_dat (
      .clk(clk),
      .main_ctrl(main_m_dat_valid),
      .main_data({main_m_dat_flit, main_m_dat_slot, main_m_dat_addr}),
      .shadow_ctrl(shadow_m_dat_valid),
      .shadow_data({shadow_m_dat_flit, shadow_m_dat_slot, shadow_m_dat_addr}),
      .invert(cmp_invert[GROUP_DAT]),
      .delayed_ctrl(dat_valid_delayed),
      .delayed_data(dat_delayed),
      .mismatch(group_mismatch[GROUP_DAT]),
      .quiet(group_quiet[GROUP_DAT])
  );

  assign {dat_flit_delayed, dat_slot_delayed, dat_addr_delayed} = dat_delayed;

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
      .invert      (cmp_invert[GROUP_AR]),
      .delayed_ctrl(ar_valid_delayed),
      .delayed_data(ar_delayed),
      .mismatch    (group_mismatch[GROUP_AR]),
      .quiet       (group_quiet[GROUP_AR])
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
      .invert      (cmp_invert[GROUP_AW]),
      .delayed_ctrl(aw_valid_delayed),
      .delayed_data(aw_delayed),
      .mismatch    (group_mismatch[GROUP_AW]),
      .quiet       (group_quiet[GROUP_AW])
  );

  chx_lockstep_cmp #(
      .CTRL_W(1),
      .DATA_W(W_W)
  ) u_cmp_w (
      .clk(clk),
      .main_ctrl(main_w_valid),
      .main_data({main_w_line, main_w_beat, main_w_gen, main_w_strb, main_w_last, main_w_addr}),
      .shadow_ctrl(shadow_w_valid),
      .shadow_data({
        shadow_w_line, shadow_w_beat, shadow_w_gen, shadow_w_strb, shadow_w_last, shadow_w_addr
      }),
      .invert(cmp_invert[GROUP_W]),
      .delayed_ctrl(w_valid_delayed),
      .delayed_data(w_delayed),
      .mismatch(group_mismatch[GROUP_W]),
      .quiet(group_quiet[GROUP_W])
  );

  // Line-data buffer write commands
  wire dbw_valid_delayed;
  wire [DBW_W-1:0] dbw_delayed;

  chx_lockstep_cmp #(
      .CTRL_W(1),
      .DATA_W(DBW_W)
  ) u_cmp_dbw (
      .clk(clk),
      .main_ctrl(main_dbw_valid),
      .main_data({
        main_dbw_line, main_dbw_beat, main_dbw_gen, main_dbw_take, main_dbw_merge, main_dbw_addr
      }),
      .shadow_ctrl(shadow_dbw_valid),
      .shadow_data({
        shadow_dbw_line,
        shadow_dbw_beat,
        shadow_dbw_gen,
        shadow_dbw_take,
        shadow_dbw_merge,
        shadow_dbw_addr
      }),
      .invert(cmp_invert[GROUP_DBW]),
      .delayed_ctrl(dbw_valid_delayed),
      .delayed_data(dbw_delayed),
      .mismatch(group_mismatch[GROUP_DBW]),
      .quiet(group_quiet[GROUP_DBW])
  );

  // Tag-RAM read address. Both sides are registered first and compared three cycles after the
  // address reached the RAM, which takes the shadow's issue choice off the fence path. The read
  // data enters both copies alike and reaches no output within that cycle.
  wire unused_ram_rd_en;
  wire [RAM_RD_W-1:0] unused_ram_rd;

  chx_lockstep_cmp #(
      .CTRL_W(1),
      .DATA_W(RAM_RD_W),
      .LATE  (1)
  ) u_cmp_ram_rd (
      .clk         (clk),
      .main_ctrl   (main_ram_rd_en),
      .main_data   ({main_ram_rd_bank, main_ram_rd_index}),
      .shadow_ctrl (shadow_ram_rd_en),
      .shadow_data ({shadow_ram_rd_bank, shadow_ram_rd_index}),
      .invert      (cmp_invert[GROUP_RAM_RD]),
      .delayed_ctrl(unused_ram_rd_en),
      .delayed_data(unused_ram_rd),
      .mismatch    (group_mismatch[GROUP_RAM_RD]),
      .quiet       (group_quiet[GROUP_RAM_RD])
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
      .invert      (cmp_invert[GROUP_RAM_WR]),
      .delayed_ctrl(ram_wr_en_delayed),
      .delayed_data(ram_wr_delayed),
      .mismatch    (group_mismatch[GROUP_RAM_WR]),
      .quiet       (group_quiet[GROUP_RAM_WR])
  );

  // Event groups
  wire quar_overflow_delayed;

  chx_lockstep_events #(
      .TRK_W(TRK_W),
      .RDQ_W(RDQ_W),
      .SET_W(SET_W),
      .WAY_W(WAY_W)
  ) u_events (
      .clk                       (clk),
      .main_acc_valid            (main_acc_valid),
      .main_acc_trk              (main_acc_trk),
      .main_acc_agent            (main_acc_agent),
      .main_acc_txnid            (main_acc_txnid),
      .main_rel_valid            (main_rel_valid),
      .main_rel_trk              (main_rel_trk),
      .main_ev_move_valid        (main_ev_move_valid),
      .main_ev_move_trk          (main_ev_move_trk),
      .main_ev_move_rdq          (main_ev_move_rdq),
      .main_ev_move_agent        (main_ev_move_agent),
      .main_ev_move_txnid        (main_ev_move_txnid),
      .main_ev_move_ack          (main_ev_move_ack),
      .main_rdq_rel_valid        (main_rdq_rel_valid),
      .main_rdq_rel_idx          (main_rdq_rel_idx),
      .main_ev_ecc_ce_valid      (main_ev_ecc_ce_valid),
      .main_ev_ecc_ue_valid      (main_ev_ecc_ue_valid),
      .main_ev_ecc_set           (main_ev_ecc_set),
      .main_ev_ecc_way           (main_ev_ecc_way),
      .main_ev_ecc_syndrome      (main_ev_ecc_syndrome),
      .main_ev_ecc_index_err     (main_ev_ecc_index_err),
      .main_ev_ecc_ce_way        (main_ev_ecc_ce_way),
      .main_ev_ecc_ce_syndrome   (main_ev_ecc_ce_syndrome),
      .main_ev_ecc_ce_count      (main_ev_ecc_ce_count),
      .main_ev_ecc_ue_count      (main_ev_ecc_ue_count),
      .main_ev_axi_err_valid     (main_ev_axi_err_valid),
      .main_ev_axi_err_write     (main_ev_axi_err_write),
      .main_ev_proto_err_valid   (main_ev_proto_err_valid),
      .main_ev_axi_err_id        (main_ev_axi_err_id),
      .main_ev_axi_err_resp      (main_ev_axi_err_resp),
      .main_ev_proto_err_more    (main_ev_proto_err_more),
      .main_ev_proto_err_agent   (main_ev_proto_err_agent),
      .main_ev_proto_err_chan    (main_ev_proto_err_chan),
      .main_ev_proto_err_opcode  (main_ev_proto_err_opcode),
      .main_ev_proto_err_reason  (main_ev_proto_err_reason),
      .main_ev_quar_overflow     (main_ev_quar_overflow),
      .main_quar_valid           (main_quar_valid),
      .main_quar_set             (main_quar_set),
      .main_quar_rebuild         (main_quar_rebuild),
      .shadow_acc_valid          (shadow_acc_valid),
      .shadow_acc_trk            (shadow_acc_trk),
      .shadow_acc_agent          (shadow_acc_agent),
      .shadow_acc_txnid          (shadow_acc_txnid),
      .shadow_rel_valid          (shadow_rel_valid),
      .shadow_rel_trk            (shadow_rel_trk),
      .shadow_ev_move_valid      (shadow_ev_move_valid),
      .shadow_ev_move_trk        (shadow_ev_move_trk),
      .shadow_ev_move_rdq        (shadow_ev_move_rdq),
      .shadow_ev_move_agent      (shadow_ev_move_agent),
      .shadow_ev_move_txnid      (shadow_ev_move_txnid),
      .shadow_ev_move_ack        (shadow_ev_move_ack),
      .shadow_rdq_rel_valid      (shadow_rdq_rel_valid),
      .shadow_rdq_rel_idx        (shadow_rdq_rel_idx),
      .shadow_ev_ecc_ce_valid    (shadow_ev_ecc_ce_valid),
      .shadow_ev_ecc_ue_valid    (shadow_ev_ecc_ue_valid),
      .shadow_ev_ecc_set         (shadow_ev_ecc_set),
      .shadow_ev_ecc_way         (shadow_ev_ecc_way),
      .shadow_ev_ecc_syndrome    (shadow_ev_ecc_syndrome),
      .shadow_ev_ecc_index_err   (shadow_ev_ecc_index_err),
      .shadow_ev_ecc_ce_way      (shadow_ev_ecc_ce_way),
      .shadow_ev_ecc_ce_syndrome (shadow_ev_ecc_ce_syndrome),
      .shadow_ev_ecc_ce_count    (shadow_ev_ecc_ce_count),
      .shadow_ev_ecc_ue_count    (shadow_ev_ecc_ue_count),
      .shadow_ev_axi_err_valid   (shadow_ev_axi_err_valid),
      .shadow_ev_axi_err_write   (shadow_ev_axi_err_write),
      .shadow_ev_proto_err_valid (shadow_ev_proto_err_valid),
      .shadow_ev_axi_err_id      (shadow_ev_axi_err_id),
      .shadow_ev_axi_err_resp    (shadow_ev_axi_err_resp),
      .shadow_ev_proto_err_more  (shadow_ev_proto_err_more),
      .shadow_ev_proto_err_agent (shadow_ev_proto_err_agent),
      .shadow_ev_proto_err_chan  (shadow_ev_proto_err_chan),
      .shadow_ev_proto_err_opcode(shadow_ev_proto_err_opcode),
      .shadow_ev_proto_err_reason(shadow_ev_proto_err_reason),
      .shadow_ev_quar_overflow   (shadow_ev_quar_overflow),
      .shadow_quar_valid         (shadow_quar_valid),
      .shadow_quar_set           (shadow_quar_set),
      .shadow_quar_rebuild       (shadow_quar_rebuild),
      .invert                    (cmp_invert[GROUP_EVENTS:GROUP_ACC]),
      .pass                      (pass),
      .mismatch                  (group_mismatch[GROUP_EVENTS:GROUP_ACC]),
      .quiet                     (group_quiet[GROUP_EVENTS:GROUP_ACC]),
      .cmp_acc_valid             (cmp_acc_valid),
      .cmp_acc_trk               (cmp_acc_trk),
      .cmp_acc_agent             (cmp_acc_agent),
      .cmp_acc_txnid             (cmp_acc_txnid),
      .cmp_rel_valid             (cmp_rel_valid),
      .cmp_rel_trk               (cmp_rel_trk),
      .cmp_move_valid            (cmp_move_valid),
      .cmp_move_trk              (cmp_move_trk),
      .cmp_move_rdq              (cmp_move_rdq),
      .cmp_move_agent            (cmp_move_agent),
      .cmp_move_txnid            (cmp_move_txnid),
      .cmp_move_ack              (cmp_move_ack),
      .cmp_rdq_rel_valid         (cmp_rdq_rel_valid),
      .cmp_rdq_rel_idx           (cmp_rdq_rel_idx),
      .quar_overflow_delayed     (quar_overflow_delayed),
      .cmp_ecc_ce_valid          (cmp_ecc_ce_valid),
      .cmp_ecc_ue_valid          (cmp_ecc_ue_valid),
      .cmp_ecc_set               (cmp_ecc_set),
      .cmp_ecc_way               (cmp_ecc_way),
      .cmp_ecc_syndrome          (cmp_ecc_syndrome),
      .cmp_ecc_index_err         (cmp_ecc_index_err),
      .cmp_ecc_ce_way            (cmp_ecc_ce_way),
      .cmp_ecc_ce_syndrome       (cmp_ecc_ce_syndrome),
      .cmp_ecc_ce_count          (cmp_ecc_ce_count),
      .cmp_ecc_ue_count          (cmp_ecc_ue_count),
      .cmp_axi_err_valid         (cmp_axi_err_valid),
      .cmp_axi_err_write         (cmp_axi_err_write),
      .cmp_axi_err_id            (cmp_axi_err_id),
      .cmp_axi_err_resp          (cmp_axi_err_resp),
      .cmp_proto_err_valid       (cmp_proto_err_valid),
      .cmp_proto_err_more        (cmp_proto_err_more),
      .cmp_proto_err_agent       (cmp_proto_err_agent),
      .cmp_proto_err_chan        (cmp_proto_err_chan),
      .cmp_proto_err_opcode      (cmp_proto_err_opcode),
      .cmp_proto_err_reason      (cmp_proto_err_reason),
      .cmp_quar_valid            (cmp_quar_valid),
      .cmp_quar_set              (cmp_quar_set),
      .cmp_quar_rebuild          (cmp_quar_rebuild)
  );

  // Divergence. A forced comparator-test mismatch counts only when the test asks for the fence.
  wire [GROUPS-1:0] test_mask = cmp_test_nofence ? cmp_invert : {GROUPS{1'b0}};

  // The late group holds a pre-reset main value in the first enabled cycle, so it waits one more.
  wire [GROUPS-1:0] group_live = ~({{(GROUPS - 1) {1'b0}}, !late_en_reg} << GROUP_RAM_RD);
  wire [GROUPS-1:0] group_diverged = group_mismatch & group_live;

  assign divergence = cmp_en_reg && (|(group_diverged & ~test_mask));
  assign quar_overflow = cmp_en_reg && quar_overflow_delayed;
  assign block = !rst_n || !cmp_en_reg || safe || fatal;
  assign cmp_en = cmp_en_reg;

  // The comparator is enabled two cycles after reset, when the shadow has left its own reset and
  // the main output delay holds only post-reset values.
  always @(posedge clk) begin
    if (!rst_n) begin
      en_stage1_reg     <= 1'b0;
      cmp_en_reg        <= 1'b0;
      late_en_reg       <= 1'b0;
      ready_reg         <= 1'b0;
      cmp_test_seen_reg <= 1'b0;
    end else begin
      en_stage1_reg     <= 1'b1;
      cmp_en_reg        <= en_stage1_reg;
      ready_reg         <= cmp_en_reg && core_ready_delayed;
      late_en_reg       <= cmp_en_reg;
      cmp_test_seen_reg <= cmp_en_reg && (|(group_diverged & test_mask));
    end
  end

  assign cmp_test_seen = cmp_test_seen_reg;

  // Compared outputs that passed the fence
  assign pass = !block;

  assign cmp_snp_valid = snp_valid_delayed && pass;
  assign cmp_snp_flit = snp_flit_delayed;
  assign cmp_rsp_valid = rsp_valid_delayed && pass;
  assign cmp_rsp_flit = rsp_flit_delayed;
  assign cmp_dat_valid = dat_valid_delayed && pass;
  assign cmp_dat_flit = dat_flit_delayed;

  // Line-data commands. They are gated by the divergence but not by the other fatal causes,
  // because the m_dat payload check of this cycle is one of them and depends on cmp_md_valid.
  // A data fault of this cycle still blocks the m_dat beat itself through pass.
  assign data_block = !rst_n || !cmp_en_reg || safe || divergence;

  assign data_fence = data_block;

  assign cmp_dbw_valid = dbw_valid_delayed && !data_block;
  assign {cmp_dbw_line, cmp_dbw_beat, cmp_dbw_gen, cmp_dbw_take, cmp_dbw_merge, cmp_dbw_addr} =
      dbw_delayed;

  assign cmp_wrd_valid = w_valid_delayed && !data_block;
  assign {cmp_wrd_line, cmp_wrd_beat, cmp_wrd_gen, cmp_wrd_strb, cmp_wrd_last, cmp_wrd_addr} =
      w_delayed;

  wire dat_is_comp_data = (dat_flit_delayed[`CHX_DAT_OPCODE] == `CHX_DAT_COMP_DATA);

  assign cmp_md_valid = dat_valid_delayed && dat_is_comp_data && !data_block;
  assign cmp_md_slot  = dat_slot_delayed;
  assign cmp_md_beat  = dat_flit_delayed[`CHX_DAT_BEAT];
  assign cmp_md_addr  = dat_addr_delayed;

  // Port flit of a compared m_dat beat: the header, with ERR raised to FAULT for an
  // uncorrectable or mismatched payload, and the payload read from the FIFO
  reg [`CHX_DATH_W-1:0] dat_head_out;

  always @(*) begin
    dat_head_out = dat_flit_delayed;
    if (cmp_md_valid && (md_ue || md_mismatch)) begin
      dat_head_out[`CHX_DAT_ERR] = `CHX_ERR_FAULT;
    end
  end

  wire [`CHX_DATA_W-1:0] dat_payload_out = cmp_md_valid ? md_data : {`CHX_DATA_W{1'b0}};
  assign cmp_req_crd = s_req_crd_delayed && pass;
  assign cmp_rsp_crd = s_rsp_crd_delayed & {2{pass}};
  assign cmp_dat_crd = s_dat_crd_delayed && pass;
  // Outbound port registers, from the cores until the fence and from the fault manager after it.
  // RREADY and BREADY also wait for the compared core_ready, so they stay low in the sweep.
  wire rsp_load = safe ? fm_rsp_valid : cmp_rsp_valid;
  wire dat_load = safe ? fm_dat_valid : cmp_dat_valid;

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
      s_req_crd_reg   <= safe ? fm_req_crd : cmp_req_crd;
      s_rsp_crd_reg   <= safe ? fm_rsp_crd : cmp_rsp_crd;
      s_dat_crd_reg   <= safe ? fm_dat_crd : cmp_dat_crd;
      m_snp_valid_reg <= cmp_snp_valid;
      m_rsp_valid_reg <= rsp_load;
      m_dat_valid_reg <= dat_load;
      rready_reg      <= safe ? fm_rready : (rready_delayed && core_ready_delayed && pass);
      bready_reg      <= safe ? fm_bready : (bready_delayed && core_ready_delayed && pass);
    end
  end

  // Flits are reset as well, so that a netlist shows no X behind an idle valid after reset
  always @(posedge clk) begin
    if (!rst_n) begin
      m_snp_flit_reg <= {`CHX_SNP_W{1'b0}};
      m_rsp_flit_reg <= {`CHX_RSP_W{1'b0}};
      m_dat_flit_reg <= {`CHX_DAT_W{1'b0}};
    end else begin
      if (cmp_snp_valid) begin
        m_snp_flit_reg <= snp_flit_delayed;
      end
      if (rsp_load) begin
        m_rsp_flit_reg <= safe ? fm_rsp_flit : rsp_flit_delayed;
      end
      if (dat_load) begin
        m_dat_flit_reg <= safe ? fm_dat_flit : {dat_payload_out, dat_head_out};
      end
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

  // AXI port buffers. Once fenced, a buffer keeps a valid that has not had its handshake and
  // presents nothing new. A W beat is presented only once its AW is at the port or accepted.
  wire ar_error;
  wire aw_error;
  wire w_error;
  wire ar_bad;
  wire [`CHX_LINE_W-1:0] ar_port_line;
  wire [`CHX_LINE_W-1:0] aw_port_line;

  wire unused_ar_code;
  wire unused_aw_code;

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
      .push_code (1'b0),
      .fenced    (safe),
      .allow     (1'b1),
      .out_valid (m_axi_arvalid),
      .out_data  ({m_axi_arid, ar_port_line}),
      .out_bad   (ar_bad),
      .out_ready (m_axi_arready),
      .out_code  (unused_ar_code),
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
      .push_code (1'b0),
      .fenced    (safe),
      .allow     (1'b1),
      .out_valid (m_axi_awvalid),
      .out_data  ({m_axi_awid, aw_port_line}),
      .out_bad   (aw_bad),
      .out_ready (m_axi_awready),
      .out_code  (unused_aw_code),
      .error     (aw_error)
  );

  wire [`CHX_BE_W-1:0] w_buf_strb;
  wire [`CHX_DATA_W-1:0] w_buf_data;
  wire w_buf_last;

  localparam W_SIDE_W = `CHX_DBL_W + 3 + `CHX_BE_W + `CHX_DB_WORDS + 1 + `CHX_LINE_W;

  wire [W_SIDE_W-1:0] w_side;
  wire [`CHX_DCODE_W-1:0] w_code;
  wire [`CHX_DBL_W+2:0] w_place;
  wire [`CHX_BE_W-1:0] w_strb_stored;
  wire [`CHX_DB_WORDS-1:0] w_row_mismatch;
  wire [`CHX_LINE_W-1:0] w_addr;

  chx_port_buf #(
      .WIDTH (W_SIDE_W),
      .DEPTH (`CHX_W_BUF_DEPTH),
      .PTR_W ($clog2(`CHX_W_BUF_DEPTH)),
      .CODE_W(`CHX_DCODE_W)
  ) u_w_buf (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(wq_valid),
      .push_data ({wq_fold, wq_strb, wq_row_mismatch, wq_last, wq_addr}),
      .push_code (wq_code),
      .fenced    (safe),
      .allow     (fm_w_open),
      .out_valid (w_buf_valid),
      .out_data  (w_side),
      .out_bad   (w_bad),
      .out_ready (m_axi_wready),
      .out_code  (w_code),
      .error     (w_error)
  );

  assign {w_place, w_strb_stored, w_row_mismatch, w_buf_last, w_addr} = w_side;

  chx_lockstep_wcheck u_w_check (
      .valid        (w_buf_valid),
      .ready        (m_axi_wready),
      .code         (w_code),
      .place        (w_place),
      .strb         (w_strb_stored),
      .row_mismatch (w_row_mismatch),
      .addr         (w_addr),
      .data         (w_buf_data),
      .strb_out     (w_buf_strb),
      .data_ue      (w_data_ue),
      .data_mismatch(w_data_mismatch),
      .wp_valid     (wp_valid),
      .wp_ce        (wp_ce),
      .wp_ue        (wp_ue),
      .wp_mismatch  (wp_mismatch),
      .wp_syndrome  (wp_syndrome),
      .wp_addr      (wp_addr),
      .wp_beat      (wp_beat)
  );

  // A presented W beat whose side check or AW fails keeps its valid but loses its strobes, so
  // memory writes no byte of it. A failing code has already cleared them in the buffer.
  wire w_strip = fm_w_strip;
  wire unused_bad = ar_bad;

  // zero-strobe W beats of the fault manager when the buffer presents nothing
  assign m_axi_wvalid = w_buf_valid || fm_w_valid;
  assign m_axi_wdata = w_buf_valid ? w_buf_data : {`CHX_DATA_W{1'b0}};
  assign m_axi_wstrb = (w_buf_valid && !w_strip) ? w_buf_strb : {`CHX_BE_W{1'b0}};
  assign m_axi_wlast = w_buf_valid ? w_buf_last : fm_w_last;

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

  assign status_ready = ready_reg;

endmodule
