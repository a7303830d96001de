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
      chx_log::error($sformatf("SnpUniqueFwd at %0d did not wait for the slow SnpInvalid answer (sent %0d)", fwd,
                               inv));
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
    line_t  x = mk(0, 14, 3);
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
    line_t  x = mk(2, 16, 3);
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
    line_t x = mk(0, 18, 3);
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
    line_t  d = mk(0, 20, 3);
    line_t  f = mk(1, 20, 4);
    chx_txn td, tf;
    int     seen_new = 0;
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

  // Trackers are held by snoops left unanswered, then by WriteBacks whose data is held back
  task t_retry(int cls);
    chx_txn held[$], t[$], probe;
    int     n;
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
    for (int i = 0; i < 55; i++) held.push_back(env.cl[2 + i % 6].load(mk(0, 100 + i, 1)));
    cycles(200);
    expect_eq("RetryAck before the pool is full", count_mrsp(`CHX_RSP_RETRY_ACK), 0);
    // the 56th general request is retried
    probe = env.cl[3].load(mk(0, 155, 1));
    cycles(100);
    expect_eq("RetryAck class 0 for the 56th general request", count_retry(0), 1);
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
      env.cl[1].hold_wb_data = 0;
    end
    // release everything: every retried request is granted, resent and accepted
    env.cl[0].hold_snoops = 0;
    foreach (held[i]) wait_txn(held[i], 3000);
    wait_txn(probe, 3000);
    foreach (t[i]) wait_txn(t[i], 3000);
    n = count_mrsp(`CHX_RSP_PCRD_GRANT);
    expect_eq("PCrdGrant for every RetryAck", n, count_mrsp(`CHX_RSP_RETRY_ACK));
    if (probe.resends != 1) chx_log::error("retried request was not resent once");
  endtask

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
