// Bound checker for chx_ingress

`include "chx_defines.vh"

module chx_ingress_sva #(
    parameter SLICE_ID           = 0,
    parameter TRK_W              = 6,
    parameter NUM_SETS           = `CHX_NUM_SETS,
    parameter SET_W              = `CHX_SET_W,
    parameter REQ_DEPTH          = `CHX_REQ_DEPTH,
    parameter DATA_ROWS          = 1 << `CHX_DBL_W,
    parameter DUE                = 32,
    // s_req credits that the fabric keeps back from general first sends, and from all first sends
    parameter GENERAL_RESERVE    = 2,
    parameter FIRST_SEND_RESERVE = 1
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           fenced,
    input logic                           s_req_valid,
    input logic [         `CHX_REQ_W-1:0] s_req_flit,
    input logic                           s_req_crd,
    input logic                           iss_valid,
    input logic [        `CHX_PASS_W-1:0] iss_kind,
    input logic [              TRK_W-1:0] iss_trk,
    input logic [         `CHX_REQ_W-1:0] iss_req,
    input logic                           ram_rd_en,
    input logic [        `CHX_BANK_W-1:0] ram_rd_bank,
    input logic [       `CHX_INDEX_W-1:0] ram_rd_index,
    input logic [                TRK_W:0] trk_free_count,
    input logic [              TRK_W-1:0] trk_alloc_idx,
    input logic                           rpl_valid,
    input logic [              TRK_W-1:0] rpl_trk,
    input logic                           rpl_take,
    input logic                           ing_rsp_valid,
    input logic [         `CHX_RSP_W-1:0] ing_rsp_flit,
    input logic                           ing_rsp_ready,
    input logic                           snp_room,
    input logic                           snp_room_early,
    input logic                           snp_room_two,
    input logic                           snp_age_hold,
    input logic                           rd_room,
    input logic                           rd_room_early,
    input logic                           rd_room_two,
    input logic                           rd_age_hold,
    input logic                           iss_snp_rsv,
    input logic                           iss_rd_rsv,
    input logic                           scrub_req,
    input logic                           scrub_take,
    input logic                           acc_valid,
    input logic [              TRK_W-1:0] acc_trk,
    input logic                           sweep_done,
    input logic [          REQ_DEPTH-1:0] buf_valid_reg,
    input logic [$clog2(REQ_DEPTH+1)-1:0] crd_owed_reg,
    input logic                           new_go,
    input logic                           retry_go,
    input logic                           pick_promise,
    input logic [         `CHX_REQ_W-1:0] pick_req,
    input logic [  $clog2(REQ_DEPTH)-1:0] retry_entry,
    input logic [         `CHX_REQ_W-1:0] buf_req_reg      [REQ_DEPTH],
    input logic [          REQ_DEPTH-1:0] uses_promise,
    input logic [          REQ_DEPTH-1:0] admit,
    input logic [              TRK_W+1:0] avail,
    input logic                           grant_fire,
    input logic                           grant_class,
    input logic [              TRK_W+1:0] promised_total,
    input logic                           ev_room,
    input logic [                    2:0] rsp_count_reg,
    input logic [          REQ_DEPTH-1:0] held_reg,
    input logic [          REQ_DEPTH-1:0] hold,
    input logic [  $clog2(REQ_DEPTH)-1:0] pick_entry,
    input int                             retry_limit,
    input logic [          REQ_DEPTH-1:0] older_held,
    input logic [          REQ_DEPTH-1:0] issue_base,
    input logic [          REQ_DEPTH-1:0] needs_snoop,
    input logic [          REQ_DEPTH-1:0] needs_read,
    input logic [          REQ_DEPTH-1:0] refuse,
    input logic [          REQ_DEPTH-1:0] buf_copyback,
    input logic [              TRK_W+1:0] promised_general,
    input logic [              TRK_W+1:0] promised_copyback,
    input logic                           scrub_first,
    input logic                           scrub_waited,
    input logic [          REQ_DEPTH-1:0] candidate,
    input logic [          REQ_DEPTH-1:0] due,
    input logic [          REQ_DEPTH-1:0] urgent_entry,
    input logic                           urgent_promise,
    input logic                           grant_hold,
    input logic                           copyback_due
);

  localparam SET_LSB = `CHX_LINE_W - `CHX_TAG_W - `CHX_SET_W;
  localparam SOURCES = 1 << `CHX_AGENT_W;

  logic [SET_W-1:0] iss_set;
  logic             request_pass;
  logic [      3:0] since_reset;
  logic             settled;

  assign iss_set = iss_req[`CHX_REQ_ADDR] >> SET_LSB;

  // the urgent request issues
  logic urgent_picked;

  assign urgent_picked = new_go && urgent_entry[pick_entry];
  assign request_pass = iss_valid && (iss_kind == `CHX_PASS_NEW || iss_kind == `CHX_PASS_REPLAY);
  assign settled = since_reset >= 4'd8;

  always_ff @(posedge clk) begin
    if (!rst_n) since_reset <= '0;
    else if (!settled) since_reset <= since_reset + 1'b1;
  end

  // stage I and the RAM read
  a_read_with_issue :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) ram_rd_en == iss_valid);

  a_read_address :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      iss_valid |-> {ram_rd_index, ram_rd_bank} == iss_set);

  a_bank_ring :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) settled && iss_valid && $past(
      iss_valid, 7
  ) |-> ram_rd_bank != $past(
      ram_rd_bank, 7
  ));

  a_same_set :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) settled && iss_valid && $past(
      iss_valid
  ) |-> iss_set != $past(
      iss_set
  ));

  a_new_takes_alloc :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      iss_valid && iss_kind == `CHX_PASS_NEW |-> iss_trk == trk_alloc_idx);

  // scrub steps take only slots that nothing else wants
  a_scrub_take :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      scrub_take == (iss_valid && iss_kind == `CHX_PASS_SCRUB));

  a_scrub_asked :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) scrub_take |-> scrub_req && sweep_done);

  a_scrub_idle_slot :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      scrub_take |-> !rpl_take && !new_go);

  // a scrub step that has waited long enough goes ahead of new requests, the urgent one excepted
  a_scrub_waited :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      sweep_done && scrub_first && !rpl_take && !urgent_picked |-> scrub_take);

  // sweep: a pass for every set, then nothing until the line-data buffer's rows are swept too
  localparam int SWEEP_CYCLES = NUM_SETS > DATA_ROWS ? NUM_SETS : DATA_ROWS;
  int sweep_cycle;

  always_ff @(posedge clk) begin
    if (!rst_n) sweep_cycle <= 0;
    else if (!sweep_done) sweep_cycle <= sweep_cycle + 1;
  end

  a_sweep_every_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      !sweep_done && sweep_cycle < NUM_SETS |-> iss_valid && iss_kind == `CHX_PASS_SWEEP);

  a_sweep_row_wait :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      !sweep_done && sweep_cycle >= NUM_SETS |-> !iss_valid);

  a_sweep_length :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      sweep_done == (sweep_cycle == SWEEP_CYCLES));

  a_sweep_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) sweep_done |=> sweep_done);

  a_no_credit_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) !sweep_done |-> !s_req_crd);

  // replays and holds
  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      rpl_take |-> rpl_valid && iss_valid && iss_kind == `CHX_PASS_REPLAY && iss_trk == rpl_trk);

  a_replay_first :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      iss_valid && iss_kind == `CHX_PASS_NEW |-> !rpl_take);

  // reservations for the first snoop and the first read
  logic [`CHX_REQ_OP_W-1:0] iss_opcode;
  logic                     iss_may_snoop;
  logic                     iss_may_read;

  assign iss_opcode = iss_req[`CHX_REQ_OPCODE];
  assign iss_may_read = iss_opcode inside {`CHX_OP_READ_SHARED, `CHX_OP_READ_UNIQUE,
                                           `CHX_OP_CLEAN_UNIQUE, `CHX_OP_READ_ONCE};
  assign iss_may_snoop = iss_may_read || iss_opcode == `CHX_OP_WRITE_UNIQUE;

  // a request that ends in Comp FAULT at once reserves nothing and is never retried
  function automatic logic well_formed(logic [`CHX_REQ_W-1:0] req);
    logic [ `CHX_AGENT_W-1:0] agent = req[`CHX_REQ_SRCID];
    logic [`CHX_REQ_OP_W-1:0] opcode = req[`CHX_REQ_OPCODE];
    logic [  `CHX_LINE_W-1:0] line = req[`CHX_REQ_ADDR];
    if (line[`CHX_LINE_SLICE] != SLICE_ID[1:0]) return 0;
    if (agent < `CHX_NUM_CLUSTERS)
      return opcode inside {`CHX_OP_READ_SHARED, `CHX_OP_READ_UNIQUE, `CHX_OP_CLEAN_UNIQUE,
                            `CHX_OP_WRITE_BACK, `CHX_OP_EVICT};
    if (agent < `CHX_NUM_AGENTS) return opcode inside {`CHX_OP_READ_ONCE, `CHX_OP_WRITE_UNIQUE};
    return 0;
  endfunction

  a_snoop_reserved :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      iss_snp_rsv == (request_pass && well_formed(
      iss_req
  ) && iss_may_snoop));

  a_read_reserved :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      iss_rd_rsv == (request_pass && well_formed(
      iss_req
  ) && iss_may_read));

  a_snoop_room :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      iss_snp_rsv |-> snp_room && !snp_age_hold);

  a_read_room :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) iss_rd_rsv |-> rd_room && !rd_age_hold);

  // With no read ID or read-queue entry to reserve, a read-class head is skipped and another
  // agent's head that needs none issues, unless a replay takes the slot
  logic [REQ_DEPTH-1:0] issue_without_read;

  assign issue_without_read = issue_base & ~needs_read &
      ~(needs_snoop & {REQ_DEPTH{!(snp_room && !snp_age_hold)}});

  a_read_head_skipped :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      !(rd_room && !rd_age_hold) && !rpl_take && (|issue_without_read) |-> new_go);

  // RetryAck and PCrdGrant queue
  a_rsp_room :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      32'(rsp_count_reg) + 32'(retry_go) + 32'(grant_fire) <= 4);

  a_rsp_valid_count :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) ing_rsp_valid == (rsp_count_reg != 3'd0));

  a_acceptance :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) settled |-> acc_valid == $past(
      request_pass
  ));

  a_acceptance_trk :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) acc_valid |-> acc_trk == $past(
      iss_trk
  ));

  // RetryAck and PCrdGrant handshake
  a_rsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      ing_rsp_valid && !ing_rsp_ready |=> ing_rsp_valid && $stable(
      ing_rsp_flit
  ));

  // a resend that holds a grant of its own class is never retried
  logic [`CHX_TXNID_W:0] granted        [SOURCES][2];
  logic                  pick_copyback;
  logic                  pick_granted;
  logic [`CHX_REQ_W-1:0] retry_req;
  logic                  retry_copyback;
  logic                  retry_granted;

  assign pick_copyback = pick_req[`CHX_REQ_OPCODE] ==
      `CHX_OP_WRITE_BACK
      || pick_req[`CHX_REQ_OPCODE] == `CHX_OP_EVICT;
  assign pick_granted = !pick_req[`CHX_REQ_ALLOWRETRY]
                     && pick_req[`CHX_REQ_PCRDTYPE] == {1'b0, pick_copyback}
                     && granted[pick_req[`CHX_REQ_SRCID]][pick_copyback] != 0;
  assign retry_req = buf_req_reg[retry_entry];
  assign retry_copyback = retry_req[`CHX_REQ_OPCODE] ==
      `CHX_OP_WRITE_BACK
      || retry_req[`CHX_REQ_OPCODE] == `CHX_OP_EVICT;
  assign retry_granted = !retry_req[`CHX_REQ_ALLOWRETRY]
                      && retry_req[`CHX_REQ_PCRDTYPE] == {1'b0, retry_copyback}
                      && granted[retry_req[`CHX_REQ_SRCID]][retry_copyback] != 0;

  logic [`CHX_CLASS_W-1:0] rsp_class;
  logic                    grant_seen;

  assign rsp_class = ing_rsp_flit[`CHX_RSP_PCRDTYPE];
  assign grant_seen = ing_rsp_valid && ing_rsp_ready
                   && ing_rsp_flit[`CHX_RSP_OPCODE] == `CHX_RSP_PCRD_GRANT;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      foreach (granted[source, klass]) granted[source][klass] <= '0;
    end else begin
      foreach (granted[source, klass]) begin
        granted[source][klass] <= granted[source][klass]
            + (grant_seen && ing_rsp_flit[`CHX_RSP_AGENT] == source && rsp_class[0] == klass)
            - (new_go && pick_granted && pick_req[`CHX_REQ_SRCID] == source
               && pick_copyback == klass);
      end
    end
  end

  a_grant_honoured :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) retry_go |-> !retry_granted);

  a_retry_ack_first_send :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      retry_go |-> !uses_promise[retry_entry] && !admit[retry_entry] && well_formed(
      retry_req
  ));

  logic [TRK_W+1:0] avail_after;

  assign avail_after = avail - (TRK_W + 2)'(grant_fire);

  retry_bad_request :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) retry_go |-> well_formed(
      retry_req
  ));

  // promised trackers are never taken by anything else, evictions included
  grant_vs_eviction :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      int'(trk_free_count) >= int'(promised_total));

  a_eviction_room :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      ev_room == (int'(trk_free_count) - int'(promised_total) - int'(urgent_promise) >
  `CHX_RSV_SCRUB));

  // A copy-back is retried only when the copy-back room is used up, whatever the general
  // class owes, unless the general grant hold applies. The owed counts are kept here from the
  // RetryAcks and grants queued.
  int owed_model[2];
  int owed_after[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_model[0] <= 0;
      owed_model[1] <= 0;
    end else begin
      for (int klass = 0; klass < 2; klass++) begin
        owed_model[klass] <= owed_model[klass] + int'(retry_go && retry_copyback == klass[0])
                           - int'(grant_fire && grant_class == klass[0]);
      end
    end
  end

  always_comb begin
    for (int klass = 0; klass < 2; klass++) begin
      owed_after[klass] = owed_model[klass] - int'(grant_fire && grant_class == klass[0]);
    end
  end

  retry_class_independent :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      retry_go && retry_copyback && !grant_hold
      |-> int'(avail_after) - int'(urgent_promise) <= `CHX_RSV_EVICT + `CHX_RSV_SCRUB + owed_after[1]);

  a_retry_general_room :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      retry_go && !retry_copyback
      |-> int'(avail_after) <= `CHX_RSV_COPYBACK + `CHX_RSV_EVICT +
  `CHX_RSV_SCRUB
  + owed_after[0] + owed_after[1] + int'(urgent_promise));

  a_releases_differ :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      new_go && retry_go |-> pick_entry != retry_entry);

  // retries out (owed or promised) stay within four per class, and requests are held only there
  a_owed_bound :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      owed_model[0] <= retry_limit && owed_model[1] <= retry_limit);

  a_out_bound :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      owed_model[0] + owed_model[1] + int'(promised_total) <= 2 * retry_limit);

  // A head is held only when its class has the limit of retries out, or behind an older held
  // request of its own agent and class.
  int   out_model[2];
  logic hold_ok;

  assign out_model[0] = owed_model[0] + int'(promised_general);
  assign out_model[1] = owed_model[1] + int'(promised_copyback);

  always_comb begin
    hold_ok = 1'b1;
    for (int entry = 0; entry < REQ_DEPTH; entry++) begin
      if (hold[entry] && !older_held[entry] && out_model[buf_copyback[entry]] < retry_limit) begin
        hold_ok = 1'b0;
      end
    end
  end

  a_hold_only_at_bound :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) hold_ok);

  a_out_per_class :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      out_model[0] <= retry_limit && out_model[1] <= retry_limit);

  // an agent's held requests of one class leave oldest first, resends and Comp FAULT excepted
  a_held_oldest_issue :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      new_go && !uses_promise[pick_entry] && well_formed(
      pick_req
  ) |-> !older_held[pick_entry]);

  a_held_oldest_retry :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) retry_go |-> !older_held[retry_entry]);

  // Within a class every first send that is a candidate can be retried in exactly the same
  // cycles, so while one is refusable at most 11 RetryAcks of its class go to other agents.
  // Requests with a SRCID above 11 are not agents and are never retried.
  localparam int OTHER_AGENTS = `CHX_NUM_AGENTS - 1;

  int retry_turns[REQ_DEPTH];

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < REQ_DEPTH; entry++) begin
      if (!rst_n || !candidate[entry]) begin
        retry_turns[entry] <= 0;
      end else if (retry_go && refuse[entry] && int'(retry_entry) != entry
                   && retry_copyback == buf_copyback[entry]) begin
        retry_turns[entry] <= retry_turns[entry] + 1;
      end
    end
  end

  logic retry_turns_ok;

  always_comb begin
    retry_turns_ok = 1'b1;
    for (int entry = 0; entry < REQ_DEPTH; entry++) begin
      if (retry_turns[entry] > OTHER_AGENTS) retry_turns_ok = 1'b0;
    end
  end

  a_retry_turns :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) retry_turns_ok);

  // Urgent request. The checker keeps its own wait counts, margins and bank hold, from the
  // candidates, admission and rooms, and the design's urgent register only names the entry.
  localparam int URGENT_CYCLES = 12;
  localparam int DUE_CYCLES = REQ_DEPTH * URGENT_CYCLES;

  logic                   urgent_any;
  logic                   urgent_resend;
  logic                   urgent_snoop;
  logic                   urgent_read;
  logic                   urgent_early;
  logic                   urgent_new;
  logic [      SET_W-1:0] urgent_set;
  logic [`CHX_BANK_W-1:0] urgent_bank;
  logic [  REQ_DEPTH-1:0] issue_now;
  logic                   snoop_ok;
  logic                   read_ok;
  logic [ `CHX_REQ_W-1:0] urgent_req;
  logic [  REQ_DEPTH-1:0] urgent_last;

  always_comb begin
    urgent_req = '0;
    for (int entry = 0; entry < REQ_DEPTH; entry++) begin
      if (urgent_entry[entry]) urgent_req = buf_req_reg[entry];
    end
  end

  assign snoop_ok = snp_room && !snp_age_hold;
  assign read_ok = rd_room && !rd_age_hold;
  assign issue_now = issue_base & (~needs_snoop | {REQ_DEPTH{snoop_ok}})
                   & (~needs_read | {REQ_DEPTH{read_ok}});
  assign urgent_any = |urgent_entry;
  assign urgent_resend = |(urgent_entry & uses_promise);
  assign urgent_snoop = |(urgent_entry & needs_snoop);
  assign urgent_read = |(urgent_entry & needs_read);
  assign urgent_set = urgent_req[`CHX_REQ_ADDR] >> SET_LSB;
  assign urgent_bank = urgent_set[`CHX_BANK_W-1:0];
  assign urgent_early = (!urgent_snoop || snp_room_early && !snp_age_hold)
                     && (!urgent_read || rd_room_early && !rd_age_hold);
  assign urgent_new = urgent_any && urgent_entry != urgent_last;

  always_ff @(posedge clk) begin
    if (!rst_n) urgent_last <= '0;
    else urgent_last <= urgent_entry;
  end

  // Wait counts: a cycle counts while the entry is a candidate, in hand and its reservation can
  // be made. Each count freezes otherwise and restarts when the entry leaves or is written.
  int   wait_model[REQ_DEPTH];
  logic due_model [REQ_DEPTH];
  logic wait_ok;

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < REQ_DEPTH; entry++) begin
      if (!rst_n || !buf_valid_reg[entry]) begin
        wait_model[entry] <= 0;
      end else if ((new_go && pick_entry == entry) || (retry_go && retry_entry == entry)) begin
        wait_model[entry] <= 0;
      end else if (sweep_done && candidate[entry] && admit[entry]
                   && (!needs_snoop[entry] || snoop_ok) && (!needs_read[entry] || read_ok)
                   && wait_model[entry] < DUE) begin
        wait_model[entry] <= wait_model[entry] + 1;
      end
    end
  end

  always_comb begin
    wait_ok = 1'b1;
    for (int entry = 0; entry < REQ_DEPTH; entry++) begin
      due_model[entry] = buf_valid_reg[entry] && wait_model[entry] == DUE;
      if (buf_valid_reg[entry] && due_model[entry] != due[entry]) wait_ok = 1'b0;
    end
  end

  a_wait_count :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) wait_ok);

  // Trackers to spare above each kind's bound after this cycle's grant, the urgent one counted.
  int room_left;
  int bound_general;
  int bound_copyback;
  int spare_kind[REQ_DEPTH];
  logic [REQ_DEPTH-1:0] bad_entries;

  assign room_left = int'(trk_free_count) - int'(promised_total) - int'(urgent_promise)
                   - int'(grant_fire);
  assign bound_general = `CHX_RSV_COPYBACK + `CHX_RSV_EVICT +
      `CHX_RSV_SCRUB
      + ((owed_after[0] + owed_after[1] > 4) ? 4 : owed_after[0] + owed_after[1]);
  assign bound_copyback = `CHX_RSV_EVICT +
      `CHX_RSV_SCRUB
      + ((owed_after[1] > 4) ? 4 : owed_after[1]);

  always_comb begin
    for (int entry = 0; entry < REQ_DEPTH; entry++) begin
      bad_entries[entry] = !well_formed(buf_req_reg[entry]);
      if (bad_entries[entry]) begin
        spare_kind[entry] = room_left - (grant_hold ? `CHX_RSV_COPYBACK + `CHX_RSV_EVICT +
            `CHX_RSV_SCRUB + 1 : copyback_due ? `CHX_RSV_EVICT + `CHX_RSV_SCRUB + 1 : `CHX_RSV_SCRUB);
      end else if (buf_copyback[entry]) begin
        spare_kind[entry] = room_left - (grant_hold ? bound_general : bound_copyback);
      end else spare_kind[entry] = room_left - bound_general;
    end
  end

  // While a grant is due and its class gets none in the cycle, a request that ends with Comp
  // FAULT leaves that grant its tracker, unless it is the urgent request and holds its own.
  logic due_open;
  int   due_bound;

  assign due_open = grant_hold ? !(grant_fire && !grant_class)
                  : copyback_due && !(grant_fire && grant_class);
  assign due_bound = grant_hold ? `CHX_RSV_COPYBACK + `CHX_RSV_EVICT +
      `CHX_RSV_SCRUB
      : `CHX_RSV_EVICT + `CHX_RSV_SCRUB;

  a_fault_leaves_due_grant :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      due_open && new_go && !urgent_picked && !well_formed(
      pick_req
  ) |-> room_left - 1 > due_bound);

  c_fault_while_due :
  cover property (@(posedge clk) disable iff (!rst_n || fenced)
      due_open && new_go && !urgent_picked && !well_formed(
      pick_req
  ));

  // entries that may be chosen, and those that would be chosen with less than two to spare
  logic [REQ_DEPTH-1:0] choosable;
  logic [REQ_DEPTH-1:0] tight;

  always_comb begin
    for (int entry = 0; entry < REQ_DEPTH; entry++) begin
      choosable[entry] = due_model[entry] && candidate[entry]
                      && (uses_promise[entry] || spare_kind[entry] > 1);
      tight[entry] = choosable[entry] && !uses_promise[entry] && spare_kind[entry] <= 2;
    end
  end

  c_urgent_fault_copyback_due :
  cover property (@(posedge clk) disable iff (!rst_n || fenced)
      copyback_due && !grant_hold && urgent_promise && (urgent_entry & bad_entries) != '0);

  a_urgent_one :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) $onehot0(urgent_entry));

  a_urgent_valid :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) (urgent_entry & ~buf_valid_reg) == '0);

  // chosen in a cycle with none urgent, among the due candidates in hand with a tracker to spare
  a_urgent_chosen :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) settled && urgent_new |-> $past(
      !urgent_any
  ) && (urgent_entry & $past(
      choosable
  )) != '0);

  a_urgent_stays :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      urgent_any && !(urgent_picked || retry_go && urgent_entry[retry_entry])
      |=> urgent_entry == $past(
      urgent_entry
  ));

  a_urgent_candidate :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) (urgent_entry & ~candidate) == '0);

  // a tight choice cycle lets no first send and no Comp FAULT request issue
  a_choice_hold :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      !urgent_any && tight != '0 |-> !(new_go && !pick_promise));

  // The promise: a first send or Comp FAULT request holds a tracker while urgent, is admitted by
  // it and never refused, and the tracker exists.
  a_urgent_promise :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      urgent_promise == (urgent_any && !urgent_resend));

  a_urgent_admitted :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) (urgent_entry & ~admit) == '0);

  a_urgent_not_refused :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) retry_go |-> !urgent_entry[retry_entry]);

  a_promise_real :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      urgent_promise |-> int'(trk_free_count) - `CHX_RSV_SCRUB - int'(promised_total) >= 1);

  a_promises_covered :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      int'(promised_total) + int'(urgent_promise) <= int'(trk_free_count) - `CHX_RSV_SCRUB);

  // it takes the slot, ahead of a replay and a waited scrub step, whenever it can issue
  a_urgent_slot :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      (urgent_entry & issue_now) != '0 |-> urgent_picked);

  // the early rooms leave out returns, so each implies the room of the cycle
  a_rooms_early :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      (!snp_room_two || snp_room_early) && (!snp_room_early || snp_room)
      && (!rd_room_two || rd_room_early) && (!rd_room_early || rd_room));

  // rooms: another pass takes a unit the urgent request needs only while two are spare
  a_urgent_snoop_room :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      urgent_snoop && iss_snp_rsv && !urgent_picked |-> snp_room_two);

  a_urgent_read_room :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      urgent_read && iss_rd_rsv && !urgent_picked |-> rd_room_two);

  // Bank hold, from the first cycle in which the early rooms allow the urgent reservation until
  // the urgent request leaves. One scrub step that has waited its limit may pass it.
  logic bank_started;
  logic bank_on;
  logic bank_pass;
  int   bank_scrubs;

  assign bank_on   = urgent_any && (bank_started && !urgent_new || urgent_early);
  assign bank_pass = iss_valid && ram_rd_bank == urgent_bank && !urgent_picked;

  always_ff @(posedge clk) begin
    if (!rst_n || !urgent_any) begin
      bank_started <= 1'b0;
      bank_scrubs  <= 0;
    end else begin
      bank_started <= bank_on;
      bank_scrubs  <= (urgent_new ? 0 : bank_scrubs) + int'(bank_on && bank_pass);
    end
  end

  a_urgent_bank :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      bank_on && bank_pass |-> scrub_take && scrub_waited);

  a_urgent_bank_scrub :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      (urgent_new ? 0 : bank_scrubs) + int'(bank_on && bank_pass) <= 1);

  // Bounds. A cycle counts unless an entry is urgent and the early rooms refuse its reservation.
  // One urgency lasts at most 12 counted cycles from its choice cycle to its issue, and an entry
  // that is due and stays in hand with a tracker to spare issues within REQ_DEPTH urgencies.
  logic                 counted;
  int                   urgency_count;
  int                   urgency_now;
  int                   due_wait      [REQ_DEPTH];
  logic                 due_wait_ok;
  logic [REQ_DEPTH-1:0] waiting;

  assign counted = !urgent_any || urgent_early;
  assign urgency_now = (urgent_new ? 1 : urgency_count) + int'(counted);

  always_ff @(posedge clk) begin
    if (!rst_n || !urgent_any) urgency_count <= 1;
    else urgency_count <= urgency_now;
  end

  a_urgency_cycles :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      urgent_any |-> urgency_now <= URGENT_CYCLES);

  always_comb begin
    due_wait_ok = 1'b1;
    for (int entry = 0; entry < REQ_DEPTH; entry++) begin
      waiting[entry] = due_model[entry] && candidate[entry]
                    && (urgent_entry[entry] || uses_promise[entry] || spare_kind[entry] > 1);
      if (waiting[entry] && due_wait[entry] + int'(counted) > DUE_CYCLES) due_wait_ok = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < REQ_DEPTH; entry++) begin
      if (!rst_n || !waiting[entry]) due_wait[entry] <= 0;
      else due_wait[entry] <= due_wait[entry] + int'(counted);
    end
  end

  a_due_wait :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) due_wait_ok);

  a_held_valid :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) (hold & ~buf_valid_reg) == '0);

  // General requests leave the copy-back, eviction and scrub reserves, above the urgent request's
  // tracker. The urgent request issues on its own tracker instead.
  int avail_first;

  assign avail_first = int'(avail_after) - int'(urgent_promise);

  a_general_reserve :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      new_go && !pick_promise && !urgent_picked && !pick_copyback && well_formed(
      pick_req
  ) |-> avail_first > (`CHX_RSV_COPYBACK + `CHX_RSV_EVICT + `CHX_RSV_SCRUB));

  a_copyback_reserve :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      new_go && !pick_promise && !urgent_picked && well_formed(
      pick_req
  ) |-> avail_first > (`CHX_RSV_EVICT + `CHX_RSV_SCRUB));

  a_error_reserve :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      new_go && !pick_promise && !urgent_picked |-> avail_first > `CHX_RSV_SCRUB);

  // request buffer and credits: credits at the agent, entries held and credits still owed always
  // add up to the buffer depth once the sweep is over
  logic [7:0] agent_credits;
  logic [4:0] occupancy;

  always_comb begin
    occupancy = '0;
    for (int entry = 0; entry < REQ_DEPTH; entry++) occupancy += 5'(buf_valid_reg[entry]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) agent_credits <= '0;
    else agent_credits <= agent_credits + 8'(s_req_crd) - 8'(s_req_valid);
  end

  // A pipeline injection may flip this core's s_req_valid, so the agent-side checks stop there.
  a_no_flit_without_credit :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) s_req_valid |-> agent_credits != 0);

  a_credit_conservation :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) sweep_done && $past(
      sweep_done
  ) |-> 8'(occupancy) + 8'(crd_owed_reg) + 8'(s_req_crd) + agent_credits == 8'(REQ_DEPTH));

  // The fabric sends a general first send only while it holds 3 credits or more, and a copy-back
  // first send only while it holds 2 or more, so first sends never take the last entries. A
  // request that will end with Comp FAULT counts as well when its opcode is one of the seven
  // requests and ALLOWRETRY is set, because the fabric cannot tell it apart.
  int general_first_sends;
  int first_sends;

  always_comb begin
    general_first_sends = 0;
    first_sends = 0;
    for (int entry = 0; entry < REQ_DEPTH; entry++) begin
      if (buf_valid_reg[entry] && buf_req_reg[entry][`CHX_REQ_ALLOWRETRY]) begin
        if (buf_req_reg[entry][`CHX_REQ_OPCODE] inside {`CHX_OP_READ_SHARED, `CHX_OP_READ_UNIQUE,
                `CHX_OP_CLEAN_UNIQUE, `CHX_OP_READ_ONCE, `CHX_OP_WRITE_UNIQUE}) begin
          general_first_sends++;
          first_sends++;
        end
        if (buf_req_reg[entry][`CHX_REQ_OPCODE] inside {`CHX_OP_WRITE_BACK, `CHX_OP_EVICT}) begin
          first_sends++;
        end
      end
    end
  end

  a_general_first_bound :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      general_first_sends <= REQ_DEPTH - GENERAL_RESERVE);

  a_first_send_bound :
  assert property (@(posedge clk) disable iff (!rst_n || fenced)
      first_sends <= REQ_DEPTH - FIRST_SEND_RESERVE);

  // per-agent arrival order, kept by the checker as a TxnID queue per agent
  logic [`CHX_TXNID_W-1:0] arrival_order[SOURCES][$];
  logic                    order_ok;
  logic [`CHX_AGENT_W-1:0] pick_agent;
  logic [`CHX_AGENT_W-1:0] retry_agent;

  logic                    pick_held;
  logic                    retry_held;

  assign pick_agent  = pick_req[`CHX_REQ_SRCID];
  assign retry_agent = retry_req[`CHX_REQ_SRCID];
  assign pick_held   = held_reg[pick_entry];
  assign retry_held  = held_reg[retry_entry];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int source = 0; source < SOURCES; source++) arrival_order[source].delete();
      order_ok <= 1'b1;
    end else begin
      order_ok <= 1'b1;
      // a held request leaves its agent's order
      for (int entry = 0; entry < REQ_DEPTH; entry++) begin
        if (hold[entry]) begin
          automatic logic [`CHX_AGENT_W-1:0] agent = buf_req_reg[entry][`CHX_REQ_SRCID];
          automatic
          int
          found[$] = arrival_order[agent].find_first_index(
          txnid
          ) with (txnid == buf_req_reg[entry][`CHX_REQ_TXNID]);
          if (found.size() == 0) order_ok <= 1'b0;
          else arrival_order[agent].delete(found[0]);
        end
      end
      if (new_go && !pick_held) begin
        if (arrival_order[pick_agent].size() == 0
            || arrival_order[pick_agent][0] != pick_req[`CHX_REQ_TXNID]) begin
          order_ok <= 1'b0;
        end else begin
          void'(arrival_order[pick_agent].pop_front());
        end
      end
      if (retry_go && !retry_held) begin
        if (arrival_order[retry_agent].size() == 0
            || arrival_order[retry_agent][0] != retry_req[`CHX_REQ_TXNID]) begin
          order_ok <= 1'b0;
        end else begin
          void'(arrival_order[retry_agent].pop_front());
        end
      end
      if (s_req_valid && sweep_done) begin
        arrival_order[s_req_flit[`CHX_REQ_SRCID]].push_back(s_req_flit[`CHX_REQ_TXNID]);
      end
    end
  end

  a_arrival_order :
  assert property (@(posedge clk) disable iff (!rst_n || fenced) order_ok);

endmodule

bind chx_ingress chx_ingress_sva #(
    .SLICE_ID (SLICE_ID),
    .TRK_W    (TRK_W),
    .NUM_SETS (NUM_SETS),
    .SET_W    (SET_W),
    .REQ_DEPTH(REQ_DEPTH),
    .DATA_ROWS(DATA_ROWS),
    .DUE      (DUE)
) u_ingress_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .fenced           (1'b0),
    .s_req_valid      (s_req_valid),
    .s_req_flit       (s_req_flit),
    .s_req_crd        (s_req_crd),
    .iss_valid        (iss_valid),
    .iss_kind         (iss_kind),
    .iss_trk          (iss_trk),
    .iss_req          (iss_req),
    .ram_rd_en        (ram_rd_en),
    .ram_rd_bank      (ram_rd_bank),
    .ram_rd_index     (ram_rd_index),
    .trk_free_count   (trk_free_count),
    .trk_alloc_idx    (trk_alloc_idx),
    .rpl_valid        (rpl_valid),
    .rpl_trk          (rpl_trk),
    .rpl_take         (rpl_take),
    .ing_rsp_valid    (ing_rsp_valid),
    .ing_rsp_flit     (ing_rsp_flit),
    .ing_rsp_ready    (ing_rsp_ready),
    .snp_room         (snp_room),
    .snp_room_early   (snp_room_early),
    .snp_room_two     (snp_room_two),
    .snp_age_hold     (snp_age_hold),
    .rd_room          (rd_room),
    .rd_room_early    (rd_room_early),
    .rd_room_two      (rd_room_two),
    .rd_age_hold      (rd_age_hold),
    .iss_snp_rsv      (iss_snp_rsv),
    .iss_rd_rsv       (iss_rd_rsv),
    .scrub_req        (scrub_req),
    .scrub_take       (scrub_take),
    .acc_valid        (acc_valid),
    .acc_trk          (acc_trk),
    .sweep_done       (sweep_done),
    .buf_valid_reg    (buf_valid_reg),
    .crd_owed_reg     (crd_owed_reg),
    .new_go           (new_go),
    .retry_go         (retry_go),
    .pick_promise     (pick_promise),
    .pick_req         (pick_req),
    .retry_entry      (retry_entry),
    .buf_req_reg      (buf_req_reg),
    .uses_promise     (uses_promise),
    .admit            (admit),
    .avail            (u_grant.avail),
    .grant_fire       (u_grant.grant_fire),
    .grant_class      (u_grant.grant_class),
    .promised_total   (u_grant.promised_total),
    .ev_room          (ev_room),
    .rsp_count_reg    (u_grant.rsp_count_reg),
    .held_reg         (held_reg),
    .hold             (hold),
    .pick_entry       (pick_entry),
    .retry_limit      (int'(u_grant.RETRY_LIMIT)),
    .older_held       (older_held),
    .issue_base       (issue_base),
    .needs_snoop      (needs_snoop),
    .needs_read       (needs_read),
    .refuse           (refuse),
    .buf_copyback     (buf_copyback),
    .promised_general (u_grant.promised_reg[0]),
    .promised_copyback(u_grant.promised_reg[1]),
    .scrub_first      (scrub_first),
    .scrub_waited     (scrub_waited),
    .candidate        (candidate),
    .due              (u_urgent.due),
    .urgent_entry     (urgent_entry),
    .urgent_promise   (urgent_promise),
    .grant_hold       (u_grant.hold),
    .copyback_due     (u_grant.copyback_due)
);
