// Exclusive load and store pairs

function void expect_status(string what, chx_txn t, int err);
  if (t.err != err)
    chx_log::error($sformatf(
                   "%s: agent %0d %s %h status %0d, expected %0d",
                   what,
                   t.agent,
                   req_name(
                       t.op
                   ),
                   t.line,
                   t.err,
                   err
                   ));
endfunction

// OR of the target vectors of every snoop of one opcode to a line since a cycle
function bit [7:0] snoop_targets(int op, line_t line, longint unsigned since = 0);
  bit [7:0] v = '0;
  foreach (env.fab.port_log[i]) begin
    port_event_t e = env.fab.port_log[i];
    snp_flit_t   s;
    if (e.chan != CH_SNP || e.cycle < since) continue;
    s = snp_unpack(e.bits[`CHX_SNP_W-1:0]);
    if (s.addr == line && (op < 0 || s.opcode == 3'(op))) v |= s.tgtvec;
  end
  return v;
endfunction

// Exactly one of two finished exclusive stores passes
function void expect_one_winner(string what, chx_txn a, chx_txn b);
  int wins = (a.err == `CHX_ERR_EXOK) + (b.err == `CHX_ERR_EXOK);
  int fails = (a.err == `CHX_ERR_EXFAIL) + (b.err == `CHX_ERR_EXFAIL);
  if (wins != 1 || fails != 1)
    chx_log::error($sformatf(
                   "%s: statuses %0d and %0d, expected one EXOK and one EXFAIL", what, a.err, b.err
                   ));
endfunction

task t_excl_race();
  line_t x = mk(0, 20, 5);
  line_t y = mk(1, 21, 5);
  chx_txn a, b, ra, rb;
  reset_dut();

  // two clusters, both holding x in S with their monitors set
  wait_txn(env.cl[1].load_excl(x));
  wait_txn(env.cl[2].load_excl(x));
  expect_state(1, x, `CHX_ST_S);
  expect_state(2, x, `CHX_ST_S);
  a = env.cl[1].store_excl(x);
  b = env.cl[2].store_excl(x);
  wait_txn(a);
  wait_txn(b);
  expect_one_winner("cluster race", a, b);
  if (a.err == `CHX_ERR_EXOK) begin
    expect_state(1, x, `CHX_ST_M);
    expect_state(2, x, `CHX_ST_I);
  end else if (b.err == `CHX_ERR_EXOK) begin
    expect_state(2, x, `CHX_ST_M);
    expect_state(1, x, `CHX_ST_I);
  end

  // two I/O agents, read-modify-write of the counter
  ra = env.io[0].read_once_excl(y);
  rb = env.io[1].read_once_excl(y);
  wait_txn(ra);
  wait_txn(rb);
  a = env.io[0].write_excl(y, counter_of(ra.data) + 1, 0);
  b = env.io[1].write_excl(y, counter_of(rb.data) + 1, 0);
  wait_txn(a);
  wait_txn(b);
  expect_one_winner("I/O race", a, b);
  cycles(300);
  expect_eq("memory writes of y", writes_of(y), 1);
endtask

task t_excl_intervening_write();
  line_t x = mk(2, 22, 5);
  line_t y = mk(3, 23, 5);
  chx_txn r, s, w;
  reset_dut();

  // I/O pair with a cluster store in between fails, a clean pair passes
  r = env.io[0].read_once_excl(x);
  wait_txn(r);
  wait_txn(env.cl[4].store(x));
  s = env.io[0].write_excl(x, counter_of(r.data) + 1, 0);
  wait_txn(s);
  expect_status("store after a cluster store", s, `CHX_ERR_EXFAIL);
  cycles(300);
  expect_eq("memory writes after the failed store", writes_of(x), 0);
  r = env.io[0].read_once_excl(x);
  wait_txn(r);
  s = env.io[0].write_excl(x, counter_of(r.data) + 1, 0);
  wait_txn(s);
  expect_status("store with no write in between", s, `CHX_ERR_EXOK);

  // an I/O write in between
  r = env.io[1].read_once_excl(x);
  wait_txn(r);
  wait_txn(env.io[2].write_unique(x, 0, 0));
  s = env.io[1].write_excl(x, counter_of(r.data) + 1, 0);
  wait_txn(s);
  expect_status("store after an I/O write", s, `CHX_ERR_EXFAIL);

  // cluster pair whose store meets another cluster's ReadUnique: the snoop to
  // cluster 3 is held, so its CleanUnique is sent while it still holds y in S
  wait_txn(env.cl[5].load(y));
  wait_txn(env.cl[3].load_excl(y));
  expect_state(3, y, `CHX_ST_S);
  cfg.slow_snp_agent = 3;
  cfg.slow_snp_cycles = 60;
  w = env.cl[6].store(y);
  cycles(4);
  s = env.cl[3].store_excl(y);
  wait_txn(w);
  wait_txn(s);
  cfg.slow_snp_agent = -1;
  expect_status("cluster store after a ReadUnique", s, `CHX_ERR_EXFAIL);
  expect_state(6, y, `CHX_ST_M);
  expect_state(3, y, `CHX_ST_I);
endtask

// Monitors are per slice, so pairs in two slices do not disturb each other
task t_excl_two_slices();
  line_t x0 = mk(0, 24, 5);
  line_t x1 = mk(1, 24, 5);
  line_t y2 = mk(2, 25, 5);
  line_t y3 = mk(3, 25, 5);
  chx_txn a, b, r2, r3;
  reset_dut();

  wait_txn(env.cl[0].load(x0));
  wait_txn(env.cl[0].load(x1));
  wait_txn(env.cl[1].load_excl(x0));
  wait_txn(env.cl[1].load_excl(x1));
  a = env.cl[1].store_excl(x0);
  b = env.cl[1].store_excl(x1);
  wait_txn(a);
  wait_txn(b);
  expect_status("store in slice 0", a, `CHX_ERR_EXOK);
  expect_status("store in slice 1", b, `CHX_ERR_EXOK);

  // one I/O agent with monitors in slices 2 and 3, a store hits only slice 3
  r2 = env.io[3].read_once_excl(y2);
  r3 = env.io[3].read_once_excl(y3);
  wait_txn(r2);
  wait_txn(r3);
  wait_txn(env.cl[7].store(y3));
  a = env.io[3].write_excl(y2, counter_of(r2.data) + 1, 0);
  b = env.io[3].write_excl(y3, counter_of(r3.data) + 1, 0);
  wait_txn(a);
  wait_txn(b);
  expect_status("store in slice 2", a, `CHX_ERR_EXOK);
  expect_status("store in slice 3", b, `CHX_ERR_EXFAIL);
endtask

// Load lines into the set of x until x is back-invalidated
task evict_by_fill(line_t x, int first_agent);
  longint unsigned since = chx_log::cycle;
  int tag = 100;
  cfg.cache_lines = 64;
  while (count_snoops(
      `CHX_SNP_CLEAN_INV, x, -1, since
  ) == 0 && tag < 140) begin
    wait_txn(env.cl[first_agent+tag%3].load(mk(slice_of(x), set_of(x), tag)));
    tag++;
  end
  if (count_snoops(`CHX_SNP_CLEAN_INV, x, -1, since) == 0)
    chx_log::error($sformatf("line %h never back-invalidated after %0d fills", x, tag - 100));
endtask

task t_excl_backinv();
  line_t x = mk(1, 26, 5);
  line_t y = mk(2, 27, 5);
  chx_txn r, s;
  reset_dut();

  // I/O pair around a back-invalidation: the monitor stays and the store passes
  wait_txn(env.cl[0].store(x));
  r = env.io[0].read_once_excl(x);
  wait_txn(r);
  evict_by_fill(x, 2);
  expect_state(0, x, `CHX_ST_I);
  s = env.io[0].write_excl(x, counter_of(r.data) + 1, 0);
  wait_txn(s);
  expect_status("I/O store after a back-invalidation", s, `CHX_ERR_EXOK);

  // cluster pair whose CleanUnique crosses the back-invalidation of its line;
  // the outcome of an absent requester is left to the reference model
  wait_txn(env.cl[0].load(y));
  wait_txn(env.cl[1].load_excl(y));
  cfg.slow_snp_agent = 1;
  cfg.slow_snp_cycles = 200;
  s = null;
  for (int tag = 100; tag < 140 && s == null; tag++) begin
    wait_txn(env.cl[3+tag%3].load(mk(slice_of(y), set_of(y), tag)));
    if (count_snoops(`CHX_SNP_CLEAN_INV, y) > 0) s = env.cl[1].store_excl(y);
  end
  if (s == null) begin
    chx_log::error($sformatf("line %h never back-invalidated", y));
    return;
  end
  wait_txn(s);
  cfg.slow_snp_agent = -1;
  if (s.err != `CHX_ERR_EXFAIL && s.err != `CHX_ERR_EXOK)
    chx_log::error($sformatf("cluster store across a back-invalidation: status %0d", s.err));
endtask

// Design review row 5: an exclusive read of a line held E leaves nobody unique,
// so the holder's next store needs a CleanUnique that clears the monitor
task t_excl_silent_store();
  line_t x = mk(2, 28, 5);
  line_t z = mk(3, 29, 5);
  chx_txn r, s, c;
  longint unsigned since;
  reset_dut();

  wait_txn(env.cl[2].load(x));
  expect_state(2, x, `CHX_ST_E);
  since = chx_log::cycle;
  r = env.io[2].read_once_excl(x);
  wait_txn(r);
  expect_eq("SnpOnceFwd to the E holder", count_snoops(`CHX_SNP_ONCE_FWD, x, -1, since), 0);
  expect_eq("SnpSharedFwd to the E holder", count_snoops(`CHX_SNP_SHARED_FWD, x, 2, since), 1);
  expect_state(2, x, `CHX_ST_S);

  // the holder's store and the exclusive store race; whichever order, no store is lost
  c = env.cl[2].store(x);
  s = env.io[2].write_excl(x, counter_of(r.data) + 1, 0);
  wait_txn(c);
  wait_txn(s);
  if (c.op != `CHX_OP_CLEAN_UNIQUE) chx_log::error("the holder stored without a CleanUnique");

  // the same with an M holder, which must end O
  wait_txn(env.cl[5].store(z));
  r = env.io[3].read_once_excl(z);
  wait_txn(r);
  expect_state(5, z, `CHX_ST_O);
  c = env.cl[5].store(z);
  s = env.io[3].write_excl(z, counter_of(r.data) + 1, 0);
  wait_txn(c);
  wait_txn(s);
endtask

// Data beats of one opcode from an agent since a cycle
function int dat_beats_since(int op, int agent, longint unsigned since);
  int n = 0;
  foreach (env.fab.port_log[i]) begin
    port_event_t e = env.fab.port_log[i];
    dat_flit_t   d;
    if (e.chan != CH_DAT || e.cycle < since) continue;
    d = dat_unpack(e.bits);
    if (d.opcode == 3'(op) && d.agent == 4'(agent)) n++;
  end
  return n;
endfunction

// STATE of the Comp that ended a request, -1 if none was sent
function int comp_state(chx_txn t);
  foreach (env.fab.port_log[i]) begin
    port_event_t e = env.fab.port_log[i];
    rsp_flit_t   r;
    if (e.chan != CH_MRSP || e.slice != t.slice || e.cycle < t.start_cycle) continue;
    r = rsp_unpack(e.bits[`CHX_RSP_W-1:0]);
    if (r.opcode == `CHX_RSP_COMP && r.agent == 4'(t.agent) && r.txnid == t.txnid) return r.state;
  end
  return -1;
endfunction

// Cluster 0 gives up line x with a copy-back that the fabric holds. With ru set, cluster 2's
// ReadUnique takes the line from cluster 0 first, so the copy-back finds cluster 0 absent. Then
// cluster 1 reads x exclusively, the copy-back is let go, and cluster 1 stores exclusively.
task copy_back_around_excl(string what, line_t x, bit dirty, bit ru, int status);
  chx_txn cb, s;
  longint unsigned since;

  if (dirty) wait_txn(env.cl[0].store(x));
  else wait_txn(env.cl[0].load(x));
  expect_state(0, x, dirty ? `CHX_ST_M : `CHX_ST_E);
  env.fab.hold_req_agent = 0;
  cb = env.cl[0].evict(x);
  if (cb.op != (dirty ? `CHX_OP_WRITE_BACK : `CHX_OP_EVICT))
    chx_log::error($sformatf("%s: cluster 0 sent %s", what, req_name(cb.op)));

  if (ru) begin
    wait_txn(env.cl[2].store(x));
    expect_eq({what, ": SnpUniqueFwd to cluster 0"}, count_snoops(`CHX_SNP_UNIQUE_FWD, x, 0), 1);
    expect_state(2, x, `CHX_ST_M);
  end
  wait_txn(env.cl[1].load_excl(x));
  expect_state(1, x, `CHX_ST_S);
  expect_eq({what, ": SnpSharedFwd"}, count_snoops(`CHX_SNP_SHARED_FWD, x, ru ? 2 : 0), 1);
  if (cb.done) chx_log::error($sformatf("%s: the copy-back ended while the fabric held it", what));

  since = chx_log::cycle;
  env.fab.hold_req_agent = -1;
  wait_txn(cb);

  // the beats follow CompDBIDResp over the link, after the copy-back counts as done
  if (dirty) begin
    int beats = 0;
    for (int i = 0; i < 50 && beats < 2; i++) begin
      cycles(1);
      beats = dat_beats_since(ru ? `CHX_DAT_CB_WR_CANCEL : `CHX_DAT_CB_WR_DATA, 0, since);
    end
    expect_eq({what, ": WriteBack beats"}, beats, 2);
  end

  s = env.cl[1].store_excl(x);
  wait_txn(s);
  expect_status(what, s, status);
  expect_eq({what, ": Comp state"}, comp_state(s), status == `CHX_ERR_EXOK ? `CHX_ST_E : `CHX_ST_I);
  expect_state(1, x, status == `CHX_ERR_EXOK ? `CHX_ST_M : `CHX_ST_S);
endtask

// Only a WriteBack that finds its requester present, and so writes memory, clears the other
// monitors on its line. A WriteBack overtaken by another cluster's ReadUnique is cancelled and
// leaves them, and an Evict never touches them.
task t_excl_copy_back_monitor();
  line_t x = mk(0, 30, 5);
  line_t y = mk(1, 31, 5);
  line_t z = mk(2, 32, 5);
  line_t w = mk(3, 33, 5);
  reset_dut();

  copy_back_around_excl("cancelled WriteBack", x, 1, 1, `CHX_ERR_EXOK);
  copy_back_around_excl("Evict of an absent requester", y, 0, 1, `CHX_ERR_EXOK);
  copy_back_around_excl("Evict of a present requester", w, 0, 0, `CHX_ERR_EXOK);
  copy_back_around_excl("WriteBack of a present requester", z, 1, 0, `CHX_ERR_EXFAIL);
  cycles(300);
  expect_eq("memory writes of the present WriteBack", writes_of(z), 1);
endtask

// Dispatch of the exclusive and tag-error tests
task run_excl_ecc(output bit found);
  found = 1;
  case (name)
    "excl_race":                t_excl_race();
    "excl_intervening_write":   t_excl_intervening_write();
    "excl_two_slices":          t_excl_two_slices();
    "excl_backinv":             t_excl_backinv();
    "excl_silent_store":        t_excl_silent_store();
    "excl_copy_back_monitor":   t_excl_copy_back_monitor();
    "ue_own_pass":              t_ue_own_pass();
    "ue_then_readunique":       t_ue_then_readunique();
    "ue_set_traffic":           t_ue_set_traffic();
    "ue_two_sets":              t_ue_two_sets();
    "ue_rebuild_traffic":       t_ue_rebuild_traffic();
    "quar_overflow_safe_state": t_quar_overflow_safe_state();
    "ecc_victim_ce":            t_ecc_victim_ce();
    "deferred_write_read2_ce":  t_deferred_write_read2_ce();
    "ecc_latency":              t_ecc_latency();
    "ce_writeback":             t_ce_writeback();
    "scrub_ce":                 t_scrub_ce();
    "scrub_ue":                 t_scrub_ue();
    "rebuild_end_saturated":    t_rebuild_end_saturated();
    "ecc_multi_way":            t_ecc_multi_way();
    default:                    found = 0;
  endcase
endtask
