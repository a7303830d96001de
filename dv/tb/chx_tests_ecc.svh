  // Tag errors injected over APB, quarantine and scrubbing

  task reg_read(int slice, int offset, output bit [31:0] value);
    apb.read(14'(slice << 12) + 14'(offset), value);
  endtask

  task ecc_reg_write(int slice, int offset, bit [31:0] value);
    apb.write(14'(slice << 12) + 14'(offset), value);
  endtask

  // Array test: target 0 next row write, 1 next read of the set
  task ecc_arm_array(int slice, int set, int way, bit double_bit, int target, int bit0 = 3, int bit1 = 17);
    ecc_reg_write(slice, 'h040, 32'(set));
    ecc_reg_write(slice, 'h044, 32'(target) | (32'(double_bit) << 2) | (32'(way) << 4) | (32'(bit0) << 8) |
                            (32'(bit1) << 16));
    ecc_reg_write(slice, 'h050, 32'h1);
    cycles(2);
  endtask

  // The scoreboard checks passes of a quarantined set loosely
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
      snp_flit_t s;
      if (e.chan != CH_SNP || e.cycle < since) continue;
      s = snp_unpack(e.bits[`CHX_SNP_W-1:0]);
      if (s.addr == line && $countones(s.tgtvec) > 1 && s.opcode inside {`CHX_SNP_SHARED_FWD,
          `CHX_SNP_UNIQUE_FWD, `CHX_SNP_ONCE_FWD}) return 1;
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
    end
    if (!own) chx_log::error("no round corrupted the line's own way");
  endtask

  // Design review row 8: a ReadUnique two cycles after the pass that found the
  // shared line's way uncorrectable leaves no stale sharer
  task t_ue_then_readunique();
    line_t  x = mk(2, 50, 3);
    line_t  y = mk(2, 50, 4);
    chx_txn a, b;
    longint unsigned since;
    bit own = 0;
    for (int way = 0; way < 16 && !own; way++) begin
      reset_dut();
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
        case ($urandom_range(3))
          0: t = env.cl[a].load(x);
          1: t = env.cl[a].store(x);
          2: t = env.cl[a].evict(x);
          default: if (env.cl[a].full()) t = env.cl[a].evict(x);
                   else t = env.cl[a].load(x);
        endcase
      end else if ($urandom_range(1) == 0) t = env.io[a - 8].read_once(x);
      else t = env.io[a - 8].write_unique(x, 0, 0);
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
    expect_reg("STATUS.QUAR_COUNT", slice, 'h00c, 4, 3, 1);
  endtask

  task t_ue_two_sets();
    int slice = 0;
    bit [31:0] entry;
    bit seen[int];
    cfg.cache_lines = 16;
    reset_dut();
    wait_txn(env.cl[0].store(mk(slice, 70, 1)));
    wait_txn(env.cl[1].store(mk(slice, 71, 1)));
    ecc_arm_array(slice, 70, seed % 16, 1, 1);
    note_quarantine(slice, 70);
    wait_txn(env.cl[2].load(mk(slice, 70, 1)));
    ecc_arm_array(slice, 71, (seed + 5) % 16, 1, 1);
    note_quarantine(slice, 71);
    wait_txn(env.cl[3].load(mk(slice, 71, 1)));
    expect_reg("STATUS.QUAR_COUNT", slice, 'h00c, 4, 3, 2);
    for (int i = 0; i < 4; i++) begin
      reg_read(slice, 'h100 + 4 * i, entry);
      if (entry[0]) seen[int'(entry[25:16])] = 1;
    end
    if (!seen.exists(70) || !seen.exists(71) || seen.size() != 2)
      chx_log::error($sformatf("quarantine table holds %0d sets, expected 70 and 71", seen.size()));
    for (int i = 0; i < 6; i++) begin
      set_traffic(slice, 70, 20);
      set_traffic(slice, 71, 20);
    end
    drain();
    expect_reg("UE_COUNT", slice, 'h0c4, 0, 32, 2);
  endtask

  // Clean, corrected and uncorrectable lookups, misses and hits, all at 8 cycles
  task t_ecc_latency();
    int     slice = 1;
    line_t  x[6];
    string  kind[3] = '{"clean", "corrected", "uncorrectable"};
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
        chx_log::error($sformatf("%s %s: no first snoop or AR measured", kind[i % 3], i < 3 ? "miss" : "hit"));
      else expect_eq($sformatf("%s %s latency", kind[i % 3], i < 3 ? "miss" : "hit"), env.mon.lat_of[x[i]], 8);
    end
    expect_reg("CE_COUNT", slice, 'h0c0, 0, 32, 2);
    expect_reg("UE_COUNT", slice, 'h0c4, 0, 32, 2);
  endtask

  // A corrected entry is written back, so a second read of the set finds it clean
  task t_ce_writeback();
    int    slice = 2, set = 90;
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
    int    slice = 3, set = 95;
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
    int     slice = 0, set = 96;
    line_t  x = mk(slice, set, 2);
    chx_txn t;
    longint unsigned value;
    reset_dut();
    ecc_arm_array(slice, set, seed % 16, 1, 0);
    wait_txn(env.cl[0].store(x));
    value = counter_of(env.cl[0].cache[x].data);
    note_quarantine(slice, set);
    scrub_on(slice);
    cycles(3000);
    expect_reg("STATUS.QUAR_COUNT after the walk", slice, 'h00c, 4, 3, 1);
    expect_reg("UE_COUNT after the walk", slice, 'h0c4, 0, 32, 1);
    t = env.cl[1].load(x);
    wait_txn(t);
    expect_eq("counter read after the walk", counter_of(t.data), value);
  endtask
