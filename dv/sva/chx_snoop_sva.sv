// Bound checkers for the snoop dispatcher, response collector and data slots

`include "chx_defines.vh"

module chx_snoop_sva #(
    parameter TRK_W = 6
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  fenced,
    input logic                                  d_snp_valid,
    input logic [                `CHX_SNP_W-1:0] d_snp_flit,
    input logic                                  m_snp_valid,
    input logic [                `CHX_SNP_W-1:0] m_snp_flit,
    input logic                                  m_snp_crd,
    input logic [            `CHX_OUT_CRD_W-1:0] snp_crd_reg,
    input logic                                  snp_send,
    input logic                                  send_held,
    input logic                                  iss_snp_rsv,
    input logic [                           3:0] rsv_pipe_reg,
    input logic                                  snp_room,
    input logic                                  snp_age_hold,
    input logic                                  held_valid_reg,
    input logic [$clog2(`CHX_SNP_AGE_LIMIT)-1:0] held_age_reg,
    input logic                                  trk_snp_ready,
    input logic                                  trk_rsp_valid,
    input logic                                  trk_rsp_ready,
    input logic [                `CHX_RSP_W-1:0] trk_rsp_flit,
    input logic                                  ing_rsp_valid,
    input logic                                  ing_rsp_ready,
    input logic [                `CHX_RSP_W-1:0] ing_rsp_flit,
    input logic                                  m_rsp_valid,
    input logic [                `CHX_RSP_W-1:0] m_rsp_flit,
    input logic                                  m_rsp_crd,
    input logic [            `CHX_OUT_CRD_W-1:0] rsp_crd_reg,
    input logic                                  rdf_valid,
    input logic                                  rdf_pop,
    input logic                                  rdf_beat,
    input logic [                `CHX_RDQ_W-1:0] rdf_rdq,
    input logic                                  m_dat_valid,
    input logic [               `CHX_DATH_W-1:0] m_dat_flit,
    input logic                                  m_dat_crd,
    input logic [            `CHX_OUT_CRD_W-1:0] dat_crd_reg,
    input logic                                  ev_cdat_valid,
    input logic [                `CHX_RDQ_W-1:0] ev_cdat_rdq,
    input logic [                           1:0] s_rsp_valid,
    input logic [                           1:0] ev_rsp_valid
);

  localparam int CrdMax = (1 << `CHX_OUT_CRD_W) - 1;
  localparam int AgeLast = `CHX_SNP_AGE_LIMIT - 1;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || fenced);

  // verilog_format: off

  // credits
  a_snp_credit: assert property (snp_send |-> snp_crd_reg != 0 || m_snp_crd);
  a_snp_credit_wrap: assert property (m_snp_crd && !snp_send |-> int'(snp_crd_reg) != CrdMax);
  a_rsp_credit: assert property (trk_rsp_ready || ing_rsp_ready |-> rsp_crd_reg != 0);
  a_rsp_credit_wrap: assert property (m_rsp_crd |-> int'(rsp_crd_reg) != CrdMax);
  a_dat_credit: assert property (rdf_pop |-> dat_crd_reg != 0);
  a_dat_credit_wrap: assert property (m_dat_crd |-> int'(dat_crd_reg) != CrdMax);

  // Every pass in stages A to D that could snoop holds a credit, so a first snoop always goes out
  // in the next cycle. The count of credits in hand never falls below the reservations.
  int credits;
  int reserved;

  assign credits  = int'(snp_crd_reg) + int'(m_snp_crd);
  assign reserved = $countones(rsv_pipe_reg);

  a_first_direct: assert property (d_snp_valid |=> m_snp_valid && m_snp_flit == $past(d_snp_flit));
  a_first_reserved: assert property (d_snp_valid |-> rsv_pipe_reg[3]);
  spare_credit_same_cycle: assert property (credits >= reserved);
  a_room: assert property (snp_room == (credits > reserved));
  a_reserve_with_room: assert property (iss_snp_rsv |-> snp_room && !snp_age_hold);
  a_held_spare: assert property (send_held |-> credits >= reserved + (snp_age_hold ? 1 : 2));
  a_send_valid: assert property (snp_send |=> m_snp_valid);
  a_no_send_idle: assert property (!snp_send |=> !m_snp_valid);

  // tracker snoops
  a_tracker_ready: assert property (trk_snp_ready == !held_valid_reg);
  a_age_hold: assert property (held_valid_reg && !send_held && int'(held_age_reg) == AgeLast
                               |=> snp_age_hold);
  a_age_hold_until_sent: assert property (snp_age_hold && !send_held |=> snp_age_hold);
  deferred_snoop_starve: assert property (snp_age_hold && !d_snp_valid && credits > reserved
                                          |-> send_held);

  // credits that the agents return during the reset sweep are kept
  reset_credit_during_sweep: assert property (m_snp_crd && !snp_send
                                              |=> snp_crd_reg == $past(snp_crd_reg) + 1'b1);
  a_free_slot_used: assert property (held_valid_reg && !d_snp_valid && credits > reserved + 1
                                     |-> send_held);

  // m_rsp arbitration
  a_rsp_one_grant: assert property (!(trk_rsp_ready && ing_rsp_ready));
  a_rsp_tracker_valid: assert property (trk_rsp_ready |-> trk_rsp_valid);
  a_rsp_ingress_valid: assert property (ing_rsp_ready |-> ing_rsp_valid);
  a_rsp_no_idle: assert property ((trk_rsp_valid || ing_rsp_valid) && rsp_crd_reg != 0
                                  |-> trk_rsp_ready || ing_rsp_ready);
  a_rsp_tracker_out: assert property (trk_rsp_ready
                                      |=> m_rsp_valid && m_rsp_flit == $past(trk_rsp_flit));
  a_rsp_ingress_out: assert property (ing_rsp_ready
                                      |=> m_rsp_valid && m_rsp_flit == $past(ing_rsp_flit));
  a_rsp_fair: assert property (trk_rsp_valid && ing_rsp_valid && ing_rsp_ready ##1
                               trk_rsp_valid && rsp_crd_reg != 0 |-> trk_rsp_ready);

  // CompData
  a_pop_valid: assert property (rdf_pop |-> rdf_valid);
  a_cdat_opcode: assert property (m_dat_valid |->
                                  m_dat_flit[`CHX_DAT_OPCODE] == `CHX_DAT_COMP_DATA);
  a_cdat_strobes: assert property (m_dat_valid |-> &m_dat_flit[`CHX_DAT_BE]);
  a_cdat_event: assert property (rdf_pop && rdf_beat |=> ev_cdat_valid &&
                                 ev_cdat_rdq == $past(rdf_rdq));
  a_cdat_names_entry: assert property (m_dat_valid |->
                                       m_dat_flit[`CHX_DAT_DBID] >= `CHX_DBID_W'(1 << TRK_W));
  a_cdat_after_second: assert property (ev_cdat_valid |-> m_dat_valid &&
                                        m_dat_flit[`CHX_DAT_BEAT]);

  // response events one cycle after the flit
  a_rsp_event_0: assert property (ev_rsp_valid[0] |-> $past(s_rsp_valid[0]));
  a_rsp_event_1: assert property (ev_rsp_valid[1] |-> $past(s_rsp_valid[1]));

  // verilog_format: on

endmodule

// Credit return of one inbound channel
module chx_snoop_credit_sva #(
    parameter DEPTH = 8
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         fenced,
    input logic                         sweep_done,
    input logic                         flit_in,
    input logic                         crd,
    input logic [$clog2(DEPTH + 1)-1:0] owed_reg
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || fenced);

  // verilog_format: off

  a_owed_bound: assert property (int'(owed_reg) <= DEPTH);
  a_no_credit_before_sweep: assert property (!sweep_done |=> !crd);
  a_credit_next_cycle: assert property (sweep_done && (flit_in || owed_reg != 0) |=> crd);

  // Every flit spends a credit returned earlier, so the agent never overruns the buffer.
  a_flit_has_credit: assert property (flit_in |-> int'(owed_reg) < DEPTH);

  // verilog_format: on

endmodule

// Data slots and beat pairing
module chx_snoop_slots_sva #(
    parameter TRK_W = 6
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     fenced,
    input logic                     held_valid_reg,
    input logic [        TRK_W-1:0] slot,
    input logic                     beat,
    input logic                     slot_clr_valid,
    input logic [        TRK_W-1:0] slot_clr_trk,
    input logic                     slot_wr_valid,
    input logic                     from_snoop,
    input logic                     from_requester,
    input logic                     snoop_lands,
    input logic [    `CHX_BE_W-1:0] take,
    input logic [`CHX_DB_WORDS-1:0] merge,
    input logic [    `CHX_BE_W-1:0] be,
    input logic [    `CHX_BE_W-1:0] requester_half,
    input logic [    `CHX_BE_W-1:0] held_half,
    input logic                     merge_hold,
    input logic                     dbw_valid,
    input logic [    `CHX_BE_W-1:0] dbw_take,
    input logic [`CHX_DB_WORDS-1:0] dbw_merge
);

  localparam int WordBytes = `CHX_BE_W / `CHX_DB_WORDS;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || fenced);

  // R3: writes per beat since the tracker's last clear, which is one use of its line
  int writes[1 << TRK_W][2];
  int writes_now;

  assign writes_now = writes[slot][beat];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int trk = 0; trk < (1 << TRK_W); trk++) writes[trk] <= '{0, 0};
    end else begin
      if (slot_clr_valid) writes[slot_clr_trk] <= '{0, 0};
      if (take != 0) writes[slot][beat] <= writes_now + 1;
    end
  end

  // verilog_format: off

  a_verdict_on_beat: assert property (slot_wr_valid |-> held_valid_reg);
  a_requester_wins: assert property (from_snoop |-> (take & requester_half) == 0);
  a_requester_lands: assert property (from_requester |-> take == be);
  a_snoop_once: assert property (from_snoop && !snoop_lands |-> take == 0);
  a_unmatched_dropped: assert property (!(from_snoop || from_requester) |-> take == 0);
  a_two_writes: assert property (take != 0 |-> writes_now < 2);
  a_first_write_plain: assert property (take != 0 && writes_now == 0 |-> merge == 0);

  // the command is the registered verdict, and a merge word always takes some bytes
  a_command: assert property (##1 dbw_valid == ($past(take) != 0)
                              && (!dbw_valid || dbw_take == $past(take)));
  a_merge_only_valid: assert property (!dbw_valid |-> dbw_merge == 0);
  a_merge_hold: assert property (merge != 0 |-> merge_hold);
  for (genvar word = 0; word < `CHX_DB_WORDS; word++) begin : g_word
    a_merge_takes: assert property (dbw_merge[word] |-> dbw_take[word*WordBytes+:WordBytes] != 0);
    a_merge_keeps: assert property (merge[word] |->
        (held_half[word*WordBytes+:WordBytes] & ~take[word*WordBytes+:WordBytes]) != 0);
  end

  // verilog_format: on

endmodule

// Inside a slice, chx_slice_fence_sva forces fenced high once the slice is fenced
bind chx_snoop chx_snoop_sva #(
    .TRK_W(TRK_W)
) u_snoop_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .fenced        (1'b0),
    .d_snp_valid   (d_snp_valid),
    .d_snp_flit    (d_snp_flit),
    .m_snp_valid   (m_snp_valid),
    .m_snp_flit    (m_snp_flit),
    .m_snp_crd     (m_snp_crd),
    .snp_crd_reg   (snp_crd_reg),
    .snp_send      (snp_send),
    .send_held     (send_held),
    .iss_snp_rsv   (iss_snp_rsv),
    .rsv_pipe_reg  (rsv_pipe_reg),
    .snp_room      (snp_room),
    .snp_age_hold  (snp_age_hold),
    .held_valid_reg(held_valid_reg),
    .held_age_reg  (held_age_reg),
    .trk_snp_ready (trk_snp_ready),
    .trk_rsp_valid (trk_rsp_valid),
    .trk_rsp_ready (trk_rsp_ready),
    .trk_rsp_flit  (trk_rsp_flit),
    .ing_rsp_valid (ing_rsp_valid),
    .ing_rsp_ready (ing_rsp_ready),
    .ing_rsp_flit  (ing_rsp_flit),
    .m_rsp_valid   (m_rsp_valid),
    .m_rsp_flit    (m_rsp_flit),
    .m_rsp_crd     (m_rsp_crd),
    .rsp_crd_reg   (rsp_crd_reg),
    .rdf_valid     (rdf_valid),
    .rdf_pop       (rdf_pop),
    .rdf_beat      (rdf_beat),
    .rdf_rdq       (rdf_rdq),
    .m_dat_valid   (m_dat_valid),
    .m_dat_flit    (m_dat_flit),
    .m_dat_crd     (m_dat_crd),
    .dat_crd_reg   (dat_crd_reg),
    .ev_cdat_valid (ev_cdat_valid),
    .ev_cdat_rdq   (ev_cdat_rdq),
    .s_rsp_valid   (s_rsp_valid),
    .ev_rsp_valid  (ev_rsp_valid)
);

bind chx_snoop_credit chx_snoop_credit_sva #(
    .DEPTH(DEPTH)
) u_credit_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .fenced    (1'b0),
    .sweep_done(sweep_done),
    .flit_in   (flit_in),
    .crd       (crd),
    .owed_reg  (owed_reg)
);

bind chx_snoop_slots chx_snoop_slots_sva #(
    .TRK_W(TRK_W)
) u_slots_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .fenced        (1'b0),
    .held_valid_reg(held_valid_reg),
    .slot          (slot),
    .beat          (beat),
    .slot_clr_valid(slot_clr_valid),
    .slot_clr_trk  (slot_clr_trk),
    .slot_wr_valid (slot_wr_valid),
    .from_snoop    (from_snoop),
    .from_requester(from_requester),
    .snoop_lands   (snoop_lands),
    .take          (take),
    .merge         (merge),
    .be            (be),
    .requester_half(requester_half),
    .held_half     (held_half),
    .merge_hold    (merge_hold),
    .dbw_valid     (dbw_valid),
    .dbw_take      (dbw_take),
    .dbw_merge     (dbw_merge)
);
