// An owed general PCrdGrant beside streams that keep the trackers busy

// In the first stream three clusters keep four Evicts each in flight, and every Evict holds its
// tracker for 80 to 120 cycles, so copy-backs take each tracker that frees. In the second, run at
// 16 trackers only, I/O agent 8 keeps twelve ReadShared in flight, which end with Comp FAULT and
// hold their trackers for 20 to 30 cycles. Either way the available count stays at or below 9. A ReadShared of cluster 0
// gets RetryAck, and its grant must still come within GRANT_BOUND. The grant is due after 16 grant
// slots, which are every cycle here, and then waits only for the trackers already taken: four
// cycles to stage D, the longest hold, and a few cycles for the counts and the m_rsp queue. The
// resend then waits at most as long as any request in the issue pick.
localparam int GRANT_HOLD_MIN = 80;
localparam int GRANT_HOLD_MAX = 120;
localparam int GRANT_BOUND = 16 + 4 + GRANT_HOLD_MAX + 12;
localparam int RESEND_BOUND = DUE + REQ_DEPTH * 12 + 8;
int grant_worst[2] = '{0, 0};

task automatic grant_case(bit fault_stream, int phase);
  bit [11:0] keys[3][$];
  bit [11:0] waiting_key;
  longint retried_at;
  longint granted_at;
  longint accepted_at;
  int streams;
  int depth;
  int tag[3];
  int served_after;
  int saved_min = hold_min;
  int saved_max = hold_max;
  string what;
  hold_min = fault_stream ? 20 : GRANT_HOLD_MIN;
  hold_max = fault_stream ? 30 : GRANT_HOLD_MAX;
  streams = fault_stream ? 1 : 3;
  depth = fault_stream ? 12 : 4;
  what = fault_stream ? "Comp FAULT" : "Evict";
  foreach (tag[i]) tag[i] = 0;
  waiting_key  = '0;
  retried_at   = -1;
  granted_at   = -1;
  accepted_at  = -1;
  served_after = 0;

  // The stream goes on for 300 cycles after the resend is accepted, to see it served again.
  for (int step = 0; step < 3000 && (accepted_at < 0 || cycle < accepted_at + 300); step++) begin
    for (int stream = 0; stream < streams; stream++) begin
      int agent = fault_stream ? 8 : 1 + stream;
      while (keys[stream].size() != 0 && requests[keys[stream][0]].issued) begin
        void'(keys[stream].pop_front());
        if (accepted_at >= 0) served_after++;
      end
      if (keys[stream].size() < depth) begin
        keys[stream].push_back({4'(agent), next_txnid[agent]});
        send(agent, fault_stream ? `CHX_OP_READ_SHARED : `CHX_OP_EVICT, make_line(
             16 * stream + tag[stream] % 16, 300 + tag[stream] / 16), 0, 0);
        tag[stream]++;
      end
    end
    if (step == 400 + 7 * phase) begin
      waiting_key = {4'd0, next_txnid[0]};
      send(0, `CHX_OP_READ_SHARED, make_line(50 + phase, 60), 0, 0);
    end
    @(negedge clk);
    if (step >= 400 + 7 * phase) begin
      if (retried_at < 0 && requests[waiting_key].retried) retried_at = cycle;
      if (granted_at < 0 && retried_at >= 0 && ing_rsp_valid && ing_rsp_ready
          && ing_rsp_flit[`CHX_RSP_OPCODE] ==
          `CHX_RSP_PCRD_GRANT
          && ing_rsp_flit[`CHX_RSP_AGENT] == 0 && ing_rsp_flit[`CHX_RSP_PCRDTYPE] == 0) begin
        granted_at = cycle;
      end
      if (accepted_at < 0 && requests[waiting_key].issued) accepted_at = cycle;
    end
  end
  hold_min = saved_min;
  hold_max = saved_max;

  check(retried_at >= 0, $sformatf(
        "ReadShared beside the %s stream, phase %0d: no RetryAck", what, phase));
  if (retried_at >= 0) begin
    int waited = (granted_at < 0) ? -1 : int'(granted_at - retried_at);
    if (waited > grant_worst[fault_stream]) grant_worst[fault_stream] = waited;
    check(granted_at >= 0 && waited <= GRANT_BOUND, $sformatf(
          "ReadShared beside the %s stream, phase %0d: granted %0d cycles after RetryAck",
          what,
          phase,
          waited
          ));
    check(granted_at >= 0 && accepted_at >= 0 && accepted_at - granted_at <= RESEND_BOUND,
          $sformatf(
          "ReadShared beside the %s stream, phase %0d: resend accepted at %0d, grant at %0d",
          what,
          phase,
          accepted_at,
          granted_at
          ));
    check(accepted_at < 0 || served_after > 0, $sformatf(
          "%s stream, phase %0d: nothing accepted after the resend", what, phase));
  end
  drain();
endtask

// With m_rsp ready one cycle in 20, grant slots are rare. Four clusters keep general requests
// owed, and three clusters' Evicts get RetryAck while the general grant is due. The classes must
// still take turns: while a copy-back retry is owed, no two general grants go without a copy-back
// grant between them. The grant pushes are read inside the grant unit, because the m_rsp queue
// delays them at the port.
task automatic grant_throttle_case();
  bit [11:0] keys[7][$];
  int tag[7];
  int owed_copyback = 0;
  bit general_since = 0;
  int copyback_retries = 0;
  int copyback_grants = 0;
  int general_grants = 0;
  int saved_min = hold_min;
  int saved_max = hold_max;
  hold_min = GRANT_HOLD_MIN;
  hold_max = GRANT_HOLD_MAX;
  ready_period = 20;
  foreach (tag[i]) tag[i] = 0;

  for (int step = 0; step < 6000; step++) begin
    for (int stream = 0; stream < 7; stream++) begin
      int agent = 1 + stream;
      bit copyback = stream < 3;
      while (keys[stream].size() != 0 && requests[keys[stream][0]].issued) begin
        void'(keys[stream].pop_front());
      end
      if (keys[stream].size() < 3) begin
        keys[stream].push_back({4'(agent), next_txnid[agent]});
        send(agent, copyback ? `CHX_OP_EVICT : `CHX_OP_READ_SHARED, make_line(
             8 * stream + tag[stream] % 8, 600 + tag[stream] / 8), 0, 0);
        tag[stream]++;
      end
    end
    @(negedge clk);
    if (u_ingress.u_grant.grant_fire) begin
      if (u_ingress.u_grant.grant_class) begin
        copyback_grants++;
        general_since = 0;
      end else begin
        general_grants++;
        if (owed_copyback > 0) begin
          check(!general_since, $sformatf(
                "two general grants in a row at cycle %0d with %0d copy-back retries owed",
                cycle,
                owed_copyback
                ));
          general_since = 1;
        end
      end
    end
    if (u_ingress.u_grant.grant_fire && u_ingress.u_grant.grant_class) owed_copyback--;
    if (u_ingress.u_grant.retry_go && u_ingress.u_grant.retry_copyback) begin
      owed_copyback++;
      copyback_retries++;
    end
  end
  ready_period = 0;
  hold_min = saved_min;
  hold_max = saved_max;
  check(copyback_retries > 0 && copyback_grants > 0 && general_grants > 0, $sformatf(
        "m_rsp one cycle in 20: %0d copy-back retries, %0d copy-back and %0d general grants",
        copyback_retries,
        copyback_grants,
        general_grants
        ));
  $display("m_rsp one cycle in 20: %0d copy-back retries, %0d copy-back and %0d general grants",
           copyback_retries, copyback_grants, general_grants);
  drain(40000);
endtask

// An owed copy-back PCrdGrant beside requests that end with Comp FAULT

// While fault_comp_hold is set, the tracker of a pass decided with Comp FAULT stays busy until its
// Comp has left m_rsp. The Comp goes no earlier than four cycles after stage D, one per cycle in
// which m_rsp is ready and no RetryAck or PCrdGrant takes it, so a throttled m_rsp keeps these
// trackers busy as it would at the top level.
bit fault_comp_hold = 0;
typedef struct {
  int     trk;
  longint at;
} fault_comp_t;
fault_comp_t fault_comps[$];

// called by the bench after stage D and before the tracker releases
function automatic void fault_comp_step();
  if (fault_comp_hold && d_valid && d_action == `CHX_ACT_ERROR) begin
    free_at[d_trk] = 0;
    fault_comps.push_back('{trk: int'(d_trk), at: cycle + 4});
  end
  if (fault_comps.size() != 0 && fault_comps[0].at <= cycle && ing_rsp_ready && !ing_rsp_valid)
  begin
    free_at[fault_comps[0].trk] = cycle;
    void'(fault_comps.pop_front());
  end
endfunction

// Eight sources keep two requests each waiting that end with Comp FAULT. I/O agents 8 to 11 send a
// cluster opcode, a reserved opcode or an address of another slice, drawn at random, and SRCIDs 12
// to 15 send ReadOnce. With m_rsp ready one cycle in PERIOD their Comps leave more slowly than
// they arrive, so they take every tracker that frees, and a WriteBack of cluster 1 gets RetryAck.
//
// The bound of its grant: the copy-back grant is due after 16 grant slots, and every cycle is one
// here because the m_rsp queue holds at most the RetryAck. Comp FAULT requests then leave available
// above 5, which takes at most 7 releases (6 from an available of 0, and one more for an urgent
// request's promise), one per m_rsp cycle, and the grant leaves in the next m_rsp cycle.
// 12 cycles cover stage D and the counts. The resend is then bounded like any candidate, from its
// arrival at s_req.
localparam int COPYBACK_PERIODS[2] = '{2, 20};
int copyback_worst[2] = '{0, 0};
int copyback_missed[2] = '{0, 0};
int copyback_lines = 0;

function automatic int copyback_bound(int period);
  return 16 + 8 * period + 12;
endfunction

task automatic copyback_fault_case(int period_index, int phase);
  bit [11:0] keys[8][$];
  bit [11:0] waiting_key;
  bit [`CHX_LINE_W-1:0] line;
  longint retried_at;
  longint granted_at;
  longint arrived_at;
  longint accepted_at;
  int served_after;
  int served_owed;
  int period = COPYBACK_PERIODS[period_index];
  int start = 400 + 7 * phase;
  string what;
  what = $sformatf("WriteBack beside Comp FAULT requests, m_rsp one cycle in %0d, phase %0d", period,
                   phase);
  waiting_key  = '0;
  retried_at   = -1;
  granted_at   = -1;
  arrived_at   = -1;
  accepted_at  = -1;
  served_after = 0;
  served_owed  = 0;

  // cluster 1 holds the line in M
  line = make_line(90 + copyback_lines, 700);
  copyback_lines++;
  send(1, `CHX_OP_READ_UNIQUE, line, 0, 0);
  drain();

  ready_period = period;
  fault_comp_hold = 1;
  for (int step = 0; step < start + 4000 && (accepted_at < 0 || cycle < accepted_at + 300); step++)
  begin
    for (int source = 0; source < 8; source++) begin
      int agent = 8 + source;
      int opcode = `CHX_OP_READ_ONCE;
      int slice = SLICE_ID;
      while (keys[source].size() != 0 && requests[keys[source][0]].issued) begin
        void'(keys[source].pop_front());
        if (accepted_at >= 0) served_after++;
        if (retried_at >= 0 && granted_at < 0) served_owed++;
      end
      if (keys[source].size() < 2) begin
        if (agent < 12) begin
          case ($urandom_range(2))
            0: opcode = `CHX_OP_READ_SHARED;
            1: opcode = 7 + $urandom_range(8);
            default: slice = (SLICE_ID + 1 + $urandom_range(2)) % 4;
          endcase
        end
        keys[source].push_back({4'(agent), next_txnid[agent]});
        send(agent, opcode, make_line($urandom_range(NUM_SETS - 1), 800 + $urandom_range(63), slice),
             0, 0);
      end
    end
    if (step == start) begin
      waiting_key = {4'd1, next_txnid[1]};
      send(1, `CHX_OP_WRITE_BACK, line, 0, 0);
    end
    @(negedge clk);

    // the WriteBack's flits, seen at the ports
    if (step >= start) begin
      if (ing_rsp_valid && ing_rsp_ready && ing_rsp_flit[`CHX_RSP_AGENT] == 1
          && ing_rsp_flit[`CHX_RSP_PCRDTYPE] == 1) begin
        if (retried_at < 0 && ing_rsp_flit[`CHX_RSP_OPCODE] == `CHX_RSP_RETRY_ACK
            && {4'd1, ing_rsp_flit[`CHX_RSP_TXNID]} == waiting_key) begin
          retried_at = cycle;
        end
        if (granted_at < 0 && retried_at >= 0
            && ing_rsp_flit[`CHX_RSP_OPCODE] == `CHX_RSP_PCRD_GRANT) begin
          granted_at = cycle;
        end
      end
      if (arrived_at < 0 && s_req_valid && key_of(s_req_flit) == waiting_key
          && !s_req_flit[`CHX_REQ_ALLOWRETRY]) begin
        arrived_at = cycle;
      end
      if (accepted_at < 0 && iss_valid && iss_kind == `CHX_PASS_NEW
          && key_of(iss_req) == waiting_key) begin
        accepted_at = cycle;
        check(!iss_req[`CHX_REQ_ALLOWRETRY], {what, ": first send accepted"});
      end
    end
  end

  // the stream stops and its Comps leave
  drain();
  while (fault_comps.size() != 0) @(negedge clk);
  wait_cycles(8);
  fault_comp_hold = 0;
  ready_period = 0;

  check(retried_at >= 0, {what, ": no RetryAck"});
  if (retried_at >= 0) begin
    int waited = (granted_at < 0) ? -1 : int'(granted_at - retried_at);
    if (waited > copyback_worst[period_index]) copyback_worst[period_index] = waited;
    if (granted_at < 0) copyback_missed[period_index]++;
    check(granted_at >= 0 && waited <= copyback_bound(period), $sformatf(
          "%s: granted %0d cycles after RetryAck, %0d Comp FAULT requests accepted meanwhile",
          what, waited, served_owed));
    check(arrived_at >= 0 && accepted_at >= 0 && accepted_at - arrived_at <= RESEND_BOUND,
          $sformatf("%s: resend arrived at %0d and accepted at %0d", what, arrived_at,
                    accepted_at));
    check(accepted_at < 0 || served_after > 0, {what, ": no Comp FAULT request after the resend"});
  end
  drain();
endtask
