// Flow tests on one or two lines

task t_smoke();
  chx_txn t[$];
  bit [31:0] value;
  reset_dut();
  for (int k = 0; k < 4; k++) begin
    apb.read(14'(k << 12), value);
    expect_eq($sformatf("slice %0d ID", k), value, 32'h43480100);
    apb.read(14'(k << 12) + 14'h00c, value);
    expect_eq($sformatf("slice %0d STATUS", k), value, 1);
  end
  for (int k = 0; k < 4; k++) begin
    t.push_back(env.cl[k].load(mk(k, 1, 1)));
    t.push_back(env.io[k].write_unique(mk(k, 2, 1), 0, 0));
  end
  foreach (t[i]) wait_txn(t[i]);
endtask

task t_read_miss();
  chx_txn t;
  reset_dut();
  for (int k = 0; k < 4; k++) begin
    line_t x = mk(k, 3, 7);
    t = env.cl[k].load(x);
    wait_txn(t);
    expect_state(k, x, `CHX_ST_E);
    expect_eq("memory reads", reads_of(x), 1);
    // a second load hits in the cache
    t = env.cl[k].load(x);
    expect_eq("hit completes at once", t.done, 1);
  end
  // ReadUnique and ReadOnce misses
  t = env.cl[4].store(mk(1, 4, 9));
  wait_txn(t);
  expect_state(4, mk(1, 4, 9), `CHX_ST_M);
  t = env.io[0].read_once(mk(2, 5, 9));
  wait_txn(t);
  expect_eq("ReadOnce memory reads", reads_of(mk(2, 5, 9)), 1);
endtask

task t_read_hit_fwd();
  line_t  x = mk(0, 10, 3);
  chx_txn t;
  reset_dut();
  wait_txn(env.cl[0].load(x));
  expect_state(0, x, `CHX_ST_E);
  t = env.cl[1].load(x);
  wait_txn(t);
  expect_state(0, x, `CHX_ST_S);
  expect_state(1, x, `CHX_ST_S);
  expect_eq("SnpSharedFwd to cluster 0", count_snoops(`CHX_SNP_SHARED_FWD, x, 0), 1);
  expect_eq("memory reads", reads_of(x), 1);
  // a third reader is served by one sharer
  wait_txn(env.cl[2].load(x));
  expect_eq("forwarding snoops", count_snoops(`CHX_SNP_SHARED_FWD, x), 2);
  expect_eq("memory reads", reads_of(x), 1);
  // ReadOnce of a held line is forwarded too
  wait_txn(env.io[1].read_once(x));
  expect_eq("SnpOnceFwd", count_snoops(`CHX_SNP_ONCE_FWD, x), 1);
  expect_eq("memory reads", reads_of(x), 1);
endtask

task t_read_hit_owned();
  line_t x = mk(1, 11, 3);
  reset_dut();
  wait_txn(env.cl[0].store(x));
  expect_state(0, x, `CHX_ST_M);
  wait_txn(env.cl[1].load(x));
  expect_state(0, x, `CHX_ST_O);
  expect_state(1, x, `CHX_ST_S);
  expect_eq("memory writes", writes_of(x), 0);
  // the owner keeps forwarding
  wait_txn(env.cl[2].load(x));
  expect_eq("SnpSharedFwd to the owner", count_snoops(`CHX_SNP_SHARED_FWD, x, 0), 2);
  // the owner writes back and a later reader gets memory
  wait_txn(env.cl[0].evict(x));
  cycles(300);
  expect_eq("memory writes", writes_of(x), 1);
  expect_eq("counter in memory", counter_of(env.mem[1].peek(x)), env.chk.base[x] + 1);
endtask

task t_read_unique_two_phase();
  line_t  x = mk(2, 12, 3);
  chx_txn t;
  longint unsigned inv, fwd;
  reset_dut();
  for (int a = 0; a < 3; a++) wait_txn(env.cl[a].load(x));
  cfg.slow_snp_agent = 1;
  cfg.slow_snp_cycles = 60;
  t = env.cl[5].store(x);
  wait_txn(t);
  expect_state(5, x, `CHX_ST_M);
  for (int a = 0; a < 3; a++) expect_state(a, x, `CHX_ST_I);
  inv = snoop_cycle(`CHX_SNP_INVALID, x);
  fwd = snoop_cycle(`CHX_SNP_UNIQUE_FWD, x);
  expect_eq("SnpInvalid flits", count_snoops(`CHX_SNP_INVALID, x), 1);
  expect_eq("SnpUniqueFwd flits", count_snoops(`CHX_SNP_UNIQUE_FWD, x), 1);
  if (inv == 0 || fwd == 0 || fwd < inv + 60)
    chx_log::error(
        $sformatf(
        "SnpUniqueFwd at %0d did not wait for the slow SnpInvalid answer (sent %0d)", fwd, inv));
  expect_eq("memory reads", reads_of(x), 1);
endtask

task t_clean_unique();
  line_t x = mk(3, 13, 3);
  reset_dut();
  wait_txn(env.cl[0].load(x));
  wait_txn(env.cl[1].load(x));
  // sole sharer upgrades without snoops
  wait_txn(env.cl[1].evict(x));
  wait_txn(env.cl[0].store(x));
  expect_state(0, x, `CHX_ST_M);
  // shared upgrade invalidates the other sharer first
  wait_txn(env.cl[2].load(x));
  wait_txn(env.cl[3].load(x));
  wait_txn(env.cl[2].store(x));
  expect_state(2, x, `CHX_ST_M);
  expect_state(3, x, `CHX_ST_I);
  expect_state(0, x, `CHX_ST_I);
  expect_eq("CleanUnique snoops", count_snoops(`CHX_SNP_INVALID, x), 1);
endtask

task t_clean_unique_as_read_unique();
  line_t x = mk(0, 14, 3);
  chx_txn t0, t1;
  reset_dut();
  wait_txn(env.cl[0].load(x));
  wait_txn(env.cl[1].load(x));
  t0 = env.cl[0].store(x);
  cycles(1);
  t1 = env.cl[1].store(x);
  wait_txn(t0);
  wait_txn(t1);
  if (t0.op != `CHX_OP_CLEAN_UNIQUE || t1.op != `CHX_OP_CLEAN_UNIQUE)
    chx_log::error("both stores should start as CleanUnique");
  expect_eq("first CleanUnique completes with Comp", t0.beats, 0);
  expect_eq("second CleanUnique served with data", t1.beats, 2);
  expect_state(1, x, `CHX_ST_M);
  expect_state(0, x, `CHX_ST_I);
endtask

task t_write_back();
  line_t x = mk(1, 15, 3);
  reset_dut();
  wait_txn(env.cl[0].store(x));
  wait_txn(env.cl[0].evict(x));
  cycles(300);
  expect_eq("CopyBackWrData beats", count_dat_in(`CHX_DAT_CB_WR_DATA, 0), 2);
  expect_eq("memory writes", writes_of(x), 1);
  expect_eq("counter in memory", counter_of(env.mem[1].peek(x)), env.chk.base[x] + 1);
  // the entry is gone, so the next reader gets E from memory without a snoop
  wait_txn(env.cl[1].load(x));
  expect_state(1, x, `CHX_ST_E);
  expect_eq("snoops", count_snoops(-1, x), 0);
endtask

task t_write_back_cancel();
  line_t x = mk(2, 16, 3);
  chx_txn t1, t0;
  reset_dut();
  wait_txn(env.cl[0].store(x));
  // the ReadUnique reaches the home ahead of the WriteBack
  t1 = env.cl[1].store(x);
  cycles(1);
  t0 = env.cl[0].evict(x);
  wait_txn(t1);
  wait_txn(t0);
  cycles(300);
  expect_eq("cancelled write beats", count_dat_in(`CHX_DAT_CB_WR_CANCEL, 0), 2);
  expect_eq("memory writes", writes_of(x), 0);
  expect_state(1, x, `CHX_ST_M);
  expect_eq("counter", counter_of(env.cl[1].cache[x].data), env.chk.base[x] + 2);
endtask

task t_evict();
  line_t x = mk(3, 17, 3);
  reset_dut();
  wait_txn(env.cl[0].load(x));
  wait_txn(env.cl[0].evict(x));
  expect_eq("Comp for Evict", count_mrsp(`CHX_RSP_COMP, 0), 1);
  wait_txn(env.cl[1].load(x));
  expect_state(1, x, `CHX_ST_E);
  expect_eq("snoops", count_snoops(-1, x), 0);
  expect_eq("memory reads", reads_of(x), 2);
endtask

task t_write_unique_full();
  line_t  x = mk(0, 18, 3);
  chx_txn t;
  env.chk.full_line[x] = 1;
  reset_dut();
  // miss
  wait_txn(env.io[0].write_unique(x, 1, 0));
  cycles(300);
  expect_eq("memory writes", writes_of(x), 1);
  // hit on two sharers
  wait_txn(env.cl[0].load(x));
  wait_txn(env.cl[1].load(x));
  t = env.io[1].write_unique(x, 1, 0);
  wait_txn(t);
  expect_state(0, x, `CHX_ST_I);
  expect_state(1, x, `CHX_ST_I);
  expect_eq("SnpInvalid flits", count_snoops(`CHX_SNP_INVALID, x), 1);
  wait_txn(env.cl[2].load(x));
  if (env.cl[2].cache[x].data != env.chk.full_pattern(1, 1))
    chx_log::error("reader does not see the last whole-line write");
endtask

task t_write_unique_partial();
  line_t x = mk(1, 19, 3);
  reset_dut();
  // a dirty copy is merged under the written lane
  wait_txn(env.cl[0].store(x));
  wait_txn(env.io[1].write_unique(x, 0, 0));
  expect_state(0, x, `CHX_ST_I);
  expect_eq("SnpRespData beats", count_dat_in(`CHX_DAT_SNP_RESP_DATA, 0), 2);
  cycles(300);
  expect_eq("counter in memory", counter_of(env.mem[1].peek(x)), env.chk.base[x] + 1);
  expect_eq("lane in memory", lane_value(env.mem[1].peek(x), 1), 1);
  // every lane on a line without holders
  for (int a = 0; a < 4; a++) wait_txn(env.io[a].write_unique(x, 0, a[0]));
  cycles(300);
  for (int a = 0; a < 4; a++) expect_eq("lane", lane_value(env.mem[1].peek(x), a), a == 1 ? 2 : 1);
endtask

task t_ordered_write_litmus();
  line_t d = mk(0, 20, 3);
  line_t f = mk(1, 20, 4);
  chx_txn td, tf;
  int seen_new = 0;
  reset_dut();
  // cluster 2 holds the data line and answers snoops slowly
  wait_txn(env.cl[2].load(d));
  cfg.slow_snp_agent = 2;
  cfg.slow_snp_cycles = 200;
  td = env.io[0].write_unique(d, 0, 1);
  tf = env.io[0].write_unique(f, 0, 1);
  // cluster 3 reads the flag, then the data
  for (int i = 0; i < 60 && seen_new < 3; i++) begin
    chx_txn r;
    r = env.cl[3].load(f);
    wait_txn(r);
    if (lane_value(env.cl[3].cache[f].data, 0) != 0) begin
      seen_new++;
      r = env.cl[3].load(d);
      wait_txn(r);
      if (lane_value(env.cl[3].cache[d].data, 0) == 0)
        chx_log::error("ordered writes seen out of order: new flag with old data");
      wait_txn(env.cl[3].evict(d));
    end
    wait_txn(env.cl[3].evict(f));
    cycles(10);
  end
  wait_txn(td);
  wait_txn(tf);
  if (seen_new == 0) chx_log::error("flag write never observed");
  if (tf.end_cycle < td.end_cycle) chx_log::error("ordered writes completed out of order");
endtask

// Trackers are held by snoops left unanswered, then by WriteBacks whose data is held back. Once
// the 56th general request's retry has been owed through 16 grant slots the general grant is due,
// and from then on copy-backs are refused until it has gone out, so the copy-back checks with a
// full general class come before the 56th request.
task t_retry(int cls);
  chx_txn held[$], t[$], probe, late;
  int n;
  longint unsigned general_at, copy_back_at;
  cfg.cache_lines = 80;
  reset_dut();
  // cluster 0 owns 60 lines of slice 0, cluster 1 has 8 dirty lines there
  for (int i = 0; i < 60; i++) t.push_back(env.cl[0].load(mk(0, 100 + i, 1)));
  for (int i = 0; i < 8; i++) t.push_back(env.cl[1].store(mk(0, 400 + i, 1)));
  for (int i = 0; i < 8; i++) t.push_back(env.cl[2].load(mk(0, 500 + i, 1)));
  foreach (t[i]) wait_txn(t[i]);
  t.delete();
  env.cl[0].hold_snoops = 1;
  // 55 general requests wait on cluster 0
  for (int i = 0; i < 55; i++) held.push_back(env.cl[2+i%6].load(mk(0, 100 + i, 1)));
  cycles(200);
  expect_eq("RetryAck before the pool is full", count_mrsp(`CHX_RSP_RETRY_ACK), 0);
  if (cls == 0) begin
    // copy-backs still get trackers
    for (int i = 0; i < 4; i++) t.push_back(env.cl[2].evict(mk(0, 500 + i, 1)));
    foreach (t[i]) wait_txn(t[i], 300);
    expect_eq("copy-back retries", count_retry(1), 0);
  end else begin
    // four WriteBacks fill the copy-back reserve and the fifth is retried
    env.cl[1].hold_wb_data = 1;
    for (int i = 0; i < 4; i++) begin
      t.push_back(env.cl[1].evict(mk(0, 400 + i, 1)));
      cycles(20);
    end
    cycles(100);
    expect_eq("copy-back retries with 59 live trackers", count_retry(1), 0);
    t.push_back(env.cl[1].evict(mk(0, 404, 1)));
    cycles(100);
    expect_eq("RetryAck class 1 for the 60th tracker", count_retry(1), 1);
  end

  // the 56th general request is retried
  probe = env.cl[3].load(mk(0, 155, 1));
  cycles(100);
  expect_eq("RetryAck class 0 for the 56th general request", count_retry(0), 1);

  // the general grant is due, so no copy-back gets a tracker or a grant
  if (cls == 1) begin
    env.cl[1].hold_wb_data = 0;
    cycles(100);
  end
  late = env.cl[2].evict(mk(0, 504, 1));
  cycles(100);
  expect_eq("RetryAck class 1 for a copy-back while the general grant is due", count_class(
            `CHX_RSP_RETRY_ACK, 1, 2), 1);
  if (late.done) chx_log::error("a copy-back was accepted while the general grant was due");
  expect_eq("copy-back PCrdGrants while the general grant is due", class_grants(1), 0);

  // release everything: every retried request is granted, resent and accepted
  env.cl[0].hold_snoops = 0;
  foreach (held[i]) wait_txn(held[i], 3000);
  wait_txn(probe, 3000);
  wait_txn(late, 3000);
  foreach (t[i]) wait_txn(t[i], 3000);
  n = count_mrsp(`CHX_RSP_PCRD_GRANT);
  expect_eq("PCrdGrant for every RetryAck", n, count_mrsp(`CHX_RSP_RETRY_ACK));
  if (probe.resends != 1) chx_log::error("retried request was not resent once");
  if (late.resends != 1)
    chx_log::error("copy-back refused for the general grant was not resent once");
  general_at   = first_class_grant(0);
  copy_back_at = first_class_grant(1);
  if (general_at == 0 || copy_back_at == 0 || copy_back_at < general_at)
    chx_log::error($sformatf(
                   "first general PCrdGrant in %0d, first copy-back PCrdGrant in %0d, expected the general one first",
                   general_at,
                   copy_back_at
                   ));

  // The drain counts no write between its last data beat and the write-back queue, so the last
  // WriteBack, granted only after the release, gets time to reach memory before it.
  cycles(300);
endtask

function longint unsigned first_class_grant(int cls);
  foreach (env.fab.port_log[i]) begin
    port_event_t e = env.fab.port_log[i];
    rsp_flit_t   r;
    if (e.chan != CH_MRSP) continue;
    r = rsp_unpack(e.bits[`CHX_RSP_W-1:0]);
    if (r.opcode == `CHX_RSP_PCRD_GRANT && r.pcrdtype == 2'(cls)) return e.cycle;
  end
  return 0;
endfunction

function int class_grants(int cls);
  int n = 0;
  foreach (env.fab.port_log[i]) begin
    port_event_t e = env.fab.port_log[i];
    rsp_flit_t   r;
    if (e.chan != CH_MRSP) continue;
    r = rsp_unpack(e.bits[`CHX_RSP_W-1:0]);
    if (r.opcode == `CHX_RSP_PCRD_GRANT && r.pcrdtype == 2'(cls)) n++;
  end
  return n;
endfunction

function int count_retry(int cls);
  int n = 0;
  foreach (env.fab.port_log[i]) begin
    port_event_t e = env.fab.port_log[i];
    if (e.chan == CH_MRSP) begin
      rsp_flit_t r = rsp_unpack(e.bits[`CHX_RSP_W-1:0]);
      if (r.opcode == `CHX_RSP_RETRY_ACK && r.pcrdtype == 2'(cls)) n++;
    end
  end
  return n;
endfunction

task t_error_wrong_slice();
  line_t  x = mk(1, 21, 3);
  chx_txn t;
  errors_allowed = 1;
  reset_dut();
  t = env.cl[0].raw(`CHX_OP_READ_SHARED, x, 0);
  wait_txn(t);
  expect_eq("error status", t.err, `CHX_ERR_FAULT);
  expect_eq("data beats", t.beats, 0);
  t = env.io[0].raw(`CHX_OP_WRITE_UNIQUE, x, 2);
  wait_txn(t);
  expect_eq("error status", t.err, `CHX_ERR_FAULT);
  // a cluster may not send ReadOnce
  t = env.cl[1].raw(`CHX_OP_READ_ONCE, mk(0, 21, 3), 0);
  wait_txn(t);
  expect_eq("error status", t.err, `CHX_ERR_FAULT);
  // nothing changed: the line is still a clean miss
  wait_txn(env.cl[2].load(x));
  expect_state(2, x, `CHX_ST_E);
  expect_eq("snoops", count_snoops(-1, x), 0);
endtask

task t_error_slverr();
  line_t  x = mk(2, 22, 3);
  chx_txn t;
  errors_allowed = 1;
  reset_dut();
  env.mem[2].slverr_line[x] = 1;
  t = env.cl[0].load(x);
  wait_txn(t);
  expect_eq("error status", t.err, `CHX_ERR_FAULT);
  expect_state(0, x, `CHX_ST_I);
  env.mem[2].slverr_line.delete(x);
  // the failed requester stays listed, answers SnpResp I, and the reader gets S from memory
  wait_txn(env.cl[1].load(x));
  expect_state(1, x, `CHX_ST_S);
  expect_eq("SnpSharedFwd to the failed requester", count_snoops(`CHX_SNP_SHARED_FWD, x, 0), 1);
  expect_eq("memory reads", reads_of(x), 2);
  env.mem[2].decerr_line[mk(2, 22, 4)] = 1;
  t = env.io[2].read_once(mk(2, 22, 4));
  wait_txn(t);
  expect_eq("DECERR status", t.err, `CHX_ERR_FAULT);
endtask

task t_malformed_beat();
  line_t  x = mk(3, 23, 3);
  chx_txn t;
  errors_allowed = 1;
  reset_dut();
  env.io[3].malform_next = 1;
  t = env.io[3].write_unique(x, 0, 0);
  wait_txn(t);
  if (!t.done) return;
  expect_eq("error status", t.err, `CHX_ERR_FAULT);
  cycles(300);
  expect_eq("lane after the malformed write", lane_value(env.mem[3].peek(x), 3), 0);
  // the line is not left locked
  wait_txn(env.io[3].write_unique(x, 0, 0));
  wait_txn(env.cl[0].load(x));
  expect_eq("lane after the good write", lane_value(env.cl[0].cache[x].data, 3), 2);
endtask

// Port log helpers

function longint unsigned rsp_cycle(int chan, int slice, int op, int agent, int txnid,
                                    longint unsigned since = 0);
  foreach (env.fab.port_log[i]) begin
    port_event_t e = env.fab.port_log[i];
    rsp_flit_t   r;
    if (e.chan != chan || e.slice != slice || e.cycle < since) continue;
    r = rsp_unpack(e.bits[`CHX_RSP_W-1:0]);
    if (r.opcode == 3'(op) && r.agent == 4'(agent) && r.txnid == 8'(txnid)) return e.cycle;
  end
  return 0;
endfunction

function int count_class(int op, int cls, int agent);
  int n = 0;
  foreach (env.fab.port_log[i]) begin
    port_event_t e = env.fab.port_log[i];
    rsp_flit_t   r;
    if (e.chan != CH_MRSP) continue;
    r = rsp_unpack(e.bits[`CHX_RSP_W-1:0]);
    if (r.opcode == 3'(op) && r.pcrdtype == 2'(cls) && r.agent == 4'(agent)) n++;
  end
  return n;
endfunction

// Crossing ordered writes of two I/O agents

task t_ordered_cross_deadlock();
  line_t x = mk(0, 30, 5);
  line_t y = mk(1, 30, 6);
  chx_txn t8x, t8y, t9x, t9y;
  longint unsigned start;
  longint unsigned ack, dbid;
  reset_dut();

  // cluster 2 holds both lines and answers late, so the first writes wait on their snoops
  wait_txn(env.cl[2].load(x));
  wait_txn(env.cl[2].load(y));
  cfg.slow_snp_agent = 2;
  cfg.slow_snp_cycles = 150;

  start = chx_log::cycle;
  t8x = env.io[0].write_unique(x, 0, 1);
  t9y = env.io[1].write_unique(y, 0, 1);
  t8y = env.io[0].write_unique(y, 0, 1);
  t9x = env.io[1].write_unique(x, 0, 1);

  // the second writes go out on the first DBIDResps and find their lines busy
  while ((env.io[0].wait_dbid.size() > 0 || env.io[1].wait_dbid.size() > 0) && chx_log::cycle < start + 100)
    cycles(1);
  if (env.io[0].wait_dbid.size() != 0 || env.io[1].wait_dbid.size() != 0)
    chx_log::error("second ordered writes were not sent within 100 cycles");
  if (t8x.done || t9y.done)
    chx_log::error("first ordered writes ended before the second ones were sent");

  // every write ends, well inside the bound, and nothing deadlocks
  wait_txn(t8x, 1000);
  wait_txn(t9y, 1000);
  wait_txn(t8y, 1000);
  wait_txn(t9x, 1000);
  if (!(t8x.done && t8y.done && t9x.done && t9y.done)) return;
  if (t8y.end_cycle < t8x.end_cycle || t9x.end_cycle < t9y.end_cycle)
    chx_log::error("ordered writes of one agent completed out of order");
  if (chx_log::cycle > start + 1000)
    chx_log::error($sformatf("crossing writes took %0d cycles", chx_log::cycle - start));

  // a chained ordered write gets its DBIDResp only after the head's CompAck
  ack  = rsp_cycle(CH_RSP, 1, `CHX_RSP_COMP_ACK, 9, t9y.dbid, start);
  dbid = rsp_cycle(CH_MRSP, 1, `CHX_RSP_DBID_RESP, 8, t8y.txnid, start);
  if (ack == 0 || dbid == 0 || dbid <= ack)
    chx_log::error($sformatf("line Y: agent 8 DBIDResp in %0d, agent 9 CompAck in %0d", dbid, ack));
  ack  = rsp_cycle(CH_RSP, 0, `CHX_RSP_COMP_ACK, 8, t8x.dbid, start);
  dbid = rsp_cycle(CH_MRSP, 0, `CHX_RSP_DBID_RESP, 9, t9x.txnid, start);
  if (ack == 0 || dbid == 0 || dbid <= ack)
    chx_log::error($sformatf("line X: agent 9 DBIDResp in %0d, agent 8 CompAck in %0d", dbid, ack));

  // both lanes of both lines reach memory
  cycles(300);
  expect_eq("X lane of agent 8", lane_value(env.mem[0].peek(x), 0), t8x.lane_seq);
  expect_eq("X lane of agent 9", lane_value(env.mem[0].peek(x), 1), t9x.lane_seq);
  expect_eq("Y lane of agent 8", lane_value(env.mem[1].peek(y), 0), t8y.lane_seq);
  expect_eq("Y lane of agent 9", lane_value(env.mem[1].peek(y), 1), t9y.lane_seq);
  expect_state(2, x, `CHX_ST_I);
  expect_state(2, y, `CHX_ST_I);
  cfg.slow_snp_agent = -1;
endtask

// Hold 55 general trackers of slice 0: five lines held by cluster 0, which answers no snoop,
// each wanted by seven clusters and four I/O agents
task hold_general(int set_base, int tag, ref chx_txn held[$]);
  chx_txn t[$];
  for (int i = 0; i < 5; i++) begin
    t.push_back(env.cl[0].load(mk(0, set_base + i, tag)));
    cycles(12);
  end
  foreach (t[i]) wait_txn(t[i]);
  cycles(50);
  env.cl[0].hold_snoops = 1;
  for (int i = 0; i < 5; i++) begin
    for (int a = 1; a < 8; a++) held.push_back(env.cl[a].load(mk(0, set_base + i, tag)));
    for (int a = 0; a < 4; a++) held.push_back(env.io[a].read_once(mk(0, set_base + i, tag)));
  end
  cycles(200);
endtask

// Retried Evict: no new request for its line until it completes
task t_evict_retry_refetch();
  line_t x = mk(0, 140, 2);
  chx_txn held[$], wb[$], prep[$], ev, t;
  longint unsigned start, comp;
  int sends = 0;
  reset_dut();

  // cluster 1 has four dirty lines and cluster 2 holds X
  for (int j = 0; j < 4; j++) begin
    prep.push_back(env.cl[1].store(mk(0, 130 + j, 2)));
    cycles(12);
  end
  prep.push_back(env.cl[2].load(x));
  foreach (prep[i]) wait_txn(prep[i]);
  expect_state(2, x, `CHX_ST_E);

  // 55 general trackers, then four WriteBacks whose data is held: 59 live
  hold_general(120, 2, held);
  expect_eq("RetryAck with 55 general trackers", count_mrsp(`CHX_RSP_RETRY_ACK), 0);
  env.cl[1].hold_wb_data = 1;
  for (int j = 0; j < 4; j++) begin
    wb.push_back(env.cl[1].evict(mk(0, 130 + j, 2)));
    cycles(20);
  end
  cycles(100);
  expect_eq("copy-back retries with 59 live trackers", count_mrsp(`CHX_RSP_RETRY_ACK), 0);

  // the Evict is refused, and cluster 2 keeps X busy while it waits for a grant
  start = chx_log::cycle;
  ev = env.cl[2].evict(x);
  cycles(100);
  expect_eq("RetryAck class 1 to cluster 2", count_class(`CHX_RSP_RETRY_ACK, 1, 2), 1);
  if (!ev.retried || ev.done) chx_log::error("Evict of X was not retried");
  if (!env.cl[2].line_busy(x))
    chx_log::error("cluster 2 would send a new request for X before its Evict ends");
  if (!env.fab.cb_line.exists(2) || !env.fab.cb_line[2].exists(ev.txnid))
    chx_log::error("port check does not cover the retried Evict");

  // the WriteBack data frees trackers, the grant arrives and the Evict is resent
  env.cl[1].hold_wb_data = 0;
  wait_txn(ev, 1000);
  foreach (wb[i]) wait_txn(wb[i], 1000);
  expect_eq("resends of the Evict", ev.resends, 1);
  expect_eq("grants of class 1 to cluster 2", count_class(`CHX_RSP_PCRD_GRANT, 1, 2), 1);
  comp = rsp_cycle(CH_MRSP, 0, `CHX_RSP_COMP, 2, ev.txnid, start);
  if (comp == 0) chx_log::error("no Comp for the Evict at the port");
  foreach (env.fab.port_log[i]) begin
    port_event_t e = env.fab.port_log[i];
    req_flit_t   r;
    if (e.chan != CH_REQ || e.cycle < start || (comp != 0 && e.cycle > comp)) continue;
    r = req_unpack(e.bits[`CHX_REQ_W-1:0]);
    if (r.srcid != 4'd2 || r.addr != x) continue;
    sends++;
    if (r.txnid != ev.txnid || r.opcode != `CHX_OP_EVICT)
      chx_log::error(
          $sformatf(
          "cluster 2 sent %s for X in cycle %0d before its Evict ended", req_name(r.opcode), e.cycle
          ));
  end
  expect_eq("Evict flits for X before its Comp", sends, 2);

  // let everything else finish
  env.cl[0].hold_snoops = 0;
  foreach (held[i]) wait_txn(held[i], 2000);

  // the refetch misses, and a second cluster's ReadUnique snoops the new holder
  t = env.cl[2].load(x);
  wait_txn(t);
  expect_state(2, x, `CHX_ST_E);
  expect_eq("snoops for X after the Evict", count_snoops(-1, x), 0);
  expect_eq("memory reads of X", reads_of(x), 2);
  t = env.cl[3].store(x);
  wait_txn(t);
  expect_eq("SnpUniqueFwd to cluster 2", count_snoops(`CHX_SNP_UNIQUE_FWD, x, 2), 1);
  expect_state(3, x, `CHX_ST_M);
  expect_state(2, x, `CHX_ST_I);
endtask

// Second-phase snoop under a stream of first snoops
task t_snoop_starvation();
  line_t z = mk(0, 200, 2);
  line_t held_lines        [$];
  chx_txn prep[$], ru;
  int next_line[4];
  longint unsigned inv, fwd, answered, start;
  int busy_cycles = 0;
  reset_dut();

  // 32 lines across all four banks, held by clusters 4 to 7
  for (int i = 0; i < 32; i++) begin
    held_lines.push_back(mk(0, 40 + i, 1));
    prep.push_back(env.cl[4+i%4].load(held_lines[i]));
    cycles(10);
  end
  // Z is shared by clusters 1 and 2, with cluster 1 the owner
  wait_txn(env.cl[1].load(z));
  wait_txn(env.cl[2].load(z));
  foreach (prep[i]) wait_txn(prep[i]);
  for (int a = 0; a < 4; a++) next_line[a] = a * 8;

  // one ReadOnce per cycle, rotating over the I/O agents
  start = chx_log::cycle;
  for (int c = 0; c < 600; c++) begin
    int a = c % 4;
    if (c == 100) ru = env.cl[0].store(z);
    if (ru != null && ru.done && c > 100 + 150) break;
    for (int tries = 0; tries < 32; tries++) begin
      line_t l = held_lines[next_line[a]];
      next_line[a] = (next_line[a] + 1) % 32;
      if (env.io[a].line_busy(l) || env.io[a].txns.size() >= 16) continue;
      void'(env.io[a].read_once(l));
      break;
    end
    cycles(1);
  end
  wait_txn(ru, 500);
  if (!ru.done) return;
  if (ru.end_cycle - ru.start_cycle > 200)
    chx_log::error($sformatf("ReadUnique of Z took %0d cycles", ru.end_cycle - ru.start_cycle));

  // the second phase starts once cluster 2 has answered
  inv = snoop_cycle(`CHX_SNP_INVALID, z);
  fwd = snoop_cycle(`CHX_SNP_UNIQUE_FWD, z);
  expect_eq("SnpInvalid to cluster 2", count_snoops(`CHX_SNP_INVALID, z, 2), 1);
  expect_eq("SnpUniqueFwd to cluster 1", count_snoops(`CHX_SNP_UNIQUE_FWD, z, 1), 1);
  answered = 0;
  foreach (env.fab.port_log[i]) begin
    port_event_t e = env.fab.port_log[i];
    rsp_flit_t   r;
    if (e.chan != CH_RSP || e.slice != 0 || e.cycle < inv) continue;
    r = rsp_unpack(e.bits[`CHX_RSP_W-1:0]);
    if (r.agent == 4'd2 && r.opcode == `CHX_RSP_SNP_RESP && answered == 0) answered = e.cycle;
  end
  for (longint unsigned cy = answered; cy < fwd; cy++)
    foreach (env.fab.port_log[i])
      if (env.fab.port_log[i].cycle == cy && env.fab.port_log[i].chan == CH_SNP && env.fab.port_log[i].slice == 0)
        busy_cycles++;
  chx_log::info($sformatf(
                "SnpInvalid %0d, answer %0d, SnpUniqueFwd %0d, m_snp busy %0d of %0d cycles",
                inv,
                answered,
                fwd,
                busy_cycles,
                fwd - answered
                ));
  // 32 cycles of waiting, one skipped issue slot and the pipeline to the port
  if (answered == 0 || fwd == 0 || fwd > answered + 64)
    chx_log::error(
        $sformatf("SnpUniqueFwd in %0d, %0d cycles after the SnpInvalid answer", fwd, fwd - answered
        ));
  expect_state(0, z, `CHX_ST_M);
  expect_state(1, z, `CHX_ST_I);
  expect_state(2, z, `CHX_ST_I);
endtask

// Back-invalidation of a victim whose holder starts a WriteBack of it
task t_backinv_writeback_race();
  line_t fresh = mk(0, 300, 40);
  line_t victim = '0;
  chx_txn prep[$], rd, wb;
  longint unsigned scan_from, snoop_at, data_at, cdr;
  bit         found = 0;
  line_data_t dirty;
  reset_dut();

  // cluster 1 fills all 16 ways of set 300 with dirty lines
  for (int w = 0; w < 16; w++) begin
    prep.push_back(env.cl[1].store(mk(0, 300, 20 + w)));
    cycles(12);
  end
  foreach (prep[i]) wait_txn(prep[i]);
  cycles(50);

  // a 17th line evicts one of them and cluster 1 answers the SnpCleanInvalid late
  cfg.slow_snp_agent = 1;
  cfg.slow_snp_cycles = 40;
  scan_from = env.fab.port_log.size();
  rd = env.cl[2].load(fresh);
  for (int c = 0; c < 200 && !found; c++) begin
    cycles(1);
    for (int i = scan_from; i < env.fab.port_log.size(); i++) begin
      port_event_t e = env.fab.port_log[i];
      snp_flit_t   s;
      if (e.chan != CH_SNP) continue;
      s = snp_unpack(e.bits[`CHX_SNP_W-1:0]);
      if (s.opcode == `CHX_SNP_CLEAN_INV && s.tgtvec[1] && set_of(
              s.addr
          ) == 300 && slice_of(
              s.addr
          ) == 0) begin
        victim = s.addr;
        snoop_at = e.cycle;
        found = 1;
      end
    end
    scan_from = env.fab.port_log.size();
  end
  if (!found) begin
    chx_log::error("no SnpCleanInvalid for set 300");
    return;
  end

  // the WriteBack crosses the snoop on its way to the home
  dirty = env.cl[1].cache[victim].data;
  wb = env.cl[1].evict(victim);
  wait_txn(rd);
  wait_txn(wb);
  cycles(300);
  cfg.slow_snp_agent = -1;

  expect_state(2, fresh, `CHX_ST_E);
  expect_eq("SnpCleanInvalid flits in the set", count_snoops(`CHX_SNP_CLEAN_INV, victim), 1);
  expect_eq("SnpRespData beats from the write-back buffer", count_dat_in(`CHX_DAT_SNP_RESP_DATA, 1),
            2);
  expect_eq("cancelled WriteBack beats", count_dat_in(`CHX_DAT_CB_WR_CANCEL, 1), 2);
  expect_eq("CopyBackWrData beats", count_dat_in(`CHX_DAT_CB_WR_DATA, 1), 0);
  expect_eq("memory writes of the victim", writes_of(victim), 1);
  expect_eq("victim counter in memory", counter_of(env.mem[0].peek(victim)), counter_of(dirty));
  expect_eq("victim counter against the store count", counter_of(dirty), env.chk.base[victim] + 1);

  // the WriteBack is answered only after the eviction took the dirty data
  data_at = 0;
  foreach (env.fab.port_log[i]) begin
    port_event_t e = env.fab.port_log[i];
    dat_flit_t   d;
    if (e.chan != CH_DAT || e.cycle < snoop_at) continue;
    d = dat_unpack(e.bits);
    if (d.opcode == `CHX_DAT_SNP_RESP_DATA && d.agent == 4'd1 && data_at == 0) data_at = e.cycle;
  end
  cdr = rsp_cycle(CH_MRSP, 0, `CHX_RSP_COMP_DBID_RESP, 1, wb.txnid, snoop_at);
  if (cdr == 0 || data_at == 0 || cdr <= data_at)
    chx_log::error($sformatf("CompDBIDResp in %0d, eviction data in %0d", cdr, data_at));
endtask

// Holds 55 general trackers with unanswered snoops so that a probe request is retried, then
// lets the snoops be answered; the PCrdGrant follows the first release
task grant_round(int set_base, int tag, ref longint unsigned release_at, ref chx_txn probe,
                 ref chx_txn held[$]);
  hold_general(set_base, tag, held);
  probe = env.cl[1].load(mk(0, set_base + 30, tag));
  cycles(100);
  if (!probe.retried) chx_log::error("56th general request was not retried");
  release_at = chx_log::cycle;
  env.cl[0].hold_snoops = 0;
endtask

function longint unsigned first_grant(longint unsigned since);
  foreach (env.fab.port_log[i]) begin
    port_event_t e = env.fab.port_log[i];
    if (e.chan == CH_MRSP && e.slice == 0 && e.cycle >= since && rsp_unpack(
            e.bits[`CHX_RSP_W-1:0]
        ).opcode == `CHX_RSP_PCRD_GRANT)
      return e.cycle;
  end
  return 0;
endfunction

// Invert the shadow's s_req_valid in cycle force_at and wait for the first divergent cycle
task force_shadow_at(longint unsigned force_at, output longint unsigned c);
  // the force lands two cycles after the request to the top level
  while (chx_log::cycle + 2 < force_at) cycles(1);
  env.inject_slice = 0;
  wait_divergence(0, 60, c);
endtask

// The grant is compared one cycle before it reaches m_rsp. A calibration round measures that
// cycle, and each later round from reset forces the shadow input a different number of cycles
// before it. The lag from the force to the first difference depends on what the request path is
// doing, so the test passes only in a round whose first divergent cycle is the compare cycle.
task t_divergence_at_grant();
  chx_txn probe, held[$];
  longint unsigned release_at, grant_at, delay, compare, c;
  int hit = 0;
  foreach (regm[k]) if (regm[k] == null) regm[k] = new(k);
  if (env.sb != null) env.sb.allow_fault_completions(1);
  fault_reset();
  cfg.snp_delay_max = 0;
  cfg.ack_delay_max = 0;

  grant_round(100, 3, release_at, probe, held);
  for (int i = 0; i < 300 && first_grant(release_at) == 0; i++) cycles(1);
  grant_at = first_grant(release_at);
  if (grant_at == 0) begin
    chx_log::error("no PCrdGrant after the trackers were freed");
    return;
  end
  delay = grant_at - release_at;
  chx_log::info(
      $sformatf(
      "calibration: snoops released in %0d, PCrdGrant at m_rsp in %0d", release_at, grant_at));
  wait_txn(probe, 2000);
  foreach (held[i]) wait_txn(held[i], 2000);
  held.delete();

  fault_expected = 1;
  data_check = 0;
  errors_allowed = 1;
  for (int lead = 0; lead <= 12 && !hit; lead++) begin
    longint unsigned seen;
    fault_reset();
    grant_round(100, 3, release_at, probe, held);
    held.delete();
    compare = release_at + delay - 1;
    force_shadow_at(compare - lead, c);
    seen = first_grant(release_at);
    chx_log::info($sformatf(
                  "lead %0d: grant compare cycle %0d, divergence in %0d, grant at m_rsp in %0d",
                  lead,
                  compare,
                  c,
                  seen
                  ));
    if (c == 0) begin
      chx_log::error($sformatf("lead %0d: no divergence from the forced shadow input", lead));
      return;
    end
    // a grant compared before c reaches m_rsp, and its cycle must repeat the calibration
    if (seen != 0 && seen <= c && seen != compare + 1)
      chx_log::error(
          $sformatf(
          "lead %0d: PCrdGrant at m_rsp in %0d, calibration gave %0d", lead, seen, compare + 1));
    hit = c == compare;
  end
  if (!hit) begin
    chx_log::error("no round put the first divergent cycle on the grant's compare cycle");
    return;
  end

  // the grant compared in c never leaves, the fault manager grants the owed retry instead
  worst_termination = -1;
  worst_retried = -1;
  safe_state_watch(0, c);
  $display("TERMINATION %s %0d bound=%0d open_at_c=%0d retried_at_c=%0d retried_worst=%0d", name,
           worst_termination, termination_bound(), open_at_fault, retried_at_fault, worst_retried);
  grant_at = first_grant(release_at);
  if (grant_at == c + 1)
    chx_log::error($sformatf("the PCrdGrant compared in %0d reached m_rsp", c));
  if (grant_at == 0) chx_log::error("the owed retry was never granted in the safe state");
  if (!probe.done) chx_log::error("the retried request was never answered");
  else if (probe.err != `CHX_ERR_FAULT)
    chx_log::error("the retried request was answered without error status");
  if (probe.resends == 0) chx_log::error("the retried request was answered without a resend");
  expect_fatal_cause(0, 4'b0001);
  skip_drain = 1;
endtask
