// Comparison groups of the lockstep shell over main_* and shadow_* core outputs

// Control bits count in every cycle, payload only with a delayed main control bit set.
localparam STATUS_W = 8;
localparam SNP_W = `CHX_SNP_W;
localparam RSP_W = `CHX_RSP_W;
localparam DAT_W = `CHX_DATH_W + `CHX_RDF_W + 2 + `CHX_LINE_W;
localparam AR_W = `CHX_ARID_W + `CHX_LINE_W;
localparam AW_W = `CHX_AWID_W + `CHX_LINE_W;
localparam W_W = `CHX_DBL_W + 3 + `CHX_BE_W + 1 + `CHX_LINE_W;
localparam DBW_W = `CHX_DBL_W + 3 + `CHX_BE_W + `CHX_DB_WORDS + `CHX_LINE_W;
localparam RAM_RD_W = `CHX_BANK_W + `CHX_INDEX_W;
localparam RAM_WR_W = `CHX_BANK_W + `CHX_INDEX_W + `CHX_RAM_W;
localparam ACC_W = TRK_W + `CHX_AGENT_W + `CHX_TXNID_W;
localparam ECC_W = SET_W + WAY_W + `CHX_ECC_W + 1;
localparam AXI_ERR_W = 1 + `CHX_ARID_W + 2;
localparam PROTO_W = `CHX_AGENT_W + `CHX_PCHAN_W + `CHX_DAT_OP_W + `CHX_PERR_W;
localparam QUAR_W = `CHX_QUAR_DEPTH * (2 + SET_W) + 1;
localparam CTRL_W = STATUS_W + 10 + 2 + 1 + 2 + QUAR_W + 1;
localparam DATA_W = SNP_W + RSP_W + DAT_W + AR_W + AW_W + W_W + RAM_RD_W + RAM_WR_W + ACC_W
      + TRK_W + ECC_W + AXI_ERR_W + PROTO_W + DBW_W;

function automatic [QUAR_W-1:0] quar_state(input [`CHX_QUAR_DEPTH-1:0] valid,
                                           input [`CHX_QUAR_DEPTH-1:0] rebuild,
                                           input [`CHX_QUAR_DEPTH*SET_W-1:0] set, input overflow);
  integer entry;
  begin
    quar_state[QUAR_W-1] = overflow;
    for (entry = 0; entry < `CHX_QUAR_DEPTH; entry = entry + 1) begin
      quar_state[entry*(2+SET_W)+:2+SET_W] = {
        valid[entry], rebuild[entry], set[entry*SET_W+:SET_W] & {SET_W{valid[entry]}}
      };
    end
  end
endfunction

wire [CTRL_W-1:0] main_ctrl = {
  main_s_req_crd,
  main_s_rsp_crd,
  main_s_dat_crd,
  main_rready,
  main_bready,
  main_ev_proto_err_valid,
  main_core_ready,
  main_m_snp_valid,
  main_m_rsp_valid,
  main_m_dat_valid,
  main_ar_valid,
  main_aw_valid,
  main_w_valid,
  main_ram_rd_en,
  main_ram_wr_en,
  main_acc_valid,
  main_rel_valid,
  main_ev_ecc_ce_valid,
  main_ev_ecc_ue_valid,
  main_ev_axi_err_valid,
  main_ev_proto_err_valid,
  main_ev_proto_err_more,
  quar_state(main_quar_valid, main_quar_rebuild, main_quar_set, main_ev_quar_overflow),
  main_dbw_valid
};

wire [CTRL_W-1:0] shadow_ctrl = {
  shadow_s_req_crd,
  shadow_s_rsp_crd,
  shadow_s_dat_crd,
  shadow_rready,
  shadow_bready,
  shadow_ev_proto_err_valid,
  shadow_core_ready,
  shadow_m_snp_valid,
  shadow_m_rsp_valid,
  shadow_m_dat_valid,
  shadow_ar_valid,
  shadow_aw_valid,
  shadow_w_valid,
  shadow_ram_rd_en,
  shadow_ram_wr_en,
  shadow_acc_valid,
  shadow_rel_valid,
  shadow_ev_ecc_ce_valid,
  shadow_ev_ecc_ue_valid,
  shadow_ev_axi_err_valid,
  shadow_ev_proto_err_valid,
  shadow_ev_proto_err_more,
  quar_state(shadow_quar_valid, shadow_quar_rebuild, shadow_quar_set, shadow_ev_quar_overflow),
  shadow_dbw_valid
};

wire [DATA_W-1:0] main_data = {
  main_m_snp_flit,
  main_m_rsp_flit,
  main_m_dat_flit,
  main_m_dat_slot,
  main_m_dat_addr,
  main_ar_id,
  main_ar_line,
  main_aw_id,
  main_aw_line,
  main_w_line,
  main_w_beat,
  main_w_gen,
  main_w_strb,
  main_w_last,
  main_w_addr,
  main_ram_rd_bank,
  main_ram_rd_index,
  main_ram_wr_bank,
  main_ram_wr_index,
  main_ram_wr_data,
  main_acc_trk,
  main_acc_agent,
  main_acc_txnid,
  main_rel_trk,
  main_ev_ecc_set,
  main_ev_ecc_way,
  main_ev_ecc_syndrome,
  main_ev_ecc_index_err,
  main_ev_axi_err_write,
  main_ev_axi_err_id,
  main_ev_axi_err_resp,
  main_ev_proto_err_agent,
  main_ev_proto_err_chan,
  main_ev_proto_err_opcode,
  main_ev_proto_err_reason,
  main_dbw_line,
  main_dbw_beat,
  main_dbw_gen,
  main_dbw_take,
  main_dbw_merge,
  main_dbw_addr
};

wire [DATA_W-1:0] shadow_data = {
  shadow_m_snp_flit,
  shadow_m_rsp_flit,
  shadow_m_dat_flit,
  shadow_m_dat_slot,
  shadow_m_dat_addr,
  shadow_ar_id,
  shadow_ar_line,
  shadow_aw_id,
  shadow_aw_line,
  shadow_w_line,
  shadow_w_beat,
  shadow_w_gen,
  shadow_w_strb,
  shadow_w_last,
  shadow_w_addr,
  shadow_ram_rd_bank,
  shadow_ram_rd_index,
  shadow_ram_wr_bank,
  shadow_ram_wr_index,
  shadow_ram_wr_data,
  shadow_acc_trk,
  shadow_acc_agent,
  shadow_acc_txnid,
  shadow_rel_trk,
  shadow_ev_ecc_set,
  shadow_ev_ecc_way,
  shadow_ev_ecc_syndrome,
  shadow_ev_ecc_index_err,
  shadow_ev_axi_err_write,
  shadow_ev_axi_err_id,
  shadow_ev_axi_err_resp,
  shadow_ev_proto_err_agent,
  shadow_ev_proto_err_chan,
  shadow_ev_proto_err_opcode,
  shadow_ev_proto_err_reason,
  shadow_dbw_line,
  shadow_dbw_beat,
  shadow_dbw_gen,
  shadow_dbw_take,
  shadow_dbw_merge,
  shadow_dbw_addr
};

// Which payload field each control bit enables, as one mask per payload group. The buffer write
// command is the payload of the last control bit.
wire [13:0] main_valid_delayed;
reg [CTRL_W-1:0] ctrl_stage1_reg;
reg [CTRL_W-1:0] ctrl_stage2_reg;
reg [DATA_W-1:0] data_stage1_reg;
reg [DATA_W-1:0] data_stage2_reg;

always @(posedge clk) begin
  ctrl_stage1_reg <= main_ctrl;
  ctrl_stage2_reg <= ctrl_stage1_reg;
  data_stage1_reg <= main_data;
  data_stage2_reg <= data_stage1_reg;
end

localparam CTRL_SNP = CTRL_W - STATUS_W - 1;
assign main_valid_delayed = {
  ctrl_stage2_reg[CTRL_SNP],
  ctrl_stage2_reg[CTRL_SNP-1],
  ctrl_stage2_reg[CTRL_SNP-2],
  ctrl_stage2_reg[CTRL_SNP-3],
  ctrl_stage2_reg[CTRL_SNP-4],
  ctrl_stage2_reg[CTRL_SNP-5],
  ctrl_stage2_reg[CTRL_SNP-6],
  ctrl_stage2_reg[CTRL_SNP-7],
  ctrl_stage2_reg[CTRL_SNP-8],
  ctrl_stage2_reg[CTRL_SNP-9],
  ctrl_stage2_reg[CTRL_SNP-10] | ctrl_stage2_reg[CTRL_SNP-11],
  ctrl_stage2_reg[CTRL_SNP-12],
  ctrl_stage2_reg[CTRL_SNP-13] | ctrl_stage2_reg[CTRL_SNP-14],
  ctrl_stage2_reg[0]
};

// payload field widths, in the order of main_data
localparam [14*16-1:0] FIELD_W = {
  16'(SNP_W),
  16'(RSP_W),
  16'(DAT_W),
  16'(AR_W),
  16'(AW_W),
  16'(W_W),
  16'(RAM_RD_W),
  16'(RAM_WR_W),
  16'(ACC_W),
  16'(TRK_W),
  16'(ECC_W),
  16'(AXI_ERR_W),
  16'(PROTO_W),
  16'(DBW_W)
};

wire [DATA_W-1:0] data_mask;

genvar field;
generate
  for (field = 0; field < 14; field = field + 1) begin : g_mask
    localparam integer LOW = field_low(field);
    localparam integer WIDTH = FIELD_W[field*16+:16];
    assign data_mask[LOW+:WIDTH] = {WIDTH{main_valid_delayed[field]}};
  end
endgenerate

function automatic integer field_low(input integer index);
  integer below;
  begin
    field_low = 0;
    for (below = 0; below < index; below = below + 1) begin
      field_low = field_low + FIELD_W[below*16+:16];
    end
  end
endfunction

// The tag-RAM read address group is compared one cycle later, from registered copies of both
// sides, and only from the second enabled compare cycle on
localparam RD_CTRL = CTRL_SNP - 6;
localparam RD_FIELD = 7;
localparam RD_LOW = field_low(RD_FIELD);
wire [CTRL_W-1:0] late_ctrl_mask = {{(CTRL_W - 1) {1'b0}}, 1'b1} << RD_CTRL;
wire [DATA_W-1:0] late_data_mask = {{(DATA_W - RAM_RD_W) {1'b0}}, {RAM_RD_W{1'b1}}} << RD_LOW;
reg rd_main_en_reg;
reg [RAM_RD_W-1:0] rd_main_reg;
reg rd_shadow_en_reg;
reg [RAM_RD_W-1:0] rd_shadow_reg;

always @(posedge clk) begin
  rd_main_en_reg   <= ctrl_stage2_reg[RD_CTRL];
  rd_main_reg      <= data_stage2_reg[RD_LOW+:RAM_RD_W];
  rd_shadow_en_reg <= shadow_ram_rd_en;
  rd_shadow_reg    <= {shadow_ram_rd_bank, shadow_ram_rd_index};
end

wire late_read_differs = (rd_main_en_reg != rd_shadow_en_reg) ||
    (rd_main_en_reg && (rd_main_reg != rd_shadow_reg));
