// Design review cases, shell tests, random traffic and measurements

// CompAck of the chain tail meets a same-line pass in stage D, at every offset
task t_chain_link_end();
  chx_txn t0, t1;
  longint unsigned ref_lat;
  cfg.ack_delay_max = 0;
  cfg.snp_delay_max = 0;
  reset_dut();
  t0 = env.cl[0].load(mk(0, 30, 1));
  wait_txn(t0);
  ref_lat = t0.end_cycle - t0.start_cycle;
  for (int offset = -16; offset <= 6; offset++) begin
    line_t x = mk(offset & 3, 31 + (offset + 16) / 4, 50 + offset + 16);
    t0 = env.cl[0].load(x);
    cycles(int'(ref_lat) + offset);
    t1 = env.cl[1].load(x);
    wait_txn(t0);
    wait_txn(t1);
    wait_txn(env.cl[0].evict(x));
    wait_txn(env.cl[1].evict(x));
  end
endtask

// Message passing across a two-phase ReadUnique with a slow invalidation
task t_litmus_mp_two_phase();
  line_t  x = mk(0, 32, 1);
  line_t  y = mk(1, 32, 2);
  chx_txn ta;
  int     new_flag = 0;
  reset_dut();
  wait_txn(env.cl[1].load(x));
  wait_txn(env.cl[2].load(x));
  cfg.slow_snp_agent = 2;
  cfg.slow_snp_cycles = 150;
  // A stores data then flag
  ta = env.cl[0].store(x);
  fork
    begin
      wait_txn(ta);
      wait_txn(env.cl[0].store(y), 6000);
    end
    begin
      // C reads flag then data, many times
      for (int i = 0; i < 200 && new_flag < 2; i++) begin
        chx_txn r = env.cl[2].load(y);
        wait_txn(r, 6000);
        if (counter_of(
                r.done && env.cl[2].cache.exists(y) ? env.cl[2].cache[y].data : '0
            ) > env.chk.base[y]) begin
          chx_txn rx = env.cl[2].load(x);
          new_flag++;
          wait_txn(rx);
          if (counter_of(env.cl[2].cache[x].data) == env.chk.base[x])
            chx_log::error("new flag seen with old data");
        end
        if (env.cl[2].cache.exists(y)) wait_txn(env.cl[2].evict(y));
        cycles(4);
      end
    end
  join
  if (new_flag == 0) chx_log::error("flag store never observed");
endtask

// WriteBack then WriteUnique to one line with the first write completing late
task t_wb_then_wu_ooo();
  line_t x = mk(2, 33, 1);
  cfg.first_wr_extra = 400;
  reset_dut();
  wait_txn(env.cl[0].store(x));
  wait_txn(env.cl[0].evict(x));
  wait_txn(env.io[1].write_unique(x, 0, 0), 3000);
  cycles(900);
  expect_eq("counter in memory", counter_of(env.mem[2].peek(x)), env.chk.base[x] + 1);
  expect_eq("lane in memory", lane_value(env.mem[2].peek(x), 1), 1);
endtask

// Every pass reaches the port 8 cycles after acceptance, also with ARREADY low in stretches
// (arready_low) or with the agents' m_snp buffers held nearly full (snp_full)
task t_latency_constant(bit arready_low, bit snp_full);
  chx_txn t           [$];
  bit     stop_stress;
  cfg.snp_depth = snp_full ? 3 : 16;
  reset_dut();
  if (snp_full) cfg.snp_hold_pct = 85;
  fork
    while (arready_low && !stop_stress) begin
      cfg.ready_pct = 0;
      cycles($urandom_range(60, 10));
      cfg.ready_pct = 100;
      cycles($urandom_range(40, 5));
    end
    begin
      for (int i = 0; i < 40; i++) begin
        int a = i % 8;
        line_t x = mk(i % 4, 34 + i, 1);
        t.push_back(env.cl[a].load(x));
        cycles(30);
        t.push_back(env.cl[(a+1)%8].load(x));
        cycles(30);
        t.push_back(env.cl[(a+2)%8].store(x));
        cycles(30);
        t.push_back(env.io[i%4].read_once(x));
        cycles(30);
      end
      foreach (t[i]) wait_txn(t[i], 8000);
      t.delete();

      // bursts from every agent: 32 reads of new lines and 40 snooped ReadOnces per round
      if (arready_low || snp_full)
        for (int round = 0; round < 6; round++) begin
          for (int a = 0; a < 8; a++)
          for (int j = 0; j < 4; j++)
          t.push_back(env.cl[a].load(mk((a + j) % 4, 300 + round * 8 + a, 20 + j)));
          for (int a = 0; a < 4; a++)
          for (int j = 0; j < 10; j++)
          t.push_back(env.io[a].read_once(mk((a * 10 + j) % 4, 34 + a * 10 + j, 1)));
          foreach (t[i]) wait_txn(t[i], 8000);
          t.delete();
        end
      stop_stress = 1;
    end
  join
  cfg.ready_pct = 100;
  cfg.snp_hold_pct = 0;
  if (env.mon.measured < 100)
    chx_log::error($sformatf("only %0d passes measured", env.mon.measured));
  // an idle slice issues a request in the cycle after it arrives
  if (!arready_low && !snp_full)
    foreach (env.mon.wait_hist[w])
      if (w != 1)
        chx_log::error($sformatf(
                       "%0d requests issued %0d cycles after arrival", env.mon.wait_hist[w], w));
endtask

// Reads return while the testbench withholds m_dat credits
task t_rready_credit_hold();
  chx_txn t[$];
  reset_dut();
  cfg.hold_pct = 0;
  env.fab.mdat_hold = 1;
  for (int i = 0; i < 24; i++) t.push_back(env.cl[i%8].load(mk(0, 60 + i, 1)));
  cycles(800);
  env.fab.mdat_hold = 0;
  foreach (t[i]) wait_txn(t[i]);
endtask

// Flip one shadow input: no divergent output, outputs idle from c+1, fault by c+2
task t_divergence_fence();
  longint unsigned c = 0, fault_cycle = 0;
  bit [31:0] value;
  reset_dut();
  gen.make_pool(32, 4, 0);
  gen.issue_pct = 20;
  cycles(300);
  fault_expected = 1;
  data_check = 0;
  skip_drain = 1;
  errors_allowed = 1;
  env.inject_slice = 0;
  for (int i = 0; i < 20 && fault_cycle == 0; i++) begin
    cycles(1);
    if (c == 0 && env.obs[0].divergence) c = chx_log::cycle;
    if (env.vif[0].fault) fault_cycle = chx_log::cycle;
    if (c != 0 && chx_log::cycle > c) begin
      if (env.vif[0].m_snp_valid || env.vif[0].m_rsp_valid || env.vif[0].m_dat_valid ||
            env.vif[0].s_req_crd || env.vif[0].s_rsp_crd != 0 || env.vif[0].s_dat_crd || env.vif[0].arvalid ||
            env.vif[0].awvalid || env.vif[0].wvalid || env.vif[0].rready || env.vif[0].bready)
        chx_log::error($sformatf("slice 0 output active in cycle c+%0d", chx_log::cycle - c));
    end
  end
  if (c == 0) chx_log::error("no divergence seen");
  else if (fault_cycle == 0 || fault_cycle > c + 2)
    chx_log::error($sformatf("fault in cycle %0d after divergence in %0d", fault_cycle, c));
  gen.stop = 1;
  // the other slices carry on and the APB port still answers
  env.fence_check = 1;
  apb.read(14'h00c, value);
  expect_eq("STATUS safe state and fault", value & 6, 6);
  apb.read(14'h010, value);
  expect_eq("FAULT_CAUSE divergence", value & 1, 1);
  for (int k = 1; k < 4; k++) if (env.vif[k].fault) chx_log::error($sformatf("slice %0d fault", k));
endtask

// Random start-up state must not look like a divergence
task t_reset_x();
  reset_dut();
  gen.make_pool(32, 4, 0);
  gen.issue_pct = 10;
  cycles(3000);
endtask

// Same-set passes two cycles apart must see each other's row
task t_deferred_write_read2();
  chx_txn t[$];
  reset_dut();
  for (int round = 0; round < 6; round++) begin
    // lines of one set issued back to back from different agents
    for (int a = 0; a < 8; a++) t.push_back(env.cl[a].load(mk(0, 5, 200 + round * 8 + a)));
    foreach (t[i]) wait_txn(t[i]);
    t.delete();
    // each line must still be known: a ReadUnique has to snoop its holder
    for (int a = 0; a < 8; a++) t.push_back(env.cl[(a+1)%8].store(mk(0, 5, 200 + round * 8 + a)));
    foreach (t[i]) wait_txn(t[i]);
    t.delete();
    for (int a = 0; a < 8; a++) expect_state(a, mk(0, 5, 200 + round * 8 + a), `CHX_ST_I);
    for (int a = 0; a < 8; a++) t.push_back(env.cl[(a+1)%8].evict(mk(0, 5, 200 + round * 8 + a)));
    foreach (t[i]) wait_txn(t[i]);
    t.delete();
  end
endtask

// Reset in the middle of random traffic, then an APB read and a request in the first cycles
task t_reset_mid_traffic();
  bit [31:0] value;
  chx_txn t;
  foreach (regm[k]) if (regm[k] == null) regm[k] = new(k);
  gen.make_pool(48, 4, 4);
  gen.issue_pct = 30;
  reset_dut();
  cycles(1500);
  chx_log::info("reset in mid-traffic");
  gen.stop = 1;
  reset_first_access(0, 0, 'h000, 0, 0, mk(0, 7, 77), value, t);
  expect_eq("ID read across the sweep", value, 32'h43480100);
  gen.stop = 0;
  cycles(2000);
endtask

task t_random_mix(bit random_init);
  cfg.hold_pct = 20;
  cfg.ready_pct = 70;
  cfg.rvalid_pct = 70;
  cfg.snp_delay_max = 12;
  cfg.ack_delay_max = 6;
  cfg.lat_jitter = 60;
  cfg.rd_lat = 60;
  cfg.wr_lat = 60;
  env.chk.random_init = random_init;
  reset_dut();
  // 20 lines share set 0 of each slice, so snoop-filter victims occur
  gen.make_pool(random_init ? 64 : 96, random_init ? 2 : 1, 6);
  gen.issue_pct = 25;
  gen.max_out   = 4;
  cycles(random_init ? 12000 : 20000);
endtask

// Reference traffic on slice 0 at full offered load, measured once the traffic is flowing
task t_throughput(int link, bit all_read, bit owned);
  int  waited = 0;
  real rate;
  longint unsigned snp_queued = 0, snp_late = 0, ack_queued = 0, ack_late = 0;
  cfg.link_lat = link;
  // the clusters' L2 size, so that no cache fills and evicts lines outside the mix
  cfg.cache_lines = 4096;
  cfg.snp_delay_min = 1;
  cfg.snp_delay_max = 16;
  cfg.ack_delay_min = 1;
  cfg.ack_delay_max = 8;
  cfg.wd_limit = 6000;
  reset_dut();
  gen.ref_mix = 1;
  gen.all_read = all_read;
  gen.owned_bias = owned;
  gen.lines_meet = 1;
  env.mon.keep_hits = 1;
  gen.max_out = 16;
  gen.per_cycle = 3;
  gen.stop = 0;
  while (env.mon.first_pass_cycle[0] == 0 && waited < 1000) begin
    cycles(1);
    waited++;
  end
  if (env.mon.first_pass_cycle[0] == 0)
    chx_log::error("no acceptance on slice 0 before the warm-up");

  // warm-up, then the window. The hit quota restarts halfway through the warm-up, because the
  // first hits find few held lines and the shortfall would otherwise be made up in the window.
  cycles(1000);
  gen.restart_hit_quota();
  cycles(1000);
  env.mon.open_window();
  for (int i = 0; i < 8000; i++) begin
    cycles(1);
    foreach (env.cl[a])
    foreach (env.cl[a].snp_q[j]) begin
      snp_queued++;
      if (env.cl[a].snp_q[j].due <= chx_log::cycle) snp_late++;
    end
    foreach (env.agents[a])
    foreach (env.agents[a].ack_q[j]) begin
      ack_queued++;
      if (env.agents[a].ack_q[j].due <= chx_log::cycle) ack_late++;
    end
  end
  env.mon.close_window();
  env.mon.report_throughput(name, 0);
  env.mon.report_pools(name, 0);
  env.mon.report_mix(name, 0);
  gen.report();
  report_agent_wait(name, snp_queued, snp_late, ack_queued, ack_late);
  check_mix(0);
  rate = env.mon.win_cycles > 0 ? real'(env.mon.first_acc[0]) / real'(env.mon.win_cycles) : 0.0;
  if (rate < 0.85)
    chx_log::error($sformatf("%0.3f requests per cycle, below the 0.85 target", rate));
endtask

// Agents answer snoops and send CompAcks in arrival order, so an answer whose delay has passed
// can wait behind an earlier one. The queues are sampled every cycle: a queued item counts one
// cycle, and one whose delay has passed counts one cycle more than drawn. With the mean drawn
// delay known (8.5 and 4.5 cycles), the waiting per answer follows from the two sums.
function void report_agent_wait(string name, longint unsigned snp_queued, longint unsigned snp_late,
                                longint unsigned ack_queued, longint unsigned ack_late);
  real snp_drawn = 0.5 * real'(cfg.snp_delay_min + cfg.snp_delay_max);
  real ack_drawn = 0.5 * real'(cfg.ack_delay_min + cfg.ack_delay_max);
  real snp_extra = snp_queued > snp_late ?
      snp_drawn * real'(snp_late) / real'(snp_queued - snp_late) : 0.0;
  real ack_extra = ack_queued > ack_late ?
      ack_drawn * real'(ack_late) / real'(ack_queued - ack_late) : 0.0;
  $display(
      "AGENT_WAIT %s snoop_answer_drawn=%0.1f snoop_answer_behind_earlier=%0.2f compack_drawn=%0.1f compack_behind_earlier=%0.2f",
      name, snp_drawn, snp_extra, ack_drawn, ack_extra);
endfunction

// The accepted mix must be the reference traffic: every share and every hit rate within one point
// of the table
task check_mix(int slice);
  longint unsigned total = env.mon.mix_total(slice);
  real want_hits = 0.0, hits = 0.0;
  real mix_hit_tolerance = 1.0;
  if (total == 0) begin
    chx_log::error("no first acceptance in the window to measure the mix");
    return;
  end
  for (int op = 0; op < 7; op++) begin
    real share = 100.0 * real'(env.mon.mix_acc[slice][op]) / real'(total);
    real want = 100.0 * real'(gen.share_of(op)) / real'(gen.share_total());
    real hit = env.mon.mix_acc[slice][op] > 0 ?
        100.0 * real'(env.mon.mix_hit[slice][op]) / real'(env.mon.mix_acc[slice][op]) : 0.0;
    want_hits += want * real'(gen.ref_hit[op]) / 100.0;
    hits += real'(env.mon.mix_hit[slice][op]);
    if (share < want - 1.0 || share > want + 1.0)
      chx_log::error($sformatf(
                     "%s is %0.1f%% of the accepted requests, the table gives %0.1f%%",
                     req_name(
                         op
                     ),
                     share,
                     want
                     ));
    if (want > 0.0 && (hit < real'(gen.ref_hit[op]) - mix_hit_tolerance ||
                       hit > real'(gen.ref_hit[op]) + mix_hit_tolerance))
      chx_log::error($sformatf(
                     "%s hit rate %0.1f%% at acceptance, the table gives %0d%%",
                     req_name(
                         op
                     ),
                     hit,
                     gen.ref_hit[op]
                     ));
  end
  hits = 100.0 * hits / real'(total);
  if (hits < want_hits - 1.0 || hits > want_hits + 1.0)
    chx_log::error(
        $sformatf("overall hit rate %0.1f%% at acceptance, the table gives %0.1f%%", hits, want_hits
        ));
endtask

// AXI lets memory hold AWREADY low until it sees WVALID. Random traffic with many writes runs
// against such a memory on every slice, and every write must complete.
task t_axi_aw_waits_w();
  int writes = 0;
  cfg.snp_delay_max = 8;
  cfg.ack_delay_max = 4;
  cfg.lat_jitter = 40;
  cfg.rd_lat = 60;
  cfg.wr_lat = 60;
  cfg.ready_pct = 80;
  reset_dut();
  foreach (env.mem[k]) env.mem[k].aw_waits_w = 1;
  gen.make_pool(96, 4, 6);
  gen.issue_pct = 25;
  gen.max_out = 4;
  gen.load_w = 30;
  gen.store_w = 40;
  gen.evict_w = 30;
  gen.io_read_w = 20;
  gen.io_part_w = 50;
  gen.io_full_w = 30;
  cycles(8000);
  drain();
  foreach (env.mem[k]) writes += env.mem[k].writes_seen;
  chx_log::info($sformatf("%0d writes completed with AWREADY waiting for WVALID", writes));
  if (writes < 200) chx_log::error($sformatf("only %0d writes reached memory", writes));
endtask
