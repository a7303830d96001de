// Fairness of the issue pick and the retry pick

task run_fair(output bit found);
  found = 1;
  case (name)
    "fair_stream_starve": t_fair_stream_starve();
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

