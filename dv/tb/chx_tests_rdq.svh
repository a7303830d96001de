// Read queue: CompAcks by entry, requests meeting a queued read, victims, errors and rebuilds

task run_rdq(output bit found);
  found = 1;
  case (name)
    "rdq_ack_after_arid_reuse": t_rdq_ack_after_arid_reuse();
    "rdq_all_entries_wait_ack": t_rdq_all_entries_wait_ack();
    "rdq_ordered_litmus":       t_rdq_ordered_litmus();
    "rdq_chain_handover":       t_rdq_chain_handover();
    "rdq_hazard_read":          t_rdq_hazard_read();
    "rdq_ack_last_beat":        t_rdq_ack_last_beat();
    "rdq_victim_busy":          t_rdq_victim_busy();
    "rdq_read_error":           t_rdq_read_error();
    "rdq_rebuild_queued":       t_rdq_rebuild_queued();
    "rdq_fault_interleaved":    t_rdq_fault_interleaved();
    default:                    found = 0;
  endcase
endtask

// helpers

// The read-queue entry that a CompData from memory named, or -1
function int entry_of(chx_txn t);
  return int'(t.dbid) >= `CHX_NUM_TRK ? int'(t.dbid) - `CHX_NUM_TRK : -1;
endfunction

// Wait for the agent's final response only, whatever happens to its CompAck
task wait_data(chx_txn t, int limit = 4000);
  int waited = 0;
  while (!t.done && waited < limit) begin
    cycles(1);
    waited++;
  end
  if (!t.done)
    chx_log::error(
        $sformatf(
        "agent %0d %s %h not done after %0d cycles", t.agent, req_name(t.op), t.line, limit));
endtask

function void expect_open(chx_txn t, string why);
  if (t.done)
    chx_log::error($sformatf("agent %0d %s %h completed %s", t.agent, req_name(t.op), t.line, why));
endfunction

function void expect_entry(chx_txn t);
  if (entry_of(t) < 0)
    chx_log::error($sformatf(
                   "agent %0d %s %h: CompData from memory with DBID %0d, not a read-queue entry",
                   t.agent,
                   req_name(
                       t.op
                   ),
                   t.line,
                   t.dbid
                   ));
endfunction

// Back-invalidations of any line of a set since a cycle
function int backinv_in_set(int slice, int set, longint unsigned since);
  int n = 0;
  foreach (env.fab.port_log[i]) begin
    port_event_t e = env.fab.port_log[i];
    snp_flit_t   s;
    if (e.chan != CH_SNP || e.cycle < since || e.slice != slice) continue;
    s = snp_unpack(e.bits[`CHX_SNP_W-1:0]);
    if (s.opcode == `CHX_SNP_CLEAN_INV && int'(s.addr[`CHX_LINE_SET]) == set) n++;
  end
  return n;
endfunction

function void hold_cluster_acks(bit on);
  foreach (env.cl[a]) env.cl[a].hold_acks = on;
endfunction

// Design review row 16. Cluster 0 keeps the CompAck of its read of X while 40 more reads take
// and return ARIDs, so the ARID of X's read is given to another read. X stays held until the
// CompAck, which then ends the entry: a ReadUnique of X waits for it and gets cluster 0's data.
task t_rdq_ack_after_arid_reuse();
  int slice = 1;
  line_t x = mk(slice, 130, 5);
  chx_txn t, u, reads[$];
  int x_arid = -1;
  bit reused = 0;
  longint unsigned value;
  reset_dut();
  env.cl[0].hold_acks = 1;
  t = env.cl[0].store(x);
  while (!t.done && !env.hung) begin
    if (env.vif[slice].arvalid && env.vif[slice].araddr[`CHX_PA_W-1:`CHX_OFFSET_W] == x)
      x_arid = int'(env.vif[slice].arid);
    cycles(1);
  end
  expect_entry(t);
  value = counter_of(env.cl[0].cache[x].data);
  for (int i = 0; i < 40; i++) reads.push_back(env.cl[1+i%7].load(mk(slice, 200 + i, 1)));
  while (!env.hung && reads.size() > 0) begin
    if (env.vif[slice].arvalid && int'(env.vif[slice].arid) == x_arid) reused = 1;
    cycles(1);
    while (reads.size() > 0 && reads[0].done && !env.agents[reads[0].agent].ack_pending(
        reads[0].line
    ))
    void'(reads.pop_front());
  end
  if (x_arid < 0) chx_log::error("no AR seen for X");
  else if (!reused)
    chx_log::error($sformatf("ARID %0d of X's read was never given to another read", x_arid));
  u = env.cl[2].store(x);
  cycles(300);
  expect_open(u, "while cluster 0 held the CompAck of X");
  env.cl[0].hold_acks = 0;
  wait_txn(u);
  expect_eq("counter of X forwarded to cluster 2", counter_of(u.data), value);
  expect_eq("memory reads of X", reads_of(x), 1);
  expect_eq("SnpUniqueFwd of X to cluster 0", count_snoops(`CHX_SNP_UNIQUE_FWD, x, 0), 1);
endtask

// Design review row 16. Every cluster keeps its CompAcks while 56 reads miss, more than the
// 48 entries. R beats keep arriving, 48 reads get their data, the rest wait before acceptance,
// and all of them end once the CompAcks go.
task t_rdq_all_entries_wait_ack();
  int slice = 2;
  chx_txn reads[$];
  int done, peak = 0;
  cfg.cache_lines = 16;
  reset_dut();
  hold_cluster_acks(1);
  for (int i = 0; i < 56; i++) reads.push_back(env.cl[i%8].load(mk(slice, 600 + i, 2)));
  for (int c = 0; c < 1500 && !env.hung; c++) begin
    if (int'(env.obs[slice].rdq_count) > peak) peak = int'(env.obs[slice].rdq_count);
    cycles(1);
  end
  done = 0;
  foreach (reads[i]) if (reads[i].done) done++;
  expect_eq("reads with their data while every CompAck is held", done, 48);
  expect_eq("read-queue entries in use at most", peak, 48);
  hold_cluster_acks(0);
  foreach (reads[i]) wait_txn(reads[i]);
  foreach (reads[i]) expect_entry(reads[i]);
endtask

// Design review row 17. I/O agent 0 writes D on slice 0 and then F on slice 1, both ordered.
// D's write waits behind cluster 2's queued read of D, and F's B comes back early. Cluster 3
// must never see the new F with the old D.
task t_rdq_ordered_litmus();
  line_t d = mk(0, 21, 3);
  line_t f = mk(1, 21, 4);
  chx_txn td, tf, rd;
  int seen_new = 0;
  cfg.wr_lat = 10;
  cfg.first_wr_extra = 400;
  reset_dut();
  // the first write of slice 1 takes the extra latency, so F's write is quick
  wait_txn(env.cl[5].store(mk(1, 22, 1)));
  wait_txn(env.cl[5].evict(mk(1, 22, 1)));
  env.cl[2].hold_acks = 1;
  rd = env.cl[2].load(d);
  wait_data(rd);
  expect_entry(rd);
  td = env.io[0].write_unique(d, 0, 1);
  tf = env.io[0].write_unique(f, 0, 1);
  cycles(100);
  expect_open(td, "while the read of D was queued");
  env.cl[2].hold_acks = 0;
  for (int i = 0; i < 60 && seen_new < 3 && !env.hung; i++) begin
    chx_txn r;
    r = env.cl[3].load(f);
    wait_txn(r);
    if (lane_value(env.cl[3].cache[f].data, 0) != 0) begin
      seen_new++;
      r = env.cl[3].load(d);
      wait_txn(r);
      if (lane_value(env.cl[3].cache[d].data, 0) == 0)
        chx_log::error("ordered writes seen out of order: new F with old D");
      wait_txn(env.cl[3].evict(d));
    end
    wait_txn(env.cl[3].evict(f));
    cycles(10);
  end
  wait_txn(td);
  wait_txn(tf);
  if (seen_new == 0) chx_log::error("the write of F was never observed");
  if (tf.end_cycle < td.end_cycle) chx_log::error("ordered writes completed out of order");
endtask

// Design review row 19. Cluster 1's request for X follows cluster 0's read miss of X by 0 to
// 12 cycles, so its pass links behind the read's tracker in every cycle around the move, or
// meets the queued read. It must end after cluster 0's CompAck and see cluster 0's line.
task t_rdq_chain_handover();
  int slice = 3;
  cfg.snp_delay_max = 0;
  cfg.ack_delay_min = 2;
  cfg.ack_delay_max = 2;
  cfg.rd_lat = 40;
  reset_dut();
  env.mon.log_issues = 1;
  for (int d = 0; d <= 12; d++)
    for (int unique_read = 0; unique_read < 2; unique_read++) begin
      line_t x = mk(slice, 300 + 2 * d + unique_read, 7);
      chx_txn t0, t1;
      longint unsigned value;
      t0 = env.cl[0].store(x);
      cycles(d);
      t1 = unique_read ? env.cl[1].store(x) : env.cl[1].load(x);
      wait_txn(t0);
      value = counter_of(t0.data) + 1;
      wait_txn(t1);
      expect_entry(t0);
      expect_eq($sformatf("offset %0d: memory reads of X", d), reads_of(x), 1);
      expect_eq($sformatf("offset %0d: counter forwarded to cluster 1", d), counter_of(t1.data),
                value);
      expect_state(0, x, unique_read ? `CHX_ST_I : `CHX_ST_O);
      if (t1.end_cycle <= t0.end_cycle)
        chx_log::error($sformatf(
                       "offset %0d: cluster 1's request ended in %0d, before cluster 0's in %0d",
                       d,
                       t1.end_cycle,
                       t0.end_cycle
                       ));
      wait_txn(env.cl[1].evict(x));
      if (env.cl[0].state_of(x) != `CHX_ST_I) wait_txn(env.cl[0].evict(x));
    end
  env.mon.log_issues = 0;
endtask

// A ReadShared and a ReadUnique of X while cluster 0's ReadUnique of X is in the read queue,
// first before its CompData and then after it with the CompAck held. Both end after cluster
// 0's CompAck, in order, and read the counter that cluster 0 stored.
task t_rdq_hazard_read();
  int slice = 0;
  cfg.rd_lat = 120;
  reset_dut();
  for (int after_data = 0; after_data < 2; after_data++) begin
    line_t x = mk(slice, 140 + after_data, 3);
    chx_txn t0, t1, t2;
    longint unsigned value;
    env.cl[0].hold_acks = after_data;
    t0 = env.cl[0].store(x);
    if (after_data) wait_data(t0);
    else cycles(40);
    t1 = env.cl[1].load(x);
    cycles(2);
    t2 = env.cl[2].store(x);
    cycles(after_data ? 200 : 20);
    expect_open(t1, after_data ? "while cluster 0 held its CompAck" : "before cluster 0's data");
    expect_open(t2, after_data ? "while cluster 0 held its CompAck" : "before cluster 0's data");
    env.cl[0].hold_acks = 0;
    wait_txn(t0);
    value = counter_of(t0.data) + 1;
    wait_txn(t1);
    wait_txn(t2);
    expect_entry(t0);
    expect_eq("counter read by cluster 1", counter_of(t1.data), value);
    expect_eq("counter stored by cluster 2", counter_of(env.cl[2].cache[x].data), value + 1);
    expect_eq("memory reads of X", reads_of(x), 1);
    if (!(t0.end_cycle < t1.end_cycle && t0.end_cycle < t2.end_cycle))
      chx_log::error($sformatf(
                     "requests of X ended in %0d, %0d and %0d, the queued read not first",
                     t0.end_cycle,
                     t1.end_cycle,
                     t2.end_cycle
                     ));
  end
endtask

// The CompAck of a queued read reaches the slice in the cycle that the second CompData beat is
// at m_dat, and then one cycle later. Either ends the entry, so a later ReadUnique of the line
// goes ahead.
task t_rdq_ack_last_beat();
  int slice = 1;
  reset_dut();
  for (int offset = 0; offset < 2; offset++) begin
    line_t  x = mk(slice, 40 + offset, 2);
    chx_txn t;
    env.cl[3].hold_acks = 1;
    env.fab.ack_watch_done[slice] = 0;
    env.fab.ack_watch_offset[slice] = offset;
    env.fab.ack_watch_agent[slice] = 3;
    t = env.cl[3].load(x);
    wait_data(t);
    cycles(4);
    if (!env.fab.ack_watch_done[slice])
      chx_log::error("no CompAck sent with the second CompData beat");
    env.cl[3].drop_ack(x);
    env.cl[3].hold_acks = 0;
    expect_entry(t);
    wait_txn(env.cl[4].store(x));
    expect_state(3, x, `CHX_ST_I);
  end
endtask

// Every way of set 77 holds a line whose read is in the read queue. A further miss must not
// evict any of them. Once cluster 0's CompAck ends its entry, its line is the only victim.
task t_rdq_victim_busy();
  int slice = 2, set = 77;
  chx_txn reads[$], t;
  longint unsigned since;
  cfg.cache_lines = 64;
  cfg.rd_lat = 60;
  reset_dut();
  hold_cluster_acks(1);
  for (int i = 0; i < 16; i++)
    reads.push_back(env.cl[i<1?0 : 1+(i-1)%7].load(mk(slice, set, 1 + i)));
  foreach (reads[i]) wait_data(reads[i]);
  since = chx_log::cycle;
  t = env.cl[0].load(mk(slice, set, 40));
  cycles(300);
  expect_open(t, "while every way had a queued read");
  expect_eq("back-invalidations while every way had a queued read", backinv_in_set(slice, set, since
            ), 0);
  env.cl[0].hold_acks = 0;
  wait_txn(t);
  expect_eq("back-invalidations of cluster 0's line", count_snoops(
            `CHX_SNP_CLEAN_INV, mk(slice, set, 1), 0, since), 1);
  for (int i = 1; i < 16; i++)
    expect_eq($sformatf("back-invalidations of line %0d", i), count_snoops(
              `CHX_SNP_CLEAN_INV, mk(slice, set, 1 + i), -1, since), 0);
  hold_cluster_acks(0);
  foreach (reads[i]) wait_txn(reads[i]);
endtask

// SLVERR on a ReadShared and DECERR on a ReadOnce, answered from the read queue with CompData
// FAULT. The ReadShared's CompAck names the entry and ends it, so a ReadUnique of the line
// goes ahead. The ReadOnce's entry ends with its second beat.
task t_rdq_read_error();
  int slice = 3;
  line_t x = mk(slice, 150, 3), y = mk(slice, 151, 3);
  chx_txn t;
  errors_allowed = 1;
  reset_dut();
  env.mem[slice].slverr_line[x] = 1;
  t = env.cl[0].load(x);
  wait_txn(t);
  expect_eq("ReadShared status after SLVERR", t.err, `CHX_ERR_FAULT);
  expect_entry(t);
  env.mem[slice].slverr_line.delete(x);
  wait_txn(env.cl[1].store(x));
  expect_state(1, x, `CHX_ST_M);
  env.mem[slice].decerr_line[y] = 1;
  t = env.io[1].read_once(y);
  wait_txn(t);
  expect_eq("ReadOnce status after DECERR", t.err, `CHX_ERR_FAULT);
  env.mem[slice].decerr_line.delete(y);
  wait_txn(env.cl[2].store(y));
  expect_state(2, y, `CHX_ST_M);
endtask

// A set is quarantined while clusters 2 and 3 keep the CompAcks of their queued reads of it and
// cluster 0's WriteBack of another of its lines is on its way to memory. SnpCleanInvSet waits
// for the entries to end, and the rebuild then empties the set.
task t_rdq_rebuild_queued();
  int slice = 0, set = 88;
  line_t set_addr = mk(slice, set, 0);
  chx_txn r2, r3, wb;
  longint unsigned since, acks_at;
  cfg.cache_lines = 16;
  cfg.wr_lat = 300;
  reset_dut();
  wait_txn(env.cl[0].store(mk(slice, set, 1)));
  wait_txn(env.cl[1].store(mk(slice, set, 2)));
  env.cl[2].hold_acks = 1;
  env.cl[3].hold_acks = 1;
  r2 = env.cl[2].load(mk(slice, set, 3));
  r3 = env.cl[3].load(mk(slice, set, 4));
  wait_data(r2);
  wait_data(r3);
  wb = env.cl[0].evict(mk(slice, set, 1));
  wait_txn(wb);
  since = chx_log::cycle;
  ecc_arm_array(slice, set, seed % 16, 1, 1);
  note_quarantine(slice, set);
  void'(env.io[0].read_once(mk(slice, set, 9)));
  cycles(300);
  expect_eq("SnpCleanInvSet while reads of the set were queued", count_snoops(
            `CHX_SNP_CLEAN_INV_SET, set_addr, 8'hff, since), 0);
  acks_at = chx_log::cycle;
  env.cl[2].hold_acks = 0;
  env.cl[3].hold_acks = 0;
  settle_rebuilds();
  expect_eq("SnpCleanInvSet flits", count_snoops(`CHX_SNP_CLEAN_INV_SET, set_addr, 8'hff, since),
            1);
  if (snoop_cycle(`CHX_SNP_CLEAN_INV_SET, set_addr) < acks_at)
    chx_log::error("SnpCleanInvSet before the queued reads' CompAcks");
  expect_reg("STATUS.QUAR_COUNT", slice, 'h00c, 4, 3, 0);
  expect_rebuilt(slice, set, 40, 5);
endtask

// Status of each CompData beat that slice k sent to a request since a point of the port log,
// and whether another CompData flit left between its two beats
function void compdata_beats(int k, chx_txn t, int from, output int err[2], output bit apart);
  int at[2] = '{-1, -1};
  err   = '{-1, -1};
  apart = 0;
  for (int i = from; i < env.fab.port_log.size(); i++) begin
    port_event_t e = env.fab.port_log[i];
    dat_flit_t   d;
    if (e.chan != CH_MDAT || e.slice != k) continue;
    d = dat_unpack(e.bits);
    if (d.opcode != `CHX_DAT_COMP_DATA) continue;
    if (d.agent == 4'(t.agent) && d.txnid == t.txnid) begin
      at[d.beat]  = i;
      err[d.beat] = int'(d.err);
    end else if (at[0] >= 0 && at[1] < 0) apart = 1;
  end
endfunction

// Memory interleaves the R beats of twelve read misses, every first beat before any second and
// oldest first, so the read-data FIFO fills with first beats and the oldest reads' first beats
// leave alone with the status of their own R beat. The oldest read has SLVERR on its second beat
// only, so its CompData beat 0 is OK and beat 1 FAULT. The next one has SLVERR on its first beat,
// so its beat 0 is FAULT and its beat 1 OK. Both reads count as failed. Seven interleaved reads
// then leave the FIFO room, and a read with SLVERR on its second beat gets FAULT on both.
task t_rdq_fault_interleaved();
  int slice = 0;
  int sizes[2] = '{12, 7};
  int err[2];
  bit apart;
  errors_allowed = 1;
  reset_dut();
  foreach (sizes[round]) begin
    chx_txn t[$];
    line_t lines[$];
    int from, waited;
    t.delete();
    lines.delete();
    from = env.fab.port_log.size();
    waited = 0;
    env.mem[slice].interleave_r = 1;
    env.mem[slice].hold_r = 1;
    for (int i = 0; i < sizes[round]; i++) lines.push_back(mk(slice, 50 + 20 * round + i, 7));
    if (round == 0) begin
      env.mem[slice].slverr_beat[lines[0]] = 1;
      env.mem[slice].slverr_beat[lines[1]] = 0;
    end else env.mem[slice].slverr_beat[lines[0]] = 1;
    foreach (lines[i]) begin
      t.push_back(env.cl[i%8].load(lines[i]));
      cycles(2);
    end
    while (env.mem[slice].rd_wait.size() < sizes[round] && waited < 500) begin
      cycles(1);
      waited++;
    end
    expect_eq("reads waiting at memory", env.mem[slice].rd_wait.size(), sizes[round]);
    cycles(cfg.rd_lat + 8);
    env.mem[slice].hold_r = 0;
    foreach (t[i]) wait_txn(t[i]);

    foreach (t[i]) begin
      int want[2];
      want = '{`CHX_ERR_OK, `CHX_ERR_OK};
      compdata_beats(slice, t[i], from, err, apart);
      if (round == 0 && i == 0) want[1] = `CHX_ERR_FAULT;
      // a split read's beats each carry the status of their own R beat
      if (round == 0 && i == 1) want[0] = `CHX_ERR_FAULT;
      if (round == 1 && i == 0) want = '{`CHX_ERR_FAULT, `CHX_ERR_FAULT};
      if (err[0] != want[0] || err[1] != want[1])
        chx_log::error($sformatf(
                       "round %0d read %0d: CompData status %0d and %0d, expected %0d and %0d",
                       round,
                       i,
                       err[0],
                       err[1],
                       want[0],
                       want[1]
                       ));
      if (round == 0 && i < 2 && !apart)
        chx_log::error($sformatf("read %0d: no other CompData between its two beats", i));
      expect_state(t[i].agent, lines[i], i == 0 || (round == 0 && i == 1) ? `CHX_ST_I : `CHX_ST_E);
    end
    env.mem[slice].slverr_beat.delete();
    env.mem[slice].interleave_r = 0;
    drain();
  end
  expect_reg("AXI_ERR_COUNT", slice, 'h0c8, 0, 32, 3);
endtask
