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
