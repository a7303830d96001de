// One slice: the main and shadow cores, the lockstep shell, the tag RAM, the line-data buffer and
// the registers

`include "chx_defines.vh"

module chx_slice #(
    parameter SLICE_ID   = 0,
    parameter NUM_TRK    = `CHX_NUM_TRK,
    parameter TRK_W      = 6,
    parameter NUM_SETS   = `CHX_NUM_SETS,
    parameter SET_W      = `CHX_SET_W,
    parameter NUM_WAYS   = `CHX_NUM_WAYS,
    parameter WAY_W      = 4,
    parameter REQ_DEPTH  = `CHX_REQ_DEPTH,
    parameter AXI_RD_IDS = `CHX_AXI_RD_IDS,
    parameter AXI_WR_IDS = `CHX_AXI_WR_IDS,
    parameter RDQ_DEPTH  = `CHX_RDQ_DEPTH,
    parameter RDQ_W      = `CHX_RDQ_W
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

    // APB4 window of this slice
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [               11:0] s_apb_paddr,
    input  wire [`CHX_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    output wire [`CHX_APB_DATA_W-1:0] s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,

    output wire fault,
    output wire irq
);

  // main core signals
  wire                                 main_s_req_valid;
  wire [               `CHX_REQ_W-1:0] main_s_req_flit;
  wire                                 main_s_req_crd;
  wire [                          1:0] main_s_rsp_valid;
  wire [             2*`CHX_RSP_W-1:0] main_s_rsp_flit;
  wire [                          1:0] main_s_rsp_crd;
  wire                                 main_s_dat_valid;
  wire [              `CHX_DATH_W-1:0] main_s_dat_flit;
  wire                                 main_s_dat_crd;
  wire                                 main_m_snp_valid;
  wire [               `CHX_SNP_W-1:0] main_m_snp_flit;
  wire                                 main_m_snp_crd;
  wire                                 main_m_rsp_valid;
  wire [               `CHX_RSP_W-1:0] main_m_rsp_flit;
  wire                                 main_m_rsp_crd;
  wire                                 main_m_dat_valid;
  wire [              `CHX_DATH_W-1:0] main_m_dat_flit;
  wire [               `CHX_RDF_W+1:0] main_m_dat_slot;
  wire [              `CHX_LINE_W-1:0] main_m_dat_addr;
  wire                                 main_m_dat_crd;
  wire                                 main_ar_valid;
  wire [              `CHX_ARID_W-1:0] main_ar_id;
  wire [              `CHX_LINE_W-1:0] main_ar_line;
  wire                                 main_ar_crd;
  wire                                 main_aw_valid;
  wire [              `CHX_AWID_W-1:0] main_aw_id;
  wire [              `CHX_LINE_W-1:0] main_aw_line;
  wire                                 main_aw_crd;
  wire                                 main_w_valid;
  wire [               `CHX_DBL_W-1:0] main_w_line;
  wire                                 main_w_beat;
  wire [                          1:0] main_w_gen;
  wire [              `CHX_LINE_W-1:0] main_w_addr;
  wire                                 main_dbw_valid;
  wire [               `CHX_DBL_W-1:0] main_dbw_line;
  wire                                 main_dbw_beat;
  wire [                          1:0] main_dbw_gen;
  wire [                `CHX_BE_W-1:0] main_dbw_take;
  wire [            `CHX_DB_WORDS-1:0] main_dbw_merge;
  wire [              `CHX_LINE_W-1:0] main_dbw_addr;
  wire [                `CHX_BE_W-1:0] main_w_strb;
  wire                                 main_w_last;
  wire                                 main_w_crd;
  wire                                 main_rready;
  wire                                 main_r_event;
  wire [              `CHX_ARID_W-1:0] main_r_id;
  wire [                          1:0] main_r_resp;
  wire                                 main_r_last;
  wire                                 main_bready;
  wire                                 main_b_event;
  wire [              `CHX_AWID_W-1:0] main_b_id;
  wire [                          1:0] main_b_resp;
  wire                                 main_ram_rd_en;
  wire [              `CHX_BANK_W-1:0] main_ram_rd_bank;
  wire [             `CHX_INDEX_W-1:0] main_ram_rd_index;
  wire [               `CHX_RAM_W-1:0] main_ram_rd_data;
  wire                                 main_ram_wr_en;
  wire [              `CHX_BANK_W-1:0] main_ram_wr_bank;
  wire [             `CHX_INDEX_W-1:0] main_ram_wr_index;
  wire [               `CHX_RAM_W-1:0] main_ram_wr_data;
  wire                                 main_cfg_scrub_en;
  wire [                         15:0] main_cfg_scrub_interval;
  wire                                 main_acc_valid;
  wire [                    TRK_W-1:0] main_acc_trk;
  wire [             `CHX_AGENT_W-1:0] main_acc_agent;
  wire [             `CHX_TXNID_W-1:0] main_acc_txnid;
  wire                                 main_rel_valid;
  wire [                    TRK_W-1:0] main_rel_trk;
  wire                                 main_ev_move_valid;
  wire [                    TRK_W-1:0] main_ev_move_trk;
  wire [                    RDQ_W-1:0] main_ev_move_rdq;
  wire [             `CHX_AGENT_W-1:0] main_ev_move_agent;
  wire [             `CHX_TXNID_W-1:0] main_ev_move_txnid;
  wire                                 main_ev_move_ack;
  wire                                 main_rdq_rel_valid;
  wire [                    RDQ_W-1:0] main_rdq_rel_idx;
  wire                                 main_ev_ecc_ce_valid;
  wire                                 main_ev_ecc_ue_valid;
  wire [                    SET_W-1:0] main_ev_ecc_set;
  wire [                    WAY_W-1:0] main_ev_ecc_way;
  wire [               `CHX_ECC_W-1:0] main_ev_ecc_syndrome;
  wire                                 main_ev_ecc_index_err;
  wire [                    WAY_W-1:0] main_ev_ecc_ce_way;
  wire [               `CHX_ECC_W-1:0] main_ev_ecc_ce_syndrome;
  wire [                      WAY_W:0] main_ev_ecc_ce_count;
  wire [                      WAY_W:0] main_ev_ecc_ue_count;
  wire                                 main_ev_axi_err_valid;
  wire                                 main_ev_axi_err_write;
  wire                                 main_ev_proto_err_valid;
  wire [              `CHX_ARID_W-1:0] main_ev_axi_err_id;
  wire [                          1:0] main_ev_axi_err_resp;
  wire                                 main_ev_proto_err_more;
  wire [             `CHX_AGENT_W-1:0] main_ev_proto_err_agent;
  wire [             `CHX_PCHAN_W-1:0] main_ev_proto_err_chan;
  wire [                          2:0] main_ev_proto_err_opcode;
  wire [              `CHX_PERR_W-1:0] main_ev_proto_err_reason;
  wire                                 main_ev_quar_overflow;
  wire [          `CHX_QUAR_DEPTH-1:0] main_quar_valid;
  wire [    `CHX_QUAR_DEPTH*SET_W-1:0] main_quar_set;
  wire [          `CHX_QUAR_DEPTH-1:0] main_quar_rebuild;
  wire                                 main_core_ready;

  // shadow core signals
  wire                                 shadow_s_req_valid;
  wire [               `CHX_REQ_W-1:0] shadow_s_req_flit;
  wire                                 shadow_s_req_crd;
  wire [                          1:0] shadow_s_rsp_valid;
  wire [             2*`CHX_RSP_W-1:0] shadow_s_rsp_flit;
  wire [                          1:0] shadow_s_rsp_crd;
  wire                                 shadow_s_dat_valid;
  wire [              `CHX_DATH_W-1:0] shadow_s_dat_flit;
  wire                                 shadow_s_dat_crd;
  wire                                 shadow_m_snp_valid;
  wire [               `CHX_SNP_W-1:0] shadow_m_snp_flit;
  wire                                 shadow_m_snp_crd;
  wire                                 shadow_m_rsp_valid;
  wire [               `CHX_RSP_W-1:0] shadow_m_rsp_flit;
  wire                                 shadow_m_rsp_crd;
  wire                                 shadow_m_dat_valid;
  wire [              `CHX_DATH_W-1:0] shadow_m_dat_flit;
  wire [               `CHX_RDF_W+1:0] shadow_m_dat_slot;
  wire [              `CHX_LINE_W-1:0] shadow_m_dat_addr;
  wire                                 shadow_m_dat_crd;
  wire                                 shadow_ar_valid;
  wire [              `CHX_ARID_W-1:0] shadow_ar_id;
  wire [              `CHX_LINE_W-1:0] shadow_ar_line;
  wire                                 shadow_ar_crd;
  wire                                 shadow_aw_valid;
  wire [              `CHX_AWID_W-1:0] shadow_aw_id;
  wire [              `CHX_LINE_W-1:0] shadow_aw_line;
  wire                                 shadow_aw_crd;
  wire                                 shadow_w_valid;
  wire [               `CHX_DBL_W-1:0] shadow_w_line;
  wire                                 shadow_w_beat;
  wire [                          1:0] shadow_w_gen;
  wire [              `CHX_LINE_W-1:0] shadow_w_addr;
  wire                                 shadow_dbw_valid;
  wire [               `CHX_DBL_W-1:0] shadow_dbw_line;
  wire                                 shadow_dbw_beat;
  wire [                          1:0] shadow_dbw_gen;
  wire [                `CHX_BE_W-1:0] shadow_dbw_take;
  wire [            `CHX_DB_WORDS-1:0] shadow_dbw_merge;
  wire [              `CHX_LINE_W-1:0] shadow_dbw_addr;
  wire [                `CHX_BE_W-1:0] shadow_w_strb;
  wire                                 shadow_w_last;
  wire                                 shadow_w_crd;
  wire                                 shadow_rready;
  wire                                 shadow_r_event;
  wire [              `CHX_ARID_W-1:0] shadow_r_id;
  wire [                          1:0] shadow_r_resp;
  wire                                 shadow_r_last;
  wire                                 shadow_bready;
  wire                                 shadow_b_event;
  wire [              `CHX_AWID_W-1:0] shadow_b_id;
  wire [                          1:0] shadow_b_resp;
  wire                                 shadow_ram_rd_en;
  wire [              `CHX_BANK_W-1:0] shadow_ram_rd_bank;
  wire [             `CHX_INDEX_W-1:0] shadow_ram_rd_index;
  wire [               `CHX_RAM_W-1:0] shadow_ram_rd_data;
  wire                                 shadow_ram_wr_en;
  wire [              `CHX_BANK_W-1:0] shadow_ram_wr_bank;
  wire [             `CHX_INDEX_W-1:0] shadow_ram_wr_index;
  wire [               `CHX_RAM_W-1:0] shadow_ram_wr_data;
  wire                                 shadow_cfg_scrub_en;
  wire [                         15:0] shadow_cfg_scrub_interval;
  wire                                 shadow_acc_valid;
  wire [                    TRK_W-1:0] shadow_acc_trk;
  wire [             `CHX_AGENT_W-1:0] shadow_acc_agent;
  wire [             `CHX_TXNID_W-1:0] shadow_acc_txnid;
  wire                                 shadow_rel_valid;
  wire [                    TRK_W-1:0] shadow_rel_trk;
  wire                                 shadow_ev_move_valid;
  wire [                    TRK_W-1:0] shadow_ev_move_trk;
  wire [                    RDQ_W-1:0] shadow_ev_move_rdq;
  wire [             `CHX_AGENT_W-1:0] shadow_ev_move_agent;
  wire [             `CHX_TXNID_W-1:0] shadow_ev_move_txnid;
  wire                                 shadow_ev_move_ack;
  wire                                 shadow_rdq_rel_valid;
  wire [                    RDQ_W-1:0] shadow_rdq_rel_idx;
  wire                                 shadow_ev_ecc_ce_valid;
  wire                                 shadow_ev_ecc_ue_valid;
  wire [                    SET_W-1:0] shadow_ev_ecc_set;
  wire [                    WAY_W-1:0] shadow_ev_ecc_way;
  wire [               `CHX_ECC_W-1:0] shadow_ev_ecc_syndrome;
  wire                                 shadow_ev_ecc_index_err;
  wire [                    WAY_W-1:0] shadow_ev_ecc_ce_way;
  wire [               `CHX_ECC_W-1:0] shadow_ev_ecc_ce_syndrome;
  wire [                      WAY_W:0] shadow_ev_ecc_ce_count;
  wire [                      WAY_W:0] shadow_ev_ecc_ue_count;
  wire                                 shadow_ev_axi_err_valid;
  wire                                 shadow_ev_axi_err_write;
  wire                                 shadow_ev_proto_err_valid;
  wire [              `CHX_ARID_W-1:0] shadow_ev_axi_err_id;
  wire [                          1:0] shadow_ev_axi_err_resp;
  wire                                 shadow_ev_proto_err_more;
  wire [             `CHX_AGENT_W-1:0] shadow_ev_proto_err_agent;
  wire [             `CHX_PCHAN_W-1:0] shadow_ev_proto_err_chan;
  wire [                          2:0] shadow_ev_proto_err_opcode;
  wire [              `CHX_PERR_W-1:0] shadow_ev_proto_err_reason;
  wire                                 shadow_ev_quar_overflow;
  wire [          `CHX_QUAR_DEPTH-1:0] shadow_quar_valid;
  wire [    `CHX_QUAR_DEPTH*SET_W-1:0] shadow_quar_set;
  wire [          `CHX_QUAR_DEPTH-1:0] shadow_quar_rebuild;
  wire                                 shadow_core_ready;
  // shell, RAM and register signals
  wire                                 shadow_rst_n;
  wire                                 ram_wr_en;
  wire [              `CHX_BANK_W-1:0] ram_wr_bank;
  wire [             `CHX_INDEX_W-1:0] ram_wr_index;
  wire [               `CHX_RAM_W-1:0] ram_wr_data;
  wire [               `CHX_RAM_W-1:0] ram_wr_data_inj;
  wire [               `CHX_RAM_W-1:0] ram_rd_data;
  wire [               `CHX_RAM_W-1:0] ram_rd_data_inj;
  wire                                 cfg_scrub_en;
  wire [                         15:0] cfg_scrub_interval;
  wire                                 cfg_parity_err;
  wire                                 status_ready;
  wire                                 status_fence;
  wire                                 status_fault;
  wire [             `CHX_CAUSE_W-1:0] fault_cause;

  // comparator results and compared events
  wire                                 divergence;
  wire                                 buf_error;
  wire                                 quar_overflow;
  wire                                 cmp_en;
  wire                                 cmp_snp_valid;
  wire [               `CHX_SNP_W-1:0] cmp_snp_flit;
  wire                                 cmp_rsp_valid;
  wire [               `CHX_RSP_W-1:0] cmp_rsp_flit;
  wire                                 cmp_dat_valid;
  wire [              `CHX_DATH_W-1:0] cmp_dat_flit;
  wire                                 cmp_req_crd;
  wire [                          1:0] cmp_rsp_crd;
  wire                                 cmp_dat_crd;
  wire                                 cmp_acc_valid;
  wire [                    TRK_W-1:0] cmp_acc_trk;
  wire [             `CHX_AGENT_W-1:0] cmp_acc_agent;
  wire [             `CHX_TXNID_W-1:0] cmp_acc_txnid;
  wire                                 cmp_rel_valid;
  wire [                    TRK_W-1:0] cmp_rel_trk;
  wire                                 cmp_move_valid;
  wire [                    TRK_W-1:0] cmp_move_trk;
  wire [                    RDQ_W-1:0] cmp_move_rdq;
  wire [             `CHX_AGENT_W-1:0] cmp_move_agent;
  wire [             `CHX_TXNID_W-1:0] cmp_move_txnid;
  wire                                 cmp_move_ack;
  wire                                 cmp_rdq_rel_valid;
  wire [                    RDQ_W-1:0] cmp_rdq_rel_idx;
  wire                                 cmp_ecc_ce_valid;
  wire                                 cmp_ecc_ue_valid;
  wire [                    SET_W-1:0] cmp_ecc_set;
  wire [                    WAY_W-1:0] cmp_ecc_way;
  wire [               `CHX_ECC_W-1:0] cmp_ecc_syndrome;
  wire                                 cmp_ecc_index_err;
  wire [                    WAY_W-1:0] cmp_ecc_ce_way;
  wire [               `CHX_ECC_W-1:0] cmp_ecc_ce_syndrome;
  wire [                      WAY_W:0] cmp_ecc_ce_count;
  wire [                      WAY_W:0] cmp_ecc_ue_count;
  wire                                 cmp_axi_err_valid;
  wire                                 cmp_axi_err_write;
  wire [              `CHX_ARID_W-1:0] cmp_axi_err_id;
  wire [                          1:0] cmp_axi_err_resp;
  wire                                 cmp_proto_err_valid;
  wire                                 cmp_proto_err_more;
  wire [             `CHX_AGENT_W-1:0] cmp_proto_err_agent;
  wire [             `CHX_PCHAN_W-1:0] cmp_proto_err_chan;
  wire [                          2:0] cmp_proto_err_opcode;
  wire [              `CHX_PERR_W-1:0] cmp_proto_err_reason;
  wire [          `CHX_QUAR_DEPTH-1:0] cmp_quar_valid;
  wire [    `CHX_QUAR_DEPTH*SET_W-1:0] cmp_quar_set;
  wire [          `CHX_QUAR_DEPTH-1:0] cmp_quar_rebuild;

  // fault manager
  wire                                 fatal;
  wire                                 drained;
  wire                                 ev_retry_valid;
  wire                                 fm_req_crd;
  wire [                          1:0] fm_rsp_crd;
  wire                                 fm_dat_crd;
  wire                                 fm_rsp_valid;
  wire [               `CHX_RSP_W-1:0] fm_rsp_flit;
  wire                                 fm_dat_valid;
  wire [               `CHX_DAT_W-1:0] fm_dat_flit;
  wire                                 fm_rready;
  wire                                 fm_bready;
  wire                                 fm_w_open;
  wire                                 fm_w_strip;
  wire                                 aw_bad;
  wire                                 w_bad;
  wire                                 fm_w_valid;
  wire                                 fm_w_last;
  wire                                 w_buf_valid;

  // fault injection
  wire                                 inj_array_arm;
  wire [           `CHX_INJ_TGT_W-1:0] inj_array_target;
  wire [                    SET_W-1:0] inj_array_set;
  wire [                          3:0] inj_array_way;
  wire [                          5:0] inj_array_bit0;
  wire [                          5:0] inj_array_bit1;
  wire                                 inj_array_double;
  wire                                 inj_cmp_arm;
  wire [         `CHX_CMP_GROUP_W-1:0] inj_cmp_group;
  wire                                 inj_cmp_fence;
  wire                                 inj_pipe_arm;
  wire                                 inj_pipe_shadow;
  wire [          `CHX_PIPE_BIT_W-1:0] inj_pipe_bit;
  wire [         `CHX_PIPE_TRIG_W-1:0] inj_pipe_trigger;
  wire [                         15:0] inj_pipe_count;
  wire [                          3:0] inj_fired;
  wire                                 inj_data_arm;
  wire                                 inj_data_double;
  wire [                          8:0] inj_data_bit0;
  wire [                          8:0] inj_data_bit1;
  wire                                 inj_data_beat;
  wire                                 cmp_test_seen;
  wire [          `CHX_CMP_GROUPS-1:0] cmp_invert;
  wire                                 cmp_test_nofence;
  wire [          `CHX_CMP_GROUPS-1:0] group_quiet;
  wire                                 pipe_flip_main;
  wire                                 pipe_flip_shadow;
  wire [          `CHX_PIPE_BIT_W-1:0] pipe_flip_bit;

  wire                                 unused_drained = drained;

  // line-data buffer
  wire                                 data_fence;
  wire                                 r_push;
  wire                                 cmp_dbw_valid;
  wire [               `CHX_DBL_W-1:0] cmp_dbw_line;
  wire                                 cmp_dbw_beat;
  wire [                          1:0] cmp_dbw_gen;
  wire [                `CHX_BE_W-1:0] cmp_dbw_take;
  wire [            `CHX_DB_WORDS-1:0] cmp_dbw_merge;
  wire [              `CHX_LINE_W-1:0] cmp_dbw_addr;
  wire                                 cmp_wrd_valid;
  wire [               `CHX_DBL_W-1:0] cmp_wrd_line;
  wire                                 cmp_wrd_beat;
  wire [                          1:0] cmp_wrd_gen;
  wire [                `CHX_BE_W-1:0] cmp_wrd_strb;
  wire                                 cmp_wrd_last;
  wire [              `CHX_LINE_W-1:0] cmp_wrd_addr;
  wire                                 cmp_md_valid;
  wire [               `CHX_RDF_W+1:0] cmp_md_slot;
  wire                                 cmp_md_beat;
  wire [              `CHX_LINE_W-1:0] cmp_md_addr;
  wire [              `CHX_DATA_W-1:0] md_data;
  wire                                 md_ce;
  wire                                 unused_md_ce = md_ce;
  wire [                          1:0] unused_dce_word;
  wire [                          7:0] unused_dce_syndrome;
  wire [                          2:0] unused_dce_count;
  wire [                          2:0] unused_due_count;
  wire                                 md_ue;
  wire                                 md_mismatch;
  wire                                 wq_valid;
  wire [             `CHX_DCODE_W-1:0] wq_code;
  wire [               `CHX_DBL_W+2:0] wq_fold;
  wire [                `CHX_BE_W-1:0] wq_strb;
  wire [            `CHX_DB_WORDS-1:0] wq_row_mismatch;
  wire                                 wq_last;
  wire [              `CHX_LINE_W-1:0] wq_addr;
  wire                                 w_data_ue;
  wire                                 w_data_mismatch;
  wire                                 wp_valid;
  wire [            `CHX_DB_WORDS-1:0] wp_ce;
  wire [            `CHX_DB_WORDS-1:0] wp_ue;
  wire [            `CHX_DB_WORDS-1:0] wp_mismatch;
  wire [`CHX_DB_WORDS*`CHX_DCHK_W-1:0] wp_syndrome;
  wire [              `CHX_LINE_W-1:0] wp_addr;
  wire                                 wp_beat;
  wire                                 fatal_data_ue;
  wire                                 fatal_data_addr;
  wire                                 data_test_start;
  wire                                 data_test_double;
  wire [                          8:0] data_test_bit0;
  wire [                          8:0] data_test_bit1;
  wire                                 data_test_beat;
  wire                                 data_test_busy;
  wire                                 data_test_done;
  wire                                 ev_dce_valid;
  wire                                 ev_due_valid;
  wire [                          1:0] ev_d_port;
  wire [              `CHX_LINE_W-1:0] ev_d_addr;
  wire                                 ev_d_beat;
  wire [                          1:0] ev_d_word;
  wire [                          7:0] ev_d_syndrome;
  wire                                 ev_d_mismatch;

  // Causes for FAULT_CAUSE are taken straight from the detectors in every cycle. The fault
  // manager's own cause vector freezes at the fence, and SEEN must still collect later causes.
  wire [             `CHX_CAUSE_W-1:0] cause_now;
  wire [             `CHX_CAUSE_W-1:0] unused_fm_cause = fault_cause;

  assign cause_now[`CHX_CAUSE_DIVERGE] = divergence;
  assign cause_now[`CHX_CAUSE_PORTBUF] = buf_error;
  assign cause_now[`CHX_CAUSE_CFGPAR] = cfg_parity_err;
  assign cause_now[`CHX_CAUSE_QUAR_OVF] = quar_overflow;
  assign cause_now[`CHX_CAUSE_DATA_UE] = fatal_data_ue || w_data_ue;
  assign cause_now[`CHX_CAUSE_DATA_ADDR] = fatal_data_addr || w_data_mismatch;

  // Cores
  chx_slice_core #(
      .SLICE_ID  (SLICE_ID),
      .NUM_TRK   (NUM_TRK),
      .TRK_W     (TRK_W),
      .NUM_SETS  (NUM_SETS),
      .SET_W     (SET_W),
      .NUM_WAYS  (NUM_WAYS),
      .WAY_W     (WAY_W),
      .REQ_DEPTH (REQ_DEPTH),
      .RDQ_DEPTH (RDQ_DEPTH),
      .RDQ_W     (RDQ_W),
      .AXI_RD_IDS(AXI_RD_IDS),
      .AXI_WR_IDS(AXI_WR_IDS)
  ) u_core_main (
      .clk(clk),
      .rst_n(rst_n),
      .s_req_valid(main_s_req_valid),
      .s_req_flit(main_s_req_flit),
      .s_req_crd(main_s_req_crd),
      .s_rsp_valid(main_s_rsp_valid),
      .s_rsp_flit(main_s_rsp_flit),
      .s_rsp_crd(main_s_rsp_crd),
      .s_dat_valid(main_s_dat_valid),
      .s_dat_flit(main_s_dat_flit),
      .s_dat_crd(main_s_dat_crd),
      .m_snp_valid(main_m_snp_valid),
      .m_snp_flit(main_m_snp_flit),
      .m_snp_crd(main_m_snp_crd),
      .m_rsp_valid(main_m_rsp_valid),
      .m_rsp_flit(main_m_rsp_flit),
      .m_rsp_crd(main_m_rsp_crd),
      .m_dat_valid(main_m_dat_valid),
      .m_dat_flit(main_m_dat_flit),
      .m_dat_slot(main_m_dat_slot),
      .m_dat_addr(main_m_dat_addr),
      .m_dat_crd(main_m_dat_crd),
      .ar_valid(main_ar_valid),
      .ar_id(main_ar_id),
      .ar_line(main_ar_line),
      .ar_crd(main_ar_crd),
      .aw_valid(main_aw_valid),
      .aw_id(main_aw_id),
      .aw_line(main_aw_line),
      .aw_crd(main_aw_crd),
      .w_valid(main_w_valid),
      .w_line(main_w_line),
      .w_beat(main_w_beat),
      .w_gen(main_w_gen),
      .w_strb(main_w_strb),
      .w_last(main_w_last),
      .w_addr(main_w_addr),
      .dbw_valid(main_dbw_valid),
      .dbw_line(main_dbw_line),
      .dbw_beat(main_dbw_beat),
      .dbw_gen(main_dbw_gen),
      .dbw_take(main_dbw_take),
      .dbw_merge(main_dbw_merge),
      .dbw_addr(main_dbw_addr),
      .w_crd(main_w_crd),
      .rready(main_rready),
      .r_event(main_r_event),
      .r_id(main_r_id),
      .r_resp(main_r_resp),
      .r_last(main_r_last),
      .bready(main_bready),
      .b_event(main_b_event),
      .b_id(main_b_id),
      .b_resp(main_b_resp),
      .ram_rd_en(main_ram_rd_en),
      .ram_rd_bank(main_ram_rd_bank),
      .ram_rd_index(main_ram_rd_index),
      .ram_rd_data(main_ram_rd_data),
      .ram_wr_en(main_ram_wr_en),
      .ram_wr_bank(main_ram_wr_bank),
      .ram_wr_index(main_ram_wr_index),
      .ram_wr_data(main_ram_wr_data),
      .cfg_scrub_en(main_cfg_scrub_en),
      .cfg_scrub_interval(main_cfg_scrub_interval),
      .acc_valid(main_acc_valid),
      .acc_trk(main_acc_trk),
      .acc_agent(main_acc_agent),
      .acc_txnid(main_acc_txnid),
      .rel_valid(main_rel_valid),
      .rel_trk(main_rel_trk),
      .ev_move_valid(main_ev_move_valid),
      .ev_move_trk(main_ev_move_trk),
      .ev_move_rdq(main_ev_move_rdq),
      .ev_move_agent(main_ev_move_agent),
      .ev_move_txnid(main_ev_move_txnid),
      .ev_move_ack(main_ev_move_ack),
      .rdq_rel_valid(main_rdq_rel_valid),
      .rdq_rel_idx(main_rdq_rel_idx),
      .ev_ecc_ce_valid(main_ev_ecc_ce_valid),
      .ev_ecc_ue_valid(main_ev_ecc_ue_valid),
      .ev_ecc_set(main_ev_ecc_set),
      .ev_ecc_way(main_ev_ecc_way),
      .ev_ecc_syndrome(main_ev_ecc_syndrome),
      .ev_ecc_index_err(main_ev_ecc_index_err),
      .ev_ecc_ce_way(main_ev_ecc_ce_way),
      .ev_ecc_ce_syndrome(main_ev_ecc_ce_syndrome),
      .ev_ecc_ce_count(main_ev_ecc_ce_count),
      .ev_ecc_ue_count(main_ev_ecc_ue_count),
      .ev_axi_err_valid(main_ev_axi_err_valid),
      .ev_axi_err_write(main_ev_axi_err_write),
      .ev_axi_err_id(main_ev_axi_err_id),
      .ev_axi_err_resp(main_ev_axi_err_resp),
      .ev_proto_err_valid(main_ev_proto_err_valid),
      .ev_proto_err_more(main_ev_proto_err_more),
      .ev_proto_err_agent(main_ev_proto_err_agent),
      .ev_proto_err_chan(main_ev_proto_err_chan),
      .ev_proto_err_opcode(main_ev_proto_err_opcode),
      .ev_proto_err_reason(main_ev_proto_err_reason),
      .ev_quar_overflow(main_ev_quar_overflow),
      .quar_valid(main_quar_valid),
      .quar_set(main_quar_set),
      .quar_rebuild(main_quar_rebuild),
      .core_ready(main_core_ready)
  );

  chx_slice_core #(
      .SLICE_ID  (SLICE_ID),
      .NUM_TRK   (NUM_TRK),
      .TRK_W     (TRK_W),
      .NUM_SETS  (NUM_SETS),
      .SET_W     (SET_W),
      .NUM_WAYS  (NUM_WAYS),
      .WAY_W     (WAY_W),
      .REQ_DEPTH (REQ_DEPTH),
      .RDQ_DEPTH (RDQ_DEPTH),
      .RDQ_W     (RDQ_W),
      .AXI_RD_IDS(AXI_RD_IDS),
      .AXI_WR_IDS(AXI_WR_IDS)
  ) u_core_shadow (
      .clk(clk),
      .rst_n(shadow_rst_n),
      .s_req_valid(shadow_s_req_valid),
      .s_req_flit(shadow_s_req_flit),
      .s_req_crd(shadow_s_req_crd),
      .s_rsp_valid(shadow_s_rsp_valid),
      .s_rsp_flit(shadow_s_rsp_flit),
      .s_rsp_crd(shadow_s_rsp_crd),
      .s_dat_valid(shadow_s_dat_valid),
      .s_dat_flit(shadow_s_dat_flit),
      .s_dat_crd(shadow_s_dat_crd),
      .m_snp_valid(shadow_m_snp_valid),
      .m_snp_flit(shadow_m_snp_flit),
      .m_snp_crd(shadow_m_snp_crd),
      .m_rsp_valid(shadow_m_rsp_valid),
      .m_rsp_flit(shadow_m_rsp_flit),
      .m_rsp_crd(shadow_m_rsp_crd),
      .m_dat_valid(shadow_m_dat_valid),
      .m_dat_flit(shadow_m_dat_flit),
      .m_dat_slot(shadow_m_dat_slot),
      .m_dat_addr(shadow_m_dat_addr),
      .m_dat_crd(shadow_m_dat_crd),
      .ar_valid(shadow_ar_valid),
      .ar_id(shadow_ar_id),
      .ar_line(shadow_ar_line),
      .ar_crd(shadow_ar_crd),
      .aw_valid(shadow_aw_valid),
      .aw_id(shadow_aw_id),
      .aw_line(shadow_aw_line),
      .aw_crd(shadow_aw_crd),
      .w_valid(shadow_w_valid),
      .w_line(shadow_w_line),
      .w_beat(shadow_w_beat),
      .w_gen(shadow_w_gen),
      .w_strb(shadow_w_strb),
      .w_last(shadow_w_last),
      .w_addr(shadow_w_addr),
      .dbw_valid(shadow_dbw_valid),
      .dbw_line(shadow_dbw_line),
      .dbw_beat(shadow_dbw_beat),
      .dbw_gen(shadow_dbw_gen),
      .dbw_take(shadow_dbw_take),
      .dbw_merge(shadow_dbw_merge),
      .dbw_addr(shadow_dbw_addr),
      .w_crd(shadow_w_crd),
      .rready(shadow_rready),
      .r_event(shadow_r_event),
      .r_id(shadow_r_id),
      .r_resp(shadow_r_resp),
      .r_last(shadow_r_last),
      .bready(shadow_bready),
      .b_event(shadow_b_event),
      .b_id(shadow_b_id),
      .b_resp(shadow_b_resp),
      .ram_rd_en(shadow_ram_rd_en),
      .ram_rd_bank(shadow_ram_rd_bank),
      .ram_rd_index(shadow_ram_rd_index),
      .ram_rd_data(shadow_ram_rd_data),
      .ram_wr_en(shadow_ram_wr_en),
      .ram_wr_bank(shadow_ram_wr_bank),
      .ram_wr_index(shadow_ram_wr_index),
      .ram_wr_data(shadow_ram_wr_data),
      .cfg_scrub_en(shadow_cfg_scrub_en),
      .cfg_scrub_interval(shadow_cfg_scrub_interval),
      .acc_valid(shadow_acc_valid),
      .acc_trk(shadow_acc_trk),
      .acc_agent(shadow_acc_agent),
      .acc_txnid(shadow_acc_txnid),
      .rel_valid(shadow_rel_valid),
      .rel_trk(shadow_rel_trk),
      .ev_move_valid(shadow_ev_move_valid),
      .ev_move_trk(shadow_ev_move_trk),
      .ev_move_rdq(shadow_ev_move_rdq),
      .ev_move_agent(shadow_ev_move_agent),
      .ev_move_txnid(shadow_ev_move_txnid),
      .ev_move_ack(shadow_ev_move_ack),
      .rdq_rel_valid(shadow_rdq_rel_valid),
      .rdq_rel_idx(shadow_rdq_rel_idx),
      .ev_ecc_ce_valid(shadow_ev_ecc_ce_valid),
      .ev_ecc_ue_valid(shadow_ev_ecc_ue_valid),
      .ev_ecc_set(shadow_ev_ecc_set),
      .ev_ecc_way(shadow_ev_ecc_way),
      .ev_ecc_syndrome(shadow_ev_ecc_syndrome),
      .ev_ecc_index_err(shadow_ev_ecc_index_err),
      .ev_ecc_ce_way(shadow_ev_ecc_ce_way),
      .ev_ecc_ce_syndrome(shadow_ev_ecc_ce_syndrome),
      .ev_ecc_ce_count(shadow_ev_ecc_ce_count),
      .ev_ecc_ue_count(shadow_ev_ecc_ue_count),
      .ev_axi_err_valid(shadow_ev_axi_err_valid),
      .ev_axi_err_write(shadow_ev_axi_err_write),
      .ev_axi_err_id(shadow_ev_axi_err_id),
      .ev_axi_err_resp(shadow_ev_axi_err_resp),
      .ev_proto_err_valid(shadow_ev_proto_err_valid),
      .ev_proto_err_more(shadow_ev_proto_err_more),
      .ev_proto_err_agent(shadow_ev_proto_err_agent),
      .ev_proto_err_chan(shadow_ev_proto_err_chan),
      .ev_proto_err_opcode(shadow_ev_proto_err_opcode),
      .ev_proto_err_reason(shadow_ev_proto_err_reason),
      .ev_quar_overflow(shadow_ev_quar_overflow),
      .quar_valid(shadow_quar_valid),
      .quar_set(shadow_quar_set),
      .quar_rebuild(shadow_quar_rebuild),
      .core_ready(shadow_core_ready)
  );
  // Lockstep shell
  chx_lockstep #(
      .TRK_W(TRK_W),
      .RDQ_W(RDQ_W),
      .SET_W(SET_W),
      .WAY_W(WAY_W)
  ) u_lockstep (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .s_req_valid               (s_req_valid),
      .s_req_flit                (s_req_flit),
      .s_req_crd                 (s_req_crd),
      .s_rsp_valid               (s_rsp_valid),
      .s_rsp_flit                (s_rsp_flit),
      .s_rsp_crd                 (s_rsp_crd),
      .s_dat_valid               (s_dat_valid),
      .s_dat_flit                (s_dat_flit[`CHX_DATH_W-1:0]),
      .s_dat_crd                 (s_dat_crd),
      .m_snp_valid               (m_snp_valid),
      .m_snp_flit                (m_snp_flit),
      .m_snp_crd                 (m_snp_crd),
      .m_rsp_valid               (m_rsp_valid),
      .m_rsp_flit                (m_rsp_flit),
      .m_rsp_crd                 (m_rsp_crd),
      .m_dat_valid               (m_dat_valid),
      .m_dat_flit                (m_dat_flit),
      .m_dat_crd                 (m_dat_crd),
      .m_axi_arvalid             (m_axi_arvalid),
      .m_axi_arready             (m_axi_arready),
      .m_axi_arid                (m_axi_arid),
      .m_axi_araddr              (m_axi_araddr),
      .m_axi_arlen               (m_axi_arlen),
      .m_axi_arsize              (m_axi_arsize),
      .m_axi_arburst             (m_axi_arburst),
      .m_axi_awvalid             (m_axi_awvalid),
      .m_axi_awready             (m_axi_awready),
      .m_axi_awid                (m_axi_awid),
      .m_axi_awaddr              (m_axi_awaddr),
      .m_axi_awlen               (m_axi_awlen),
      .m_axi_awsize              (m_axi_awsize),
      .m_axi_awburst             (m_axi_awburst),
      .m_axi_wvalid              (m_axi_wvalid),
      .m_axi_wready              (m_axi_wready),
      .m_axi_wdata               (m_axi_wdata),
      .m_axi_wstrb               (m_axi_wstrb),
      .m_axi_wlast               (m_axi_wlast),
      .m_axi_rvalid              (m_axi_rvalid),
      .m_axi_rready              (m_axi_rready),
      .m_axi_rid                 (m_axi_rid),
      .m_axi_rresp               (m_axi_rresp),
      .m_axi_rlast               (m_axi_rlast),
      .m_axi_bvalid              (m_axi_bvalid),
      .m_axi_bready              (m_axi_bready),
      .m_axi_bid                 (m_axi_bid),
      .m_axi_bresp               (m_axi_bresp),
      .main_s_req_valid          (main_s_req_valid),
      .main_s_req_flit           (main_s_req_flit),
      .main_s_req_crd            (main_s_req_crd),
      .main_s_rsp_valid          (main_s_rsp_valid),
      .main_s_rsp_flit           (main_s_rsp_flit),
      .main_s_rsp_crd            (main_s_rsp_crd),
      .main_s_dat_valid          (main_s_dat_valid),
      .main_s_dat_flit           (main_s_dat_flit),
      .main_s_dat_crd            (main_s_dat_crd),
      .main_m_snp_valid          (main_m_snp_valid),
      .main_m_snp_flit           (main_m_snp_flit),
      .main_m_snp_crd            (main_m_snp_crd),
      .main_m_rsp_valid          (main_m_rsp_valid),
      .main_m_rsp_flit           (main_m_rsp_flit),
      .main_m_rsp_crd            (main_m_rsp_crd),
      .main_m_dat_valid          (main_m_dat_valid),
      .main_m_dat_flit           (main_m_dat_flit),
      .main_m_dat_slot           (main_m_dat_slot),
      .main_m_dat_addr           (main_m_dat_addr),
      .main_m_dat_crd            (main_m_dat_crd),
      .main_ar_valid             (main_ar_valid),
      .main_ar_id                (main_ar_id),
      .main_ar_line              (main_ar_line),
      .main_ar_crd               (main_ar_crd),
      .main_aw_valid             (main_aw_valid),
      .main_aw_id                (main_aw_id),
      .main_aw_line              (main_aw_line),
      .main_aw_crd               (main_aw_crd),
      .main_w_valid              (main_w_valid),
      .main_w_line               (main_w_line),
      .main_w_beat               (main_w_beat),
      .main_w_gen                (main_w_gen),
      .main_w_strb               (main_w_strb),
      .main_w_last               (main_w_last),
      .main_w_addr               (main_w_addr),
      .main_dbw_valid            (main_dbw_valid),
      .main_dbw_line             (main_dbw_line),
      .main_dbw_beat             (main_dbw_beat),
      .main_dbw_gen              (main_dbw_gen),
      .main_dbw_take             (main_dbw_take),
      .main_dbw_merge            (main_dbw_merge),
      .main_dbw_addr             (main_dbw_addr),
      .main_w_crd                (main_w_crd),
      .main_rready               (main_rready),
      .main_r_event              (main_r_event),
      .main_r_id                 (main_r_id),
      .main_r_resp               (main_r_resp),
      .main_r_last               (main_r_last),
      .main_bready               (main_bready),
      .main_b_event              (main_b_event),
      .main_b_id                 (main_b_id),
      .main_b_resp               (main_b_resp),
      .main_ram_rd_en            (main_ram_rd_en),
      .main_ram_rd_bank          (main_ram_rd_bank),
      .main_ram_rd_index         (main_ram_rd_index),
      .main_ram_rd_data          (main_ram_rd_data),
      .main_ram_wr_en            (main_ram_wr_en),
      .main_ram_wr_bank          (main_ram_wr_bank),
      .main_ram_wr_index         (main_ram_wr_index),
      .main_ram_wr_data          (main_ram_wr_data),
      .main_cfg_scrub_en         (main_cfg_scrub_en),
      .main_cfg_scrub_interval   (main_cfg_scrub_interval),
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
      .main_core_ready           (main_core_ready),
      .shadow_s_req_valid        (shadow_s_req_valid),
      .shadow_s_req_flit         (shadow_s_req_flit),
      .shadow_s_req_crd          (shadow_s_req_crd),
      .shadow_s_rsp_valid        (shadow_s_rsp_valid),
      .shadow_s_rsp_flit         (shadow_s_rsp_flit),
      .shadow_s_rsp_crd          (shadow_s_rsp_crd),
      .shadow_s_dat_valid        (shadow_s_dat_valid),
      .shadow_s_dat_flit         (shadow_s_dat_flit),
      .shadow_s_dat_crd          (shadow_s_dat_crd),
      .shadow_m_snp_valid        (shadow_m_snp_valid),
      .shadow_m_snp_flit         (shadow_m_snp_flit),
      .shadow_m_snp_crd          (shadow_m_snp_crd),
      .shadow_m_rsp_valid        (shadow_m_rsp_valid),
      .shadow_m_rsp_flit         (shadow_m_rsp_flit),
      .shadow_m_rsp_crd          (shadow_m_rsp_crd),
      .shadow_m_dat_valid        (shadow_m_dat_valid),
      .shadow_m_dat_flit         (shadow_m_dat_flit),
      .shadow_m_dat_slot         (shadow_m_dat_slot),
      .shadow_m_dat_addr         (shadow_m_dat_addr),
      .shadow_m_dat_crd          (shadow_m_dat_crd),
      .shadow_ar_valid           (shadow_ar_valid),
      .shadow_ar_id              (shadow_ar_id),
      .shadow_ar_line            (shadow_ar_line),
      .shadow_ar_crd             (shadow_ar_crd),
      .shadow_aw_valid           (shadow_aw_valid),
      .shadow_aw_id              (shadow_aw_id),
      .shadow_aw_line            (shadow_aw_line),
      .shadow_aw_crd             (shadow_aw_crd),
      .shadow_w_valid            (shadow_w_valid),
      .shadow_w_line             (shadow_w_line),
      .shadow_w_beat             (shadow_w_beat),
      .shadow_w_gen              (shadow_w_gen),
      .shadow_w_strb             (shadow_w_strb),
      .shadow_w_last             (shadow_w_last),
      .shadow_w_addr             (shadow_w_addr),
      .shadow_dbw_valid          (shadow_dbw_valid),
      .shadow_dbw_line           (shadow_dbw_line),
      .shadow_dbw_beat           (shadow_dbw_beat),
      .shadow_dbw_gen            (shadow_dbw_gen),
      .shadow_dbw_take           (shadow_dbw_take),
      .shadow_dbw_merge          (shadow_dbw_merge),
      .shadow_dbw_addr           (shadow_dbw_addr),
      .shadow_w_crd              (shadow_w_crd),
      .shadow_rready             (shadow_rready),
      .shadow_r_event            (shadow_r_event),
      .shadow_r_id               (shadow_r_id),
      .shadow_r_resp             (shadow_r_resp),
      .shadow_r_last             (shadow_r_last),
      .shadow_bready             (shadow_bready),
      .shadow_b_event            (shadow_b_event),
      .shadow_b_id               (shadow_b_id),
      .shadow_b_resp             (shadow_b_resp),
      .shadow_ram_rd_en          (shadow_ram_rd_en),
      .shadow_ram_rd_bank        (shadow_ram_rd_bank),
      .shadow_ram_rd_index       (shadow_ram_rd_index),
      .shadow_ram_rd_data        (shadow_ram_rd_data),
      .shadow_ram_wr_en          (shadow_ram_wr_en),
      .shadow_ram_wr_bank        (shadow_ram_wr_bank),
      .shadow_ram_wr_index       (shadow_ram_wr_index),
      .shadow_ram_wr_data        (shadow_ram_wr_data),
      .shadow_cfg_scrub_en       (shadow_cfg_scrub_en),
      .shadow_cfg_scrub_interval (shadow_cfg_scrub_interval),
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
      .shadow_core_ready         (shadow_core_ready),
      .shadow_rst_n              (shadow_rst_n),
      .ram_rd_data               (ram_rd_data_inj),
      .ram_wr_en                 (ram_wr_en),
      .ram_wr_bank               (ram_wr_bank),
      .ram_wr_index              (ram_wr_index),
      .ram_wr_data               (ram_wr_data),
      .cfg_scrub_en              (cfg_scrub_en),
      .cfg_scrub_interval        (cfg_scrub_interval),
      .status_ready              (status_ready),
      .divergence                (divergence),
      .buf_error                 (buf_error),
      .quar_overflow             (quar_overflow),
      .cmp_en                    (cmp_en),
      .cmp_snp_valid             (cmp_snp_valid),
      .cmp_snp_flit              (cmp_snp_flit),
      .cmp_rsp_valid             (cmp_rsp_valid),
      .cmp_rsp_flit              (cmp_rsp_flit),
      .cmp_dat_valid             (cmp_dat_valid),
      .cmp_dat_flit              (cmp_dat_flit),
      .cmp_req_crd               (cmp_req_crd),
      .cmp_rsp_crd               (cmp_rsp_crd),
      .cmp_dat_crd               (cmp_dat_crd),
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
      .cmp_quar_rebuild          (cmp_quar_rebuild),
      .fatal                     (fatal),
      .safe                      (status_fence),
      .fm_req_crd                (fm_req_crd),
      .fm_rsp_crd                (fm_rsp_crd),
      .fm_dat_crd                (fm_dat_crd),
      .fm_rsp_valid              (fm_rsp_valid),
      .fm_rsp_flit               (fm_rsp_flit),
      .fm_dat_valid              (fm_dat_valid),
      .fm_dat_flit               (fm_dat_flit),
      .fm_rready                 (fm_rready),
      .fm_bready                 (fm_bready),
      .fm_w_open                 (fm_w_open),
      .fm_w_strip                (fm_w_strip),
      .fm_w_valid                (fm_w_valid),
      .fm_w_last                 (fm_w_last),
      .w_buf_valid               (w_buf_valid),
      .aw_bad                    (aw_bad),
      .w_bad                     (w_bad),
      .cmp_invert                (cmp_invert),
      .cmp_test_nofence          (cmp_test_nofence),
      .group_quiet               (group_quiet),
      .cmp_test_seen             (cmp_test_seen),
      .pipe_flip_main            (pipe_flip_main),
      .pipe_flip_shadow          (pipe_flip_shadow),
      .pipe_flip_bit             (pipe_flip_bit),
      .data_fence                (data_fence),
      .r_push                    (r_push),
      .cmp_dbw_valid             (cmp_dbw_valid),
      .cmp_dbw_line              (cmp_dbw_line),
      .cmp_dbw_beat              (cmp_dbw_beat),
      .cmp_dbw_gen               (cmp_dbw_gen),
      .cmp_dbw_take              (cmp_dbw_take),
      .cmp_dbw_merge             (cmp_dbw_merge),
      .cmp_dbw_addr              (cmp_dbw_addr),
      .cmp_wrd_valid             (cmp_wrd_valid),
      .cmp_wrd_line              (cmp_wrd_line),
      .cmp_wrd_beat              (cmp_wrd_beat),
      .cmp_wrd_gen               (cmp_wrd_gen),
      .cmp_wrd_strb              (cmp_wrd_strb),
      .cmp_wrd_last              (cmp_wrd_last),
      .cmp_wrd_addr              (cmp_wrd_addr),
      .cmp_md_valid              (cmp_md_valid),
      .cmp_md_slot               (cmp_md_slot),
      .cmp_md_beat               (cmp_md_beat),
      .cmp_md_addr               (cmp_md_addr),
      .md_data                   (md_data),
      .md_ue                     (md_ue),
      .md_mismatch               (md_mismatch),
      .wq_valid                  (wq_valid),
      .wq_code                   (wq_code),
      .wq_fold                   (wq_fold),
      .wq_strb                   (wq_strb),
      .wq_row_mismatch           (wq_row_mismatch),
      .wq_last                   (wq_last),
      .wq_addr                   (wq_addr),
      .w_data_ue                 (w_data_ue),
      .w_data_mismatch           (w_data_mismatch),
      .wp_valid                  (wp_valid),
      .wp_ce                     (wp_ce),
      .wp_ue                     (wp_ue),
      .wp_mismatch               (wp_mismatch),
      .wp_syndrome               (wp_syndrome),
      .wp_addr                   (wp_addr),
      .wp_beat                   (wp_beat)
  );

  // RAM block: tag RAM, read straight from the main core's issue stage, and the line-data buffer
  // with the read-data FIFO, single copy
  chx_ram_block #(
      .SPARE_LINE(NUM_TRK + `CHX_WBQ_DEPTH)
  ) u_ram_block (
      .clk            (clk),
      .rst_n          (rst_n),
      .tag_rd_en      (main_ram_rd_en),
      .tag_rd_bank    (main_ram_rd_bank),
      .tag_rd_index   (main_ram_rd_index),
      .tag_rd_data    (ram_rd_data),
      .tag_wr_en      (ram_wr_en),
      .tag_wr_bank    (ram_wr_bank),
      .tag_wr_index   (ram_wr_index),
      .tag_wr_data    (ram_wr_data_inj),
      .s_dat_valid    (s_dat_valid),
      .s_dat_data     (s_dat_flit[`CHX_DAT_DATA]),
      .dbw_valid      (cmp_dbw_valid),
      .dbw_line       (cmp_dbw_line),
      .dbw_beat       (cmp_dbw_beat),
      .dbw_gen        (cmp_dbw_gen),
      .dbw_take       (cmp_dbw_take),
      .dbw_merge      (cmp_dbw_merge),
      .dbw_addr       (cmp_dbw_addr),
      .wrd_valid      (cmp_wrd_valid),
      .wrd_line       (cmp_wrd_line),
      .wrd_beat       (cmp_wrd_beat),
      .wrd_gen        (cmp_wrd_gen),
      .wrd_strb       (cmp_wrd_strb),
      .wrd_last       (cmp_wrd_last),
      .wrd_addr       (cmp_wrd_addr),
      .wq_valid       (wq_valid),
      .wq_code        (wq_code),
      .wq_fold        (wq_fold),
      .wq_strb        (wq_strb),
      .wq_row_mismatch(wq_row_mismatch),
      .wq_last        (wq_last),
      .wq_addr        (wq_addr),
      .wp_valid       (wp_valid),
      .wp_ce          (wp_ce),
      .wp_ue          (wp_ue),
      .wp_mismatch    (wp_mismatch),
      .wp_syndrome    (wp_syndrome),
      .wp_addr        (wp_addr),
      .wp_beat        (wp_beat),
      .r_push         (r_push),
      .r_data         (m_axi_rdata),
      .md_valid       (cmp_md_valid),
      .md_slot        (cmp_md_slot),
      .md_beat        (cmp_md_beat),
      .md_addr        (cmp_md_addr),
      .md_data        (md_data),
      .md_ce          (md_ce),
      .md_ue          (md_ue),
      .md_mismatch    (md_mismatch),
      .test_start     (data_test_start),
      .test_double    (data_test_double),
      .test_bit0      (data_test_bit0),
      .test_bit1      (data_test_bit1),
      .test_beat      (data_test_beat),
      .test_busy      (data_test_busy),
      .test_done      (data_test_done),
      .ev_dce_valid   (ev_dce_valid),
      .ev_due_valid   (ev_due_valid),
      .ev_d_mismatch  (ev_d_mismatch),
      .ev_d_port      (ev_d_port),
      .ev_d_addr      (ev_d_addr),
      .ev_d_beat      (ev_d_beat),
      .ev_d_word      (ev_d_word),
      .ev_d_syndrome  (ev_d_syndrome),
      .ev_dce_word    (unused_dce_word),
      .ev_dce_syndrome(unused_dce_syndrome),
      .ev_dce_count   (unused_dce_count),
      .ev_due_count   (unused_due_count),
      .fatal_data_ue  (fatal_data_ue),
      .fatal_data_addr(fatal_data_addr),
      .fence          (data_fence)
  );


  // Fault manager
  chx_fault_mgr #(
      .NUM_TRK  (NUM_TRK),
      .TRK_W    (TRK_W),
      .RDQ_DEPTH(RDQ_DEPTH),
      .RDQ_W    (RDQ_W),
      .REQ_DEPTH(REQ_DEPTH)
  ) u_fault_mgr (
      .clk              (clk),
      .rst_n            (rst_n),
      .divergence       (divergence),
      .buf_error        (buf_error),
      .cfg_parity_err   (cfg_parity_err),
      .quar_overflow    (quar_overflow),
      .fatal_data_ue    (cause_now[`CHX_CAUSE_DATA_UE]),
      .fatal_data_addr  (cause_now[`CHX_CAUSE_DATA_ADDR]),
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
      .cmp_move_valid   (cmp_move_valid),
      .cmp_move_trk     (cmp_move_trk),
      .cmp_move_rdq     (cmp_move_rdq),
      .cmp_move_agent   (cmp_move_agent),
      .cmp_move_txnid   (cmp_move_txnid),
      .cmp_move_ack     (cmp_move_ack),
      .cmp_rdq_rel_valid(cmp_rdq_rel_valid),
      .cmp_rdq_rel_idx  (cmp_rdq_rel_idx),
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
      .safe             (status_fence),
      .fault            (status_fault),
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
      .fm_w_valid       (fm_w_valid),
      .fm_w_last        (fm_w_last)
  );

  // Fault injection, between the shell and the tag RAM and at the comparator and tap
  chx_fault_inject #(
      .SET_W (SET_W),
      .GROUPS(`CHX_CMP_GROUPS)
  ) u_fault_inject (
      .clk              (clk),
      .rst_n            (rst_n),
      .safe             (status_fence),
      .cmp_en           (cmp_en),
      .inj_array_arm    (inj_array_arm),
      .inj_array_target (inj_array_target),
      .inj_array_set    (inj_array_set),
      .inj_array_way    (inj_array_way),
      .inj_array_bit0   (inj_array_bit0),
      .inj_array_bit1   (inj_array_bit1),
      .inj_array_double (inj_array_double),
      .inj_data_arm     (inj_data_arm),
      .inj_data_double  (inj_data_double),
      .inj_data_bit0    (inj_data_bit0),
      .inj_data_bit1    (inj_data_bit1),
      .inj_data_beat    (inj_data_beat),
      .inj_cmp_arm      (inj_cmp_arm),
      .inj_cmp_group    (inj_cmp_group),
      .inj_cmp_fence    (inj_cmp_fence),
      .inj_pipe_arm     (inj_pipe_arm),
      .inj_pipe_shadow  (inj_pipe_shadow),
      .inj_pipe_bit     (inj_pipe_bit),
      .inj_pipe_trigger (inj_pipe_trigger),
      .inj_pipe_count   (inj_pipe_count),
      .inj_fired        (inj_fired),
      .test_start       (data_test_start),
      .test_double      (data_test_double),
      .test_bit0        (data_test_bit0),
      .test_bit1        (data_test_bit1),
      .test_beat        (data_test_beat),
      .test_busy        (data_test_busy),
      .test_done        (data_test_done),
      .wr_en            (ram_wr_en),
      .wr_bank          (ram_wr_bank),
      .wr_index         (ram_wr_index),
      .wr_data_in       (ram_wr_data),
      .wr_data_out      (ram_wr_data_inj),
      .rd_en            (main_ram_rd_en),
      .rd_bank          (main_ram_rd_bank),
      .rd_index         (main_ram_rd_index),
      .rd_data_in       (ram_rd_data),
      .rd_data_out      (ram_rd_data_inj),
      .group_quiet      (group_quiet),
      .cmp_invert       (cmp_invert),
      .cmp_test_nofence (cmp_test_nofence),
      .main_m_rsp_valid (main_m_rsp_valid),
      .main_m_rsp_opcode(main_m_rsp_flit[`CHX_RSP_OPCODE]),
      .main_m_snp_valid (main_m_snp_valid),
      .main_acc_valid   (main_acc_valid),
      .pipe_flip_main   (pipe_flip_main),
      .pipe_flip_shadow (pipe_flip_shadow),
      .pipe_flip_bit    (pipe_flip_bit)
  );

  // Registers
  chx_regs #(
      .SET_W(SET_W),
      .WAY_W(WAY_W)
  ) u_regs (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_apb_psel         (s_apb_psel),
      .s_apb_penable      (s_apb_penable),
      .s_apb_pwrite       (s_apb_pwrite),
      .s_apb_paddr        (s_apb_paddr),
      .s_apb_pwdata       (s_apb_pwdata),
      .s_apb_pstrb        (s_apb_pstrb),
      .s_apb_prdata       (s_apb_prdata),
      .s_apb_pready       (s_apb_pready),
      .s_apb_pslverr      (s_apb_pslverr),
      .status_ready       (status_ready),
      .status_fence       (status_fence),
      .status_fault       (status_fault),
      .fault_cause        (cause_now),
      .ev_ecc_ce_valid    (cmp_ecc_ce_valid),
      .ev_ecc_ue_valid    (cmp_ecc_ue_valid),
      .ev_ecc_set         (cmp_ecc_set),
      .ev_ecc_way         (cmp_ecc_way),
      .ev_ecc_syndrome    (cmp_ecc_syndrome),
      .ev_ecc_index_err   (cmp_ecc_index_err),
      .ev_ecc_ce_way      (cmp_ecc_ce_way),
      .ev_ecc_ce_syndrome (cmp_ecc_ce_syndrome),
      .ev_ecc_ce_count    (cmp_ecc_ce_count),
      .ev_ecc_ue_count    (cmp_ecc_ue_count),
      .ev_axi_err_valid   (cmp_axi_err_valid),
      .ev_axi_err_write   (cmp_axi_err_write),
      .ev_axi_err_id      (cmp_axi_err_id),
      .ev_axi_err_resp    (cmp_axi_err_resp),
      .ev_proto_err_valid (cmp_proto_err_valid),
      .ev_proto_err_more  (cmp_proto_err_more),
      .ev_proto_err_agent (cmp_proto_err_agent),
      .ev_proto_err_chan  (cmp_proto_err_chan),
      .ev_proto_err_opcode(cmp_proto_err_opcode),
      .ev_proto_err_reason(cmp_proto_err_reason),
      .ev_retry_valid     (ev_retry_valid),
      .ev_dce_valid       (ev_dce_valid),
      .ev_due_valid       (ev_due_valid),
      .ev_d_mismatch      (ev_d_mismatch),
      .ev_d_port          (ev_d_port),
      .ev_d_addr          (ev_d_addr),
      .ev_d_beat          (ev_d_beat),
      .ev_d_word          (ev_d_word),
      .ev_d_syndrome      (ev_d_syndrome),
      .ev_wce_valid       (1'b0),
      .ev_wue_valid       (1'b0),
      .ev_w_mismatch      (1'b0),
      .ev_w_addr          ({`CHX_LINE_W{1'b0}}),
      .ev_w_beat          (1'b0),
      .ev_w_word          (2'd0),
      .ev_w_syndrome      ({`CHX_DCHK_W{1'b0}}),
      .quar_valid         (cmp_quar_valid),
      .quar_set           (cmp_quar_set),
      .quar_rebuild       (cmp_quar_rebuild),
      .inj_array_arm      (inj_array_arm),
      .inj_array_target   (inj_array_target),
      .inj_array_set      (inj_array_set),
      .inj_array_way      (inj_array_way),
      .inj_array_bit0     (inj_array_bit0),
      .inj_array_bit1     (inj_array_bit1),
      .inj_array_double   (inj_array_double),
      .inj_cmp_arm        (inj_cmp_arm),
      .inj_cmp_group      (inj_cmp_group),
      .inj_cmp_fence      (inj_cmp_fence),
      .inj_pipe_arm       (inj_pipe_arm),
      .inj_pipe_shadow    (inj_pipe_shadow),
      .inj_pipe_bit       (inj_pipe_bit),
      .inj_pipe_trigger   (inj_pipe_trigger),
      .inj_pipe_count     (inj_pipe_count),
      .inj_data_arm       (inj_data_arm),
      .inj_data_double    (inj_data_double),
      .inj_data_bit0      (inj_data_bit0),
      .inj_data_bit1      (inj_data_bit1),
      .inj_data_beat      (inj_data_beat),
      .inj_fired          (inj_fired),
      .cmp_test_seen      (cmp_test_seen),
      .cfg_scrub_en       (cfg_scrub_en),
      .cfg_scrub_interval (cfg_scrub_interval),
      .cfg_parity_err     (cfg_parity_err),
      .irq                (irq)
  );

  assign fault = status_fault;

endmodule
