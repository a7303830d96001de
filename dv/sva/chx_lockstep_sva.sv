// Bound checkers for the lockstep shell: comparator enable, blocking, port gating and AXI rules

module chx_lockstep_sva (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       shadow_rst_n,
    input logic                       cmp_en_reg,
    input logic                       safe,
    input logic                       fatal,
    input logic                       divergence,
    input logic                       buf_error,
    input logic                       core_ready_delayed,
    input logic                       ram_wr_en,
    input logic                       s_req_crd,
    input logic [                1:0] s_rsp_crd,
    input logic                       s_dat_crd,
    input logic                       m_snp_valid,
    input logic [     `CHX_SNP_W-1:0] m_snp_flit,
    input logic                       m_rsp_valid,
    input logic [     `CHX_RSP_W-1:0] m_rsp_flit,
    input logic                       m_dat_valid,
    input logic [     `CHX_DAT_W-1:0] m_dat_flit,
    input logic                       m_axi_rready,
    input logic                       m_axi_bready,
    input logic                       m_axi_arvalid,
    input logic                       m_axi_arready,
    input logic [    `CHX_ARID_W-1:0] m_axi_arid,
    input logic [`CHX_AXI_ADDR_W-1:0] m_axi_araddr,
    input logic                       m_axi_awvalid,
    input logic                       m_axi_awready,
    input logic [    `CHX_AWID_W-1:0] m_axi_awid,
    input logic [`CHX_AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic                       m_axi_wvalid,
    input logic                       m_axi_wready,
    input logic [    `CHX_DATA_W-1:0] m_axi_wdata,
    input logic [      `CHX_BE_W-1:0] m_axi_wstrb,
    input logic                       m_axi_wlast,
    input logic                       w_strip,
    input logic                       w_data_ue,
    input logic                       w_data_mismatch,
    input logic                       cmp_dbw_valid,
    input logic                       cmp_wrd_valid,
    input logic                       cmp_md_valid,
    input logic                       r_push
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

  // Blocked in the fatal cycle, quiet in the next, no row write or snoop once fenced
  a_fatal_no_write :
  assert property (@(posedge clk) disable iff (!reset_seen) fatal |-> !ram_wr_en);
  a_fatal_no_port :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fatal && !safe |=> !port_busy);
  a_fatal_no_new_ar :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   fatal && !safe && !(m_axi_arvalid && !m_axi_arready) |=> !m_axi_arvalid);
  a_fatal_no_new_aw :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   fatal && !safe && !(m_axi_awvalid && !m_axi_awready) |=> !m_axi_awvalid);
  a_fatal_no_new_w :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   fatal && !safe && !(m_axi_wvalid && !m_axi_wready) |=> !m_axi_wvalid);
  a_safe_no_write :
  assert property (@(posedge clk) disable iff (!reset_seen) safe |-> !ram_wr_en);
  a_safe_no_snoop :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) safe |-> !m_snp_valid);
  a_safe_ar_only_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   safe && !(m_axi_arvalid && !m_axi_arready) |=> !m_axi_arvalid);
  a_divergence_enabled :
  assert property (@(posedge clk) disable iff (!reset_seen) divergence |-> cmp_en_reg);

  // AXI valids and payloads hold until their handshake, fenced or not, unless a port buffer is
  // corrupt
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || buf_error)
                   m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid &&
                   $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ));
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || buf_error)
                   m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid &&
                   $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || buf_error || w_data_ue ||
                                               w_data_mismatch)
                   m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ));

  // Port payloads are zero after a reset cycle, and a flit changes only with its valid
  a_reset_payload :
  assert property (@(posedge clk) !rst_n |=> m_snp_flit == '0 && m_rsp_flit == '0 &&
                   m_dat_flit == '0 && m_axi_arid == '0 && m_axi_araddr == '0 &&
                   m_axi_awid == '0 && m_axi_awaddr == '0 && m_axi_wdata == '0 &&
                   m_axi_wstrb == '0);
  a_snp_flit_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   rst_history[0] && !m_snp_valid |-> $stable(
      m_snp_flit
  ));
  a_rsp_flit_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   rst_history[0] && !m_rsp_valid |-> $stable(
      m_rsp_flit
  ));
  a_dat_flit_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   rst_history[0] && !m_dat_valid |-> $stable(
      m_dat_flit
  ));

  // A W beat that has failed its port-buffer check carries no strobes
  a_w_stripped :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   m_axi_wvalid && w_strip |-> m_axi_wstrb == '0);
  a_w_code_stripped :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   w_data_ue || w_data_mismatch |-> m_axi_wvalid && m_axi_wstrb == '0);

  // No line-data write, read or FIFO push before the comparator is enabled, in a divergent
  // cycle or after the fence
  a_data_fenced :
  assert property (@(posedge clk) disable iff (!reset_seen)
                   !cmp_en_reg || divergence || safe |->
                   !cmp_dbw_valid && !cmp_wrd_valid && !cmp_md_valid && !r_push);

  // RREADY and BREADY stay low until the compared core_ready, unless the fault manager drives
  a_rready_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_axi_rready |-> $past(
      core_ready_delayed
  ) || $past(
      safe
  ));
  a_bready_after_sweep :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) m_axi_bready |-> $past(
      core_ready_delayed
  ) || $past(
      safe
  ));

endmodule

bind chx_lockstep chx_lockstep_sva u_lockstep_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .shadow_rst_n      (shadow_rst_n),
    .cmp_en_reg        (cmp_en_reg),
    .safe              (safe),
    .fatal             (fatal),
    .divergence        (divergence),
    .buf_error         (buf_error),
    .core_ready_delayed(core_ready_delayed),
    .ram_wr_en         (ram_wr_en),
    .s_req_crd         (s_req_crd),
    .s_rsp_crd         (s_rsp_crd),
    .s_dat_crd         (s_dat_crd),
    .m_snp_valid       (m_snp_valid),
    .m_snp_flit        (m_snp_flit),
    .m_rsp_valid       (m_rsp_valid),
    .m_rsp_flit        (m_rsp_flit),
    .m_dat_valid       (m_dat_valid),
    .m_dat_flit        (m_dat_flit),
    .m_axi_rready      (m_axi_rready),
    .m_axi_bready      (m_axi_bready),
    .m_axi_arvalid     (m_axi_arvalid),
    .m_axi_arready     (m_axi_arready),
    .m_axi_arid        (m_axi_arid),
    .m_axi_araddr      (m_axi_araddr),
    .m_axi_awvalid     (m_axi_awvalid),
    .m_axi_awready     (m_axi_awready),
    .m_axi_awid        (m_axi_awid),
    .m_axi_awaddr      (m_axi_awaddr),
    .m_axi_wvalid      (m_axi_wvalid),
    .m_axi_wready      (m_axi_wready),
    .m_axi_wdata       (m_axi_wdata),
    .m_axi_wstrb       (m_axi_wstrb),
    .m_axi_wlast       (m_axi_wlast),
    .w_strip           (w_strip),
    .w_data_ue         (w_data_ue),
    .w_data_mismatch   (w_data_mismatch),
    .cmp_dbw_valid     (cmp_dbw_valid),
    .cmp_wrd_valid     (cmp_wrd_valid),
    .cmp_md_valid      (cmp_md_valid),
    .r_push            (r_push)
);
