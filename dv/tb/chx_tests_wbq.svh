// Write-back queue: writes waiting for an AWID, requests meeting them, victims, rebuilds

task run_wbq(output bit found);
  found = 1;
  case (name)
    "wbq_read_queued_write":   t_wbq_read_queued_write();
    "wbq_victim_skips_queued": t_wbq_victim_skips_queued();
    "wbq_backinv_writeback":   t_wbq_backinv_writeback();
    "wbq_rebuild_queued":      t_wbq_rebuild_queued();
    "wbq_pool_full_empty":     t_wbq_pool_full_empty();
    default:                   found = 0;
  endcase
endtask

// helpers

// Sixteen dirty lines written back while memory keeps every B, so that their writes hold all
// 16 AWIDs and any later write waits in the queue
task fill_awids(int slice, int set_base, ref line_t lines[$]);
  chx_txn t[$];
  env.mem[slice].hold_b = 1;
  for (int i = 0; i < 16; i++) begin
    lines.push_back(mk(slice, set_base + i, 60));
    t.push_back(env.cl[i%8].store(lines[i]));
  end
  foreach (t[i]) wait_txn(t[i]);
  t.delete();
  foreach (lines[i]) t.push_back(env.cl[i%8].evict(lines[i]));
  foreach (t[i]) wait_txn(t[i]);
  cycles(200);
  expect_eq("AWIDs in use at memory with every B held", env.mem[slice].wr_out, 16);
endtask

function int aws_since(line_t line, longint unsigned since);
  int n = 0;
  if (env.mem[slice_of(line)].aw_log.exists(line))
    foreach (env.mem[slice_of(
        line
    )].aw_log[line][i])
    if (env.mem[slice_of(line)].aw_log[line][i] >= since) n++;
  return n;
endfunction

function longint unsigned first_ar_since(line_t line, longint unsigned since);
  if (env.mem[slice_of(line)].ar_log.exists(line))
    foreach (env.mem[slice_of(
        line
    )].ar_log[line][i])
    if (env.mem[slice_of(line)].ar_log[line][i] >= since)
      return env.mem[slice_of(line)].ar_log[line][i];
  return 0;
endfunction

function longint unsigned first_b_since(line_t line, longint unsigned since);
  if (env.mem[slice_of(line)].b_log.exists(line))
    foreach (env.mem[slice_of(
        line
    )].b_log[line][i])
    if (env.mem[slice_of(line)].b_log[line][i] >= since)
      return env.mem[slice_of(line)].b_log[line][i];
  return 0;
endfunction

// Cluster 1 writes X back while all 16 AWIDs are in use, so the write waits in the queue.
// Cluster 2's ReadShared of X gets no response until the B of X and then reads the written data
// from memory.
task t_wbq_read_queued_write();
  int slice = 0;
  line_t busy[$];
  line_t x = mk(slice, 90, 5);
  chx_txn rd;
  longint unsigned since, b_at, ar_at;
  longint unsigned value;
  reset_dut();
  wait_txn(env.cl[1].store(x));
  value = counter_of(env.cl[1].cache[x].data);
  fill_awids(slice, 600, busy);

  since = chx_log::cycle;
  wait_txn(env.cl[1].evict(x));
  cycles(100);
  expect_eq("AWs of X while every AWID is in use", aws_since(x, since), 0);
  rd = env.cl[2].load(x);
  cycles(300);
  expect_open(rd, "while the write of X waited for an AWID");
  expect_eq("reads of X while its write was queued", first_ar_since(x, since), 0);

  env.mem[slice].hold_b = 0;
  wait_txn(rd);
  b_at  = first_b_since(x, since);
  ar_at = first_ar_since(x, since);
  if (b_at == 0) chx_log::error("no B for the queued write of X");
  if (ar_at == 0) chx_log::error("the ReadShared of X never read memory");
  else if (ar_at <= b_at)
    chx_log::error($sformatf("AR of X in %0d, before its write's B in %0d", ar_at, b_at));
  expect_eq("counter read from X", counter_of(rd.data), value);
  expect_state(2, x, `CHX_ST_E);
  drain();
  expect_eq("AWIDs in use after the drain", env.mem[slice].wr_out, 0);
endtask

// Cluster 1 owns X in O beside cluster 2's S copy and writes it back while every AWID is in use.
// The way of X stays valid and busy, and sixteen new lines allocated in the full set must each
// take another way as victim. X is never back-invalidated, cluster 2 keeps it, and memory gets
// cluster 1's data.
task t_wbq_victim_skips_queued();
  int slice = 0, set = 120;
  line_t busy[$];
  line_t x = mk(slice, set, 1);
  chx_txn t[$];
  longint unsigned since, value;
  reset_dut();
  wait_txn(env.cl[1].store(x));
  wait_txn(env.cl[2].load(x));
  value = counter_of(env.cl[1].cache[x].data);
  expect_state(1, x, `CHX_ST_O);
  for (int w = 0; w < 15; w++) t.push_back(env.cl[3].load(mk(slice, set, 2 + w)));
  foreach (t[i]) wait_txn(t[i]);
  t.delete();
  fill_awids(slice, 600, busy);

  since = chx_log::cycle;
  wait_txn(env.cl[1].evict(x));
  cycles(50);
  for (int n = 0; n < 16; n++) wait_txn(env.cl[4+n%4].load(mk(slice, set, 40 + n)));
  expect_eq("back-invalidations in the set", backinv_in_set(slice, set, since), 16);
  expect_eq("snoops of X while its write was queued", count_snoops(-1, x, -1, since), 0);
  expect_eq("AWs of X while every AWID is in use", aws_since(x, since), 0);
  expect_state(2, x, `CHX_ST_S);

  env.mem[slice].hold_b = 0;
  drain();
  expect_eq("memory writes of X", aws_since(x, since), 1);
  expect_eq("counter of X in memory", counter_of(env.mem[slice].peek(x)), value);
  t.push_back(env.cl[5].load(x));
  wait_txn(t[0]);
  expect_eq("counter read from X", counter_of(t[0].data), value);
endtask

// The back-invalidation of a victim X meets cluster 1's WriteBack of X while every AWID is in
// use. Cluster 1 answers the SnpCleanInvalid from its write-back buffer, so the eviction's write
// of X waits in the queue. The WriteBack then waits for that write's B, is answered, finds
// cluster 1 absent and cancels its data, so memory is written once with cluster 1's data.
task t_wbq_backinv_writeback();
  int slice = 0, set = 300;
  line_t fresh = mk(slice, set, 40);
  line_t victim = '0;
  line_t busy[$];
  chx_txn prep[$], rd, wb;
  longint unsigned since, snoop_at = 0, b_at, cdr;
  int scan_from;
  line_data_t dirty;
  reset_dut();
  for (int w = 0; w < 16; w++) begin
    prep.push_back(env.cl[1].store(mk(slice, set, 20 + w)));
    cycles(12);
  end
  foreach (prep[i]) wait_txn(prep[i]);
  fill_awids(slice, 600, busy);

  // cluster 1 answers the back-invalidation late, and its WriteBack crosses the snoop
  since = chx_log::cycle;
  cfg.slow_snp_agent = 1;
  cfg.slow_snp_cycles = 40;
  scan_from = env.fab.port_log.size();
  rd = env.cl[2].load(fresh);
  for (int c = 0; c < 200 && snoop_at == 0; c++) begin
    cycles(1);
    for (int i = scan_from; i < env.fab.port_log.size(); i++) begin
      port_event_t e = env.fab.port_log[i];
      snp_flit_t   s;
      if (e.chan != CH_SNP) continue;
      s = snp_unpack(e.bits[`CHX_SNP_W-1:0]);
      if (s.opcode == `CHX_SNP_CLEAN_INV && s.tgtvec[1] && set_of(
              s.addr
          ) == set && slice_of(
              s.addr
          ) == slice && snoop_at == 0) begin
        victim   = s.addr;
        snoop_at = e.cycle;
      end
    end
    scan_from = env.fab.port_log.size();
  end
  if (snoop_at == 0) begin
    chx_log::error("no SnpCleanInvalid in the full set");
    return;
  end
  dirty = env.cl[1].cache[victim].data;
  wb = env.cl[1].evict(victim);
  wait_txn(rd);
  cycles(300);
  cfg.slow_snp_agent = -1;
  expect_open(wb, "while the eviction's write of the line waited for an AWID");
  expect_eq("AWs of the victim while every AWID is in use", aws_since(victim, since), 0);

  env.mem[slice].hold_b = 0;
  wait_txn(wb);
  b_at = first_b_since(victim, since);
  cdr  = rsp_cycle(CH_MRSP, slice, `CHX_RSP_COMP_DBID_RESP, 1, wb.txnid, snoop_at);
  if (b_at == 0 || cdr == 0 || cdr <= b_at)
    chx_log::error(
        $sformatf(
        "CompDBIDResp of the WriteBack in %0d, B of the eviction's write in %0d", cdr, b_at));
  drain();
  expect_eq("memory writes of the victim", aws_since(victim, since), 1);
  expect_eq("victim counter in memory", counter_of(env.mem[slice].peek(victim)), counter_of(dirty));
  expect_state(2, fresh, `CHX_ST_E);
endtask

// A set is quarantined while clusters 2 and 3 keep the CompAcks of their queued reads of it and
// two writes of its lines, cluster 0's WriteBack and I/O agent 8's WriteUnique, wait in the queue
// for an AWID. SnpCleanInvSet waits for the reads' entries and for the writes' B responses.
task t_wbq_rebuild_queued();
  int slice = 0, set = 88;
  line_t set_addr = mk(slice, set, 0);
  line_t busy[$];
  line_t wb_line = mk(slice, set, 1), wu_line = mk(slice, set, 6);
  chx_txn r2, r3, wu;
  longint unsigned since, acks_at, b_release, snoop_at;
  cfg.cache_lines = 16;
  reset_dut();
  wait_txn(env.cl[0].store(wb_line));
  wait_txn(env.cl[1].store(mk(slice, set, 2)));
  fill_awids(slice, 600, busy);

  since = chx_log::cycle;
  env.cl[2].hold_acks = 1;
  env.cl[3].hold_acks = 1;
  r2 = env.cl[2].load(mk(slice, set, 3));
  r3 = env.cl[3].load(mk(slice, set, 4));
  wait_data(r2);
  wait_data(r3);
  wait_txn(env.cl[0].evict(wb_line));
  wu = env.io[0].write_unique(wu_line, 0, 0);
  wait_txn(wu);
  cycles(50);
  expect_eq("AWs of the set's lines while every AWID is in use", aws_since(wb_line, since
            ) + aws_since(wu_line, since), 0);

  ecc_arm_array(slice, set, seed % 16, 1, 1);
  note_quarantine(slice, set);
  void'(env.io[1].read_once(mk(slice, set, 9)));
  cycles(300);
  expect_eq("SnpCleanInvSet while reads and writes of the set were queued", count_snoops(
            `CHX_SNP_CLEAN_INV_SET, set_addr, 8'hff, since), 0);

  // the reads end first, the writes still wait
  acks_at = chx_log::cycle;
  env.cl[2].hold_acks = 0;
  env.cl[3].hold_acks = 0;
  cycles(300);
  expect_eq("SnpCleanInvSet while writes of the set were queued", count_snoops(
            `CHX_SNP_CLEAN_INV_SET, set_addr, 8'hff, since), 0);
  b_release = chx_log::cycle;
  env.mem[slice].hold_b = 0;
  settle_rebuilds();
  expect_eq("SnpCleanInvSet flits", count_snoops(`CHX_SNP_CLEAN_INV_SET, set_addr, 8'hff, since),
            1);
  snoop_at = snoop_cycle(`CHX_SNP_CLEAN_INV_SET, set_addr);
  if (snoop_at < b_release || snoop_at <= first_b_since(
          wb_line, since
      ) || snoop_at <= first_b_since(
          wu_line, since
      ))
    chx_log::error($sformatf(
                   "SnpCleanInvSet in %0d, B of the WriteBack in %0d, of the WriteUnique in %0d",
                   snoop_at,
                   first_b_since(
                       wb_line, since
                   ),
                   first_b_since(
                       wu_line, since
                   )
                   ));
  expect_eq("memory writes of the WriteBack line", aws_since(wb_line, since), 1);
  expect_eq("memory writes of the WriteUnique line", aws_since(wu_line, since), 1);
  expect_reg("STATUS.QUAR_COUNT", slice, 'h00c, 4, 3, 0);
  expect_rebuilt(slice, set, 40, 5);
endtask

// With every B held, 16 writes hold the AWIDs and 32 more fill the queue, whose 48 entries also
// hold the writes in flight. The writes offered after that wait in their trackers, which are not
// released, while a read of another line is still accepted and served. Once the B responses flow, every write reaches memory with its
// data, every tracker is released and the queue and AWIDs are empty again.
task t_wbq_pool_full_empty();
  int slice = 0;
  line_t busy[$], lines[$];
  chx_txn t[$], rd;
  longint unsigned since, value[line_t];
  int queued = 32, extra = 6, open_trk, aw_count;
  cfg.cache_lines = 64;
  reset_dut();
  for (int i = 0; i < queued + extra; i++) begin
    lines.push_back(mk(slice, 700 + i % 200, 70 + i / 200));
    t.push_back(env.cl[i%8].store(lines[i]));
  end
  foreach (t[i]) wait_txn(t[i]);
  t.delete();
  foreach (lines[i]) value[lines[i]] = counter_of(env.cl[i%8].cache[lines[i]].data);
  fill_awids(slice, 600, busy);

  since = chx_log::cycle;
  foreach (lines[i]) t.push_back(env.cl[i%8].evict(lines[i]));
  foreach (t[i]) wait_txn(t[i]);
  cycles(200);
  expect_eq("AWs while every AWID is in use", env.mem[slice].wr_out, 16);
  aw_count = 0;
  foreach (lines[i]) aw_count += aws_since(lines[i], since);
  expect_eq("AWs of the queued writes", aw_count, 0);
  expect_eq("write-back queue entries live with the queue full", env.obs[slice].wbq_count,
            `CHX_WBQ_DEPTH);
  open_trk = env.mon.trk_count[slice];
  chx_log::info($sformatf("%0d trackers live with the queue full", open_trk));
  expect_eq("trackers holding writes behind the full queue", open_trk, extra);

  // issue goes on: a read of another line is served while the queue is full
  rd = env.cl[7].load(mk(slice, 40, 3));
  wait_txn(rd, 1000);

  env.mem[slice].hold_b = 0;
  drain();
  foreach (lines[i]) begin
    expect_eq($sformatf("memory writes of line %0d", i), aws_since(lines[i], since), 1);
    expect_eq($sformatf("counter of line %0d in memory", i), counter_of(
              env.mem[slice].peek(lines[i])), value[lines[i]]);
  end
  expect_eq("AWIDs in use after the drain", env.mem[slice].wr_out, 0);
  expect_eq("trackers live after the drain", env.mon.trk_count[slice], 0);
  expect_eq("write-back queue entries live after the drain", env.obs[slice].wbq_count, 0);
endtask

// Divergence with writes queued: 16 writes hold the AWIDs with their B responses held, eight
// more wait in the queue, and a ReadShared waits for one of them. No queued write reaches memory
// after the fence, and the waiting read ends with an error completion within the bound.
task t_wbq_safe_state_queued();
  int slice = 0;
  line_t busy[$], lines[$];
  chx_txn t[$], rd;
  longint unsigned c, since;
  int aw_count = 0;
  allow_faults();
  fault_reset();
  for (int i = 0; i < 8; i++) begin
    lines.push_back(mk(slice, 700 + i, 80));
    t.push_back(env.cl[i].store(lines[i]));
  end
  foreach (t[i]) wait_txn(t[i]);
  t.delete();
  fill_awids(slice, 600, busy);

  since = chx_log::cycle;
  foreach (lines[i]) t.push_back(env.cl[i].evict(lines[i]));
  foreach (t[i]) wait_txn(t[i]);
  cycles(50);
  rd = env.cl[0].load(lines[1]);
  cycles(100);
  expect_open(rd, "while the write of its line was queued");

  arm_cmp(slice, $urandom_range(11), 1);
  wait_divergence(slice, 500, c);
  if (c == 0) begin
    chx_log::error("no divergence from the comparator test");
    env.mem[slice].hold_b = 0;
    return;
  end
  // memory answers every AW it took within its bound
  env.mem[slice].hold_b = 0;
  regm[slice].inj_event(1);
  safe_state_watch(slice, c);
  foreach (lines[i]) aw_count += aws_since(lines[i], since);
  expect_eq("queued writes that reached memory", aw_count, 0);
  if (!rd.done) chx_log::error("the read waiting for a queued write was never answered");
  else if (rd.err != `CHX_ERR_FAULT)
    chx_log::error("the read waiting for a queued write was answered without error status");
  expect_fatal_cause(slice, 4'b0001);
endtask
