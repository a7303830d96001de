// Bound checkers for the fault manager: fence and fault line, causes, credits and answers

module chx_fault_mgr_sva #(
    parameter CRD_W = 5,
    parameter BAL_W = 7
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           fatal,
    input logic                           divergence,
    input logic                           buf_error,
    input logic                           cfg_parity_err,
    input logic                           quar_overflow,
    input logic                           fatal_data_ue,
    input logic                           fatal_data_addr,
    input logic                           safe,
    input logic                           fault,
    input logic        [`CHX_CAUSE_W-1:0] fault_cause,
    input logic                           active,
    input logic        [       CRD_W-1:0] rsp_avail_reg,
    input logic        [       CRD_W-1:0] dat_avail_reg,
    input logic        [       CRD_W-1:0] req_held_reg,
    input logic        [       CRD_W-1:0] dat_held_reg,
    input logic                           beat1_reg,
    input logic                           dat_take,
    input logic                           dat_item_cut,
    input logic signed [       BAL_W-1:0] balance_reg,
    input logic                           mirror_overflow,
    input logic                           w_buf_valid,
    input logic                           w_handshake,
    input logic                           aw_valid,
    input logic                           aw_bad,
    input logic                           w_bad,
    input logic                           fm_w_strip,
    input logic                           fm_req_crd,
    input logic        [             1:0] fm_rsp_crd,
    input logic                           fm_dat_crd,
    input logic                           fm_rsp_valid,
    input logic                           fm_dat_valid,
    input logic        [  `CHX_DAT_W-1:0] fm_dat_flit,
    input logic                           fm_rready,
    input logic                           fm_bready,
    input logic                           fm_w_valid
);

  logic reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // Checks that hold only with agents and memory that keep to the protocol. The shell unit test
  // drives random port inputs and turns them off with +chx_random_ports.
  bit env_checks;
  initial env_checks = !$test$plusargs("chx_random_ports");

  wire fm_any = fm_req_crd || (|fm_rsp_crd) || fm_dat_crd || fm_rsp_valid || fm_dat_valid ||
      fm_rready || fm_bready || fm_w_valid;

  // Fence and fault line in the cycle after the first fatal event, both until reset
  a_fatal_fence :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fatal |=> safe && fault);
  a_fault_after_fatal :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !fatal && !fault |=> !fault);
  a_safe_sticky :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) safe |=> safe);
  a_safe_is_fault :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) safe == fault);

  // Causes of the fencing cycle, kept until reset
  a_cause_divergence :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   divergence && !safe |=> fault_cause[`CHX_CAUSE_DIVERGE]);
  a_cause_port_buf :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   buf_error && !safe |=> fault_cause[`CHX_CAUSE_PORTBUF]);
  a_cause_cfg_parity :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   cfg_parity_err && !safe |=> fault_cause[`CHX_CAUSE_CFGPAR]);
  a_cause_quar_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   quar_overflow && !safe |=> fault_cause[`CHX_CAUSE_QUAR_OVF]);
  a_cause_data_ue :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   fatal_data_ue && !safe |=> fault_cause[`CHX_CAUSE_DATA_UE]);
  a_cause_data_addr :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   fatal_data_addr && !safe |=> fault_cause[`CHX_CAUSE_DATA_ADDR]);
  a_cause_frozen :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) safe |=> $stable(
      fault_cause
  ));
  a_cause_fenced :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (fault_cause != '0) == safe);

  // The fault manager drives nothing before the fence, and only for a slice that was ready
  a_quiet_before_fence :
  assert property (@(posedge clk) disable iff (!reset_seen) !active |-> !fm_any);

  // Flits only with a credit, CompData beats back to back, and a lone beat 1 only for a CompData
  // whose beat 0 left before the fence
  a_rsp_credit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   fm_rsp_valid |-> rsp_avail_reg != '0);
  a_dat_credit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   fm_dat_valid |-> dat_avail_reg != '0);
  a_dat_second_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   fm_dat_valid && !fm_dat_flit[`CHX_DAT_BEAT] |=> fm_dat_valid &&
                   fm_dat_flit[`CHX_DAT_BEAT]);
  a_dat_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   fm_dat_valid && fm_dat_flit[`CHX_DAT_BEAT] |-> beat1_reg || dat_item_cut);
  a_dat_cut_alone :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   dat_take && dat_item_cut |=> !beat1_reg);
  a_dat_fault :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   fm_dat_valid |-> fm_dat_flit[`CHX_DAT_ERR] == `CHX_ERR_FAULT);

  // A zero-strobe W beat never competes with a buffered one, and a W beat goes only with its AW
  // at the port or accepted
  a_w_one_source :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fm_w_valid |-> !w_buf_valid);
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   w_handshake |-> balance_reg > 0 || (aw_valid && balance_reg > -2));

  // A presented beat whose own check or whose AW at the port fails has no strobes
  a_w_strip :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
                   w_buf_valid && (w_bad || (aw_valid && aw_bad && balance_reg <= 0)) |->
                   fm_w_strip);
  a_w_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fm_w_valid |-> balance_reg > 0);

  // Protocol-keeping environment: bounded credits and a mirror that never overflows
  a_mirror_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !env_checks)
                   !mirror_overflow);
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !env_checks)
                   req_held_reg <= `CHX_REQ_DEPTH);
  a_dat_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !env_checks)
                   dat_held_reg <= `CHX_DAT_DEPTH);
  a_balance_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !env_checks)
                   balance_reg >= -2 && balance_reg <= 2 * `CHX_AXI_WR_IDS);

endmodule

bind chx_fault_mgr chx_fault_mgr_sva #(
    .CRD_W(CRD_W),
    .BAL_W(BAL_W)
) u_fault_mgr_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .fatal          (fatal),
    .divergence     (divergence),
    .buf_error      (buf_error),
    .cfg_parity_err (cfg_parity_err),
    .quar_overflow  (quar_overflow),
    .fatal_data_ue  (fatal_data_ue),
    .fatal_data_addr(fatal_data_addr),
    .safe           (safe),
    .fault          (fault),
    .fault_cause    (fault_cause),
    .active         (active),
    .rsp_avail_reg  (rsp_avail_reg),
    .dat_avail_reg  (dat_avail_reg),
    .req_held_reg   (req_held_reg),
    .dat_held_reg   (dat_held_reg),
    .beat1_reg      (beat1_reg),
    .dat_take       (dat_take),
    .dat_item_cut   (dat_item_cut),
    .balance_reg    (balance_reg),
    .mirror_overflow(unused_mirror_overflow),
    .w_buf_valid    (w_buf_valid),
    .w_handshake    (w_handshake),
    .aw_valid       (aw_valid),
    .aw_bad         (aw_bad),
    .w_bad          (w_bad),
    .fm_w_strip     (fm_w_strip),
    .fm_req_crd     (fm_req_crd),
    .fm_rsp_crd     (fm_rsp_crd),
    .fm_dat_crd     (fm_dat_crd),
    .fm_rsp_valid   (fm_rsp_valid),
    .fm_dat_valid   (fm_dat_valid),
    .fm_dat_flit    (fm_dat_flit),
    .fm_rready      (fm_rready),
    .fm_bready      (fm_bready),
    .fm_w_valid     (fm_w_valid)
);
