// Proof harness of the lockstep invariant: two cores from independent arbitrary register state,
// the second fed the first's inputs and reset two cycles late, compared as the shell compares them

`include "chx_defines.vh"

module fv_copies #(
    parameter NUM_TRK  = 8,
    parameter TRK_W    = 3,
    parameter NUM_SETS  = 4,
    parameter SET_W     = 2,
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
    input wire ar_crd,
    input wire aw_crd,
    input wire w_crd,
    input wire r_event,
    input wire [`CHX_ARID_W-1:0] r_id,
    input wire [`CHX_DATA_W-1:0] r_data,
    input wire [1:0] r_resp,
    input wire r_last,
    input wire b_event,
    input wire [`CHX_AWID_W-1:0] b_id,
    input wire [1:0] b_resp,
    input wire [`CHX_RAM_W-1:0] ram_rd_data,
    input wire cfg_scrub_en,
    input wire [15:0] cfg_scrub_interval
);

  localparam WAY_W = 4;
  localparam IN_W = 1 + `CHX_REQ_W + 2 + 2 * `CHX_RSP_W + 1 + `CHX_DAT_W + 6 + 1 + `CHX_ARID_W
      + `CHX_DATA_W + 2 + 1 + 1 + `CHX_AWID_W + 2 + `CHX_RAM_W + 1 + 16;

  // shadow input tap, no reset as in the shell
  wire [IN_W-1:0] main_in = {
    s_req_valid,
    s_req_flit,
    s_rsp_valid,
    s_rsp_flit,
    s_dat_valid,
    s_dat_flit,
    m_snp_crd,
    m_rsp_crd,
    m_dat_crd,
    ar_crd,
    aw_crd,
    w_crd,
    r_event,
    r_id,
    r_data,
    r_resp,
    r_last,
    b_event,
    b_id,
    b_resp,
    ram_rd_data,
    cfg_scrub_en,
    cfg_scrub_interval
  };
  wire shadow_s_req_valid;
  wire [`CHX_REQ_W-1:0] shadow_s_req_flit;
  wire [1:0] shadow_s_rsp_valid;
  wire [2*`CHX_RSP_W-1:0] shadow_s_rsp_flit;
  wire shadow_s_dat_valid;
  wire [`CHX_DAT_W-1:0] shadow_s_dat_flit;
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

  reg [IN_W-1:0] tap_stage1_reg;
  reg [IN_W-1:0] tap_stage2_reg;
  reg            rst_stage1_reg;
  reg            rst_stage2_reg;

  always @(posedge clk) begin
    tap_stage1_reg <= main_in;
    tap_stage2_reg <= tap_stage1_reg;
    rst_stage1_reg <= rst_n;
    rst_stage2_reg <= rst_stage1_reg;
  end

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
  } = tap_stage2_reg;

  wire main_s_req_crd;
  wire [1:0] main_s_rsp_crd;
  wire main_s_dat_crd;
  wire main_m_snp_valid;
  wire [`CHX_SNP_W-1:0] main_m_snp_flit;
  wire main_m_rsp_valid;
  wire [`CHX_RSP_W-1:0] main_m_rsp_flit;
  wire main_m_dat_valid;
  wire [`CHX_DAT_W-1:0] main_m_dat_flit;
  wire main_ar_valid;
  wire [`CHX_ARID_W-1:0] main_ar_id;
  wire [`CHX_LINE_W-1:0] main_ar_line;
  wire main_aw_valid;
  wire [`CHX_AWID_W-1:0] main_aw_id;
  wire [`CHX_LINE_W-1:0] main_aw_line;
  wire main_w_valid;
  wire [`CHX_DATA_W-1:0] main_w_data;
  wire [`CHX_BE_W-1:0] main_w_strb;
  wire main_w_last;
  wire main_rready;
  wire main_bready;
  wire main_ram_rd_en;
  wire [`CHX_BANK_W-1:0] main_ram_rd_bank;
  wire [`CHX_INDEX_W-1:0] main_ram_rd_index;
  wire main_ram_wr_en;
  wire [`CHX_BANK_W-1:0] main_ram_wr_bank;
  wire [`CHX_INDEX_W-1:0] main_ram_wr_index;
  wire [`CHX_RAM_W-1:0] main_ram_wr_data;
  wire main_acc_valid;
  wire [TRK_W-1:0] main_acc_trk;
  wire [`CHX_AGENT_W-1:0] main_acc_agent;
  wire [`CHX_TXNID_W-1:0] main_acc_txnid;
  wire main_rel_valid;
  wire [TRK_W-1:0] main_rel_trk;
  wire main_ev_ecc_ce_valid;
  wire main_ev_ecc_ue_valid;
  wire [SET_W-1:0] main_ev_ecc_set;
  wire [WAY_W-1:0] main_ev_ecc_way;
  wire [`CHX_ECC_W-1:0] main_ev_ecc_syndrome;
  wire main_ev_ecc_index_err;
  wire main_ev_axi_err_valid;
  wire main_ev_axi_err_write;
  wire [`CHX_ARID_W-1:0] main_ev_axi_err_id;
  wire [1:0] main_ev_axi_err_resp;
  wire main_ev_proto_err_valid;
  wire main_ev_quar_overflow;
  wire [`CHX_QUAR_DEPTH-1:0] main_quar_valid;
  wire [`CHX_QUAR_DEPTH*SET_W-1:0] main_quar_set;
  wire [`CHX_QUAR_DEPTH-1:0] main_quar_rebuild;
  wire main_ev_proto_err_more;
  wire [`CHX_AGENT_W-1:0] main_ev_proto_err_agent;
  wire [`CHX_PCHAN_W-1:0] main_ev_proto_err_chan;
  wire [`CHX_DAT_OP_W-1:0] main_ev_proto_err_opcode;
  wire [`CHX_PERR_W-1:0] main_ev_proto_err_reason;
  wire main_core_ready;
  wire main_ev_move_valid;
  wire [TRK_W-1:0] main_ev_move_trk;
  wire [RDQ_W-1:0] main_ev_move_rdq;
  wire [`CHX_AGENT_W-1:0] main_ev_move_agent;
  wire [`CHX_TXNID_W-1:0] main_ev_move_txnid;
  wire main_ev_move_ack;
  wire main_rdq_rel_valid;
  wire [RDQ_W-1:0] main_rdq_rel_idx;
  wire [WAY_W-1:0] main_ev_ecc_ce_way;
  wire [`CHX_ECC_W-1:0] main_ev_ecc_ce_syndrome;
  wire [WAY_W:0] main_ev_ecc_ce_count;
  wire [WAY_W:0] main_ev_ecc_ue_count;

  wire shadow_s_req_crd;
  wire [1:0] shadow_s_rsp_crd;
  wire shadow_s_dat_crd;
  wire shadow_m_snp_valid;
  wire [`CHX_SNP_W-1:0] shadow_m_snp_flit;
  wire shadow_m_rsp_valid;
  wire [`CHX_RSP_W-1:0] shadow_m_rsp_flit;
  wire shadow_m_dat_valid;
  wire [`CHX_DAT_W-1:0] shadow_m_dat_flit;
  wire shadow_ar_valid;
  wire [`CHX_ARID_W-1:0] shadow_ar_id;
  wire [`CHX_LINE_W-1:0] shadow_ar_line;
  wire shadow_aw_valid;
  wire [`CHX_AWID_W-1:0] shadow_aw_id;
  wire [`CHX_LINE_W-1:0] shadow_aw_line;
  wire shadow_w_valid;
  wire [`CHX_DATA_W-1:0] shadow_w_data;
  wire [`CHX_BE_W-1:0] shadow_w_strb;
  wire shadow_w_last;
  wire shadow_rready;
  wire shadow_bready;
  wire shadow_ram_rd_en;
  wire [`CHX_BANK_W-1:0] shadow_ram_rd_bank;
  wire [`CHX_INDEX_W-1:0] shadow_ram_rd_index;
  wire shadow_ram_wr_en;
  wire [`CHX_BANK_W-1:0] shadow_ram_wr_bank;
  wire [`CHX_INDEX_W-1:0] shadow_ram_wr_index;
  wire [`CHX_RAM_W-1:0] shadow_ram_wr_data;
  wire shadow_acc_valid;
  wire [TRK_W-1:0] shadow_acc_trk;
  wire [`CHX_AGENT_W-1:0] shadow_acc_agent;
  wire [`CHX_TXNID_W-1:0] shadow_acc_txnid;
  wire shadow_rel_valid;
  wire [TRK_W-1:0] shadow_rel_trk;
  wire shadow_ev_ecc_ce_valid;
  wire shadow_ev_ecc_ue_valid;
  wire [SET_W-1:0] shadow_ev_ecc_set;
  wire [WAY_W-1:0] shadow_ev_ecc_way;
  wire [`CHX_ECC_W-1:0] shadow_ev_ecc_syndrome;
  wire shadow_ev_ecc_index_err;
  wire shadow_ev_axi_err_valid;
  wire shadow_ev_axi_err_write;
  wire [`CHX_ARID_W-1:0] shadow_ev_axi_err_id;
  wire [1:0] shadow_ev_axi_err_resp;
  wire shadow_ev_proto_err_valid;
  wire shadow_ev_quar_overflow;
  wire [`CHX_QUAR_DEPTH-1:0] shadow_quar_valid;
  wire [`CHX_QUAR_DEPTH*SET_W-1:0] shadow_quar_set;
  wire [`CHX_QUAR_DEPTH-1:0] shadow_quar_rebuild;
  wire shadow_ev_proto_err_more;
  wire [`CHX_AGENT_W-1:0] shadow_ev_proto_err_agent;
  wire [`CHX_PCHAN_W-1:0] shadow_ev_proto_err_chan;
  wire [`CHX_DAT_OP_W-1:0] shadow_ev_proto_err_opcode;
  wire [`CHX_PERR_W-1:0] shadow_ev_proto_err_reason;
  wire shadow_core_ready;
  wire shadow_ev_move_valid;
  wire [TRK_W-1:0] shadow_ev_move_trk;
  wire [RDQ_W-1:0] shadow_ev_move_rdq;
  wire [`CHX_AGENT_W-1:0] shadow_ev_move_agent;
  wire [`CHX_TXNID_W-1:0] shadow_ev_move_txnid;
  wire shadow_ev_move_ack;
  wire shadow_rdq_rel_valid;
  wire [RDQ_W-1:0] shadow_rdq_rel_idx;
  wire [WAY_W-1:0] shadow_ev_ecc_ce_way;
  wire [`CHX_ECC_W-1:0] shadow_ev_ecc_ce_syndrome;
  wire [WAY_W:0] shadow_ev_ecc_ce_count;
  wire [WAY_W:0] shadow_ev_ecc_ue_count;

  // There is no line-data buffer here, so the cores end their sweep with the last set and do not
  // wait for the buffer's rows.
  chx_slice_core #(
      .NUM_TRK (NUM_TRK),
      .TRK_W   (TRK_W),
      .NUM_SETS (NUM_SETS),
      .SET_W    (SET_W),
      .RDQ_DEPTH(RDQ_DEPTH),
      .RDQ_W    (RDQ_W),
      .DATA_ROWS(0)
  ) u_main (
      .clk  (clk),
      .rst_n(rst_n),
      .s_req_valid(s_req_valid),
      .s_req_flit(s_req_flit),
      .s_rsp_valid(s_rsp_valid),
      .s_rsp_flit(s_rsp_flit),
      .s_dat_valid(s_dat_valid),
      .s_dat_flit(s_dat_flit),
      .m_snp_crd(m_snp_crd),
      .m_rsp_crd(m_rsp_crd),
      .m_dat_crd(m_dat_crd),
      .ar_crd(ar_crd),
      .aw_crd(aw_crd),
      .w_crd(w_crd),
      .r_event(r_event),
      .r_id(r_id),
      .r_data(r_data),
      .r_resp(r_resp),
      .r_last(r_last),
      .b_event(b_event),
      .b_id(b_id),
      .b_resp(b_resp),
      .ram_rd_data(ram_rd_data),
      .cfg_scrub_en(cfg_scrub_en),
      .cfg_scrub_interval(cfg_scrub_interval),
      .s_req_crd(main_s_req_crd),
      .s_rsp_crd(main_s_rsp_crd),
      .s_dat_crd(main_s_dat_crd),
      .m_snp_valid(main_m_snp_valid),
      .m_snp_flit(main_m_snp_flit),
      .m_rsp_valid(main_m_rsp_valid),
      .m_rsp_flit(main_m_rsp_flit),
      .m_dat_valid(main_m_dat_valid),
      .m_dat_flit(main_m_dat_flit),
      .ar_valid(main_ar_valid),
      .ar_id(main_ar_id),
      .ar_line(main_ar_line),
      .aw_valid(main_aw_valid),
      .aw_id(main_aw_id),
      .aw_line(main_aw_line),
      .w_valid(main_w_valid),
      .w_data(main_w_data),
      .w_strb(main_w_strb),
      .w_last(main_w_last),
      .rready(main_rready),
      .bready(main_bready),
      .ram_rd_en(main_ram_rd_en),
      .ram_rd_bank(main_ram_rd_bank),
      .ram_rd_index(main_ram_rd_index),
      .ram_wr_en(main_ram_wr_en),
      .ram_wr_bank(main_ram_wr_bank),
      .ram_wr_index(main_ram_wr_index),
      .ram_wr_data(main_ram_wr_data),
      .acc_valid(main_acc_valid),
      .acc_trk(main_acc_trk),
      .acc_agent(main_acc_agent),
      .acc_txnid(main_acc_txnid),
      .rel_valid(main_rel_valid),
      .rel_trk(main_rel_trk),
      .ev_ecc_ce_valid(main_ev_ecc_ce_valid),
      .ev_ecc_ue_valid(main_ev_ecc_ue_valid),
      .ev_ecc_set(main_ev_ecc_set),
      .ev_ecc_way(main_ev_ecc_way),
      .ev_ecc_syndrome(main_ev_ecc_syndrome),
      .ev_ecc_index_err(main_ev_ecc_index_err),
      .ev_axi_err_valid(main_ev_axi_err_valid),
      .ev_axi_err_write(main_ev_axi_err_write),
      .ev_axi_err_id(main_ev_axi_err_id),
      .ev_axi_err_resp(main_ev_axi_err_resp),
      .ev_proto_err_valid(main_ev_proto_err_valid),
      .ev_quar_overflow(main_ev_quar_overflow),
      .quar_valid(main_quar_valid),
      .quar_set(main_quar_set),
      .quar_rebuild(main_quar_rebuild),
      .ev_proto_err_more(main_ev_proto_err_more),
      .ev_proto_err_agent(main_ev_proto_err_agent),
      .ev_proto_err_chan(main_ev_proto_err_chan),
      .ev_proto_err_opcode(main_ev_proto_err_opcode),
      .ev_proto_err_reason(main_ev_proto_err_reason),
      .ev_move_valid(main_ev_move_valid),
      .ev_move_trk(main_ev_move_trk),
      .ev_move_rdq(main_ev_move_rdq),
      .ev_move_agent(main_ev_move_agent),
      .ev_move_txnid(main_ev_move_txnid),
      .ev_move_ack(main_ev_move_ack),
      .rdq_rel_valid(main_rdq_rel_valid),
      .rdq_rel_idx(main_rdq_rel_idx),
      .ev_ecc_ce_way(main_ev_ecc_ce_way),
      .ev_ecc_ce_syndrome(main_ev_ecc_ce_syndrome),
      .ev_ecc_ce_count(main_ev_ecc_ce_count),
      .ev_ecc_ue_count(main_ev_ecc_ue_count),
      .core_ready(main_core_ready)
  );

  chx_slice_core #(
      .NUM_TRK (NUM_TRK),
      .TRK_W   (TRK_W),
      .NUM_SETS (NUM_SETS),
      .SET_W    (SET_W),
      .RDQ_DEPTH(RDQ_DEPTH),
      .RDQ_W    (RDQ_W),
      .DATA_ROWS(0)
  ) u_shadow (
      .clk  (clk),
      .rst_n(rst_stage2_reg),
      .s_req_valid(shadow_s_req_valid),
      .s_req_flit(shadow_s_req_flit),
      .s_rsp_valid(shadow_s_rsp_valid),
      .s_rsp_flit(shadow_s_rsp_flit),
      .s_dat_valid(shadow_s_dat_valid),
      .s_dat_flit(shadow_s_dat_flit),
      .m_snp_crd(shadow_m_snp_crd),
      .m_rsp_crd(shadow_m_rsp_crd),
      .m_dat_crd(shadow_m_dat_crd),
      .ar_crd(shadow_ar_crd),
      .aw_crd(shadow_aw_crd),
      .w_crd(shadow_w_crd),
      .r_event(shadow_r_event),
      .r_id(shadow_r_id),
      .r_data(shadow_r_data),
      .r_resp(shadow_r_resp),
      .r_last(shadow_r_last),
      .b_event(shadow_b_event),
      .b_id(shadow_b_id),
      .b_resp(shadow_b_resp),
      .ram_rd_data(shadow_ram_rd_data),
      .cfg_scrub_en(shadow_cfg_scrub_en),
      .cfg_scrub_interval(shadow_cfg_scrub_interval),
      .s_req_crd(shadow_s_req_crd),
      .s_rsp_crd(shadow_s_rsp_crd),
      .s_dat_crd(shadow_s_dat_crd),
      .m_snp_valid(shadow_m_snp_valid),
      .m_snp_flit(shadow_m_snp_flit),
      .m_rsp_valid(shadow_m_rsp_valid),
      .m_rsp_flit(shadow_m_rsp_flit),
      .m_dat_valid(shadow_m_dat_valid),
      .m_dat_flit(shadow_m_dat_flit),
      .ar_valid(shadow_ar_valid),
      .ar_id(shadow_ar_id),
      .ar_line(shadow_ar_line),
      .aw_valid(shadow_aw_valid),
      .aw_id(shadow_aw_id),
      .aw_line(shadow_aw_line),
      .w_valid(shadow_w_valid),
      .w_data(shadow_w_data),
      .w_strb(shadow_w_strb),
      .w_last(shadow_w_last),
      .rready(shadow_rready),
      .bready(shadow_bready),
      .ram_rd_en(shadow_ram_rd_en),
      .ram_rd_bank(shadow_ram_rd_bank),
      .ram_rd_index(shadow_ram_rd_index),
      .ram_wr_en(shadow_ram_wr_en),
      .ram_wr_bank(shadow_ram_wr_bank),
      .ram_wr_index(shadow_ram_wr_index),
      .ram_wr_data(shadow_ram_wr_data),
      .acc_valid(shadow_acc_valid),
      .acc_trk(shadow_acc_trk),
      .acc_agent(shadow_acc_agent),
      .acc_txnid(shadow_acc_txnid),
      .rel_valid(shadow_rel_valid),
      .rel_trk(shadow_rel_trk),
      .ev_ecc_ce_valid(shadow_ev_ecc_ce_valid),
      .ev_ecc_ue_valid(shadow_ev_ecc_ue_valid),
      .ev_ecc_set(shadow_ev_ecc_set),
      .ev_ecc_way(shadow_ev_ecc_way),
      .ev_ecc_syndrome(shadow_ev_ecc_syndrome),
      .ev_ecc_index_err(shadow_ev_ecc_index_err),
      .ev_axi_err_valid(shadow_ev_axi_err_valid),
      .ev_axi_err_write(shadow_ev_axi_err_write),
      .ev_axi_err_id(shadow_ev_axi_err_id),
      .ev_axi_err_resp(shadow_ev_axi_err_resp),
      .ev_proto_err_valid(shadow_ev_proto_err_valid),
      .ev_quar_overflow(shadow_ev_quar_overflow),
      .quar_valid(shadow_quar_valid),
      .quar_set(shadow_quar_set),
      .quar_rebuild(shadow_quar_rebuild),
      .ev_proto_err_more(shadow_ev_proto_err_more),
      .ev_proto_err_agent(shadow_ev_proto_err_agent),
      .ev_proto_err_chan(shadow_ev_proto_err_chan),
      .ev_proto_err_opcode(shadow_ev_proto_err_opcode),
      .ev_proto_err_reason(shadow_ev_proto_err_reason),
      .ev_move_valid(shadow_ev_move_valid),
      .ev_move_trk(shadow_ev_move_trk),
      .ev_move_rdq(shadow_ev_move_rdq),
      .ev_move_agent(shadow_ev_move_agent),
      .ev_move_txnid(shadow_ev_move_txnid),
      .ev_move_ack(shadow_ev_move_ack),
      .rdq_rel_valid(shadow_rdq_rel_valid),
      .rdq_rel_idx(shadow_rdq_rel_idx),
      .ev_ecc_ce_way(shadow_ev_ecc_ce_way),
      .ev_ecc_ce_syndrome(shadow_ev_ecc_ce_syndrome),
      .ev_ecc_ce_count(shadow_ev_ecc_ce_count),
      .ev_ecc_ue_count(shadow_ev_ecc_ue_count),
      .core_ready(shadow_core_ready)
  );

  `include "fv_groups.svh"

  // The shell enables its comparator two cycles after reset ends.
  reg en_stage1_reg;
  reg compare_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      en_stage1_reg <= 1'b0;
      compare_reg   <= 1'b0;
    end else begin
      en_stage1_reg <= 1'b1;
      compare_reg   <= en_stage1_reg;
    end
  end

  wire ctrl_agree = (ctrl_stage2_reg == shadow_ctrl);
  wire data_agree = (((data_stage2_reg ^ shadow_data) & data_mask) == {DATA_W{1'b0}});
  // Outputs that the shell compares outside the shared groups: the move and read-queue release
  // events and the ECC event counts. Each payload counts only with its delayed main valid.
  localparam MOVE_W = TRK_W + RDQ_W + `CHX_AGENT_W + `CHX_TXNID_W + 1;
  localparam CE_W = WAY_W + `CHX_ECC_W + 2 * (WAY_W + 1);

  wire [2:0] main_extra_ctrl = {main_ev_move_valid, main_rdq_rel_valid, main_ev_ecc_ce_valid
      | main_ev_ecc_ue_valid};
  wire [2:0] shadow_extra_ctrl = {shadow_ev_move_valid, shadow_rdq_rel_valid,
      shadow_ev_ecc_ce_valid | shadow_ev_ecc_ue_valid};
  wire [MOVE_W-1:0] main_move = {main_ev_move_trk, main_ev_move_rdq, main_ev_move_agent,
      main_ev_move_txnid, main_ev_move_ack};
  wire [MOVE_W-1:0] shadow_move = {shadow_ev_move_trk, shadow_ev_move_rdq, shadow_ev_move_agent,
      shadow_ev_move_txnid, shadow_ev_move_ack};
  wire [CE_W-1:0] main_ce = {main_ev_ecc_ce_way, main_ev_ecc_ce_syndrome, main_ev_ecc_ce_count,
      main_ev_ecc_ue_count};
  wire [CE_W-1:0] shadow_ce = {shadow_ev_ecc_ce_way, shadow_ev_ecc_ce_syndrome,
      shadow_ev_ecc_ce_count, shadow_ev_ecc_ue_count};

  reg [2:0] extra_ctrl_stage1_reg;
  reg [2:0] extra_ctrl_stage2_reg;
  reg [MOVE_W-1:0] move_stage1_reg;
  reg [MOVE_W-1:0] move_stage2_reg;
  reg [RDQ_W-1:0] rdq_rel_stage1_reg;
  reg [RDQ_W-1:0] rdq_rel_stage2_reg;
  reg [CE_W-1:0] ce_stage1_reg;
  reg [CE_W-1:0] ce_stage2_reg;

  always @(posedge clk) begin
    extra_ctrl_stage1_reg <= main_extra_ctrl;
    extra_ctrl_stage2_reg <= extra_ctrl_stage1_reg;
    move_stage1_reg <= main_move;
    move_stage2_reg <= move_stage1_reg;
    rdq_rel_stage1_reg <= main_rdq_rel_idx;
    rdq_rel_stage2_reg <= rdq_rel_stage1_reg;
    ce_stage1_reg <= main_ce;
    ce_stage2_reg <= ce_stage1_reg;
  end

  wire extra_agree = extra_ctrl_stage2_reg == shadow_extra_ctrl
      && (!extra_ctrl_stage2_reg[2] || move_stage2_reg == shadow_move)
      && (!extra_ctrl_stage2_reg[1] || rdq_rel_stage2_reg == shadow_rdq_rel_idx)
      && (!extra_ctrl_stage2_reg[0] || ce_stage2_reg == shadow_ce);


`ifdef FORMAL
  // reset for the first four cycles, as the specification requires, then running
  reg [2:0] cycle_reg = 3'd0;

  always @(posedge clk) begin
    if (cycle_reg != 3'd7) cycle_reg <= cycle_reg + 3'd1;
  end

  always @(*) begin
    assume (rst_n == (cycle_reg >= 3'd4));
  end

  // Agents send only with a credit, and AXI handshakes need the core's RREADY or BREADY.
  reg [4:0] req_credits_reg;
  reg [3:0] rsp0_credits_reg;
  reg [3:0] rsp1_credits_reg;
  reg [3:0] dat_credits_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_credits_reg  <= 5'd0;
      rsp0_credits_reg <= 4'd0;
      rsp1_credits_reg <= 4'd0;
      dat_credits_reg  <= 4'd0;
    end else begin
      req_credits_reg  <= req_credits_reg + {4'd0, main_s_req_crd} - {4'd0, s_req_valid};
      rsp0_credits_reg <= rsp0_credits_reg + {3'd0, main_s_rsp_crd[0]} - {3'd0, s_rsp_valid[0]};
      rsp1_credits_reg <= rsp1_credits_reg + {3'd0, main_s_rsp_crd[1]} - {3'd0, s_rsp_valid[1]};
      dat_credits_reg  <= dat_credits_reg + {3'd0, main_s_dat_crd} - {3'd0, s_dat_valid};
    end
  end

  // Memory answers only bursts that the main core has sent, with R beat 1 after beat 0 and B after
  // the burst's last W beat. AXI credits come back only for transfers sent, and each agent returns
  // its depth of 8 after reset and then one credit per flit it took.
  localparam RD_IDS = 1 << `CHX_ARID_W;
  localparam WR_IDS = 1 << `CHX_AWID_W;
  localparam AGENT_DEPTH = 5'd8;

  reg [RD_IDS-1:0] read_open_reg;
  reg [RD_IDS-1:0] read_beat_reg;
  reg [WR_IDS-1:0] write_open_reg;
  reg [WR_IDS-1:0] write_done_reg;
  reg [WR_IDS*`CHX_AWID_W-1:0] write_order_reg;
  reg [4:0] write_order_count_reg;
  reg [5:0] ar_owed_reg;
  reg [5:0] aw_owed_reg;
  reg [5:0] w_owed_reg;
  reg [4:0] snp_allow_reg;
  reg [4:0] rsp_allow_reg;
  reg [4:0] dat_allow_reg;

  wire [`CHX_AWID_W-1:0] write_oldest = write_order_reg[`CHX_AWID_W-1:0];
  wire write_data_done = main_w_valid && main_w_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_open_reg         <= {RD_IDS{1'b0}};
      read_beat_reg         <= {RD_IDS{1'b0}};
      write_open_reg        <= {WR_IDS{1'b0}};
      write_done_reg        <= {WR_IDS{1'b0}};
      write_order_count_reg <= 5'd0;
      ar_owed_reg           <= 6'd0;
      aw_owed_reg           <= 6'd0;
      w_owed_reg            <= 6'd0;
      snp_allow_reg         <= AGENT_DEPTH;
      rsp_allow_reg         <= AGENT_DEPTH;
      dat_allow_reg         <= AGENT_DEPTH;
    end else begin
      if (r_event) begin
        read_beat_reg[r_id] <= !r_last;
        if (r_last) read_open_reg[r_id] <= 1'b0;
      end
      if (main_ar_valid) read_open_reg[main_ar_id] <= 1'b1;
      if (b_event) begin
        write_open_reg[b_id] <= 1'b0;
        write_done_reg[b_id] <= 1'b0;
      end
      if (main_aw_valid) write_open_reg[main_aw_id] <= 1'b1;
      if (write_data_done) write_done_reg[write_oldest] <= 1'b1;
      if (main_aw_valid && !write_data_done) begin
        write_order_reg[write_order_count_reg*`CHX_AWID_W+:`CHX_AWID_W] <= main_aw_id;
        write_order_count_reg <= write_order_count_reg + 5'd1;
      end else if (write_data_done && !main_aw_valid) begin
        write_order_reg <= write_order_reg >> `CHX_AWID_W;
        write_order_count_reg <= write_order_count_reg - 5'd1;
      end else if (write_data_done && main_aw_valid) begin
        write_order_reg <= write_order_reg >> `CHX_AWID_W;
        write_order_reg[(write_order_count_reg-5'd1)*`CHX_AWID_W+:`CHX_AWID_W] <= main_aw_id;
      end
      ar_owed_reg   <= ar_owed_reg + {5'd0, main_ar_valid} - {5'd0, ar_crd};
      aw_owed_reg   <= aw_owed_reg + {5'd0, main_aw_valid} - {5'd0, aw_crd};
      w_owed_reg    <= w_owed_reg + {5'd0, main_w_valid} - {5'd0, w_crd};
      snp_allow_reg <= snp_allow_reg + {4'd0, main_m_snp_valid} - {4'd0, m_snp_crd};
      rsp_allow_reg <= rsp_allow_reg + {4'd0, main_m_rsp_valid} - {4'd0, m_rsp_crd};
      dat_allow_reg <= dat_allow_reg + {4'd0, main_m_dat_valid} - {4'd0, m_dat_crd};
    end
  end

  always @(*) begin
    if (r_event) assume (read_open_reg[r_id] && r_last == read_beat_reg[r_id]);
    if (b_event) assume (write_open_reg[b_id] && write_done_reg[b_id]);
    if (ar_crd) assume (ar_owed_reg != 6'd0);
    if (aw_crd) assume (aw_owed_reg != 6'd0);
    if (w_crd) assume (w_owed_reg != 6'd0);
    if (m_snp_crd) assume (snp_allow_reg != 5'd0);
    if (m_rsp_crd) assume (rsp_allow_reg != 5'd0);
    if (m_dat_crd) assume (dat_allow_reg != 5'd0);
  end

  always @(*) begin
    if (s_req_valid) assume (req_credits_reg != 5'd0);
    if (s_rsp_valid[0]) assume (rsp0_credits_reg != 4'd0);
    if (s_rsp_valid[1]) assume (rsp1_credits_reg != 4'd0);
    if (s_dat_valid) assume (dat_credits_reg != 4'd0);
    if (r_event) assume (main_rready);
    if (b_event) assume (main_bready);
  end

  // The comparator mirror starts from an arbitrary value, so its first cycles are not trusted.
  always @(*) begin
    if (compare_reg && cycle_reg == 3'd7) begin
      a_ctrl : assert (ctrl_agree);
      a_data : assert (data_agree);
      a_extra : assert (extra_agree);
    end
  end
`endif

endmodule
