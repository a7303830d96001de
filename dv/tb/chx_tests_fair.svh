// Fairness of the issue pick and the retry pick

task run_fair(output bit found);
  found = 1;
  case (name)
    "fair_stream_starve": t_fair_stream_starve();
    "fair_retry_starve": t_fair_retry_starve();
    "fair_grant_starve": t_fair_grant_starve();
    "fair_evict_starve": t_fair_evict_starve();
    "fair_fault_starve": t_fair_fault_starve();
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

// From the RetryAck of a general request in a WriteBack stream to the acceptance of its resend.
// The retry is owed from a few cycles before its RetryAck reaches the port, and the general grant
// is due once it has been owed through 16 grant slots, which here are nearly all cycles. From then
// on no copy-back takes a tracker, and the grant waits for 5 to 9 WriteBacks to give theirs back,
// because it needs 10 available. Each of them waits for the write-back queue, and each B lets one
// write in. The 16 AWIDs are each held about 129 cycles, so 16 Bs come within 130 cycles. The
// grant then takes up to 8 cycles to m_rsp and 3 more for the link, the resend and the link back,
// and the resend may wait about 40 cycles in stage I behind 11 other agents and the bank and set
// rules: 16 + 130 + 8 + 3 + 40, rounded up.
int fair_grant_bound = 200;
int fair_grant_watch = 4000;

// The same wait in an Evict stream at 16 trackers. An Evict gives its tracker back once its Comp
// has left. With three m_rsp buffer entries at the agents, m_rsp carries about 3 flits in 7
// cycles, the credit loop through the slice's output delay and both links. Once the grant is due,
// the Comps of up to 10 Evict trackers, up to 4 copy-back RetryAcks and the grant itself leave in
// about 35 cycles: 16 + 35 + 3 + 40, with a margin for grant slots lost while the RetryAck queue
// is full.
int fair_evict_bound = 120;
int fair_evict_watch = 600;

// WriteBack stream of clusters 1 to 7: lines to write back, and lines without their B
bit wb_on;
int wb_in_flight = 110;
line_t wb_lines[8][$];
int wb_next[8];
int wb_turn;
line_t wb_open[$];

// Evict stream of clusters 1 to 3, with up to evict_depth outstanding each
bit evict_on;
int evict_depth = 8;
line_t evict_lines[4][$];
int evict_next[4];

function int wb_left();
  int n = 0;
  for (int c = 1; c < 8; c++) n += wb_lines[c].size() - wb_next[c];
  return n;
endfunction

// WriteBacks are sent one per cluster in turn until wb_in_flight lack their B
function void copy_back_feed();
  for (int i = wb_open.size() - 1; i >= 0; i--)
  if (env.mem[0].b_log.exists(wb_open[i])) wb_open.delete(i);
  while (wb_on && wb_open.size() < wb_in_flight && wb_left() > 0) begin
    int c = 1 + wb_turn;
    wb_turn = (wb_turn + 1) % 7;
    if (wb_next[c] < wb_lines[c].size()) begin
      line_t l = wb_lines[c][wb_next[c]++];
      void'(env.cl[c].evict(l));
      wb_open.push_back(l);
    end
  end

  if (evict_on)
    for (int c = 1; c <= 3; c++)
    if (env.cl[c].txns.size() < evict_depth && evict_next[c] < evict_lines[c].size())
      void'(env.cl[c].evict(evict_lines[c][evict_next[c]++]));
endfunction

function bit stream_running();
  if (wb_on) return wb_open.size() >= wb_in_flight;
  if (!evict_on) return 0;
  for (int c = 1; c <= 3; c++) if (env.cl[c].txns.size() == 0) return 0;
  return 1;
endfunction

// WriteBacks answered with CompDBIDResp and Evicts with Comp, that is copy-backs accepted
function longint unsigned copy_backs_done();
  longint unsigned n = 0;
  for (int c = 1; c < 8; c++) n += env.cl[c].completed;
  return n;
endfunction

// Cluster 0 sends ReadShared of X into a running copy-back stream. It must get RetryAck of class
// 0, and its resend must be accepted within bound cycles of the RetryAck while the stream still
// runs. Without an acceptance the watch ends watch cycles after the RetryAck. The stream then
// goes on for after cycles, in which copy-backs must be accepted again.
task fair_general_through(line_t x, int bound, int watch, int after);
  chx_txn t = env.cl[0].load(x);
  bit [11:0] key = {4'd0, t.txnid};
  longint unsigned sent = chx_log::cycle;
  longint unsigned retry_at = 0, grant_at = 0, accepted_at = 0;
  longint unsigned copy_backs_at_retry = 0, copy_backs_waiting = 0, copy_backs_after;
  int scan = env.fab.port_log.size();
  int copy_back_retries = 0, copy_back_grants = 0, general_grants = 0;
  bit running_at_bound = 0, running_at_accept = 0;
  longint unsigned end_at;

  while (!env.hung) begin
    copy_back_feed();
    cycles(1);
    for (; scan < env.fab.port_log.size(); scan++) begin
      port_event_t e = env.fab.port_log[scan];
      rsp_flit_t   r;
      if (e.slice != 0 || e.chan != CH_MRSP) continue;
      r = rsp_unpack(e.bits[`CHX_RSP_W-1:0]);
      if (r.opcode == `CHX_RSP_RETRY_ACK && r.agent == 0 && r.txnid == t.txnid) begin
        if (retry_at == 0) retry_at = e.cycle;
        copy_backs_at_retry = copy_backs_done();
        if (r.pcrdtype != 0)
          chx_log::error($sformatf("ReadShared of X got RetryAck class %0d", r.pcrdtype));
      end else if (retry_at != 0 && accepted_at == 0) begin
        if (r.opcode == `CHX_RSP_RETRY_ACK && r.pcrdtype == 1) copy_back_retries++;
        if (r.opcode == `CHX_RSP_PCRD_GRANT && r.pcrdtype == 1) copy_back_grants++;
        if (r.opcode == `CHX_RSP_PCRD_GRANT && r.pcrdtype == 0) begin
          general_grants++;
          if (r.agent == 0 && grant_at == 0) grant_at = e.cycle;
        end
      end
    end
    if (retry_at != 0 && chx_log::cycle == retry_at + bound) running_at_bound = stream_running();
    if (accepted_at == 0 && (env.mon.live[0].exists(key) || t.done)) begin
      accepted_at = chx_log::cycle;
      running_at_accept = stream_running();
      break;
    end
    if (retry_at == 0 && chx_log::cycle > sent + 1000) break;
    if (retry_at != 0 && chx_log::cycle > retry_at + watch) break;
  end
  if (env.hung) return;
  copy_backs_waiting = copy_backs_done() - copy_backs_at_retry;

  chx_log::info($sformatf(
                "ReadShared of X sent in %0d, RetryAck in %0d, PCrdGrant in %0d, resend accepted in %0d",
                sent,
                retry_at,
                grant_at,
                accepted_at
                ));
  chx_log::info($sformatf(
                "while it waited: %0d copy-backs accepted, %0d copy-back RetryAcks, %0d copy-back and %0d general PCrdGrants",
                copy_backs_waiting,
                copy_back_retries,
                copy_back_grants,
                general_grants
                ));
  if (retry_at == 0) begin
    if (accepted_at != 0)
      chx_log::error($sformatf(
                     "ReadShared of X was accepted in %0d without RetryAck, so the stream did not keep the general class out",
                     accepted_at
                     ));
    else chx_log::error("ReadShared of X got neither RetryAck nor acceptance in 1000 cycles");
  end else if (accepted_at == 0)
    chx_log::error($sformatf(
                   "ReadShared of X got RetryAck in %0d and no acceptance in %0d cycles (PCrdGrant %s), bound %0d",
                   retry_at,
                   watch,
                   grant_at != 0 ? $sformatf(
                       "in %0d", grant_at
                   ) : "none",
                   bound
                   ));
  else if (accepted_at > retry_at + bound)
    chx_log::error($sformatf(
                   "ReadShared of X got RetryAck in %0d and its resend was accepted in %0d, %0d cycles later, bound %0d",
                   retry_at,
                   accepted_at,
                   accepted_at - retry_at,
                   bound
                   ));

  // the stream must outlast the wait, or the acceptance shows nothing
  if (retry_at != 0) begin
    end_at = accepted_at != 0 && accepted_at <= retry_at + bound ? accepted_at : retry_at + bound;
    if (end_at == accepted_at ? !running_at_accept : !running_at_bound)
      chx_log::error($sformatf("the copy-back stream had stopped by %0d", end_at));
  end

  // copy-backs get trackers again after the grant
  if (accepted_at != 0 && running_at_accept) begin
    copy_backs_after = copy_backs_done();
    repeat (after) begin
      copy_back_feed();
      cycles(1);
    end
    copy_backs_after = copy_backs_done() - copy_backs_after;
    chx_log::info($sformatf(
                  "%0d copy-backs accepted in the %0d cycles after", copy_backs_after, after));
    if (copy_backs_after == 0)
      chx_log::error($sformatf("no copy-back accepted in the %0d cycles after the resend", after));
  end

  wb_on = 0;
  evict_on = 0;
  wait_txn(t, 4000);
  expect_state(0, x, `CHX_ST_E);
endtask

// Clusters 1 to 7 take 128 lines of slice 0 each in M, then write them back at the rate of the
// B responses, with 110 WriteBacks always lacking their B: 48 in the write-back queue and the
// rest in trackers that wait for it or in retries. Writes take 120 cycles from their last W beat.
// After 1,500 cycles of this, cluster 0 reads a line that nobody holds.
task t_fair_grant_starve();
  line_t x = mk(0, 1000, 9);
  chx_txn prep[$];
  int warmup = 1500;
  longint unsigned accepted;
  void'($value$plusargs("fair_in_flight=%d", wb_in_flight));
  void'($value$plusargs("fair_warmup=%d", warmup));
  void'($value$plusargs("fair_bound=%d", fair_grant_bound));
  cfg.link_lat = 1;
  cfg.snp_delay_min = 1;
  cfg.snp_delay_max = 4;
  cfg.rd_lat = 16;
  cfg.wr_lat = 16;
  cfg.cache_lines = 160;
  reset_dut();

  for (int c = 1; c < 8; c++)
    for (int n = 0; n < 128; n++) begin
      line_t l = mk(0, (c - 1) * 128 + n, 2);
      wb_lines[c].push_back(l);
      prep.push_back(env.cl[c].store(l));
    end
  foreach (prep[i]) wait_txn(prep[i]);
  prep.delete();
  for (int c = 1; c < 8; c++) foreach (wb_lines[c][i]) expect_state(c, wb_lines[c][i], `CHX_ST_M);

  cfg.wr_lat = 120;
  wb_on = 1;
  accepted = copy_backs_done();
  repeat (warmup) begin
    copy_back_feed();
    cycles(1);
  end
  chx_log::info($sformatf(
                "%0d WriteBacks sent, %0d accepted and %0d without their B",
                896 - wb_left(),
                copy_backs_done() - accepted,
                wb_open.size()
                ));
  fair_general_through(x, fair_grant_bound, fair_grant_watch, 300);
endtask

// At 16 trackers and 64 sets, clusters 1 to 3 hold 320 clean lines of slice 0 each, five in every
// set, and evict them with up to evict_depth Evicts outstanding each. Cluster 0 then reads a line
// of set 7, which has one way left. The agents keep only three m_rsp buffer entries, because with
// Comps leaving at one per cycle an Evict holds its tracker too briefly for the stream to fill the
// pool. Comps then queue in the slice and the stream keeps trackers up to the copy-back bound.
task t_fair_evict_starve();
  line_t x = mk(0, 7, 100);
  chx_txn prep[$];
  int warmup = 100;
  int mrsp_depth = 3;
  int hold_pct = 0;
  void'($value$plusargs("fair_evict_depth=%d", evict_depth));
  void'($value$plusargs("fair_mrsp_depth=%d", mrsp_depth));
  void'($value$plusargs("fair_hold_pct=%d", hold_pct));
  void'($value$plusargs("fair_warmup=%d", warmup));
  void'($value$plusargs("fair_bound=%d", fair_evict_bound));
  if (`CHX_NUM_TRK != 16 || `CHX_NUM_SETS != 64) begin
    chx_log::error("fair_evict_starve runs on the build with 16 trackers and 64 sets");
    return;
  end
  cfg.link_lat = 1;
  cfg.snp_delay_min = 1;
  cfg.snp_delay_max = 4;
  cfg.rd_lat = 16;
  cfg.wr_lat = 16;
  cfg.cache_lines = 400;
  cfg.mrsp_depth = mrsp_depth;
  reset_dut();

  // one tag per set at a time, so that no cluster runs out of TxnIDs
  for (int n = 0; n < 320; n += 64) begin
    for (int c = 1; c <= 3; c++)
    for (int set = 0; set < 64; set++) begin
      line_t l = mk(0, set, 1 + (c - 1) * 5 + n / 64);
      evict_lines[c].push_back(l);
      prep.push_back(env.cl[c].load(l));
    end
    foreach (prep[m]) wait_txn(prep[m]);
    prep.delete();
  end

  cfg.hold_pct = hold_pct;
  evict_on = 1;
  repeat (warmup) begin
    copy_back_feed();
    cycles(1);
  end
  fair_general_through(x, fair_evict_bound, fair_evict_watch, 100);
endtask

// Bound of the copy-back PCrdGrant in m_rsp flits from the RetryAck, by the grant slots of
// Trackers and classes. A slot comes in every cycle in which the RetryAck and PCrdGrant queue has
// room, and a full queue frees an entry at least with every second m_rsp flit, so n slots come
// within 2n flits. The retry is owed before its RetryAck leaves, and only cluster 1 is owed a
// copy-back retry, so one wait: 17 slots (34 flits). Then the Comp FAULT transactions already
// accepted hold the trackers the grant needs. Each issue left at least one tracker available, so
// five Comps must leave, each within two flits while the queue takes turns on m_rsp (10). The
// grant then leaves the queue within two flits per entry, 2 with nothing ahead of it: 46 in all.
// With general retries beside it, at most one general grant goes first with its own wait of 17
// slots and nine Comps (34 + 18), and up to three flits are ahead of the grant in the queue (6 more).
int fair_fault_flits = 46;
int fair_fault_general_flits = 58;

// A resend with a grant is in hand and reserves nothing, so by Pipeline and latency it is
// accepted within 224 cycles of becoming a candidate, 2 cycles after it reaches the port
int fair_fault_resend_bound = 226;
int fair_fault_watch = 4000;

// Comp FAULT stream of agents 8 to 11: requests each keeps waiting at the fabric, and the open
// requests sent with a SRCID above 11, which no agent tracks, by SRCID and TxnID
int fault_queued = 2;
bit fault_on;
longint unsigned fault_open[bit [11:0]];
bit [7:0] fault_txnid[4];
int fault_next[4];
int fault_scan;
longint unsigned fault_comps;
int fault_comps_of[16];
int fault_longest;
string fault_longest_of;

// every open Comp FAULT request by SRCID and TxnID: opcode, cycle queued at the fabric and cycle
// of its acceptance event, and by opcode the number that waited long for their Comp
int fault_op[bit [11:0]];
longint unsigned fault_queued_at[bit [11:0]];
longint unsigned fault_accepted_at[bit [11:0]];
int fault_long_wait = 200;
int fault_long_of[int];

// clusters that keep a ReadShared of a new line outstanding, 0 for none
int fault_general;
int fault_general_next[8];

// what the port showed of the WriteBack watched
bit [7:0] fault_wb_txnid;
longint unsigned fault_retry_at, fault_grant_at;
int fault_retry_class;
int fault_flits, fault_grant_flits;
int fault_general_grants, fault_general_retries;

function int fault_waiting(int b);
  int n = 0;
  foreach (env.fab.req_q[0][i]) begin
    int a = int'(req_unpack(env.fab.req_q[0][i]).srcid);
    if (a == 8 + b || a == 12 + b) n++;
  end
  return n;
endfunction

// One request of agent 8+b that slice 0 must end with Comp FAULT at once: a cluster opcode, a
// reserved opcode, a line of another slice, or SRCID 12+b, drawn at random. Each open request of
// a SRCID has a line of its own.
function void fault_send(int b);
  int kind = $urandom_range(3);
  int op;
  line_t l;
  bit found = 0;
  if (kind == 3) begin
    req_flit_t r = '{default: 0};
    r.opcode = `CHX_OP_READ_ONCE;
    r.srcid = 4'(12 + b);
    r.allowretry = 1;
    do fault_txnid[b]++; while (fault_open.exists({r.srcid, fault_txnid[b]}));
    r.txnid = fault_txnid[b];
    r.addr = mk(0, r.txnid % 64, 400 + 4 * (r.txnid / 64) + b);
    fault_open[{r.srcid, r.txnid}] = chx_log::cycle;
    fault_note({r.srcid, r.txnid}, r.opcode);
    env.fab.send_req(0, r);
    env.mon.note_request(0, r);
    return;
  end

  for (int tries = 0; tries < 64 && !found; tries++) begin
    int n = fault_next[b];
    fault_next[b] = (n + 1) % 64;
    l = mk(kind == 2 ? 1 + n % 3 : 0, n, 300 + b);
    found = !env.io[b].line_busy(l);
  end
  if (!found) return;
  case (kind)
    0: begin
      int cluster_ops[5] = '{
          `CHX_OP_READ_SHARED,
          `CHX_OP_READ_UNIQUE,
          `CHX_OP_CLEAN_UNIQUE,
          `CHX_OP_WRITE_BACK,
          `CHX_OP_EVICT
      };
      op = cluster_ops[$urandom_range(4)];
    end
    1: op = $urandom_range(15, 7);
    default: op = `CHX_OP_READ_ONCE;
  endcase
  begin
    chx_txn t = env.io[b].raw(op, l, 0);
    fault_note({4'(8 + b), t.txnid}, op);
  end
endfunction

function void fault_note(bit [11:0] key, int op);
  fault_op[key] = op;
  fault_queued_at[key] = chx_log::cycle;
  fault_accepted_at[key] = 0;
endfunction

// acceptance events of the open Comp FAULT requests, and those accepted ahead of an earlier
// arrival of their own SRCID
int fault_overtaken;
string fault_overtaken_of;

function void fault_watch_accept();
  foreach (fault_queued_at[key])
  if (fault_accepted_at[key] == 0 && env.mon.live[0].exists(key)) begin
    fault_accepted_at[key] = chx_log::cycle;
    if (!env.mon.arrival[0].exists(key)) continue;
    foreach (fault_queued_at[other])
    if (other[11:8] == key[11:8] && fault_accepted_at[other] == 0 && env.mon.arrival[0].exists(
            other
        ) && env.mon.arrival[0][other] < env.mon.arrival[0][key]) begin
      if (fault_overtaken == 0)
        fault_overtaken_of = $sformatf(
            "SRCID %0d txn %0d at the slice in %0d accepted by %0d, txn %0d at the slice in %0d not",
            key[11:8],
            key[7:0],
            env.mon.arrival[0][key],
            chx_log::cycle,
            other[7:0],
            env.mon.arrival[0][other]
        );
      fault_overtaken++;
    end
  end
endfunction

function void fault_feed();
  for (int b = 0; b < 4 && fault_on; b++)
  for (int n = fault_waiting(b); n < fault_queued; n++) fault_send(b);
  for (int c = 2; c < 2 + fault_general && fault_on; c++)
  if (env.cl[c].outstanding() == 0) begin
    void'(env.cl[c].load(
        mk(0, fault_general_next[c] % 64, 500 + 8 * (fault_general_next[c] / 64) + c)
    ));
    fault_general_next[c]++;
  end
endfunction

// m_rsp of slice 0: Comp FAULT counts and waits, SRCIDs above 11 closed, and what cluster 1 and
// the general class got
function void fault_watch_port();
  for (; fault_scan < env.fab.port_log.size(); fault_scan++) begin
    port_event_t e = env.fab.port_log[fault_scan];
    rsp_flit_t r;
    bit [11:0] key;
    if (e.slice != 0 || e.chan != CH_MRSP) continue;
    r   = rsp_unpack(e.bits[`CHX_RSP_W-1:0]);
    key = {r.agent, r.txnid};
    if (fault_retry_at != 0 && fault_grant_at == 0) fault_flits++;
    if (r.opcode == `CHX_RSP_RETRY_ACK && r.pcrdtype == 0) fault_general_retries++;
    if (r.opcode == `CHX_RSP_PCRD_GRANT && r.pcrdtype == 0) fault_general_grants++;

    if (r.opcode == `CHX_RSP_COMP && r.err == `CHX_ERR_FAULT && r.agent >= 8) begin
      fault_comps++;
      fault_comps_of[r.agent]++;
      if (fault_queued_at.exists(key)) begin
        int waited = int'(e.cycle - fault_queued_at[key]);
        if (waited > fault_long_wait) fault_long_of[fault_op[key]]++;
        if (waited > fault_longest) begin
          fault_longest = waited;
          fault_longest_of = $sformatf(
              "SRCID %0d txn %0d %s, queued in %0d, at the slice in %0d, accepted in %0d, Comp in %0d",
              r.agent,
              r.txnid,
              req_name(
                  fault_op[key]
              ),
              fault_queued_at[key],
              env.mon.arrival[0].exists(
                  key
              ) ? env.mon.arrival[0][key] : 0,
              fault_accepted_at[key],
              e.cycle
          );
        end
        fault_op.delete(key);
        fault_queued_at.delete(key);
        fault_accepted_at.delete(key);
      end
    end
    if (r.agent >= 12) begin
      if (!fault_open.exists(key) || r.opcode != `CHX_RSP_COMP || r.err != `CHX_ERR_FAULT)
        chx_log::error($sformatf(
                       "%s status %0d to SRCID %0d txn %0d, which has no such request open",
                       rsp_name(
                           r.opcode
                       ),
                       r.err,
                       r.agent,
                       r.txnid
                       ));
      fault_open.delete(key);
      env.mon.live[0].delete(key);
    end

    if (r.agent != 1) continue;
    if (r.opcode == `CHX_RSP_RETRY_ACK && r.txnid == fault_wb_txnid && fault_retry_at == 0) begin
      fault_retry_at    = e.cycle;
      fault_retry_class = int'(r.pcrdtype);
    end
    if (r.opcode == `CHX_RSP_PCRD_GRANT && r.pcrdtype == 1 && fault_retry_at != 0 &&
        fault_grant_at == 0) begin
      fault_grant_at = e.cycle;
      fault_grant_flits = fault_flits;
    end
  end
endfunction

task fault_cycles(int n);
  repeat (n) begin
    fault_feed();
    cycles(1);
    fault_watch_accept();
    fault_watch_port();
  end
endtask

// Cluster 1 takes 8 lines of slice 0 in M. From then on every credit comes back 12 cycles after
// its flit, and agents 8 to 11 keep two requests each waiting at the fabric that end with Comp
// FAULT at once. After 600 cycles of this, cluster 1 writes one of its lines back. It must get
// RetryAck of class 1, its copy-back PCrdGrant must come within the bound in m_rsp flits and the
// resend must be accepted within its bound, while Comp FAULT responses still arrive after the
// grant. The stream then stops, and every request must end. With +fair_general=n, clusters 2 to
// n+1 also keep a ReadShared of a line no agent holds outstanding from 20 cycles before the
// WriteBack, so that general RetryAcks and grants share the queue with the copy-back ones.
task t_fair_fault_starve();
  line_t own[$];
  chx_txn prep[$], wb;
  int warmup = 600;
  int after = 100;
  int flit_bound;
  bit [11:0] key;
  longint unsigned sent, resent_at = 0, accepted_at = 0, stopped_at;
  longint unsigned comps_at_retry = 0, comps_at_grant = 0, comps_at_stop;
  int waited = 0;
  longint unsigned io_done = 0, io_faults = 0;
  string listing = "";
  void'($value$plusargs("fair_warmup=%d", warmup));
  void'($value$plusargs("fair_general=%d", fault_general));
  void'($value$plusargs("fair_watch=%d", fair_fault_watch));
  flit_bound = fair_fault_flits + (fault_general > 0 ? fair_fault_general_flits : 0);
  void'($value$plusargs("fair_flits=%d", flit_bound));
  errors_allowed = 1;
  cfg.link_lat = 1;
  cfg.snp_delay_min = 1;
  cfg.snp_delay_max = 2;
  cfg.rd_lat = 16;
  cfg.wr_lat = 16;
  reset_dut();

  for (int n = 0; n < 8; n++) begin
    line_t l = mk(0, 8 + n, 3);
    own.push_back(l);
    prep.push_back(env.cl[1].store(l));
  end
  foreach (prep[i]) wait_txn(prep[i]);
  foreach (own[i]) expect_state(1, own[i], `CHX_ST_M);

  cfg.crd_delay = 12 - 2 * cfg.link_lat;
  fault_on = 1;
  fault_scan = env.fab.port_log.size();
  begin
    int general = fault_general;
    fault_general = 0;
    fault_cycles(warmup - 20);
    fault_general = general;
    fault_cycles(20);
  end

  wb = env.cl[1].evict(own[$urandom_range(7)]);
  fault_wb_txnid = wb.txnid;
  key = {4'd1, wb.txnid};
  sent = chx_log::cycle;
  while (!env.hung) begin
    fault_cycles(1);
    if (fault_retry_at != 0 && comps_at_retry == 0) comps_at_retry = fault_comps;
    if (fault_grant_at != 0 && comps_at_grant == 0) comps_at_grant = fault_comps;
    if (fault_retry_at != 0 && resent_at == 0 && env.mon.arrival[0].exists(
            key
        ) && env.mon.arrival[0][key] > fault_retry_at)
      resent_at = env.mon.arrival[0][key];
    if (env.mon.live[0].exists(key) || wb.done) begin
      accepted_at = chx_log::cycle;
      break;
    end
    if (fault_retry_at == 0 && chx_log::cycle > sent + 1000) break;
    if (fault_retry_at != 0 && chx_log::cycle > fault_retry_at + fair_fault_watch) break;
  end
  if (env.hung) return;
  if (accepted_at != 0) fault_cycles(after);
  comps_at_stop = fault_comps;
  stopped_at = chx_log::cycle;

  chx_log::info($sformatf(
                "WriteBack sent in %0d, RetryAck in %0d, copy-back PCrdGrant in %0d, resend at the slice in %0d and accepted in %0d",
                sent,
                fault_retry_at,
                fault_grant_at,
                resent_at,
                accepted_at
                ));
  if (fault_retry_at != 0 && fault_grant_at != 0)
    chx_log::info($sformatf(
                  "grant %0d cycles and %0d m_rsp flits after the RetryAck (bound %0d flits), acceptance %s",
                  fault_grant_at - fault_retry_at,
                  fault_grant_flits,
                  flit_bound,
                  accepted_at != 0 ? $sformatf(
                      "%0d cycles after the RetryAck", accepted_at - fault_retry_at
                  ) : "none"
                  ));
  chx_log::info($sformatf(
                "Comp FAULT responses: %0d before the RetryAck, %0d from it to the grant, %0d from the grant to %0d",
                comps_at_retry,
                (fault_grant_at != 0 ? comps_at_grant : comps_at_stop) - comps_at_retry,
                fault_grant_at != 0 ? comps_at_stop - comps_at_grant : 0,
                stopped_at
                ));
  if (fault_general > 0)
    chx_log::info($sformatf(
                  "%0d general RetryAcks and %0d general PCrdGrants by %0d",
                  fault_general_retries,
                  fault_general_grants,
                  stopped_at
                  ));

  if (fault_retry_at == 0) begin
    if (accepted_at != 0)
      chx_log::error($sformatf(
                     "WriteBack accepted in %0d without RetryAck, so the stream did not keep copy-backs out",
                     accepted_at
                     ));
    else chx_log::error("WriteBack got neither RetryAck nor acceptance in 1000 cycles");
  end else begin
    if (fault_retry_class != 1)
      chx_log::error($sformatf("WriteBack got RetryAck class %0d", fault_retry_class));
    if (fault_grant_at == 0)
      chx_log::error($sformatf(
                     "no copy-back PCrdGrant to cluster 1 in the %0d cycles after its RetryAck in %0d, %0d m_rsp flits",
                     fair_fault_watch,
                     fault_retry_at,
                     fault_flits
                     ));
    else if (fault_grant_flits > flit_bound)
      chx_log::error($sformatf(
                     "copy-back PCrdGrant in %0d, %0d m_rsp flits after the RetryAck in %0d, bound %0d",
                     fault_grant_at,
                     fault_grant_flits,
                     fault_retry_at,
                     flit_bound
                     ));
    if (accepted_at == 0)
      chx_log::error($sformatf(
                     "resent WriteBack not accepted in the %0d cycles after its RetryAck (at the slice in %0d)",
                     fair_fault_watch,
                     resent_at
                     ));
    else if (resent_at == 0 || accepted_at > resent_at + fair_fault_resend_bound)
      chx_log::error($sformatf(
                     "resent WriteBack at the slice in %0d and accepted in %0d, bound %0d cycles",
                     resent_at,
                     accepted_at,
                     fair_fault_resend_bound
                     ));
    if (fault_grant_at != 0 && comps_at_stop == comps_at_grant)
      chx_log::error($sformatf(
                     "no Comp FAULT response from the grant in %0d to %0d, so the stream had stopped",
                     fault_grant_at,
                     stopped_at
                     ));
  end

  // the streams stop and every request ends
  fault_on = 0;
  wait_txn(wb);
  while (!env.hung && waited < 4000 && (fault_open.size() > 0 || env.outstanding() > 0)) begin
    cycles(1);
    fault_watch_accept();
    fault_watch_port();
    waited++;
  end
  if (fault_open.size() > 0)
    chx_log::error($sformatf("%0d requests with a SRCID above 11 have no Comp", fault_open.size()));
  for (int b = 0; b < 4; b++) begin
    io_done += env.io[b].completed;
    io_faults += env.io[b].errors_seen;
  end
  expect_eq("I/O requests ended without Comp FAULT", io_done - io_faults, 0);
  for (int c = 0; c < 8; c++)
    expect_eq($sformatf("error completions of cluster %0d", c), env.cl[c].errors_seen, 0);
  for (int a = 8; a < 16; a++) listing = {listing, $sformatf(" %0d", fault_comps_of[a])};
  chx_log::info($sformatf("%0d Comp FAULT responses, to SRCIDs 8 to 15:%s", fault_comps, listing));
  chx_log::info($sformatf(
                "longest wait for a Comp FAULT %0d cycles: %s", fault_longest, fault_longest_of));
  if (fault_overtaken > 0)
    chx_log::info($sformatf(
                  "%0d acceptances of a Comp FAULT request ahead of an earlier arrival of its SRCID, first: %s",
                  fault_overtaken,
                  fault_overtaken_of
                  ));
  listing = "";
  foreach (fault_long_of[op])
    listing = {listing, $sformatf(" %s %0d", req_name(op), fault_long_of[op])};
  if (listing != "")
    chx_log::info(
        $sformatf(
        "Comp FAULT requests that waited more than %0d cycles:%s", fault_long_wait, listing));
  foreach (own[i]) expect_state(1, own[i], own[i] == wb.line ? `CHX_ST_I : `CHX_ST_M);
endtask
