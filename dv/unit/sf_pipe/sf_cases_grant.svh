// An owed general PCrdGrant beside a stream of Evicts

// Three clusters keep four Evicts each in flight, and every Evict holds its tracker for 80 to 120
// cycles, so copy-backs take each tracker that frees and the available count stays at or below 9.
// A ReadShared of cluster 0 gets RetryAck, and its grant must still come within GRANT_BOUND.
// The grant is due after 16 owed cycles, and then waits only for the Evicts already accepted: four
// cycles to stage D, the longest hold, and a few cycles for the counts and the m_rsp queue. The
// resend then waits at most as long as any request in the issue pick.
localparam int GRANT_HOLD_MIN = 80;
localparam int GRANT_HOLD_MAX = 120;
localparam int GRANT_BOUND = 16 + 4 + GRANT_HOLD_MAX + 12;
localparam int RESEND_BOUND = DUE + REQ_DEPTH * 12 + 8;
int grant_worst = 0;

task automatic grant_case(int phase);
  bit [11:0] keys[3][$];
  bit [11:0] waiting_key;
  longint retried_at;
  longint granted_at;
  longint accepted_at;
  int tag[3];
  int evicts_after;
  int saved_min = hold_min;
  int saved_max = hold_max;
  hold_min = GRANT_HOLD_MIN;
  hold_max = GRANT_HOLD_MAX;
  foreach (tag[i]) tag[i] = 0;
  waiting_key  = '0;
  retried_at   = -1;
  granted_at   = -1;
  accepted_at  = -1;
  evicts_after = 0;

  // The stream goes on for 300 cycles after the resend is accepted, to see copy-backs served again.
  for (int step = 0; step < 3000 && (accepted_at < 0 || cycle < accepted_at + 300); step++) begin
    for (int stream = 0; stream < 3; stream++) begin
      while (keys[stream].size() != 0 && requests[keys[stream][0]].issued) begin
        void'(keys[stream].pop_front());
        if (accepted_at >= 0) evicts_after++;
      end
      if (keys[stream].size() < 4) begin
        keys[stream].push_back({4'(1 + stream), next_txnid[1+stream]});
        send(1 + stream, `CHX_OP_EVICT, make_line(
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
        "ReadShared beside the Evict stream, phase %0d: no RetryAck", phase));
  if (retried_at >= 0) begin
    int waited = (granted_at < 0) ? -1 : int'(granted_at - retried_at);
    if (waited > grant_worst) grant_worst = waited;
    check(granted_at >= 0 && waited <= GRANT_BOUND, $sformatf(
          "ReadShared beside the Evict stream, phase %0d: granted %0d cycles after RetryAck",
          phase,
          waited
          ));
    check(granted_at >= 0 && accepted_at >= 0 && accepted_at - granted_at <= RESEND_BOUND,
          $sformatf(
          "ReadShared beside the Evict stream, phase %0d: resend accepted at %0d, grant at %0d",
          phase,
          accepted_at,
          granted_at
          ));
    check(accepted_at < 0 || evicts_after > 0, $sformatf(
          "Evict stream, phase %0d: no Evict accepted after the resend", phase));
  end
  drain();
endtask
