// Bound checkers for the lockstep shell: comparator enable, fence, fault line and port gating

module chx_lockstep_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       shadow_rst_n,
    input logic       cmp_en_reg,
    input logic       fence_reg,
    input logic       fault_reg,
    input logic       fatal_now,
    input logic       divergence,
    input logic       buf_error,
    input logic       cfg_parity_err,
    input logic [2:0] cause_reg,
    input logic       ram_wr_en,
    input logic       s_req_crd,
    input logic [1:0] s_rsp_crd,
    input logic       s_dat_crd,
    input logic       m_snp_valid,
    input logic       m_rsp_valid,
    input logic       m_dat_valid,
    input logic       m_axi_rready,
    input logic       m_axi_bready,
    input logic       m_axi_arvalid,
    input logic       m_axi_awvalid,
    input logic       m_axi_wvalid
);

  // Nothing is known before the first reset, nor the reset history before three cycles
  logic [2:0] seen_reg;
  wire reset_seen = seen_reg[0];
  wire history_valid = seen_reg[2];

  initial seen_reg = 3'b000;

  always @(posedge clk) begin
    seen_reg <= {seen_reg[1:0], seen_reg[0] || !rst_n};
  end

  // main reset in the last three cycles, oldest first
  logic [2:0] rst_history;

  always @(posedge clk) begin
    rst_history <= {rst_history[1:0], rst_n};
  end

  wire port_busy = m_snp_valid || m_rsp_valid || m_dat_valid || s_req_crd || (|s_rsp_crd) ||
      s_dat_crd || m_axi_rready || m_axi_bready;

  // Shadow reset is the main reset two cycles late
  a_shadow_reset :
  assert property (@(posedge clk) disable iff (!history_valid) shadow_rst_n == rst_history[1]);

  // Comparator on only with both copies out of reset and both delay lines refilled
  a_cmp_en_shadow :
  assert property (@(posedge clk) disable iff (!reset_seen) cmp_en_reg |-> shadow_rst_n);
  a_cmp_en_delay :
  assert property (@(posedge clk) disable iff (!reset_seen) cmp_en_reg |-> rst_history[1:0] == 2'b11);
  a_cmp_en_release :
  assert property (@(posedge clk) disable iff (!history_valid)
                   rst_history == 3'b011 |-> cmp_en_reg && shadow_rst_n);

  // Nothing leaves while the comparator is off
  a_off_no_write :
  assert property (@(posedge clk) disable iff (!reset_seen) !cmp_en_reg |-> !ram_wr_en);
  a_off_no_port :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !cmp_en_reg |=> !port_busy);

  // Fence in the divergent cycle, fault line in the next, both until reset
  a_fatal_no_write :
  assert property (@(posedge clk) disable iff (!reset_seen) fatal_now |-> !ram_wr_en);
  a_fatal_no_port :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fatal_now |=> !port_busy);
  a_fatal_fault :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fatal_now |=> fault_reg);
  a_fault_after_fatal :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !fatal_now && !fault_reg |=> !fault_reg);
  a_fence_sticky :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fence_reg |=> fence_reg);
  a_fault_sticky :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fault_reg |=> fault_reg);
  a_fenced_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fence_reg |-> !port_busy && !ram_wr_en);
  a_fence_is_fault :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fence_reg == fault_reg);

  // Causes of the fencing cycle, kept until reset
  a_cause_divergence :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   divergence && !fence_reg |=> cause_reg[0]);
  a_cause_port_buf :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   buf_error && !fence_reg |=> cause_reg[1]);
  a_cause_cfg_parity :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   cfg_parity_err && !fence_reg |=> cause_reg[2]);
  a_cause_frozen :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fence_reg |=> $stable(
      cause_reg
  ));
  a_cause_fenced :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   (cause_reg != 3'b000) == fence_reg);
  a_divergence_enabled :
  assert property (@(posedge clk) disable iff (!reset_seen) divergence |-> cmp_en_reg);

  // A fenced slice drives no AXI valid or ready
  a_fenced_axi :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   fence_reg |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid &&
                   !m_axi_rready && !m_axi_bready);

endmodule

bind chx_lockstep chx_lockstep_sva u_lockstep_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .shadow_rst_n  (shadow_rst_n),
    .cmp_en_reg    (cmp_en_reg),
    .fence_reg     (fence_reg),
    .fault_reg     (fault_reg),
    .fatal_now     (fatal_now),
    .divergence    (divergence),
    .buf_error     (buf_error),
    .cfg_parity_err(cfg_parity_err),
    .cause_reg     (cause_reg),
    .ram_wr_en     (ram_wr_en),
    .s_req_crd     (s_req_crd),
    .s_rsp_crd     (s_rsp_crd),
    .s_dat_crd     (s_dat_crd),
    .m_snp_valid   (m_snp_valid),
    .m_rsp_valid   (m_rsp_valid),
    .m_dat_valid   (m_dat_valid),
    .m_axi_rready  (m_axi_rready),
    .m_axi_bready  (m_axi_bready),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_wvalid  (m_axi_wvalid)
);
