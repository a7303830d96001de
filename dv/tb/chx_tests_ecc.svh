// Tag errors injected over APB, quarantine and scrubbing

task reg_read(int slice, int offset, output bit [31:0] value);
  apb.read(14'(slice << 12) + 14'(offset), value);
endtask

task ecc_reg_write(int slice, int offset, bit [31:0] value);
  apb.write(14'(slice << 12) + 14'(offset), value);
endtask

// Array test: target 0 next row write, 1 next read of the set
task ecc_arm_array(int slice, int set, int way, bit double_bit, int target, int bit0 = 3,
                   int bit1 = 17);
  ecc_reg_write(slice, 'h040, 32'(set));
  ecc_reg_write(slice, 'h044,
                32'(target) | (32'(double_bit) << 2) | (32'(way) << 4) | (32'(bit0) << 8) |
                            (32'(bit1) << 16));
  ecc_reg_write(slice, 'h050, 32'h1);
  cycles(2);
endtask

// The clusters leave SnpCleanInvSet untouched while held, so a quarantined
// set stays in the table with its lines where they are
function void hold_rebuild_answers(bit on);
  foreach (env.cl[a]) env.cl[a].hold_set_snoops = on;
endfunction

task release_rebuilds();
  hold_rebuild_answers(0);
  settle_rebuilds();
endtask

// A rebuild runs on after the last request of a test, and the copy-backs it
// asks for are written to memory later still. We wait until every slice
// shows QUAR_COUNT 0 and the scoreboard owes nothing before any end check.
task settle_rebuilds(int limit = 20000);
  bit [31:0] status;
  longint unsigned start = chx_log::cycle;
  bit quiet = 0;
  while (!quiet && !env.hung && chx_log::cycle - start < limit) begin
    drain(limit);
    quiet = env.sb == null || env.sb.open_items() == 0;
    for (int k = 0; k < 4 && quiet; k++) begin
      reg_read(k, 'h00c, status);
      if (status[6:4] != 0) quiet = 0;
    end
    if (!quiet) cycles(16);
  end
  if (!quiet && !env.hung)
    chx_log::error($sformatf(
                   "rebuilds or their memory writes still open %0d cycles after the traffic", limit
                   ));
endtask

// The scoreboard follows double-bit injections from APB as well
function void note_quarantine(int slice, int set);
  if (env.sb != null) env.sb.quarantine(slice, set, 1);
endfunction

task expect_reg(string what, int slice, int offset, int lsb, int width, bit [31:0] want);
  bit [31:0] value;
  reg_read(slice, offset, value);
  value = (value >> lsb) & ((32'h1 << width) - 1);
  if (value != want)
    chx_log::error($sformatf("slice %0d %s: got %0d, expected %0d", slice, what, value, want));
endtask

function bit broadcast_seen(line_t line, longint unsigned since);
  foreach (env.fab.port_log[i]) begin
    port_event_t e = env.fab.port_log[i];
    snp_flit_t   s;
    if (e.chan != CH_SNP || e.cycle < since) continue;
    s = snp_unpack(e.bits[`CHX_SNP_W-1:0]);
    if (s.addr == line && $countones(
            s.tgtvec
        ) > 1 && s.opcode inside {`CHX_SNP_SHARED_FWD, `CHX_SNP_UNIQUE_FWD, `CHX_SNP_ONCE_FWD})
      return 1;
  end
  return 0;
endfunction

// The way of a line is free, so each round from reset corrupts the next way
// until a round hits the line's own way, which the broadcast shows.
task t_ue_own_pass();
  line_t  x = mk(1, 40, 3);
  chx_txn t;
  longint unsigned since, value;
  bit own = 0;
  for (int way = 0; way < 16 && !own; way++) begin
    reset_dut();
    hold_rebuild_answers(1);
    wait_txn(env.cl[1].store(x));
    value = counter_of(env.cl[1].cache[x].data);
    ecc_arm_array(1, 40, way, 1, 1);
    note_quarantine(1, 40);
    since = chx_log::cycle;
    t = env.cl[0].load(x);
    wait_txn(t);
    expect_eq($sformatf("way %0d: counter read by cluster 0", way), counter_of(t.data), value);
    expect_state(0, x, `CHX_ST_S);
    expect_state(1, x, `CHX_ST_O);
    expect_reg("UE_COUNT", 1, 'h0c4, 0, 32, 1);
    expect_reg("UE_LOG.SET", 1, 'h084, 16, 10, 40);
    expect_reg("UE_LOG.WAY", 1, 'h084, 4, 4, way);
    expect_reg("STATUS.QUAR_COUNT", 1, 'h00c, 4, 3, 1);
    expect_eq("memory reads", reads_of(x), 1);
    if (broadcast_seen(x, since)) begin
      own = 1;
      expect_eq("broadcast targets", snoop_targets(`CHX_SNP_SHARED_FWD, x, since), 8'hfe);
      chx_log::info($sformatf("line %h sits in way %0d", x, way));
    end
    release_rebuilds();
  end
  if (!own) chx_log::error("no round corrupted the line's own way");
endtask

// Design review row 8: a ReadUnique two cycles after the pass that found the
// shared line's way uncorrectable leaves no stale sharer. Set 51 is
// quarantined first and its rebuild held, so the rebuild tracker is busy and
// set 50 is quarantined without being rebuilt, its ReadUnique not parked.
task t_ue_then_readunique();
  line_t x = mk(2, 50, 3);
  line_t y = mk(2, 50, 4);
  chx_txn a, b;
  longint unsigned since;
  bit own = 0;
  for (int way = 0; way < 16 && !own; way++) begin
    reset_dut();
    hold_rebuild_answers(1);
    ecc_arm_array(2, 51, way, 1, 1);
    wait_txn(env.cl[0].load(mk(2, 51, 1)));
    wait_txn(env.cl[1].load(x));
    wait_txn(env.cl[2].load(x));
    ecc_arm_array(2, 50, way, 1, 1);
    note_quarantine(2, 50);
    since = chx_log::cycle;
    a = env.io[0].read_once(y);
    cycles(1);
    b = env.cl[3].store(x);
    wait_txn(a);
    wait_txn(b);
    expect_eq($sformatf("way %0d: acceptance gap", way), env.mon.acc_of[x] - env.mon.acc_of[y], 2);
    expect_state(1, x, `CHX_ST_I);
    expect_state(2, x, `CHX_ST_I);
    expect_state(3, x, `CHX_ST_M);
    if (broadcast_seen(x, since)) begin
      own = 1;
      expect_eq("SnpUniqueFwd targets", snoop_targets(`CHX_SNP_UNIQUE_FWD, x, since), 8'hf7);
    end
    release_rebuilds();
  end
  if (!own) chx_log::error("no round corrupted the shared line's way");
endtask

// Random traffic on one set's lines while and after the set is quarantined
task set_traffic(int slice, int set, int ops);
  for (int i = 0; i < ops; i++) begin
    int     a = $urandom_range(11);
    line_t  x = mk(slice, set, 1 + $urandom_range(9));
    chx_txn t;
    if (env.agents[a].line_busy(x)) begin
      cycles(1);
      continue;
    end
    if (a < 8) begin
      case ($urandom_range(
          3
      ))
        0: t = env.cl[a].load(x);
        1: t = env.cl[a].store(x);
        2: t = env.cl[a].evict(x);
        default:
        if (env.cl[a].full()) t = env.cl[a].evict(x);
        else t = env.cl[a].load(x);
      endcase
    end else if ($urandom_range(1) == 0) t = env.io[a-8].read_once(x);
    else t = env.io[a-8].write_unique(x, 0, 0);
    cycles($urandom_range(6, 1));
  end
endtask

task t_ue_set_traffic();
  int slice = 3, set = 60;
  cfg.cache_lines = 16;
  reset_dut();
  wait_txn(env.cl[0].store(mk(slice, set, 1)));
  wait_txn(env.cl[1].load(mk(slice, set, 2)));
  wait_txn(env.cl[2].load(mk(slice, set, 2)));
  wait_txn(env.cl[3].load(mk(slice, set, 3)));
  wait_txn(env.cl[5].load(mk(slice, set, 5)));
  set_traffic(slice, set, 40);
  ecc_arm_array(slice, set, seed % 16, 1, 1);
  note_quarantine(slice, set);
  set_traffic(slice, set, 400);
  drain();
  expect_reg("UE_COUNT", slice, 'h0c4, 0, 32, 1);
endtask

// The quarantine table entry of a set: valid, rebuild started
task quar_entry(int slice, int set, output bit valid, output bit rebuild);
  bit [31:0] entry;
  valid   = 0;
  rebuild = 0;
  for (int i = 0; i < 4; i++) begin
    reg_read(slice, 'h100 + 4 * i, entry);
    if (entry[0] && int'(entry[25:16]) == set) begin
      valid   = 1;
      rebuild = entry[1];
    end
  end
endtask

// The set is empty after its rebuild: a fresh line misses, reads memory and is granted E
task expect_rebuilt(int slice, int set, int tag, int agent);
  line_t x = mk(slice, set, tag);
  longint unsigned since = chx_log::cycle;
  bit valid, rebuild;
  quar_entry(slice, set, valid, rebuild);
  if (valid)
    chx_log::error($sformatf("slice %0d set %0d still in the quarantine table", slice, set));
  wait_txn(env.cl[agent].load(x));
  expect_eq($sformatf("set %0d: snoops for a fresh line after the rebuild", set), count_snoops(
            -1, x, -1, since), 0);
  expect_eq($sformatf("set %0d: memory reads of a fresh line after the rebuild", set), reads_of(x),
            1);
  expect_state(agent, x, `CHX_ST_E);
endtask

// An uncorrectable entry in a set where several clusters hold lines, one
// modified and one owned, found under traffic to the set. The rebuild
// empties the set while the traffic goes on, and no data is lost.
task t_ue_rebuild_traffic();
  int slice = 2, set = 61;
  longint unsigned since;
  cfg.cache_lines = 16;
  reset_dut();
  wait_txn(env.cl[0].store(mk(slice, set, 1)));
  wait_txn(env.cl[1].load(mk(slice, set, 2)));
  wait_txn(env.cl[2].load(mk(slice, set, 2)));
  wait_txn(env.cl[3].load(mk(slice, set, 3)));
  wait_txn(env.cl[4].store(mk(slice, set, 4)));
  wait_txn(env.cl[5].load(mk(slice, set, 4)));
  expect_state(0, mk(slice, set, 1), `CHX_ST_M);
  expect_state(4, mk(slice, set, 4), `CHX_ST_O);
  since = chx_log::cycle;
  ecc_arm_array(slice, set, seed % 16, 1, 1);
  set_traffic(slice, set, 300);
  drain();
  expect_reg("UE_COUNT", slice, 'h0c4, 0, 32, 1);
  expect_reg("STATUS.QUAR_COUNT", slice, 'h00c, 4, 3, 0);
  expect_eq("SnpCleanInvSet flits", count_snoops(
            `CHX_SNP_CLEAN_INV_SET, mk(slice, set, 0), 8'hff, since), 1);
  expect_rebuilt(slice, set, 12, 6);
endtask

// Two sets quarantined at once. The clusters hold their SnpCleanInvSet
// answers, so both sets stay in the table: the first is under rebuild and
// parks its reads, the second still broadcasts. Released, they are rebuilt
// one after the other.
task t_ue_two_sets();
  int slice = 0;
  bit valid, rebuild;
  longint unsigned since, first_set, second_set;
  chx_txn parked, open_read;
  cfg.cache_lines = 16;
  reset_dut();
  wait_txn(env.cl[0].store(mk(slice, 70, 1)));
  wait_txn(env.cl[1].store(mk(slice, 71, 1)));
  wait_txn(env.cl[2].load(mk(slice, 70, 2)));
  wait_txn(env.cl[3].load(mk(slice, 71, 2)));
  hold_rebuild_answers(1);
  since = chx_log::cycle;
  ecc_arm_array(slice, 70, seed % 16, 1, 1);
  wait_txn(env.cl[4].load(mk(slice, 70, 1)));
  ecc_arm_array(slice, 71, (seed + 5) % 16, 1, 1);
  wait_txn(env.cl[5].load(mk(slice, 71, 1)));
  cycles(50);
  expect_reg("STATUS.QUAR_COUNT", slice, 'h00c, 4, 3, 2);
  quar_entry(slice, 70, valid, rebuild);
  if (!valid || !rebuild)
    chx_log::error($sformatf(
                   "set 70: entry valid %0d, rebuild %0d, expected 1 and 1", valid, rebuild));
  quar_entry(slice, 71, valid, rebuild);
  if (!valid || rebuild)
    chx_log::error($sformatf(
                   "set 71: entry valid %0d, rebuild %0d, expected 1 and 0", valid, rebuild));

  // set 71 still broadcasts, a read of set 70 waits for the rebuild
  open_read = env.io[0].read_once(mk(slice, 71, 6));
  parked = env.cl[6].load(mk(slice, 70, 6));
  wait_txn(open_read);
  if (!broadcast_seen(mk(slice, 71, 6), since)) chx_log::error("no broadcast for a miss in set 71");
  cycles(200);
  if (parked.done) chx_log::error("a read of set 70 completed while the set was under rebuild");
  hold_rebuild_answers(0);
  wait_txn(parked);
  drain();
  cycles(100);

  first_set  = 0;
  second_set = 0;
  foreach (env.fab.port_log[i])
    if (env.fab.port_log[i].chan == CH_SNP && env.fab.port_log[i].cycle >= since) begin
      snp_flit_t s = snp_unpack(env.fab.port_log[i].bits[`CHX_SNP_W-1:0]);
      if (s.opcode == `CHX_SNP_CLEAN_INV_SET && s.addr == mk(slice, 70, 0) && first_set == 0)
        first_set = env.fab.port_log[i].cycle;
      if (s.opcode == `CHX_SNP_CLEAN_INV_SET && s.addr == mk(slice, 71, 0) && second_set == 0)
        second_set = env.fab.port_log[i].cycle;
    end
  if (first_set == 0 || second_set == 0 || second_set < first_set)
    chx_log::error(
        $sformatf(
        "SnpCleanInvSet of set 70 in cycle %0d and of set 71 in cycle %0d", first_set, second_set));
  rebuild_release_gaps(slice, since);
  expect_eq("SnpCleanInvSet flits of set 70", count_snoops(
            `CHX_SNP_CLEAN_INV_SET, mk(slice, 70, 0), 8'hff, since), 1);
  expect_eq("SnpCleanInvSet flits of set 71", count_snoops(
            `CHX_SNP_CLEAN_INV_SET, mk(slice, 71, 0), 8'hff, since), 1);
  expect_reg("STATUS.QUAR_COUNT", slice, 'h00c, 4, 3, 0);
  expect_rebuilt(slice, 70, 12, 7);
  expect_rebuilt(slice, 71, 12, 7);

  for (int i = 0; i < 4; i++) begin
    set_traffic(slice, 70, 20);
    set_traffic(slice, 71, 20);
  end
  drain();
  expect_reg("UE_COUNT", slice, 'h0c4, 0, 32, 2);
endtask

// In a quiet slice the rebuild tracker is released 5 to 16 cycles after the
// eighth SnpCleanInvSet answer reaches the slice. The port log has the answer
// one cycle before the slice takes it and the probe shows the release one
// cycle after it happens, so the bounds allow one cycle each way.
function void rebuild_release_gaps(int slice, longint unsigned since);
  int rebuild_trk = `CHX_NUM_TRK - 1;
  longint unsigned answers[$];
  bit open = 0;
  foreach (env.fab.port_log[i]) begin
    port_event_t e = env.fab.port_log[i];
    if (e.slice != slice || e.cycle < since) continue;
    if (e.chan == CH_SNP) begin
      snp_flit_t s = snp_unpack(e.bits[`CHX_SNP_W-1:0]);
      if (s.opcode == `CHX_SNP_CLEAN_INV_SET) begin
        open = 1;
        answers.delete();
      end
    end else if (e.chan == CH_RSP && open) begin
      rsp_flit_t r = rsp_unpack(e.bits[`CHX_RSP_W-1:0]);
      if (r.opcode == `CHX_RSP_SNP_RESP && int'(r.txnid) == rebuild_trk) answers.push_back(e.cycle);
      if (answers.size() == 8) begin
        longint unsigned release_at = 0;
        open = 0;
        if (env.mon.rel_cycles[slice].exists(rebuild_trk))
          foreach (env.mon.rel_cycles[slice][rebuild_trk][j])
          if (release_at == 0 && env.mon.rel_cycles[slice][rebuild_trk][j] > answers[7])
            release_at = env.mon.rel_cycles[slice][rebuild_trk][j];
        chx_log::info(
            $sformatf(
            "rebuild: eighth answer in cycle %0d, release seen in cycle %0d", answers[7], release_at
            ));
        if (release_at == 0 || release_at < answers[7] + 5 || release_at > answers[7] + 18)
          chx_log::error($sformatf(
                         "rebuild release seen in cycle %0d after the eighth answer in cycle %0d",
                         release_at,
                         answers[7]
                         ));
      end
    end
  end
endfunction

// A fifth quarantined set with four rebuilds held is a fatal fault
task t_quar_overflow_safe_state();
  int slice = 3;
  longint unsigned fault_at = 0;
  chx_txn t;
  fault_expected = 1;
  errors_allowed = 1;
  data_check = 0;
  if (env.sb != null) env.sb.allow_fault_completions(1);
  reset_dut();
  hold_rebuild_answers(1);
  for (int i = 0; i < 4; i++) begin
    ecc_arm_array(slice, 100 + i, (seed + i) % 16, 1, 1);
    wait_txn(env.cl[i].load(mk(slice, 100 + i, 1)));
  end
  cycles(20);
  expect_reg("STATUS.QUAR_COUNT with four sets", slice, 'h00c, 4, 3, 4);
  expect_reg("STATUS.FAULT with four sets", slice, 'h00c, 2, 1, 0);
  ecc_arm_array(slice, 104, seed % 16, 1, 1);
  t = env.cl[4].load(mk(slice, 104, 1));
  for (int n = 0; n < 100 && fault_at == 0; n++) begin
    cycles(1);
    if (env.vif[slice].fault) fault_at = chx_log::cycle;
  end
  if (fault_at == 0) chx_log::error("no fault line after a fifth quarantined set");
  wait_txn(t);
  if (t.err != `CHX_ERR_FAULT)
    chx_log::error($sformatf("read of the fifth set ended with status %0d", t.err));
  expect_reg("STATUS.FENCE", slice, 'h00c, 1, 1, 1);
  expect_reg("FAULT_CAUSE.SEEN", slice, 'h010, 0, 4, 4'b1000);
  expect_reg("FAULT_CAUSE.FIRST", slice, 'h010, 8, 4, 4'b1000);
  for (int k = 0; k < 4; k++)
    if (k != slice && env.vif[k].fault) chx_log::error($sformatf("fault line of slice %0d", k));
  // the fenced slice owes its rebuilds nothing, so there is nothing to settle
  hold_rebuild_answers(0);
  cycles(300);
endtask

// Clean, corrected and uncorrectable lookups, misses and hits, all at 8 cycles
task t_ecc_latency();
  int    slice = 1;
  line_t x         [6];
  string kind      [3] = '{"clean", "corrected", "uncorrectable"};
  reset_dut();
  for (int i = 0; i < 6; i++) x[i] = mk(slice, 80 + i, 2);
  for (int i = 3; i < 6; i++) wait_txn(env.cl[2].store(x[i]));
  for (int i = 0; i < 6; i++) begin
    if (i % 3 == 1) ecc_arm_array(slice, 80 + i, i, 0, 1, 5);
    if (i % 3 == 2) begin
      ecc_arm_array(slice, 80 + i, i, 1, 1);
      note_quarantine(slice, 80 + i);
    end
    wait_txn(env.cl[3].load(x[i]));
    cycles(20);
    if (!env.mon.lat_of.exists(x[i]))
      chx_log::error($sformatf(
                     "%s %s: no first snoop or AR measured", kind[i%3], i < 3 ? "miss" : "hit"));
    else
      expect_eq($sformatf("%s %s latency", kind[i%3], i < 3 ? "miss" : "hit"), env.mon.lat_of[x[i]],
                8);
  end
  expect_reg("CE_COUNT", slice, 'h0c0, 0, 32, 2);
  expect_reg("UE_COUNT", slice, 'h0c4, 0, 32, 2);
  settle_rebuilds();
endtask

// Sixteen lines fill a set and a seventeenth evicts a victim, first with a
// clean row, then with one corrected bit in each way in turn, once a tag bit
// and once the presence bit of cluster 3, which holds nothing. One round
// corrects the victim's own way, and every round must evict the same line
// from its real holder with the allocation's read at 8 cycles.
task t_ecc_victim_ce();
  int slice = 1, set = 33;
  int holders[7] = '{0, 1, 2, 4, 5, 6, 7};
  line_t victim0 = '0;
  for (int round = 0; round <= 32; round++) begin
    line_t x = mk(slice, set, 17);
    line_t victim = '0;
    int way = (round + 15) % 16;
    int kind = (round - 1) / 16;
    longint unsigned since;
    reset_dut();
    for (int tag = 1; tag <= 16; tag++) wait_txn(env.cl[holders[tag%7]].load(mk(slice, set, tag)));
    if (round > 0) ecc_arm_array(slice, set, way, 0, 1, kind == 0 ? 3 : 25);
    since = chx_log::cycle;
    wait_txn(env.cl[3].load(x));
    cycles(40);
    foreach (env.fab.port_log[i])
    if (env.fab.port_log[i].chan == CH_SNP && env.fab.port_log[i].cycle >= since) begin
      snp_flit_t s = snp_unpack(env.fab.port_log[i].bits[`CHX_SNP_W-1:0]);
      if (s.opcode == `CHX_SNP_CLEAN_INV) victim = s.addr;
    end
    if (round == 0) victim0 = victim;
    else if (victim != victim0)
      chx_log::error($sformatf(
                     "way %0d, %s bit: victim %h, clean row evicts %h",
                     way,
                     kind == 0 ? "tag" : "presence",
                     victim,
                     victim0
                     ));
    if (victim == '0) chx_log::error($sformatf("round %0d: no back-invalidation", round));
    expect_eq($sformatf("round %0d: allocation latency", round), env.mon.lat_of.exists(x
              ) ? env.mon.lat_of[x] : 0, 8);
    expect_reg($sformatf("round %0d: CE_COUNT", round), slice, 'h0c0, 0, 32, round > 0 ? 1 : 0);
    expect_reg($sformatf("round %0d: UE_COUNT", round), slice, 'h0c4, 0, 32, 0);
  end
endtask

// The back-to-back same-set passes of deferred_write_read2, with one
// corrected bit in the row before each round: on odd rounds in the read of
// the round's first pass, on even rounds in the first row write, which the
// next pass two cycles later must take from the pending rows.
task t_deferred_write_read2_ce();
  chx_txn t[$];
  bit [31:0] ce;
  int reads = 0;
  reset_dut();
  for (int round = 0; round < 8; round++) begin
    ecc_arm_array(0, 5, (round * 3) % 16, 0, round % 2, (round * 5) % 35);
    if (round % 2) reads++;
    for (int a = 0; a < 8; a++) t.push_back(env.cl[a].load(mk(0, 5, 200 + round * 8 + a)));
    foreach (t[i]) wait_txn(t[i]);
    t.delete();
    for (int a = 0; a < 8; a++) t.push_back(env.cl[(a+1)%8].store(mk(0, 5, 200 + round * 8 + a)));
    foreach (t[i]) wait_txn(t[i]);
    t.delete();
    for (int a = 0; a < 8; a++) expect_state(a, mk(0, 5, 200 + round * 8 + a), `CHX_ST_I);
    for (int a = 0; a < 8; a++) t.push_back(env.cl[(a+1)%8].evict(mk(0, 5, 200 + round * 8 + a)));
    foreach (t[i]) wait_txn(t[i]);
    t.delete();
  end
  reg_read(0, 'h0c0, ce);
  chx_log::info($sformatf("corrected errors reported: %0d of 8 injected, %0d on a read", ce, reads
                ));
  if (ce < reads || ce > 8) chx_log::error($sformatf("CE_COUNT %0d, expected %0d to 8", ce, reads));
  expect_reg("UE_COUNT", 0, 'h0c4, 0, 32, 0);
endtask

// A corrected entry is written back, so a second read of the set finds it clean
task t_ce_writeback();
  int slice = 2, set = 90;
  line_t x = mk(slice, set, 2);
  reset_dut();
  ecc_arm_array(slice, set, 0, 0, 0, 5);
  wait_txn(env.cl[0].load(x));
  expect_reg("CE_COUNT after the corrupted write", slice, 'h0c0, 0, 32, 0);
  wait_txn(env.io[0].read_once(x));
  expect_reg("CE_COUNT after the first read", slice, 'h0c0, 0, 32, 1);
  expect_reg("CE_LOG.VALID", slice, 'h080, 0, 1, 1);
  expect_reg("CE_LOG.SET", slice, 'h080, 16, 10, set);
  expect_reg("CE_LOG.WAY", slice, 'h080, 4, 4, 0);
  wait_txn(env.io[1].read_once(x));
  expect_reg("CE_COUNT after the second read", slice, 'h0c0, 0, 32, 1);
endtask

task scrub_on(int slice);
  ecc_reg_write(slice, 'h008, 32'd1);
  ecc_reg_write(slice, 'h004, 32'd1);
endtask

// The walk finds a corrected error and writes the row back
task t_scrub_ce();
  int slice = 3, set = 95;
  line_t x = mk(slice, set, 2);
  reset_dut();
  ecc_arm_array(slice, set, 1, 0, 0, 5);
  wait_txn(env.cl[0].load(x));
  scrub_on(slice);
  cycles(3000);
  expect_reg("CE_COUNT after the walk", slice, 'h0c0, 0, 32, 1);
  wait_txn(env.io[0].read_once(x));
  expect_reg("CE_COUNT after a read", slice, 'h0c0, 0, 32, 1);
endtask

// The walk finds an uncorrectable entry and quarantines the set before any request reads it
task t_scrub_ue();
  int slice = 0, set = 96;
  line_t x = mk(slice, set, 2);
  chx_txn t;
  longint unsigned value;
  reset_dut();
  hold_rebuild_answers(1);
  ecc_arm_array(slice, set, seed % 16, 1, 0);
  wait_txn(env.cl[0].store(x));
  value = counter_of(env.cl[0].cache[x].data);
  note_quarantine(slice, set);
  scrub_on(slice);
  cycles(3000);
  expect_reg("STATUS.QUAR_COUNT after the walk", slice, 'h00c, 4, 3, 1);
  expect_reg("UE_COUNT after the walk", slice, 'h0c4, 0, 32, 1);
  release_rebuilds();
  t = env.cl[1].load(x);
  wait_txn(t);
  expect_eq("counter read after the walk", counter_of(t.data), value);
endtask

// Design review row 45. Requests parked behind a rebuild take every general
// tracker, refused ones fill the request buffer, and the clusters' copy-backs
// for SnpCleanInvSet must still reach the slice. The clusters hold their
// answers until the buffer has stopped taking requests, so the copy-backs
// are sent only once it is as full as the fabric lets it get.
task t_rebuild_buffer_full();
  int slice = 1, set = 45;
  int rebuild_trk = `CHX_NUM_TRK - 1;
  int tag = 100;
  int released = 0;
  int waited = 0;
  int sent, retried, granted, resent, done, quiet, scanned;
  line_t set_addr = mk(slice, set, 0);
  longint unsigned since, release_at = 0;
  chx_txn flood[$];
  chx_txn clean_unique[2];
  bit clean_checked[2];

  cfg.cache_lines = 64;
  reset_dut();

  // lines of the set in every state, two of them dirty in M and one in O
  wait_txn(env.cl[0].store(mk(slice, set, 1)));
  wait_txn(env.cl[1].store(mk(slice, set, 2)));
  wait_txn(env.cl[2].load(mk(slice, set, 2)));
  wait_txn(env.cl[3].load(mk(slice, set, 3)));
  wait_txn(env.cl[4].load(mk(slice, set, 4)));
  wait_txn(env.cl[5].load(mk(slice, set, 4)));
  wait_txn(env.cl[6].store(mk(slice, set, 6)));
  wait_txn(env.cl[7].load(mk(slice, set, 7)));
  expect_state(0, mk(slice, set, 1), `CHX_ST_M);
  expect_state(1, mk(slice, set, 2), `CHX_ST_O);
  expect_state(6, mk(slice, set, 6), `CHX_ST_M);

  hold_rebuild_answers(1);
  ecc_arm_array(slice, set, seed % 16, 1, 1);
  note_quarantine(slice, set);
  since = chx_log::cycle;

  // Eight general requests to fresh lines of the set from every agent, two
  // to other sets, offered at once. The first one finds the error.
  for (int round = 0; round < 10; round++)
    for (int a = 0; a < 12; a++) begin
      line_t x = round < 8 ? mk(slice, set, tag) : mk(slice, 200 + a * 2 + round, tag);
      tag++;
      if (a < 8) flood.push_back(round % 3 == 1 ? env.cl[a].store(x) : env.cl[a].load(x));
      else if (round % 2 == 0) flood.push_back(env.io[a-8].read_once(x));
      else flood.push_back(env.io[a-8].write_unique(x, 0, 0));
    end

  // Last in line, CleanUniques of an O and an S line of the set, which the
  // copy-backs for SnpCleanInvSet must pass at the fabric
  clean_unique[0] = env.cl[1].store(mk(slice, set, 2));
  clean_unique[1] = env.cl[4].store(mk(slice, set, 4));
  foreach (clean_unique[i]) flood.push_back(clean_unique[i]);

  // wait until no request has crossed the port for 200 cycles
  sent = 0;
  quiet = 0;
  scanned = 0;
  while (quiet < 200 && waited < 2500 && !env.hung) begin
    cycles(1);
    waited++;
    quiet++;
    for (; scanned < env.fab.port_log.size(); scanned++)
    if (env.fab.port_log[scanned].chan == CH_REQ && env.fab.port_log[scanned].slice == slice &&
            env.fab.port_log[scanned].cycle >= since) begin
      sent++;
      quiet = 0;
    end
  end
  // A granted resend still waiting at the fabric holds its promised tracker
  retried = count_mrsp(`CHX_RSP_RETRY_ACK);
  granted = count_mrsp(`CHX_RSP_PCRD_GRANT);
  resent  = 0;
  foreach (env.fab.port_log[i])
    if (env.fab.port_log[i].chan == CH_REQ && env.fab.port_log[i].cycle >= since && !req_unpack(
            env.fab.port_log[i].bits[`CHX_REQ_W-1:0]
        ).allowretry)
      resent++;
  done = 0;
  foreach (flood[i]) if (flood[i].done) done++;
  chx_log::info($sformatf(
                "buffer full: %0d requests at the port, %0d done, %0d live trackers, %0d RetryAcks, %0d PCrdGrants, %0d resends, %0d held, %0d waiting at the fabric with %0d credits, SnpCleanInvSet %s",
                sent,
                done,
                env.mon.trk_count[slice],
                retried,
                granted,
                resent,
                sent - done - env.mon.trk_count[slice] - retried,
                env.fab.req_q[slice].size() + env.fab.resend_q[slice].size(),
                env.fab.crd_req[slice],
                count_snoops(
                    `CHX_SNP_CLEAN_INV_SET, set_addr, 8'hff, since
                ) > 0 ? "sent" : "not sent"
                ));
  if (env.mon.trk_count[slice] + granted - resent < 55)
    chx_log::error($sformatf(
                   "%0d live and %0d promised trackers before the answers, the general pool is not full",
                   env.mon.trk_count[slice],
                   granted - resent
                   ));
  if (env.fab.req_q[slice].size() == 0) chx_log::error("no request left waiting at the fabric");

  // The answers go out. The rebuild must end with every line of the set
  // given up, and every request must complete.
  hold_rebuild_answers(0);
  waited = 0;
  while (!env.hung && waited < 40000) begin
    int open = 0;
    foreach (flood[i]) if (!flood[i].done) open++;
    if (open == 0 && release_at != 0) break;
    cycles(1);
    waited++;
    // The state is taken when each CleanUnique ends, because later misses of the set may pick
    // its line as a victim, in whichever order the agents' requests were accepted.
    foreach (clean_unique[i])
    if (clean_unique[i].done && !clean_checked[i]) begin
      clean_checked[i] = 1;
      expect_state(clean_unique[i].agent, clean_unique[i].line, `CHX_ST_M);
    end
    if (release_at == 0 && env.mon.rel_cycles[slice].exists(
            rebuild_trk
        ) && env.mon.rel_cycles[slice][rebuild_trk].size() > 0) begin
      release_at = chx_log::cycle;
      foreach (env.cl[a])
      foreach (env.cl[a].cache[l])
      if (chx_cluster::in_set(l, set_addr))
        chx_log::error($sformatf(
                       "cluster %0d holds %h in %s at the end of the rebuild",
                       a,
                       l,
                       state_name(
                           env.cl[a].cache[l].state
                       )
                       ));
    end
  end
  if (env.hung) return;
  if (release_at == 0) chx_log::error("the rebuild tracker was never released");
  foreach (flood[i])
    if (!flood[i].done)
      chx_log::error(
          $sformatf("agent %0d %s %h not done", flood[i].agent, req_name(flood[i].op), flood[i].line
          ));
  chx_log::info(
      $sformatf(
      "rebuild released in cycle %0d, every request done by cycle %0d", release_at, chx_log::cycle
      ));
  foreach (clean_unique[i])
    if (clean_unique[i].beats != 2)
      chx_log::error($sformatf(
                     "agent %0d CleanUnique %h of a line it gave up ended without data",
                     clean_unique[i].agent,
                     clean_unique[i].line
                     ));
  foreach (clean_checked[i])
    if (!clean_checked[i]) chx_log::error($sformatf("CleanUnique %0d was not seen to end", i));

  settle_rebuilds();
  expect_eq("SnpCleanInvSet flits", count_snoops(`CHX_SNP_CLEAN_INV_SET, set_addr, 8'hff, since),
            1);
  expect_reg("UE_COUNT", slice, 'h0c4, 0, 32, 1);
  expect_reg("STATUS.QUAR_COUNT", slice, 'h00c, 4, 3, 0);
  expect_rebuilt(slice, set, 12, 3);
endtask

// Port log cycle of the first request of an agent for a line, by opcode, from a cycle on
function longint unsigned request_at(int agent, int op, line_t line, longint unsigned since);
  foreach (env.fab.port_log[i])
  if (env.fab.port_log[i].chan == CH_REQ && env.fab.port_log[i].cycle >= since) begin
    req_flit_t r = req_unpack(env.fab.port_log[i].bits[`CHX_REQ_W-1:0]);
    if (int'(r.srcid) == agent && int'(r.opcode) == op && r.addr == line)
      return env.fab.port_log[i].cycle;
  end
  return 0;
endfunction

// Design review rows 41 and 54. A cluster gives up a line of the set under
// rebuild while its own CleanUnique of that line is outstanding, and the
// CleanUnique is later served as ReadUnique with data from memory. First the
// CleanUniques are parked at the slice, then one still waits at the fabric
// for credits and its Evict passes it there.
task t_rebuild_clean_unique();
  int slice = 2;
  line_t x = mk(slice, 30, 1), y = mk(slice, 30, 2), z = mk(slice, 31, 1);
  chx_txn cu_x, cu_y, cu_z, burst[$];
  longint unsigned since, value_y, evict_at, cu_at, comp_at;
  int reads_before, waited, pos;
  bit released;
  cfg.cache_lines = 64;

  // parked at the slice: X shared by clusters 2 and 3, Y owned by 5 and shared by 6
  reset_dut();
  wait_txn(env.cl[2].load(x));
  wait_txn(env.cl[3].load(x));
  wait_txn(env.cl[5].store(y));
  wait_txn(env.cl[6].load(y));
  expect_state(3, x, `CHX_ST_S);
  expect_state(5, y, `CHX_ST_O);
  value_y = counter_of(env.cl[5].cache[y].data);
  hold_rebuild_answers(1);
  ecc_arm_array(slice, 30, seed % 16, 1, 1);
  note_quarantine(slice, 30);
  since = chx_log::cycle;
  wait_txn(env.io[0].read_once(mk(slice, 30, 9)));
  cu_x = env.cl[3].store(x);
  cu_y = env.cl[5].store(y);
  cycles(300);
  if (cu_x.done || cu_y.done)
    chx_log::error("a CleanUnique of the set under rebuild completed before the answers");
  reads_before = reads_of(x);
  release_rebuilds();
  wait_txn(cu_x);
  wait_txn(cu_y);
  if (cu_x.beats != 2 || cu_y.beats != 2)
    chx_log::error("a parked CleanUnique was not served as ReadUnique");
  expect_eq("memory reads of X for its CleanUnique", reads_of(x) - reads_before, 1);
  expect_state(2, x, `CHX_ST_I);
  expect_state(3, x, `CHX_ST_M);
  expect_state(5, y, `CHX_ST_M);
  expect_state(6, y, `CHX_ST_I);
  expect_eq("counter of Y after its WriteBack and CleanUnique", counter_of(env.cl[5].cache[y].data),
            value_y + 1);
  expect_eq("SnpCleanInvSet flits of set 30", count_snoops(
            `CHX_SNP_CLEAN_INV_SET, mk(slice, 30, 0), 8'hff, since), 1);

  // Waiting at the fabric: forty ReadOnces of one other set drain at one per
  // two cycles and keep the credits below three, with cluster 3's
  // CleanUnique of Z behind them
  reset_dut();
  wait_txn(env.cl[2].load(z));
  wait_txn(env.cl[3].load(z));
  hold_rebuild_answers(1);
  ecc_arm_array(slice, 31, seed % 16, 1, 1);
  note_quarantine(slice, 31);
  since = chx_log::cycle;
  wait_txn(env.io[0].read_once(mk(slice, 31, 9)));
  waited = 0;
  while (count_snoops(
      `CHX_SNP_CLEAN_INV_SET, mk(slice, 31, 0), 8'hff, since
  ) == 0 && waited < 2000) begin
    cycles(1);
    waited++;
  end
  for (int i = 0; i < 40; i++) burst.push_back(env.io[i%4].read_once(mk(slice, 40, 100 + i)));
  cu_z = env.cl[3].store(z);
  released = 0;
  waited = 0;
  while (!released && waited < 2000) begin
    cycles(1);
    waited++;
    pos = -1;
    foreach (env.fab.req_q[slice][i]) begin
      req_flit_t r = req_unpack(env.fab.req_q[slice][i]);
      if (pos < 0 && r.srcid == 4'd3 && r.txnid == cu_z.txnid) pos = i;
    end
    if (pos == 0 && env.fab.crd_req[slice] < 3) begin
      hold_rebuild_answers(0);
      released = 1;
    end else if (pos < 0) break;
  end
  if (!released) begin
    chx_log::error("cluster 3's CleanUnique left the fabric before it could be passed");
    hold_rebuild_answers(0);
  end
  wait_txn(cu_z);
  foreach (burst[i]) wait_txn(burst[i]);
  settle_rebuilds();
  evict_at = request_at(3, `CHX_OP_EVICT, z, since);
  cu_at = request_at(3, `CHX_OP_CLEAN_UNIQUE, z, since);
  comp_at = 0;
  foreach (env.fab.port_log[i])
    if (comp_at == 0 && env.fab.port_log[i].chan == CH_MRSP && env.fab.port_log[i].cycle > evict_at) begin
      rsp_flit_t r = rsp_unpack(env.fab.port_log[i].bits[`CHX_RSP_W-1:0]);
      if (r.opcode == `CHX_RSP_COMP && r.agent == 4'd3 && r.txnid != cu_z.txnid)
        comp_at = env.fab.port_log[i].cycle;
    end
  chx_log::info($sformatf(
                "Evict of Z at the port in %0d, its Comp in %0d, the CleanUnique in %0d",
                evict_at,
                comp_at,
                cu_at
                ));
  if (evict_at == 0 || cu_at <= evict_at || comp_at <= cu_at)
    chx_log::error(
        "the CleanUnique did not reach the slice between its Evict and that Evict's Comp");
  if (cu_z.beats != 2) chx_log::error("the overtaken CleanUnique was not served as ReadUnique");
  expect_state(2, z, `CHX_ST_I);
  expect_state(3, z, `CHX_ST_M);
  expect_rebuilt(slice, 31, 12, 4);
endtask

// Wait until no request of the slice has crossed the port for a number of cycles
task wait_requests_quiet(int slice, int quiet_cycles, int limit, longint unsigned since);
  int quiet = 0, waited = 0, scanned = 0;
  while (quiet < quiet_cycles && waited < limit && !env.hung) begin
    cycles(1);
    waited++;
    quiet++;
    for (; scanned < env.fab.port_log.size(); scanned++)
    if (env.fab.port_log[scanned].chan == CH_REQ && env.fab.port_log[scanned].slice == slice &&
            env.fab.port_log[scanned].cycle >= since)
      quiet = 0;
  end
endtask

function int retry_acks(int cls, longint unsigned since);
  int n = 0;
  foreach (env.fab.port_log[i])
  if (env.fab.port_log[i].chan == CH_MRSP && env.fab.port_log[i].cycle >= since) begin
    rsp_flit_t r = rsp_unpack(env.fab.port_log[i].bits[`CHX_RSP_W-1:0]);
    if (r.opcode == `CHX_RSP_RETRY_ACK && int'(r.pcrdtype) == cls) n++;
  end
  return n;
endfunction

// Design review row 50. With the general pool parked and the buffer full of
// held general requests, the write side is held, so four WriteBacks keep
// their trackers waiting for room in the write-back queue, four more
// copy-backs are retried and the next ones are held. Once the writes drain, the grants for the retried
// copy-backs must find a request credit for their resends.
task t_rebuild_copyback_reserve();
  int slice = 1, set = 46;
  int tag = 100;
  int rebuild_trk = `CHX_NUM_TRK - 1;
  int waited = 0, resent = 0;
  line_t set_addr = mk(slice, set, 0);
  chx_txn flood[$];
  longint unsigned since, release_at = 0;
  cfg.cache_lines = 64;
  reset_dut();

  // sixteen lines of the set, eight in M and eight in E
  for (int a = 0; a < 8; a++) begin
    wait_txn(env.cl[a].store(mk(slice, set, 1 + a)));
    wait_txn(env.cl[a].load(mk(slice, set, 20 + a)));
  end

  // writes of other sets wait at the AW port and fill the write-back queue, and
  // the last sixteen keep their trackers
  env.mem[slice].hold_aw = 1;
  for (int i = 0; i < `CHX_WBQ_DEPTH + 16; i++)
    void'(env.io[i%4].write_unique(mk(slice, 300 + i, 1), 0, 0));
  cycles(200);

  hold_rebuild_answers(1);
  ecc_arm_array(slice, set, seed % 16, 1, 1);
  note_quarantine(slice, set);
  since = chx_log::cycle;
  for (int round = 0; round < 8; round++)
    for (int a = 0; a < 12; a++) begin
      line_t x = mk(slice, set, tag);
      tag++;
      if (a < 8) flood.push_back(env.cl[a].load(x));
      else flood.push_back(env.io[a-8].read_once(x));
    end
  wait_requests_quiet(slice, 200, 2500, since);
  chx_log::info($sformatf(
                "general pool: %0d live trackers, %0d general RetryAcks, %0d waiting at the fabric",
                env.mon.trk_count[slice],
                retry_acks(
                    0, since
                ),
                env.fab.req_q[slice].size()
                ));

  hold_rebuild_answers(0);
  wait_requests_quiet(slice, 100, 2500, since);
  chx_log::info($sformatf(
                "write side held: %0d live trackers, %0d copy-back RetryAcks, %0d waiting at the fabric with %0d credits",
                env.mon.trk_count[slice],
                retry_acks(
                    1, since
                ),
                env.fab.req_q[slice].size() + env.fab.resend_q[slice].size(),
                env.fab.crd_req[slice]
                ));
  if (env.mon.trk_count[slice] < 59)
    chx_log::error($sformatf(
                   "%0d live trackers with the write side held, expected 55 parked and 4 WriteBacks",
                   env.mon.trk_count[slice]
                   ));
  if (retry_acks(1, since) < 4)
    chx_log::error(
        $sformatf(
        "%0d copy-back RetryAcks with the write side held, expected 4", retry_acks(1, since)));

  env.mem[slice].hold_aw = 0;
  while (!env.hung && waited < 40000) begin
    int open = 0;
    foreach (flood[i]) if (!flood[i].done) open++;
    if (open == 0 && release_at != 0) break;
    cycles(1);
    waited++;
    if (release_at == 0 && env.mon.rel_cycles[slice].exists(
            rebuild_trk
        ) && env.mon.rel_cycles[slice][rebuild_trk].size() > 0)
      release_at = chx_log::cycle;
  end
  if (env.hung) return;
  if (release_at == 0) chx_log::error("the rebuild tracker was never released");
  foreach (flood[i])
    if (!flood[i].done)
      chx_log::error(
          $sformatf("agent %0d %s %h not done", flood[i].agent, req_name(flood[i].op), flood[i].line
          ));
  chx_log::info(
      $sformatf(
      "rebuild released in cycle %0d, every request done by cycle %0d", release_at, chx_log::cycle
      ));
  settle_rebuilds();
  resent = 0;
  foreach (env.fab.port_log[i])
    if (env.fab.port_log[i].chan == CH_REQ && env.fab.port_log[i].cycle >= since) begin
      req_flit_t r = req_unpack(env.fab.port_log[i].bits[`CHX_REQ_W-1:0]);
      if (!r.allowretry && r.pcrdtype == 2'd1) resent++;
    end
  expect_eq("copy-back resends", resent, retry_acks(1, since));
  expect_eq("SnpCleanInvSet flits", count_snoops(`CHX_SNP_CLEAN_INV_SET, set_addr, 8'hff, since),
            1);
  expect_reg("STATUS.QUAR_COUNT", slice, 'h00c, 4, 3, 0);
  expect_rebuilt(slice, set, 40, 3);
endtask

// Design review row 52. Cluster 3 sits on its SnpCleanInvSet while reads of
// other sets snoop it twenty times, more than the slice has m_snp credits.
// It takes every snoop as it arrives and answers the others at once, so the
// reads complete while the rebuild still waits for its answer.
task t_rebuild_snoop_traffic();
  int slice = 0, set = 47;
  line_t set_addr = mk(slice, set, 0);
  chx_txn reads[$];
  bit valid, rebuild;
  int snoops;
  longint unsigned since;
  cfg.cache_lines = 64;
  reset_dut();
  wait_txn(env.cl[3].store(mk(slice, set, 1)));
  wait_txn(env.cl[4].load(mk(slice, set, 2)));
  for (int i = 0; i < 20; i++) wait_txn(env.cl[3].load(mk(slice, 500 + i, 1)));

  env.cl[3].hold_set_snoops = 1;
  ecc_arm_array(slice, set, seed % 16, 1, 1);
  note_quarantine(slice, set);
  since = chx_log::cycle;
  wait_txn(env.io[0].read_once(mk(slice, set, 9)));
  while (count_snoops(
      `CHX_SNP_CLEAN_INV_SET, set_addr, 8'hff, since
  ) == 0 && chx_log::cycle < since + 2000)
    cycles(1);
  for (int i = 0; i < 20; i++) reads.push_back(env.cl[4+i%4].load(mk(slice, 500 + i, 1)));
  foreach (reads[i]) wait_txn(reads[i], 2000);
  snoops = 0;
  for (int i = 0; i < 20; i++)
    snoops += count_snoops(`CHX_SNP_SHARED_FWD, mk(slice, 500 + i, 1), 3, since);
  expect_eq("snoops of cluster 3 answered during the rebuild", snoops, 20);
  quar_entry(slice, set, valid, rebuild);
  if (!valid || !rebuild)
    chx_log::error($sformatf(
                   "set %0d: entry valid %0d, rebuild %0d while cluster 3 holds its answer",
                   set,
                   valid,
                   rebuild
                   ));
  env.cl[3].hold_set_snoops = 0;
  settle_rebuilds();
  expect_eq("SnpCleanInvSet flits", count_snoops(`CHX_SNP_CLEAN_INV_SET, set_addr, 8'hff, since),
            1);
  expect_state(3, mk(slice, set, 1), `CHX_ST_I);
  expect_rebuilt(slice, set, 12, 5);
endtask

// Design review row 7. Cluster 3's ReadShared of the set under rebuild is
// parked ahead of the WriteBack that SnpCleanInvSet then asks it for, with
// sixteen more requests of the set parked beside it. The WriteBack still
// issues and the rebuild ends.
task t_rebuild_queue();
  int slice = 3, set = 48;
  line_t a = mk(slice, set, 1), b = mk(slice, set, 2);
  chx_txn read_b, t, parked[$];
  longint unsigned since, value_a, release_at;
  int reads_before;
  cfg.cache_lines = 64;
  reset_dut();
  wait_txn(env.cl[3].store(a));
  wait_txn(env.cl[6].load(mk(slice, set, 3)));
  value_a = counter_of(env.cl[3].cache[a].data);

  hold_rebuild_answers(1);
  ecc_arm_array(slice, set, seed % 16, 1, 1);
  note_quarantine(slice, set);
  since = chx_log::cycle;
  wait_txn(env.io[0].read_once(mk(slice, set, 9)));
  read_b = env.cl[3].load(b);
  for (int i = 0; i < 16; i++)
    parked.push_back(i < 8 ? env.io[i%4].read_once(mk(slice, set, 20 + i)) : env.cl[4+i%4].load(
                     mk(slice, set, 20 + i)));
  cycles(300);
  if (read_b.done) chx_log::error("cluster 3's ReadShared of the set completed before the answers");
  foreach (parked[i])
    if (parked[i].done)
      chx_log::error($sformatf(
                     "agent %0d request of the set completed before the answers", parked[i].agent));
  reads_before = reads_of(a);
  release_rebuilds();
  wait_txn(read_b);
  foreach (parked[i]) wait_txn(parked[i]);
  release_at = env.mon.rel_cycles[slice].exists(`CHX_NUM_TRK - 1) ?
      env.mon.rel_cycles[slice][`CHX_NUM_TRK-1][0] : 0;
  if (release_at == 0) chx_log::error("the rebuild tracker was never released");
  if (request_at(3, `CHX_OP_WRITE_BACK, a, since) == 0)
    chx_log::error("no WriteBack of cluster 3's line");
  if (read_b.end_cycle <= release_at)
    chx_log::error($sformatf(
                   "cluster 3's ReadShared ended in %0d, before the release in %0d",
                   read_b.end_cycle,
                   release_at
                   ));
  expect_eq("memory reads of the parked ReadShared", reads_of(b), 1);
  expect_state(3, a, `CHX_ST_I);
  expect_eq("SnpCleanInvSet flits", count_snoops(
            `CHX_SNP_CLEAN_INV_SET, mk(slice, set, 0), 8'hff, since), 1);
  t = env.cl[5].load(a);
  wait_txn(t);
  expect_eq("counter of cluster 3's written-back line", counter_of(t.data), value_a);
  expect_eq("memory reads of the written-back line after the rebuild", reads_of(a) - reads_before,
            1);
endtask

// One pass finds tag errors in two ways of its set: a flip stored by the row write of an
// earlier pass, and one made in its own read. CE_COUNT and UE_COUNT add entries, and each log
// takes the lowest way of its kind. Only check bits are flipped, so the syndrome of a way is
// the set of its flipped check bits, whatever the data columns of the code are.
task t_ecc_multi_way();
  int k = seed % 4;
  int sets[3] = '{120 + seed % 8, 130 + seed % 8, 140 + seed % 8};
  int low = $urandom_range(14);
  int high = low + 1 + $urandom_range(14 - low);
  int check0 = $urandom_range(6);
  int check1 = (check0 + 1 + $urandom_range(5)) % 7;
  int check2 = (check0 + 1 + $urandom_range(5)) % 7;
  foreach (regm[j]) if (regm[j] == null) regm[j] = new(j);
  cfg.cache_lines = 16;
  fault_reset();
  reg_write(k, chx_reg_model::IRQ_ENABLE, 32'h3);
  foreach (sets[i]) begin
    wait_txn(env.cl[0].store(mk(k, sets[i], 1)));
    wait_txn(env.cl[1].load(mk(k, sets[i], 2)));
  end
  chx_log::info($sformatf(
                "slice %0d, ways %0d and %0d, check bits %0d, %0d and %0d",
                k,
                low,
                high,
                check0,
                check1,
                check2
                ));

  // two corrected entries, the stored one in the higher way
  two_way_pass(k, sets[0], high, check0, check0, 0, low, check1, check1, 0, 2);

  // a corrected entry beside an uncorrectable one in a higher way
  two_way_pass(k, sets[1], low, check1, check1, 0, high, check0, check2, 1, 3);
  settle_rebuilds();

  // an uncorrectable stored entry beside a corrected one in a higher way
  two_way_pass(k, sets[2], low, check0, check2, 1, high, check1, check1, 0, 4);
  settle_rebuilds();

  reg_expect(k, chx_reg_model::CE_COUNT);
  reg_expect(k, chx_reg_model::UE_COUNT);
  reg_expect(k, chx_reg_model::STATUS, 32'h0f07);
  if (env.vif[k].fault) chx_log::error($sformatf("slice %0d fault after tag errors", k));
  for (int i = 1; i < 3; i++) expect_rebuilt(k, sets[i], 30, 2 + i);
endtask

// A write-target flip of one way, stored by the row write of a fresh line's miss, then a
// read-target flip of another way, found together by the next fresh line's pass. Both logs
// are cleared first, so each must read VALID without OVERFLOW: one pass writes a log once.
task two_way_pass(int k, int set, int stored_way, int stored_check0, int stored_check1,
                  bit stored_double, int read_way, int read_check0, int read_check1,
                  bit read_double, int agent);
  int corrected[int];
  int uncorrectable[int];
  int stored_syndrome = (1 << stored_check0) | (1 << stored_check1);
  int read_syndrome = (1 << read_check0) | (1 << read_check1);
  reg_write(k, chx_reg_model::CE_LOG, 32'h1);
  reg_write(k, chx_reg_model::UE_LOG, 32'h1);
  reg_write(k, chx_reg_model::IRQ_STATUS, 32'h1f);

  arm_array(k, set, stored_way, 35 + stored_check0, 35 + stored_check1, stored_double,
            `CHX_INJ_ARRAY_WRITE);
  wait_txn(env.cl[agent].load(mk(k, set, 10 + agent)));
  wait_array_fired(k, set);
  reg_expect(k, chx_reg_model::CE_COUNT);
  reg_expect(k, chx_reg_model::UE_COUNT);

  arm_array(k, set, read_way, 35 + read_check0, 35 + read_check1, read_double, `CHX_INJ_ARRAY_READ);
  if (stored_double || read_double) note_quarantine(k, set);
  wait_txn(env.cl[agent+1].load(mk(k, set, 20 + agent)));
  wait_array_fired(k, set);
  cycles(20);

  if (stored_double) uncorrectable[stored_way] = stored_syndrome;
  else corrected[stored_way] = stored_syndrome;
  if (read_double) uncorrectable[read_way] = read_syndrome;
  else corrected[read_way] = read_syndrome;
  regm[k].ecc_pass(set, corrected, uncorrectable, 0);
  reg_expect(k, chx_reg_model::CE_LOG);
  reg_expect(k, chx_reg_model::UE_LOG);
  reg_expect(k, chx_reg_model::CE_COUNT);
  reg_expect(k, chx_reg_model::UE_COUNT);
  reg_expect(k, chx_reg_model::IRQ_STATUS);
  if (env.vif[k].irq != regm[k].irq())
    chx_log::error($sformatf("slice %0d irq %0d, expected %0d", k, env.vif[k].irq, regm[k].irq()));
endtask

task wait_array_fired(int k, int set);
  bit [31:0] status;
  int waited = 0;
  do begin
    cycles(10);
    waited += 10;
    apb.read_reg(k, chx_reg_model::STATUS, status);
  end while (!status[chx_reg_model::ST_ARRAY_FIRED] && waited < 2000);
  if (!status[chx_reg_model::ST_ARRAY_FIRED])
    chx_log::error($sformatf("slice %0d: array injection on set %0d never fired", k, set));
  regm[k].inj_event(0);
endtask

// Design review row 49. Sets of slice 0 are quarantined one after the other while the agents
// keep new requests waiting at stage I, and each rebuild's end pass must wait its 32 cycles and
// then go ahead of them.
task t_rebuild_end_saturated();
  int slice = 0;
  int first_set = 301;
  int max_sets = 12;
  int wanted = 3;
  int reached = 0;
  int rebuilt = 0;
  longint unsigned start, window_start;
  cfg.cache_lines = 64;
  cfg.snp_delay_min = 0;
  cfg.snp_delay_max = 2;
  cfg.ack_delay_min = 0;
  cfg.ack_delay_max = 1;
  cfg.rd_lat = 16;
  cfg.wr_lat = 16;
  cfg.link_lat = 1;
  cfg.snp_depth = 12;
  cfg.wd_limit = 6000;
  reset_dut();
  for (int i = 0; i < max_sets; i++) begin
    wait_txn(env.cl[i%4].store(mk(slice, first_set + i, 1)));
    wait_txn(env.cl[i%4+4].load(mk(slice, first_set + i, 2)));
  end
  load_hot_lines(slice, 400, 16);

  // Three limits keep stage I from saturating with new requests. A snoop holds an m_snp credit
  // from stage I until the fabric returns it, some 14 cycles at the reference link, so 8 credits
  // carry about 0.6 snoops a cycle. A memory read sends two m_dat beats, so at most 0.5 reads
  // go out a cycle. And a cycle is lost whenever every waiting agent's oldest request is in the
  // bank of the pass seven cycles before. We therefore use a 1-cycle link and 12 m_snp credits,
  // split the reads between hits and misses, fill the rest with Evicts, which need no
  // reservation, and keep each cluster's fresh lines in a bank of its own.
  gen.ref_mix = 1;
  gen.ref_slice = slice;
  gen.ref_share = '{44, 0, 0, 12, 0, 44, 0};
  gen.ref_hit = '{36, 100, 100, 100, 100, 100, 100};
  gen.bank_per_agent = 1;
  gen.fresh_set_min = 400;
  gen.max_out = 16;
  gen.per_cycle = 8;
  gen.quota_slack = 64;
  gen.stop = 0;
  cycles(500);
  env.mon.log_issues = 1;
  cycles(100);
  window_start = chx_log::cycle;

  // A stray free issue slot lets an end pass go early, so sets are rebuilt until enough end
  // passes have met the case.
  for (int i = 0; i < max_sets && reached < wanted && !env.hung; i++) begin
    int set = first_set + i;
    int releases = env.mon.rel_cycles[slice].exists(
        `CHX_NUM_TRK - 1
    ) ? env.mon.rel_cycles[slice][`CHX_NUM_TRK-1].size() : 0;
    start = chx_log::cycle;
    ecc_arm_array(slice, set, (seed + i) % 16, 1, 1);
    note_quarantine(slice, set);
    void'(env.io[i%4].read_once(mk(slice, set, 9)));
    while (!env.hung && chx_log::cycle < start + 6000 && (!env.mon.rel_cycles[slice].exists(
        `CHX_NUM_TRK - 1
    ) || env.mon.rel_cycles[slice][`CHX_NUM_TRK-1].size() == releases))
    cycles(1);
    if (chx_log::cycle >= start + 6000) begin
      chx_log::error($sformatf(
                     "set %0d: no rebuild release within 6000 cycles of saturating traffic", set));
      break;
    end
    rebuilt++;
    cycles(50);
    reached += rebuild_end_order(slice, set, start);
    cycles(150);
  end
  chx_log::info($sformatf(
                "issue slots used while %0d sets were rebuilt: %0.3f, requests arriving per cycle %0.3f",
                rebuilt,
                issue_share(
                    slice, window_start, chx_log::cycle
                ),
                arrival_rate(
                    slice, window_start, chx_log::cycle
                )
                ));
  if (reached < wanted)
    chx_log::error($sformatf(
                   "%0d of %0d rebuild end passes waited 32 cycles behind new requests and then went ahead of one, %0d wanted",
                   reached,
                   rebuilt,
                   wanted
                   ));
  gen.stop = 1;
  settle_rebuilds();
  expect_reg("UE_COUNT", slice, 'h0c4, 0, 32, rebuilt);
  expect_reg("STATUS.QUAR_COUNT", slice, 'h00c, 4, 3, 0);
  env.mon.log_issues = 0;
  for (int i = 0; i < rebuilt; i++) expect_rebuilt(slice, first_set + i, 40, 7);
endtask

// Every cluster reads its own lines of a run of sets, so the others have lines to hit
task load_hot_lines(int slice, int first_set, int per_cluster);
  chx_txn t[$];
  for (int i = 0; i < per_cluster; i++) begin
    foreach (env.cl[c]) t.push_back(env.cl[c].load(mk(slice, first_set + 8 * i + c, 20)));
    foreach (t[n]) wait_txn(t[n]);
    t.delete();
  end
endtask

function real issue_share(int slice, longint unsigned from, longint unsigned to);
  int n = 0;
  for (longint unsigned c = from; c < to; c++) if (env.mon.issue_log[slice].exists(c)) n++;
  return to > from ? real'(n) / real'(to - from) : 0.0;
endfunction

function real arrival_rate(int slice, longint unsigned from, longint unsigned to);
  int n = 0;
  foreach (env.fab.port_log[i])
  if (env.fab.port_log[i].slice == slice && env.fab.port_log[i].chan == CH_REQ &&
      env.fab.port_log[i].cycle >= from && env.fab.port_log[i].cycle < to)
    n++;
  return to > from ? real'(n) / real'(to - from) : 0.0;
endfunction

// One letter per cycle: N a new request, R a replay, . no acceptance
function string slot_map(int slice, longint unsigned from, longint unsigned to);
  string m = "";
  for (longint unsigned c = from; c < to; c++)
  m = {
    m, !env.mon.issue_log[slice].exists(c) ? "." : env.mon.issue_log[slice][c].replay ? "R" : "N"
  };
  return m;
endfunction

function bit barred(int slice, int set, longint unsigned c);
  return bank_passed(slice, set % 4, c - 7) || set_passed(slice, set, c - 1);
endfunction

function bit bank_passed(int slice, int bank, longint unsigned c);
  return env.mon.issue_log[slice].exists(c) &&
      int'(env.mon.issue_log[slice][c].line[`CHX_LINE_BANK]) == bank;
endfunction

function bit set_passed(int slice, int set, longint unsigned c);
  return env.mon.issue_log[slice].exists(c) &&
      int'(env.mon.issue_log[slice][c].line[`CHX_LINE_SET]) == set;
endfunction

// The oldest request of each agent that had reached s_req by cycle c-1 and had no acceptance
// by cycle c. An agent has one request per line, so its first acceptance after the arrival is
// the first non-replay issue of that agent and line.
function void waiting_heads(int slice, longint unsigned c, ref req_flit_t heads[int]);
  longint unsigned arrived[int];
  heads.delete();
  foreach (env.fab.port_log[i]) begin
    port_event_t e = env.fab.port_log[i];
    req_flit_t r;
    bit issued = 0;
    if (e.slice != slice || e.chan != CH_REQ || e.cycle + 200 < c || e.cycle >= c) continue;
    r = req_unpack(e.bits[`CHX_REQ_W-1:0]);
    for (longint unsigned n = e.cycle + 1; n <= c && !issued; n++)
    issued = env.mon.issue_log[slice].exists(n) && !env.mon.issue_log[slice][n].replay &&
        env.mon.issue_log[slice][n].agent == int'(r.srcid) &&
        env.mon.issue_log[slice][n].line == r.addr;
    if (issued || (arrived.exists(int'(r.srcid)) && arrived[int'(r.srcid)] <= e.cycle)) continue;
    arrived[int'(r.srcid)] = e.cycle;
    heads[int'(r.srcid)]   = r;
  end
endfunction

// The end pass of a rebuild is a scrub pass and raises no acceptance event. The rebuild
// tracker's release seen in cycle r places it in issue slot r-6, which no acceptance may use.
// The scrubber asks for the pass once the eighth answer is in, at most 10 cycles after it
// shows in the port log, so 42 cycles after the answer the step has waited 32.
// Returns 1 when the pass waited 32 cycles and then went ahead of a new request that stage I
// could have issued in its slot.
function int rebuild_end_order(int slice, int set, longint unsigned since);
  int rebuild_trk = `CHX_NUM_TRK - 1;
  int bank = set % 4;
  line_t set_addr = mk(slice, set, 0);
  longint unsigned snoop_at = 0, answer_at = 0, release_at = 0, end_issue;
  int answers = 0, lost = 0, replays = 0, bars = 0, passed = 0, ready = 0;
  req_flit_t heads[int];
  foreach (env.fab.port_log[i]) begin
    port_event_t e = env.fab.port_log[i];
    if (e.slice != slice || e.cycle < since) continue;
    if (e.chan == CH_SNP && snoop_at == 0) begin
      snp_flit_t s = snp_unpack(e.bits[`CHX_SNP_W-1:0]);
      if (s.opcode == `CHX_SNP_CLEAN_INV_SET && s.addr == set_addr) snoop_at = e.cycle;
    end else if (e.chan == CH_RSP && snoop_at != 0 && answers < 8) begin
      rsp_flit_t r = rsp_unpack(e.bits[`CHX_RSP_W-1:0]);
      if (r.opcode == `CHX_RSP_SNP_RESP && int'(r.txnid) == rebuild_trk) begin
        answers++;
        if (answers == 8) answer_at = e.cycle;
      end
    end
  end
  if (answer_at == 0) begin
    chx_log::error($sformatf(
                   "set %0d: SnpCleanInvSet in cycle %0d, %0d answers seen", set, snoop_at, answers
                   ));
    return 0;
  end
  if (env.mon.rel_cycles[slice].exists(rebuild_trk))
    foreach (env.mon.rel_cycles[slice][rebuild_trk][j])
    if (release_at == 0 && env.mon.rel_cycles[slice][rebuild_trk][j] > answer_at)
      release_at = env.mon.rel_cycles[slice][rebuild_trk][j];
  if (release_at == 0) begin
    chx_log::error($sformatf(
                   "set %0d: no release after the eighth answer in cycle %0d", set, answer_at));
    return 0;
  end
  end_issue = release_at - 6;
  chx_log::info($sformatf(
                "set %0d: issue slots from the eighth answer in %0d to the release in %0d: %s",
                set,
                answer_at,
                release_at,
                slot_map(
                    slice, answer_at, release_at
                )
                ));
  if (end_issue <= answer_at || env.mon.issue_log[slice].exists(end_issue)) begin
    chx_log::error($sformatf(
                   "set %0d: the release in %0d leaves no slot for the end pass in %0d after the eighth answer in %0d",
                   set,
                   release_at,
                   end_issue,
                   answer_at
                   ));
    return 0;
  end

  for (longint unsigned c = answer_at + 1; c < end_issue; c++)
  if (!env.mon.issue_log[slice].exists(c)) begin
    string h = "";
    waiting_heads(slice, c, heads);
    foreach (heads[a])
    h = {
      h,
      $sformatf(
          " %0d:%s%s",
          a,
          req_name(
              heads[a].opcode
          ),
          bank_passed(
              slice, int'(heads[a].addr[`CHX_LINE_BANK]), c - 7
          ) || set_passed(
              slice, int'(heads[a].addr[`CHX_LINE_SET]), c - 1
          ) ? "(barred)" : ""
      )
    };
    chx_log::info($sformatf(
                  "set %0d: free cycle %0d, %s, waiting%s",
                  set,
                  c,
                  env.mon.resource_log[slice].exists(
                      c
                  ) ? env.mon.resource_log[slice][c] : "",
                  h
                  ));
  end

  // a free slot that the waiting step's bank and set allow must go to it
  for (longint unsigned c = answer_at + 11; c < end_issue; c++)
  if (!env.mon.issue_log[slice].exists(c) && !barred(slice, set, c))
    chx_log::error($sformatf(
                   "set %0d: end pass waiting since cycle %0d at the latest left free cycle %0d and issued in %0d",
                   set,
                   answer_at + 10,
                   c,
                   end_issue
                   ));

  // once it has waited 32 cycles, only replays go ahead of it
  for (longint unsigned c = answer_at + 42; c < end_issue; c++) begin
    if (barred(slice, set, c)) bars++;
    else if (env.mon.issue_log[slice].exists(c) && env.mon.issue_log[slice][c].replay) replays++;
    else if (env.mon.issue_log[slice].exists(c)) begin
      lost++;
      if (lost <= 5)
        chx_log::error($sformatf(
                       "set %0d: end pass aged since cycle %0d at the latest, but agent %0d's new request took cycle %0d",
                       set,
                       answer_at + 42,
                       env.mon.issue_log[slice][c].agent,
                       c
                       ));
    end
  end

  // new requests that stage I could have issued in the end pass's slot
  waiting_heads(slice, end_issue, heads);
  foreach (heads[a]) begin
    line_t line = heads[a].addr;
    if (bank_passed(
            slice, int'(line[`CHX_LINE_BANK]), end_issue - 7
        ) || set_passed(
            slice, int'(line[`CHX_LINE_SET]), end_issue - 1
        ))
      continue;
    passed++;
    if (heads[a].opcode inside {`CHX_OP_EVICT, `CHX_OP_WRITE_BACK}) ready++;
  end
  if (end_issue < answer_at + 32 && ready > 0)
    chx_log::error($sformatf(
                   "set %0d: end pass issued in %0d, %0d cycles after the eighth answer, ahead of %0d copy-backs that needed no reservation",
                   set,
                   end_issue,
                   end_issue - answer_at,
                   ready
                   ));
  chx_log::info($sformatf(
                "set %0d: end pass issued %0d cycles after the eighth answer, ahead of %0d waiting agents (%0d copy-backs), %0d aged cycles to replays and %0d barred",
                set,
                end_issue - answer_at,
                passed,
                ready,
                replays,
                bars
                ));
  return end_issue >= answer_at + 32 && passed > 0 ? 1 : 0;
endfunction
