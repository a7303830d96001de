// Bound checker for chx_tracker

`include "chx_defines.vh"

module chx_tracker_sva #(
    parameter NUM_TRK = `CHX_NUM_TRK,
    parameter TRK_W   = 6,
    parameter SET_W   = `CHX_SET_W,
    parameter RDQ_W   = `CHX_RDQ_W
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   fenced,
    input logic                                   iss_valid,
    input logic [                `CHX_PASS_W-1:0] iss_kind,
    input logic [                      TRK_W-1:0] iss_trk,
    input logic [                        TRK_W:0] trk_free_count,
    input logic [                      TRK_W-1:0] trk_alloc_idx,
    input logic                                   rpl_valid,
    input logic [                      TRK_W-1:0] rpl_trk,
    input logic                                   rpl_take,
    input logic                                   d_look_valid,
    input logic                                   ev_avail,
    input logic [                      TRK_W-1:0] ev_idx,
    input logic                                   d_valid,
    input logic [                      TRK_W-1:0] d_trk,
    input logic [                 `CHX_ACT_W-1:0] d_action,
    input logic [                      TRK_W-1:0] d_tail,
    input logic                                   d_ev_valid,
    input logic [                      TRK_W-1:0] d_ev_trk,
    input logic [                `CHX_LINE_W-1:0] d_ev_line,
    input logic                                   trk_snp_valid,
    input logic [                 `CHX_SNP_W-1:0] trk_snp_flit,
    input logic                                   trk_snp_ready,
    input logic                                   trk_rsp_valid,
    input logic [                 `CHX_RSP_W-1:0] trk_rsp_flit,
    input logic                                   trk_rsp_ready,
    input logic                                   trk_rd_valid,
    input logic [                      TRK_W-1:0] trk_rd_trk,
    input logic [                  `CHX_MV_W-1:0] trk_rd_rec,
    input logic                                   trk_rd_ready,
    input logic                                   trk_wr_valid,
    input logic [                      TRK_W-1:0] trk_wr_trk,
    input logic [                `CHX_LINE_W-1:0] trk_wr_line,
    input logic                                   trk_wr_ready,
    input logic [                            1:0] ev_rsp_valid,
    input logic [             2*`CHX_TXNID_W-1:0] ev_rsp_hid,
    input logic [             2*`CHX_AGENT_W-1:0] rsp_agent,
    input logic                                   beat_valid,
    input logic [                      TRK_W-1:0] beat_slot,
    input logic [               `CHX_AGENT_W-1:0] beat_agent,
    input logic [                    NUM_TRK-1:0] dat_taken,
    input logic                                   slot_wr_valid,
    input logic [        NUM_TRK*`CHX_PRES_W-1:0] pend_reg,
    input logic [        NUM_TRK*`CHX_PRES_W-1:0] open_reg,
    input logic                                   rd_move_valid,
    input logic [                      TRK_W-1:0] rd_move_trk,
    input logic                                   rdq_end_valid,
    input logic [                      RDQ_W-1:0] rdq_end_idx,
    input logic [                    NUM_TRK-1:0] moved_reg,
    input logic [                    NUM_TRK-1:0] read_wait_reg,
    input logic [                    NUM_TRK-1:0] ack_reg,
    input logic [              NUM_TRK*RDQ_W-1:0] rdq_idx_reg,
    input logic                                   ev_wrq_valid,
    input logic [                      TRK_W-1:0] ev_wrq_trk,
    input logic                                   rel_valid,
    input logic [                      TRK_W-1:0] rel_trk,
    input logic [                    NUM_TRK-1:0] free_reg,
    input logic [                    NUM_TRK-1:0] cam_reg,
    input logic [                    NUM_TRK-1:0] tail_reg,
    input logic [                    NUM_TRK-1:0] chain_wait_reg,
    input logic [                    NUM_TRK-1:0] write_wait_reg,
    input logic [                    NUM_TRK-1:0] replay_reg,
    input logic [                    NUM_TRK-1:0] run_reg,
    input logic [                    NUM_TRK-1:0] cdat_reg,
    input logic [                    NUM_TRK-1:0] wrq_reg,
    input logic [                    NUM_TRK-1:0] clear_reg,
    input logic [                    NUM_TRK-1:0] cam_match,
    input logic [         NUM_TRK*`CHX_REQ_W-1:0] req_reg,
    input logic                                   ev_proto_err_valid,
    input logic                                   ev_proto_err_more,
    input logic [                `CHX_PERR_W-1:0] ev_proto_err_reason,
    input logic [               `CHX_PCHAN_W-1:0] ev_proto_err_chan,
    input logic                                   act_run,
    input logic                                   d_excl_read,
    input logic [               `CHX_AGENT_W-1:0] d_req_agent,
    input logic [                `CHX_LINE_W-1:0] d_req_line,
    input logic [            `CHX_NUM_AGENTS-1:0] mon_valid,
    input logic [`CHX_NUM_AGENTS*`CHX_LINE_W-1:0] mon_line,
    input logic [                    NUM_TRK-1:0] park_reg,
    input logic [       NUM_TRK*`CHX_CLASS_W-1:0] class_reg,
    input logic                                   d_park,
    input logic                                   reb_start,
    input logic                                   reb_clear,
    input logic                                   reb_ready,
    input logic                                   reb_end,
    input logic                                   rebuild_cleared_reg,
    input logic [                      SET_W-1:0] rebuild_set
);

  localparam integer REBUILD = NUM_TRK - 1;
  localparam SET_LSB = `CHX_LINE_W - `CHX_TAG_W - `CHX_SET_W;

  logic                  iss_alloc;
  logic [   NUM_TRK-1:0] evict_line_hit;
  // verilator lint_off UNUSEDSIGNAL
  logic [`CHX_REQ_W-1:0] entry_req;
  // verilator lint_on UNUSEDSIGNAL

  assign iss_alloc = iss_valid && iss_kind == `CHX_PASS_NEW;

  always_comb begin
    for (int i = 0; i < NUM_TRK; i++) begin
      entry_req = req_reg[i*`CHX_REQ_W+:`CHX_REQ_W];
      evict_line_hit[i] = cam_reg[i] && entry_req[`CHX_REQ_ADDR] == d_ev_line;
    end
  end

  // pool
  a_alloc_lowest_free :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
        iss_alloc |-> iss_trk == trk_alloc_idx && free_reg[iss_trk] && trk_free_count != 0);

  // the rebuild tracker counts as free while it runs
  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) trk_free_count == $countones(
      free_reg
  ) + (TRK_W + 1)'(!free_reg[REBUILD]));

  a_evict_entry :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
        d_ev_valid |-> ev_avail && d_ev_trk == ev_idx);

  a_evict_not_alloc :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
        ev_avail |-> ev_idx != trk_alloc_idx && free_reg[ev_idx]);

  a_live_not_free :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
        ((run_reg | cam_reg | replay_reg | chain_wait_reg | write_wait_reg | read_wait_reg |
          park_reg | moved_reg) & free_reg) == '0);

  a_release_frees :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) rel_valid |-> free_reg[rel_trk]);

  // replay vector
  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
        rpl_take |-> rpl_valid && iss_valid && iss_kind == `CHX_PASS_REPLAY && iss_trk == rpl_trk);

  a_replay_not_waiting :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
        (replay_reg & (chain_wait_reg | write_wait_reg | read_wait_reg | run_reg)) == '0);

  // a waiting entry waits for one thing only
  a_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
        (chain_wait_reg & write_wait_reg) == '0 && (chain_wait_reg & read_wait_reg) == '0 &&
        (write_wait_reg & read_wait_reg) == '0);

  // set rebuild
  a_rebuild_entry_own :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
        !(iss_alloc && iss_trk == TRK_W'(REBUILD)) && !(d_ev_valid && d_ev_trk == TRK_W'(REBUILD)));

  a_rebuild_entry_class :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
        !free_reg[REBUILD] |->
        class_reg[REBUILD*`CHX_CLASS_W+:`CHX_CLASS_W] == `CHX_CLASS_SCRUB);

  a_rebuild_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) reb_start |-> free_reg[REBUILD]);

  a_rebuild_clear_ready :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) reb_clear |-> reb_ready);

  a_rebuild_end_cleared :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) reb_end |-> rebuild_cleared_reg);

  // A parked entry holds no line and waits for nothing but the end of the rebuild.
  a_park_unheld :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
        (park_reg & (cam_reg | tail_reg | chain_wait_reg | write_wait_reg | read_wait_reg |
                     replay_reg | run_reg)) == '0);

  a_park_only_in_rebuild :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
        (d_valid && d_park) || park_reg != '0 |-> !free_reg[REBUILD]);

  // While the set is rebuilt, no general request of the set is decided on the row.
  a_rebuild_set_parked :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
        !free_reg[REBUILD] && d_valid && !d_park && d_action != `CHX_ACT_NONE &&
        d_action != `CHX_ACT_ERROR &&
        class_reg[d_trk*`CHX_CLASS_W+:`CHX_CLASS_W] == `CHX_CLASS_GENERAL |->
        d_req_line[SET_LSB+:SET_W] != rebuild_set);

  // stage D
  a_decision_live :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
        d_valid && d_action != `CHX_ACT_NONE |-> !free_reg[d_trk] && !chain_wait_reg[d_trk] &&
        !run_reg[d_trk] && !replay_reg[d_trk]);

  a_chain_behind_tail :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
        d_valid && d_action == `CHX_ACT_CHAIN |-> cam_reg[d_tail] && tail_reg[d_tail] &&
        d_tail != d_trk);

  a_one_tail_per_line :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) d_look_valid |-> $countones(
      cam_match & tail_reg
  ) <= 1);

  a_evict_line_unheld :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) d_ev_valid |-> evict_line_hit == '0);

  // the move to the read queue
  a_move_expected :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
        rd_move_valid |-> cdat_reg[rd_move_trk] || (act_run && d_trk == rd_move_trk));

  a_move_hands_over :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
        (moved_reg & (cdat_reg | ack_reg)) == '0);

  a_move_before_release :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
        rd_move_valid |=> !rel_valid || rel_trk != $past(
      rd_move_trk
  ));

  // A queued read that ends is no longer recorded by any entry in the next cycle.
  for (genvar q = 0; q < NUM_TRK; q++) begin : g_read_wait
    a_read_wait_ends :
    assert property (@(posedge clk) disable iff (!rst_n || fenced)
          rdq_end_valid && rdq_idx_reg[q*RDQ_W+:RDQ_W] == rdq_end_idx |=>
          !((read_wait_reg[q] || moved_reg[q]) &&
            rdq_idx_reg[q*RDQ_W+:RDQ_W] == $past(
        rdq_end_idx
    )));
  end

  // events

  a_wrq_expected :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) ev_wrq_valid |-> wrq_reg[ev_wrq_trk]);

  a_slot_cleared_before_data :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) (dat_taken & clear_reg) == '0);

  // matching by sender
  a_beat_one_transfer :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) $countones(
      dat_taken
  ) <= 1 && (dat_taken & ~run_reg) == '0 &&
      (dat_taken == '0 || (beat_valid && dat_taken[beat_slot])));

  a_slot_write_matched :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) slot_wr_valid |-> dat_taken != '0);

  for (genvar g = 0; g < NUM_TRK; g++) begin : g_answers
    localparam P = `CHX_PRES_W;
    wire  [P-1:0] pend = pend_reg[g*P+:P];
    wire  [P-1:0] open = open_reg[g*P+:P];
    logic [P-1:0] senders;

    always_comb begin
      senders = '0;
      for (int lane = 0; lane < 2; lane++) begin
        if (ev_rsp_valid[lane] && ev_rsp_hid[lane*`CHX_TXNID_W+:`CHX_TXNID_W] ==
            `CHX_TXNID_W'(g) && !rsp_agent[(lane+1)*`CHX_AGENT_W-1])
          senders[rsp_agent[lane*`CHX_AGENT_W+:3]] = 1'b1;
      end
      if (beat_valid && beat_slot == TRK_W'(g) && !beat_agent[`CHX_AGENT_W-1])
        senders[beat_agent[2:0]] = 1'b1;
    end

    // last cycle's view, kept here because $past inside this loop is not reliable in Verilator
    logic         run_last;
    logic [P-1:0] pend_last;
    logic [P-1:0] open_last;
    logic [P-1:0] senders_last;

    always @(posedge clk) begin
      run_last     <= run_reg[g];
      pend_last    <= pend;
      open_last    <= open;
      senders_last <= senders;
    end

    // An answer is counted only from an agent that owed one and sent a flit to this entry. A
    // running entry loads a new phase only once every answer is in, so a pending bit that falls
    // while the entry runs was answered.
    a_answer_from_pending :
    assert property (@(posedge clk) disable iff (!rst_n || fenced)
          run_last && run_reg[g] |-> (pend_last & ~pend & ~senders_last) == '0 &&
          (open_last & ~open & ~senders_last) == '0);

    a_open_from_pending :
    assert property (@(posedge clk) disable iff (!rst_n || fenced)
          run_last && run_reg[g] |-> (open & ~open_last & ~pend_last) == '0);

    a_pending_or_open :
    assert property (@(posedge clk) disable iff (!rst_n || fenced)
          (pend & open) == '0 && (run_reg[g] || (pend == '0 && open == '0)));
  end

  wire [`CHX_TXNID_W-1:0] hid0 = ev_rsp_hid[0+:`CHX_TXNID_W];
  wire [`CHX_TXNID_W-1:0] hid1 = ev_rsp_hid[`CHX_TXNID_W+:`CHX_TXNID_W];

  a_slot_cleared_before_rsp :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      (ev_rsp_valid[0] && hid0 < NUM_TRK && run_reg[hid0[TRK_W-1:0]] |->
          !clear_reg[hid0[TRK_W-1:0]]) and
      (ev_rsp_valid[1] && hid1 < NUM_TRK && run_reg[hid1[TRK_W-1:0]] |->
          !clear_reg[hid1[TRK_W-1:0]]));

  // action port handshakes
  a_snp_hold :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
        trk_snp_valid && !trk_snp_ready |=> trk_snp_valid && $stable(
      trk_snp_flit
  ));

  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
        trk_rsp_valid && !trk_rsp_ready |=> trk_rsp_valid && $stable(
      trk_rsp_flit
  ));

  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
        trk_rd_valid && !trk_rd_ready |=> trk_rd_valid && $stable(
      {trk_rd_trk, trk_rd_rec}
  ));

  a_wr_hold :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
        trk_wr_valid && !trk_wr_ready |=> trk_wr_valid && $stable(
      {trk_wr_trk, trk_wr_line}
  ));

  a_snp_targets :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
        trk_snp_valid |-> trk_snp_flit[`CHX_SNP_TGTVEC] != '0);

  // protocol error reports
  a_proto_err_more :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) ev_proto_err_more |-> ev_proto_err_valid);

  a_proto_err_fields :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
        ev_proto_err_valid |-> ev_proto_err_reason <= `CHX_PERR_UNMATCHED &&
        ev_proto_err_chan <= `CHX_PCHAN_DAT);

  // exclusive monitors
  a_excl_read_sets :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
        act_run && d_excl_read && d_req_agent < `CHX_NUM_AGENTS |=>
        mon_valid[$past(
      d_req_agent
  )] && mon_line[$past(
      d_req_agent
  )*`CHX_LINE_W+:`CHX_LINE_W] == $past(
      d_req_line
  ));

  a_rsp_dbid :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
        trk_rsp_valid |-> trk_rsp_flit[`CHX_RSP_DBID] < NUM_TRK);

endmodule

bind chx_tracker chx_tracker_sva #(
    .NUM_TRK(NUM_TRK),
    .TRK_W  (TRK_W),
    .SET_W  (SET_W),
    .RDQ_W  (RDQ_W)
) u_tracker_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .fenced             (1'b0),
    .iss_valid          (iss_valid),
    .iss_kind           (iss_kind),
    .iss_trk            (iss_trk),
    .trk_free_count     (trk_free_count),
    .trk_alloc_idx      (trk_alloc_idx),
    .rpl_valid          (rpl_valid),
    .rpl_trk            (rpl_trk),
    .rpl_take           (rpl_take),
    .d_look_valid       (d_look_valid),
    .ev_avail           (ev_avail),
    .ev_idx             (ev_idx),
    .d_valid            (d_valid),
    .d_trk              (d_trk),
    .d_action           (d_action),
    .d_tail             (d_tail),
    .d_ev_valid         (d_ev_valid),
    .d_ev_trk           (d_ev_trk),
    .d_ev_line          (d_ev_line),
    .trk_snp_valid      (trk_snp_valid),
    .trk_snp_flit       (trk_snp_flit),
    .trk_snp_ready      (trk_snp_ready),
    .trk_rsp_valid      (trk_rsp_valid),
    .trk_rsp_flit       (trk_rsp_flit),
    .trk_rsp_ready      (trk_rsp_ready),
    .trk_rd_valid       (trk_rd_valid),
    .trk_rd_trk         (trk_rd_trk),
    .trk_rd_rec         (trk_rd_rec),
    .trk_rd_ready       (trk_rd_ready),
    .trk_wr_valid       (trk_wr_valid),
    .trk_wr_trk         (trk_wr_trk),
    .trk_wr_line        (trk_wr_line),
    .trk_wr_ready       (trk_wr_ready),
    .ev_rsp_valid       (ev_rsp_valid),
    .ev_rsp_hid         (ev_rsp_hid),
    .rsp_agent          (rsp_agent),
    .beat_valid         (beat_valid),
    .beat_slot          (beat_slot),
    .beat_agent         (beat_agent),
    .dat_taken          (dat_taken),
    .slot_wr_valid      (slot_wr_valid),
    .pend_reg           (u_match.pend_reg),
    .open_reg           (u_match.open_reg),
    .rd_move_valid      (rd_move_valid),
    .rd_move_trk        (rd_move_trk),
    .rdq_end_valid      (rdq_end_valid),
    .rdq_end_idx        (rdq_end_idx),
    .moved_reg          (moved_reg),
    .read_wait_reg      (read_wait_reg),
    .ack_reg            (ack_reg),
    .rdq_idx_reg        (rdq_idx_reg),
    .ev_wrq_valid       (ev_wrq_valid),
    .ev_wrq_trk         (ev_wrq_trk),
    .rel_valid          (rel_valid),
    .rel_trk            (rel_trk),
    .free_reg           (free_reg),
    .cam_reg            (cam_reg),
    .tail_reg           (tail_reg),
    .chain_wait_reg     (chain_wait_reg),
    .write_wait_reg     (write_wait_reg),
    .replay_reg         (replay_reg),
    .run_reg            (run_reg),
    .cdat_reg           (cdat_reg),
    .wrq_reg            (wrq_reg),
    .clear_reg          (clear_reg),
    .cam_match          (u_look.cam_match),
    .req_reg            (req_reg),
    .ev_proto_err_valid (ev_proto_err_valid),
    .ev_proto_err_more  (ev_proto_err_more),
    .ev_proto_err_reason(ev_proto_err_reason),
    .ev_proto_err_chan  (ev_proto_err_chan),
    .act_run            (act_run),
    .d_excl_read        (u_look.d_excl_read),
    .d_req_agent        (u_look.d_req[`CHX_REQ_SRCID]),
    .d_req_line         (u_look.d_req[`CHX_REQ_ADDR]),
    .mon_valid          (u_look.mon_valid),
    .mon_line           (u_look.mon_line),
    .park_reg           (park_reg),
    .class_reg          (class_reg),
    .d_park             (d_park),
    .reb_start          (reb_start),
    .reb_clear          (reb_clear),
    .reb_ready          (reb_ready),
    .reb_end            (reb_end),
    .rebuild_cleared_reg(rebuild_cleared_reg),
    .rebuild_set        (rebuild_set)
);
