// Concurrent twins of the fence proof, bound to the slice

`include "chx_defines.vh"

module fv_fence_sva #(
    parameter TRK_W = 6,
    parameter SET_W = `CHX_SET_W,
    parameter WAY_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic main_s_req_crd,
    input logic [1:0] main_s_rsp_crd,
    input logic main_s_dat_crd,
    input logic main_m_snp_valid,
    input logic [`CHX_SNP_W-1:0] main_m_snp_flit,
    input logic main_m_rsp_valid,
    input logic [`CHX_RSP_W-1:0] main_m_rsp_flit,
    input logic main_m_dat_valid,
    input logic [`CHX_DAT_W-1:0] main_m_dat_flit,
    input logic main_ar_valid,
    input logic [`CHX_ARID_W-1:0] main_ar_id,
    input logic [`CHX_LINE_W-1:0] main_ar_line,
    input logic main_aw_valid,
    input logic [`CHX_AWID_W-1:0] main_aw_id,
    input logic [`CHX_LINE_W-1:0] main_aw_line,
    input logic main_w_valid,
    input logic [`CHX_DATA_W-1:0] main_w_data,
    input logic [`CHX_BE_W-1:0] main_w_strb,
    input logic main_w_last,
    input logic main_rready,
    input logic main_bready,
    input logic main_ram_rd_en,
    input logic [`CHX_BANK_W-1:0] main_ram_rd_bank,
    input logic [`CHX_INDEX_W-1:0] main_ram_rd_index,
    input logic main_ram_wr_en,
    input logic [`CHX_BANK_W-1:0] main_ram_wr_bank,
    input logic [`CHX_INDEX_W-1:0] main_ram_wr_index,
    input logic [`CHX_RAM_W-1:0] main_ram_wr_data,
    input logic main_acc_valid,
    input logic [TRK_W-1:0] main_acc_trk,
    input logic [`CHX_AGENT_W-1:0] main_acc_agent,
    input logic [`CHX_TXNID_W-1:0] main_acc_txnid,
    input logic main_rel_valid,
    input logic [TRK_W-1:0] main_rel_trk,
    input logic main_ev_ecc_ce_valid,
    input logic main_ev_ecc_ue_valid,
    input logic [SET_W-1:0] main_ev_ecc_set,
    input logic [WAY_W-1:0] main_ev_ecc_way,
    input logic [`CHX_ECC_W-1:0] main_ev_ecc_syndrome,
    input logic main_ev_ecc_index_err,
    input logic main_ev_axi_err_valid,
    input logic main_ev_axi_err_write,
    input logic [`CHX_ARID_W-1:0] main_ev_axi_err_id,
    input logic [1:0] main_ev_axi_err_resp,
    input logic main_ev_proto_err_valid,
    input logic main_ev_quar_overflow,
    input logic [`CHX_QUAR_DEPTH-1:0] main_quar_valid,
    input logic [`CHX_QUAR_DEPTH*SET_W-1:0] main_quar_set,
    input logic [`CHX_QUAR_DEPTH-1:0] main_quar_rebuild,
    input logic main_ev_proto_err_more,
    input logic [`CHX_AGENT_W-1:0] main_ev_proto_err_agent,
    input logic [`CHX_PCHAN_W-1:0] main_ev_proto_err_chan,
    input logic [`CHX_DAT_OP_W-1:0] main_ev_proto_err_opcode,
    input logic [`CHX_PERR_W-1:0] main_ev_proto_err_reason,
    input logic main_core_ready,
    input logic shadow_s_req_crd,
    input logic [1:0] shadow_s_rsp_crd,
    input logic shadow_s_dat_crd,
    input logic shadow_m_snp_valid,
    input logic [`CHX_SNP_W-1:0] shadow_m_snp_flit,
    input logic shadow_m_rsp_valid,
    input logic [`CHX_RSP_W-1:0] shadow_m_rsp_flit,
    input logic shadow_m_dat_valid,
    input logic [`CHX_DAT_W-1:0] shadow_m_dat_flit,
    input logic shadow_ar_valid,
    input logic [`CHX_ARID_W-1:0] shadow_ar_id,
    input logic [`CHX_LINE_W-1:0] shadow_ar_line,
    input logic shadow_aw_valid,
    input logic [`CHX_AWID_W-1:0] shadow_aw_id,
    input logic [`CHX_LINE_W-1:0] shadow_aw_line,
    input logic shadow_w_valid,
    input logic [`CHX_DATA_W-1:0] shadow_w_data,
    input logic [`CHX_BE_W-1:0] shadow_w_strb,
    input logic shadow_w_last,
    input logic shadow_rready,
    input logic shadow_bready,
    input logic shadow_ram_rd_en,
    input logic [`CHX_BANK_W-1:0] shadow_ram_rd_bank,
    input logic [`CHX_INDEX_W-1:0] shadow_ram_rd_index,
    input logic shadow_ram_wr_en,
    input logic [`CHX_BANK_W-1:0] shadow_ram_wr_bank,
    input logic [`CHX_INDEX_W-1:0] shadow_ram_wr_index,
    input logic [`CHX_RAM_W-1:0] shadow_ram_wr_data,
    input logic shadow_acc_valid,
    input logic [TRK_W-1:0] shadow_acc_trk,
    input logic [`CHX_AGENT_W-1:0] shadow_acc_agent,
    input logic [`CHX_TXNID_W-1:0] shadow_acc_txnid,
    input logic shadow_rel_valid,
    input logic [TRK_W-1:0] shadow_rel_trk,
    input logic shadow_ev_ecc_ce_valid,
    input logic shadow_ev_ecc_ue_valid,
    input logic [SET_W-1:0] shadow_ev_ecc_set,
    input logic [WAY_W-1:0] shadow_ev_ecc_way,
    input logic [`CHX_ECC_W-1:0] shadow_ev_ecc_syndrome,
    input logic shadow_ev_ecc_index_err,
    input logic shadow_ev_axi_err_valid,
    input logic shadow_ev_axi_err_write,
    input logic [`CHX_ARID_W-1:0] shadow_ev_axi_err_id,
    input logic [1:0] shadow_ev_axi_err_resp,
    input logic shadow_ev_proto_err_valid,
    input logic shadow_ev_quar_overflow,
    input logic [`CHX_QUAR_DEPTH-1:0] shadow_quar_valid,
    input logic [`CHX_QUAR_DEPTH*SET_W-1:0] shadow_quar_set,
    input logic [`CHX_QUAR_DEPTH-1:0] shadow_quar_rebuild,
    input logic shadow_ev_proto_err_more,
    input logic [`CHX_AGENT_W-1:0] shadow_ev_proto_err_agent,
    input logic [`CHX_PCHAN_W-1:0] shadow_ev_proto_err_chan,
    input logic [`CHX_DAT_OP_W-1:0] shadow_ev_proto_err_opcode,
    input logic [`CHX_PERR_W-1:0] shadow_ev_proto_err_reason,
    input logic shadow_core_ready,
    input logic passed,
    input logic ports_busy,
    input logic fault,
    input logic safe,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic m_axi_wvalid,
    input logic m_axi_wready
);

  `include "fv_groups.svh"

  logic en_stage1;
  logic compare;
  logic late_compare;
  logic diverged;

  wire difference = rst_n && compare && (!(((ctrl_stage2_reg ^ shadow_ctrl) & ~late_ctrl_mask) ==
      {CTRL_W{1'b0}} && ((data_stage2_reg ^ shadow_data) & data_mask & ~late_data_mask) ==
      {DATA_W{1'b0}}) || (late_compare && late_read_differs));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      en_stage1    <= 1'b0;
      compare      <= 1'b0;
      late_compare <= 1'b0;
      diverged     <= 1'b0;
    end else begin
      en_stage1    <= 1'b1;
      compare      <= en_stage1;
      late_compare <= compare;
      if (difference) diverged <= 1'b1;
    end
  end

  a_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) difference || diverged |-> !passed);

  a_fault_rises :
  assert property (@(posedge clk) disable iff (!rst_n) difference |=> fault);

  a_fault_stays :
  assert property (@(posedge clk) disable iff (!rst_n) fault |=> fault);

  a_ports_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) difference && !safe |=> !ports_busy);

  a_axi_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   difference && !safe |=> (!m_axi_arvalid || $past(m_axi_arvalid && !m_axi_arready))
                   && (!m_axi_awvalid || $past(m_axi_awvalid && !m_axi_awready))
                   && (!m_axi_wvalid || $past(m_axi_wvalid && !m_axi_wready)));

endmodule

bind chx_slice fv_fence_sva #(
    .TRK_W(TRK_W),
    .SET_W(SET_W),
    .WAY_W(WAY_W)
) u_fv_fence_sva (
    .clk(clk),
    .rst_n(rst_n),
    .main_s_req_crd(main_s_req_crd),
    .main_s_rsp_crd(main_s_rsp_crd),
    .main_s_dat_crd(main_s_dat_crd),
    .main_m_snp_valid(main_m_snp_valid),
    .main_m_snp_flit(main_m_snp_flit),
    .main_m_rsp_valid(main_m_rsp_valid),
    .main_m_rsp_flit(main_m_rsp_flit),
    .main_m_dat_valid(main_m_dat_valid),
    .main_m_dat_flit(main_m_dat_flit),
    .main_ar_valid(main_ar_valid),
    .main_ar_id(main_ar_id),
    .main_ar_line(main_ar_line),
    .main_aw_valid(main_aw_valid),
    .main_aw_id(main_aw_id),
    .main_aw_line(main_aw_line),
    .main_w_valid(main_w_valid),
    .main_w_data(main_w_data),
    .main_w_strb(main_w_strb),
    .main_w_last(main_w_last),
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
    .main_ev_axi_err_id(main_ev_axi_err_id),
    .main_ev_axi_err_resp(main_ev_axi_err_resp),
    .main_ev_proto_err_valid(main_ev_proto_err_valid),
    .main_ev_quar_overflow(main_ev_quar_overflow),
    .main_quar_valid(main_quar_valid),
    .main_quar_set(main_quar_set),
    .main_quar_rebuild(main_quar_rebuild),
    .main_ev_proto_err_more(main_ev_proto_err_more),
    .main_ev_proto_err_agent(main_ev_proto_err_agent),
    .main_ev_proto_err_chan(main_ev_proto_err_chan),
    .main_ev_proto_err_opcode(main_ev_proto_err_opcode),
    .main_ev_proto_err_reason(main_ev_proto_err_reason),
    .main_core_ready(main_core_ready),
    .shadow_s_req_crd(shadow_s_req_crd),
    .shadow_s_rsp_crd(shadow_s_rsp_crd),
    .shadow_s_dat_crd(shadow_s_dat_crd),
    .shadow_m_snp_valid(shadow_m_snp_valid),
    .shadow_m_snp_flit(shadow_m_snp_flit),
    .shadow_m_rsp_valid(shadow_m_rsp_valid),
    .shadow_m_rsp_flit(shadow_m_rsp_flit),
    .shadow_m_dat_valid(shadow_m_dat_valid),
    .shadow_m_dat_flit(shadow_m_dat_flit),
    .shadow_ar_valid(shadow_ar_valid),
    .shadow_ar_id(shadow_ar_id),
    .shadow_ar_line(shadow_ar_line),
    .shadow_aw_valid(shadow_aw_valid),
    .shadow_aw_id(shadow_aw_id),
    .shadow_aw_line(shadow_aw_line),
    .shadow_w_valid(shadow_w_valid),
    .shadow_w_data(shadow_w_data),
    .shadow_w_strb(shadow_w_strb),
    .shadow_w_last(shadow_w_last),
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
    .shadow_ev_axi_err_id(shadow_ev_axi_err_id),
    .shadow_ev_axi_err_resp(shadow_ev_axi_err_resp),
    .shadow_ev_proto_err_valid(shadow_ev_proto_err_valid),
    .shadow_ev_quar_overflow(shadow_ev_quar_overflow),
    .shadow_quar_valid(shadow_quar_valid),
    .shadow_quar_set(shadow_quar_set),
    .shadow_quar_rebuild(shadow_quar_rebuild),
    .shadow_ev_proto_err_more(shadow_ev_proto_err_more),
    .shadow_ev_proto_err_agent(shadow_ev_proto_err_agent),
    .shadow_ev_proto_err_chan(shadow_ev_proto_err_chan),
    .shadow_ev_proto_err_opcode(shadow_ev_proto_err_opcode),
    .shadow_ev_proto_err_reason(shadow_ev_proto_err_reason),
    .shadow_core_ready(shadow_core_ready),
    .passed(u_lockstep.cmp_snp_valid || u_lockstep.cmp_rsp_valid || u_lockstep.cmp_dat_valid
        || u_lockstep.cmp_req_crd || (|u_lockstep.cmp_rsp_crd) || u_lockstep.cmp_dat_crd
        || u_lockstep.ram_wr_en || u_lockstep.cmp_acc_valid || u_lockstep.cmp_rel_valid
        || u_lockstep.cmp_ecc_ce_valid || u_lockstep.cmp_ecc_ue_valid
        || u_lockstep.cmp_axi_err_valid || u_lockstep.cmp_proto_err_valid
        || u_lockstep.cmp_proto_err_more || (|u_lockstep.cmp_quar_valid)
        || (|u_lockstep.cmp_quar_rebuild) || u_lockstep.u_ar_buf.push_valid
        || u_lockstep.u_aw_buf.push_valid || u_lockstep.u_w_buf.push_valid),
    .ports_busy(u_lockstep.m_snp_valid || u_lockstep.m_rsp_valid || u_lockstep.m_dat_valid
        || u_lockstep.s_req_crd || (|u_lockstep.s_rsp_crd) || u_lockstep.s_dat_crd
        || u_lockstep.m_axi_rready || u_lockstep.m_axi_bready),
    .fault(u_fault_mgr.fault),
    .safe(u_fault_mgr.safe),
    .m_axi_arvalid(u_lockstep.m_axi_arvalid),
    .m_axi_arready(u_lockstep.m_axi_arready),
    .m_axi_awvalid(u_lockstep.m_axi_awvalid),
    .m_axi_awready(u_lockstep.m_axi_awready),
    .m_axi_wvalid(u_lockstep.m_axi_wvalid),
    .m_axi_wready(u_lockstep.m_axi_wready)
);
