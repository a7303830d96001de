// Fairness of the issue pick and the retry pick

task run_fair(output bit found);
  found = 1;
  case (name)
    "fair_stream_starve": t_fair_stream_starve();
    "fair_retry_starve": t_fair_retry_starve();
    default: found = 0;
  endcase
endtask

// Wait of an agent's candidate before acceptance: the 176 cycles of the issue pick, up to 11
// cycles in which every m_snp credit is still out (a credit comes back 10 cycles after the stage
// I that took it, at 1-cycle links) and 2 from the port into the request buffer, rounded up
int fair_accept_bound = 200;

// How long a starved request is watched before the stream stops for it
int fair_watch = 3000;

// From acceptance to the CompAck at the slice: the SnpInvalid at cycle 8 and its answers, a
// second-phase snoop that waits at most 32 cycles and a credit round trip, then the forward
int fair_flow_bound = 120;

// streamed lines of each tag-RAM bank, and which I/O agents stream
line_t fair_lines[4][$];
int fair_next[4];
bit fair_on[4];

// One ReadOnce per streaming agent and cycle, agent 8+b to the lines of bank b, with up to 16
// outstanding
function void fair_feed();
  for (int b = 0; b < 4; b++) begin
    if (!fair_on[b] || env.io[b].txns.size() >= 16) continue;
    for (int tries = 0; tries < fair_lines[b].size(); tries++) begin
      line_t l = fair_lines[b][fair_next[b]];
      fair_next[b] = (fair_next[b] + 1) % fair_lines[b].size();
      if (env.io[b].line_busy(l)) continue;
      void'(env.io[b].read_once(l));
      break;
    end
  end
endfunction

task fair_cycles(int n);
  repeat (n) begin
    fair_feed();
    cycles(1);
  end
endtask

// Agents picked by stage I in the n cycles before the one given, '.' for none
function string fair_pattern(int slice, longint unsigned upto, int n);
  string s = "";
  for (longint unsigned c = upto - longint'(n); c < upto; c++)
  if (env.mon.issue_log[slice].exists(c))
    s = {s, $sformatf(" %0d", env.mon.issue_log[slice][c].agent)};
  else s = {s, " ."};
  return s;
endfunction

// First issue of an agent's request for a line in cycles from to upto, 0 for none
function longint unsigned fair_issue_of(int slice, int agent, line_t line, longint unsigned from,
                                        longint unsigned upto);
  for (longint unsigned c = from; c < upto; c++)
  if (env.mon.issue_log[slice].exists(c)) begin
    issue_t i = env.mon.issue_log[slice][c];
    if (i.agent == agent && i.line == line) return c;
  end
  return 0;
endfunction

function int fair_rsp_count(int op, int agent, bit [7:0] txnid, longint unsigned since);
  int n = 0;
  foreach (env.fab.port_log[i]) begin
    port_event_t e = env.fab.port_log[i];
    rsp_flit_t   r;
    if (e.cycle < since || e.slice != 0 || e.chan != CH_RSP) continue;
    r = rsp_unpack(e.bits[`CHX_RSP_W-1:0]);
    if (r.opcode == 3'(op) && r.agent == 4'(agent) && r.txnid == txnid) n++;
  end
  return n;
endfunction

// Responses and data of slice 0 to one request of an agent
function int fair_answers(int agent, bit [7:0] txnid, longint unsigned since);
  int n = 0;
  foreach (env.fab.port_log[i]) begin
    port_event_t e = env.fab.port_log[i];
    rsp_flit_t   r;
    dat_flit_t   d;
    if (e.cycle < since || e.slice != 0) continue;
    r = rsp_unpack(e.bits[`CHX_RSP_W-1:0]);
    d = dat_unpack(e.bits);
    if (e.chan == CH_MRSP && r.agent == 4'(agent) && r.txnid == txnid) n++;
    if (e.chan == CH_MDAT && d.agent == 4'(agent) && d.txnid == txnid) n++;
  end
  return n;
endfunction

// Agents 8 to 11 stream ReadOnce hits that all snoop, each to the lines of its own tag-RAM bank,
// and the eight m_snp credits let about four passes issue in five cycles. Cluster 0 then sends
// ReadUnique of a line Z that clusters 1 to 3 hold in S. Whether the round-robin pointer reaches
// agent 0 in a cycle that Z's bank, set and reservations allow depends on the bank of Z and the
// phase of the stream. The first Z is in bank 3 and is sent 300 cycles into the stream, where the
// cycle after the pointer wraps comes seven cycles after a pass of bank 3. Once it is accepted, a
// Z of each of the other banks follows.
task t_fair_stream_starve();
  int slice = 0;
  int first_bank = 3;
  int offset = 0;
  line_t z[4];
  chx_txn prep[$];
  int longest = 0;
  bit stuck = 0;
  void'($value$plusargs("fair_bank=%d", first_bank));
  void'($value$plusargs("fair_offset=%d", offset));
  cfg.link_lat = 1;
  cfg.snp_delay_min = 1;
  cfg.snp_delay_max = 2;
  cfg.snp_depth = 8;
  cfg.rd_lat = 16;
  cfg.wr_lat = 16;
  reset_dut();

  // one line in each of sets 0 to 63, bank b held by cluster 4+b
  for (int s = 0; s < 64; s++) begin
    line_t l = mk(slice, s, 1);
    fair_lines[s%4].push_back(l);
    prep.push_back(env.cl[4+s%4].load(l));
  end
  foreach (prep[i]) wait_txn(prep[i]);
  prep.delete();

  // Z of bank b is in set 64+b, held S by clusters 1 to 3 with cluster 1 the owner
  for (int b = 0; b < 4; b++) z[b] = mk(slice, 64 + b, 2);
  for (int c = 1; c <= 3; c++) for (int b = 0; b < 4; b++) wait_txn(env.cl[c].load(z[b]));

  for (int b = 0; b < 4; b++) fair_on[b] = 1;
  env.mon.log_issues = 1;
  fair_cycles(300 + offset);

  for (int i = 0; i < 4 && !stuck && !env.hung; i++) begin
    int b = (first_bank + i) % 4;
    chx_txn t;
    longint unsigned sent, arrived = 0, accepted = 0, limit;
    bit [11:0] key;
    string seen;
    bit acked = 0;
    int snoops, answers;
    sent = chx_log::cycle;
    t = env.cl[0].store(z[b]);
    key = {4'd0, t.txnid};

    // Arrival at the slice, then its first pass. Cluster 0 has nothing else outstanding, so the
    // request is its agent's candidate from its arrival.
    while (!env.hung && accepted == 0 && !t.retried) begin
      fair_cycles(1);
      if (arrived == 0 && env.mon.arrival[slice].exists(key) && env.mon.arrival[slice][key] >= sent)
        arrived = env.mon.arrival[slice][key];
      if (arrived != 0) accepted = fair_issue_of(slice, 0, z[b], arrived, chx_log::cycle - 1);
      if (chx_log::cycle > (arrived != 0 ? arrived : sent) + fair_watch) break;
    end
    if (env.hung) break;
    limit = arrived + fair_accept_bound;
    if (t.retried)
      chx_log::error($sformatf("bank %0d: ReadUnique got RetryAck with trackers free", b));
    if (arrived == 0) begin
      chx_log::error($sformatf("bank %0d: ReadUnique sent in %0d never reached the slice", b, sent
                     ));
      stuck = 1;
    end else if (accepted == 0 || accepted > limit) begin
      seen = accepted == 0 ? $sformatf("not accepted by %0d", chx_log::cycle) :
          $sformatf("accepted in %0d", accepted);
      chx_log::error($sformatf(
                     "bank %0d: ReadUnique of %h arrived in %0d, %s, bound %0d cycles",
                     b,
                     t.line,
                     arrived,
                     seen,
                     fair_accept_bound
                     ));
      chx_log::info($sformatf("stage I picks before %0d:%s", limit, fair_pattern(slice, limit, 40)
                    ));
      stuck = accepted == 0;
    end
    if (stuck) begin
      snoops  = count_snoops(-1, t.line, -1, sent);
      answers = fair_answers(0, t.txnid, sent);
      chx_log::info($sformatf(
                    "%0d snoops of Z and %0d answers to agent 0 since the send", snoops, answers));
      // the stream stops, so that the request and the test can end
      for (int s = 0; s < 4; s++) fair_on[s] = 0;
      wait_txn(t, 2000);
      accepted = fair_issue_of(slice, 0, z[b], arrived, chx_log::cycle);
      chx_log::info(
          $sformatf(
          "stream stopped in %0d, ReadUnique accepted in %0d", arrived + fair_watch, accepted));
      break;
    end
    if (int'(accepted - arrived) > longest) longest = int'(accepted - arrived);
    chx_log::info(
        $sformatf(
        "bank %0d: ReadUnique arrived in %0d and was accepted in %0d", b, arrived, accepted));

    // the flow after acceptance, under the same stream
    while (!env.hung && !acked && chx_log::cycle < accepted + fair_flow_bound) begin
      fair_cycles(1);
      acked = fair_rsp_count(`CHX_RSP_COMP_ACK, 0, t.dbid, accepted) > 0;
    end
    if (!t.done || !acked)
      chx_log::error($sformatf(
                     "bank %0d: ReadUnique accepted in %0d has no CompAck %0d cycles later",
                     b,
                     accepted,
                     fair_flow_bound
                     ));
    expect_eq($sformatf("SnpInvalid of %h to clusters 2 and 3", t.line), count_snoops(
              `CHX_SNP_INVALID, t.line, 2, accepted) + count_snoops(
              `CHX_SNP_INVALID, t.line, 3, accepted), 2);
    expect_eq($sformatf("SnpUniqueFwd of %h to cluster 1", t.line), count_snoops(
              `CHX_SNP_UNIQUE_FWD, t.line, 1, accepted), 1);
    if (t.done) expect_state(0, t.line, `CHX_ST_M);
  end

  for (int s = 0; s < 4; s++) fair_on[s] = 0;
  env.mon.log_issues = 0;
  if (!stuck) chx_log::info($sformatf("longest wait as a candidate %0d cycles", longest));
endtask

// Wait of a refusable general first send for RetryAck: 11 RetryAcks of its class to other agents,
// and a deadline for its RetryAck or acceptance
int fair_retry_turns = 11;
int fair_retry_deadline = 2000;

// RetryAcks at the port in the first cycles after the arrival may have been picked before it, and
// are not counted
int fair_retry_lag = 12;

// the request each streaming agent has on its way to acceptance or RetryAck
chx_txn fair_head[12];
line_t fair_own[12][$];
int fair_own_next[12];

function bit fair_settled(chx_txn t);
  return t == null || t.done || t.retried || env.mon.live[0].exists({4'(t.agent), t.txnid});
endfunction

// One first send per streaming agent at a time: ReadOnce of the holder's lines from agents 8 to
// 11, WriteBack of their own dirty lines from clusters 1 to 6
function void fair_retry_feed(int copy_backs);
  for (int a = 1; a < 12; a++) begin
    bit streams = a >= 8 || a <= copy_backs;
    if (!streams || fair_own[a].size() == 0 || !fair_settled(fair_head[a])) continue;
    if (a < 7) begin
      if (fair_own_next[a] < fair_own[a].size())
        fair_head[a] = env.cl[a].evict(fair_own[a][fair_own_next[a]++]);
    end else
      for (int tries = 0; tries < fair_own[a].size(); tries++) begin
        line_t l = fair_own[a][fair_own_next[a]];
        fair_own_next[a] = (fair_own_next[a] + 1) % fair_own[a].size();
        if (env.io[a-8].line_busy(l)) continue;
        fair_head[a] = env.io[a-8].read_once(l);
        break;
      end
  end
endfunction

// Cluster 7 holds every snoop, so the ReadOnces of agents 8 to 11 keep general trackers until the
// test answers one, every 30 cycles or whenever the class holds all 55 it may take. After a fill
// of 300 cycles, clusters 1 to 6 stream WriteBacks in bursts, 60 cycles on and 60 off. In a burst
// copy-back trackers take what the general class leaves and refused WriteBacks get RetryAck. In a
// pause the pool drains, general grants go out one at a time and each resend drops the general
// class from 4 retries out to 3, so the retry pick can refuse a general first send. Cluster 0 then
// sends ReadShared of X, in a bank and set no other request uses, and waits for RetryAck or
// acceptance.
task t_fair_retry_starve();
  int slice = 0;
  int held_max = 55;
  int warmup = 600;
  int fill = 300;
  int release_every = 30;
  int copy_backs = 6;
  int burst = 60, pause = 60;
  int released = 0;
  int lines_per_cluster = 200;
  line_t x = mk(slice, 1023, 5);
  chx_txn prep[$], t;
  int scan;
  int general_to[12] = '{default: 0};
  int copy_back_retries = 0, general_grants = 0;
  bit retried = 0;
  longint unsigned arrived = 0, ended = 0, first_general = 0;
  bit [11:0] key;
  string picks = "";
  int others = 0;
  string per_agent = "";
  string outcome;
  void'($value$plusargs("fair_held=%d", held_max));
  void'($value$plusargs("fair_release=%d", release_every));
  void'($value$plusargs("fair_cb=%d", copy_backs));
  void'($value$plusargs("fair_burst=%d", burst));
  void'($value$plusargs("fair_pause=%d", pause));
  cfg.link_lat = 1;
  cfg.snp_delay_min = 1;
  cfg.snp_delay_max = 2;
  cfg.rd_lat = 16;
  cfg.wr_lat = 16;
  reset_dut();

  // 64 lines for each I/O agent held E by cluster 7, and dirty lines of clusters 1 to 6, all in
  // banks 0 to 2
  for (int n = 0; n < 256; n++) begin
    line_t l = mk(slice, (n / 3) * 4 + n % 3, 1);
    fair_own[8+n%4].push_back(l);
    prep.push_back(env.cl[7].load(l));
  end
  foreach (prep[i]) wait_txn(prep[i]);
  prep.delete();
  for (int a = 1; a < 7; a++) begin
    for (int n = 0; n < lines_per_cluster; n++) begin
      line_t l = mk(slice, 128 + (n / 3) * 4 + n % 3, 1 + a);
      fair_own[a].push_back(l);
      prep.push_back(env.cl[a].store(l));
    end
    foreach (prep[i]) wait_txn(prep[i]);
    prep.delete();
  end

  env.cl[7].hold_snoops = 1;
  scan = env.fab.port_log.size();
  for (int c = 0; c < warmup + fair_retry_deadline + 100 && !env.hung; c++) begin
    if (c == warmup) begin
      t   = env.cl[0].load(x);
      key = {4'd0, t.txnid};
    end
    fair_retry_feed(c < fill || c % (burst + pause) >= burst ? 0 : copy_backs);
    if (env.cl[7].snp_q.size() > 0 && (env.cl[7].snp_q.size() >= held_max ||
        (release_every > 0 && c % release_every == 0))) begin
      snp_item_t item = env.cl[7].snp_q.pop_front();
      env.cl[7].answer(item.slice, item.snp);
      released++;
    end
    cycles(1);

    for (; scan < env.fab.port_log.size(); scan++) begin
      port_event_t e = env.fab.port_log[scan];
      rsp_flit_t   r;
      if (e.slice != slice || e.chan != CH_MRSP) continue;
      r = rsp_unpack(e.bits[`CHX_RSP_W-1:0]);
      if (r.opcode == `CHX_RSP_PCRD_GRANT && r.pcrdtype == 0) begin
        general_grants++;
        if (arrived != 0 && ended == 0 && picks.len() < 300) picks = {picks, " G"};
      end
      if (r.opcode != `CHX_RSP_RETRY_ACK) continue;
      if (r.pcrdtype != 0) copy_back_retries++;
      else if (first_general == 0) first_general = e.cycle;
      if (t != null && arrived != 0 && ended == 0 && e.cycle > arrived + fair_retry_lag) begin
        if (r.pcrdtype == 0 && r.agent != 0) general_to[r.agent]++;
        if (picks.len() < 300)
          picks = {picks, $sformatf(" %0d%s", r.agent, r.pcrdtype == 0 ? "g" : "c")};
      end
      if (t != null && r.agent == 0 && r.txnid == t.txnid && ended == 0) begin
        ended   = e.cycle;
        retried = 1;
      end
    end
    if (t == null) continue;
    if (arrived == 0 && env.mon.arrival[slice].exists(key)) arrived = env.mon.arrival[slice][key];
    if (ended == 0 && env.mon.live[slice].exists(key)) ended = chx_log::cycle;
    if (ended != 0 || (arrived != 0 && chx_log::cycle > arrived + fair_retry_deadline)) break;
  end

  if (env.hung || t == null) return;
  for (int a = 1; a < 12; a++) begin
    others += general_to[a];
    if (general_to[a] > 0) per_agent = {per_agent, $sformatf(" agent %0d: %0d", a, general_to[a])};
  end
  outcome = retried ? "RetryAck" : ended != 0 ? "accepted" : "still waiting";
  chx_log::info($sformatf(
                "first general RetryAck in %0d, ReadShared of X arrived in %0d, %s in %0d",
                first_general,
                arrived,
                outcome,
                ended != 0 ? ended : chx_log::cycle
                ));
  chx_log::info($sformatf("general RetryAcks to other agents while it waited:%s", per_agent));
  chx_log::info(
      $sformatf(
      "%0d snoops answered by the test, %0d held at the end", released, env.cl[7].snp_q.size()));
  chx_log::info($sformatf(
                "%0d copy-back RetryAcks and %0d general PCrdGrants in all, RetryAcks:%s",
                copy_back_retries,
                general_grants,
                picks
                ));
  if (first_general == 0 || first_general > arrived)
    chx_log::error("the general class was not refusing first sends when X arrived");
  if (arrived == 0) chx_log::error("ReadShared of X never reached the slice");
  else if (ended == 0)
    chx_log::error($sformatf(
                   "ReadShared of X arrived in %0d and has neither RetryAck nor acceptance %0d cycles later",
                   arrived,
                   fair_retry_deadline
                   ));
  if (others > fair_retry_turns)
    chx_log::error(
        $sformatf(
        "%0d general RetryAcks to other agents while X waited, above %0d", others, fair_retry_turns
        ));

  // the streams stop and every held snoop is answered
  for (int a = 0; a < 12; a++) fair_own[a].delete();
  env.cl[7].hold_snoops = 0;
  wait_txn(t, 4000);
  expect_state(0, x, `CHX_ST_E);
endtask
