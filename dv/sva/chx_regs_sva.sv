// Bound checkers for the slice registers

module chx_regs_sva #(
    parameter int CNT_W = 32,
    parameter int CFG_W = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_apb_psel,
    input logic             s_apb_penable,
    input logic             s_apb_pready,
    input logic             s_apb_pslverr,
    input logic             status_ready,
    input logic             status_fence,
    input logic             access,
    input logic             cfg_write,
    input logic [CFG_W-1:0] cfg_state,
    input logic             cfg_parity_err,
    input logic [      3:0] inj_arm_reg,
    input logic             write_inj_arm,
    input logic [      6:0] irq_status_reg,
    input logic [      6:0] irq_enable_reg,
    input logic             irq,
    input logic [      5:0] log_valid,
    input logic [      5:0] log_overflow,
    input logic [CNT_W-1:0] ce_count_reg,
    input logic             clear_ce_count,
    input logic [CNT_W-1:0] proto_count_reg,
    input logic             clear_proto_count,
    input logic [CNT_W-1:0] dce_count_reg,
    input logic             clear_dce_count,
    input logic [CNT_W-1:0] due_count_reg,
    input logic             clear_due_count,
    input logic [      1:0] dce_events,
    input logic [      1:0] due_events,
    input logic             dce_overflow,
    input logic             due_overflow,
    input logic [      5:0] cause_seen_reg,
    input logic [      5:0] cause_first_reg
);

  // APB handshake
  a_slverr_access :
  assert property (@(posedge clk) s_apb_pslverr |-> access);

  a_ready_gate :
  assert property (@(posedge clk) s_apb_pready |-> rst_n && (status_ready || status_fence));

  a_one_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (status_ready || status_fence) && s_apb_psel && s_apb_penable && !s_apb_pready
                   |=> s_apb_pready || !rst_n);

  a_ready_after_wait :
  assert property (@(posedge clk) disable iff (!rst_n) s_apb_pready |-> $past(
      s_apb_psel && s_apb_penable && !s_apb_pready
  ));

  a_access_handshake :
  assert property (@(posedge clk) access |-> s_apb_psel && s_apb_penable);

  // Configuration changes only by a write, or the parity check reports it
  a_cfg_write_or_parity :
  assert property (@(posedge clk) disable iff (!rst_n) !cfg_write |=> $stable(
      cfg_state
  ) || cfg_parity_err);

  // Arm pulses follow an INJ_ARM write
  a_arm_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !write_inj_arm |=> inj_arm_reg == 4'd0 || cfg_parity_err);

  // Interrupt line, except after an upset of IRQ_ENABLE, which the parity check reports
  a_irq_status :
  assert property (@(posedge clk) disable iff (!rst_n || cfg_parity_err)
                   irq == |(irq_status_reg & irq_enable_reg));

  // Overflow is only set while the log holds an error
  a_log_overflow_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (log_overflow & ~log_valid) == 6'd0);

  // Two line-data words of one kind in one cycle always leave the log overflowed
  a_dce_pair_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) dce_events == 2'b11 |=> dce_overflow);
  a_due_pair_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) due_events == 2'b11 |=> due_overflow);

  // Counters saturate
  a_ce_count_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ce_count_reg == {CNT_W{1'b1}} && !clear_ce_count |=> ce_count_reg == {CNT_W{1'b1}});
  a_proto_count_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
                   proto_count_reg == {CNT_W{1'b1}} && !clear_proto_count
                   |=> proto_count_reg == {CNT_W{1'b1}});
  a_dce_count_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dce_count_reg == {CNT_W{1'b1}} && !clear_dce_count
                   |=> dce_count_reg == {CNT_W{1'b1}});
  a_due_count_saturates :
  assert property (@(posedge clk) disable iff (!rst_n)
                   due_count_reg == {CNT_W{1'b1}} && !clear_due_count
                   |=> due_count_reg == {CNT_W{1'b1}});

  // First fault cause is kept, the seen set only grows
  a_first_cause_kept :
  assert property (@(posedge clk) disable iff (!rst_n) cause_seen_reg != 6'd0 |=> $stable(
      cause_first_reg
  ));
  a_seen_grows :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (cause_seen_reg & $past(
      cause_seen_reg
  )) == $past(
      cause_seen_reg
  ));

endmodule

bind chx_regs chx_regs_sva #(
    .CNT_W(CNT_W),
    .CFG_W(2 + 16 + 7 + SET_W + 19 + 5 + 29 + 2 + 2 * DBIT_W)
) u_regs_sva (
    .clk(clk),
    .rst_n(rst_n),
    .s_apb_psel(s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pready(s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .status_ready(status_ready),
    .status_fence(status_fence),
    .access(access),
    .cfg_write        (write_ctrl || write_interval || write_irq_enable || write_inj_array_set ||
                       write_inj_array || write_inj_cmp || write_inj_pipe || write_inj_data),
    .cfg_state({
      scrub_en_reg,
      scrub_en_par_reg,
      scrub_interval_reg,
      irq_enable_reg,
      inj_array_set_reg,
      inj_array_target_reg,
      inj_array_double_reg,
      inj_array_way_reg,
      inj_array_bit0_reg,
      inj_array_bit1_reg,
      inj_cmp_group_reg,
      inj_cmp_fence_reg,
      inj_pipe_bit_reg,
      inj_pipe_trigger_reg,
      inj_pipe_shadow_reg,
      inj_pipe_count_reg,
      inj_data_double_reg,
      inj_data_bit0_reg,
      inj_data_bit1_reg,
      inj_data_beat_reg
    }),
    .cfg_parity_err(cfg_parity_err),
    .inj_arm_reg(inj_arm_reg),
    .write_inj_arm(write_inj_arm),
    .irq_status_reg(irq_status_reg),
    .irq_enable_reg(irq_enable_reg),
    .irq(irq),
    .log_valid({
      due_log_valid, dce_log_valid, proto_log_valid, axi_log_valid, ue_log_valid, ce_log_valid
    }),
    .log_overflow({
      due_log_overflow,
      dce_log_overflow,
      proto_log_overflow,
      axi_log_overflow,
      ue_log_overflow,
      ce_log_overflow
    }),
    .ce_count_reg(ce_count),
    .clear_ce_count(clear_ce_count),
    .proto_count_reg(proto_count),
    .clear_proto_count(clear_proto_count),
    .dce_count_reg(dce_count),
    .clear_dce_count(clear_dce_count),
    .due_count_reg(due_count),
    .clear_due_count(clear_due_count),
    .dce_events({u_logs.w_ce_reg, u_logs.d_ce_reg}),
    .due_events({u_logs.w_ue_reg, u_logs.d_ue_reg}),
    .dce_overflow(dce_log_overflow),
    .due_overflow(due_log_overflow),
    .cause_seen_reg(cause_seen_reg),
    .cause_first_reg(cause_first_reg)
);
