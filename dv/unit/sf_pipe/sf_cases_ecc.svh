// ECC, quarantine, scrub and exclusive cases of the snoop-filter pipeline

// table as the pass in D found it
function automatic void check_quarantine();
  bit ok = 1;
  for (int i = 0; i < `CHX_QUAR_DEPTH; i++) begin
    bit want = i < model.quar_before.size();
    if (quar_valid[i] != want) ok = 0;
    else if (want && int'(quar_set[i*SET_W+:SET_W]) != model.quar_before[i]) ok = 0;
  end
  check(ok && quar_rebuild == '0, $sformatf("quarantine table %b at cycle %0d", quar_valid, cycle));
endfunction

// issue, decision and first output cycles per request, and scrub passes
int     quar_overflow_seen = 0;
longint ecc_cycle = 0;
longint issued_at              [bit [11:0]];
longint decided_at             [bit [11:0]];
longint first_out_at           [bit [11:0]];
int     tap_scrubs = 0;
int     last_scrub_set = -1;
longint last_scrub_at = -1;

always @(negedge clk) begin
  ecc_cycle++;
  if (!rst_n) begin
    model.clear_quarantine();
    last_scrub_set = -1;
  end else begin
    if (ev_quar_overflow) quar_overflow_seen++;
    if (iss_valid && iss_kind == `CHX_PASS_NEW) issued_at[key_of(iss_req)] = ecc_cycle;
    if (d_valid && d_action == `CHX_ACT_RUN) begin
      decided_at[key_of(trk_req[d_trk])] = ecc_cycle;
      if (d_snp_valid || d_ar_valid) first_out_at[key_of(trk_req[d_trk])] = ecc_cycle;
    end
    if (tap_scrub_take) begin
      check(scrub_en, "scrub pass while disabled");
      if (last_scrub_set >= 0) begin
        check(int'(tap_scrub_set) == (last_scrub_set + 1) % NUM_SETS, $sformatf(
              "scrub of set %0d after set %0d", tap_scrub_set, last_scrub_set));
        check(ecc_cycle - last_scrub_at >= scrub_interval && ecc_cycle - last_scrub_at >= 2,
              $sformatf("scrub passes %0d cycles apart", ecc_cycle - last_scrub_at));
      end
      last_scrub_set = tap_scrub_set;
      last_scrub_at  = ecc_cycle;
      tap_scrubs++;
    end
  end
end

// The whole plan of a WriteBack or Evict, written out here rather than taken from the model.
function automatic bit copy_back_plan(bit [11:0] key, bit write_back, bit write, bit spread);
  bit [`CHX_PLAN_W-1:0] want = '0;
  want[`CHX_PLAN_RSP_NOW] = 1;
  want[`CHX_PLAN_RSP_OP]  = write_back ? `CHX_RSP_COMP_DBID_RESP : `CHX_RSP_COMP;
  want[`CHX_PLAN_STATE]   = `CHX_ST_I;
  want[`CHX_PLAN_ERR]     = `CHX_ERR_OK;
  want[`CHX_PLAN_DATA_IN] = write_back;
  want[`CHX_PLAN_MEMWR]   = write;
  want[`CHX_PLAN_MON_CLR] = write;
  if (!dut_plan_by_key.exists(key)) return 0;
  if (dut_plan_by_key[key] != want) begin
    $display("copy-back plan %h want %h", dut_plan_by_key[key], want);
    return 0;
  end
  return log_by_key[key].action == `CHX_ACT_RUN && log_by_key[key].broadcast == spread
      && !log_by_key[key].snp_valid && !log_by_key[key].ar_valid;
endfunction

function automatic bit [11:0] next_key(int agent);
  return {4'(agent), next_txnid[agent]};
endfunction

function automatic bit [`CHX_CW_W-1:0] one_flip(int low, int high);
  return 42'(1) << $urandom_range(high, low);
endfunction

function automatic bit [`CHX_CW_W-1:0] two_flips();
  int first = $urandom_range(`CHX_CW_W - 1);
  int second = (first + 1 + $urandom_range(`CHX_CW_W - 2)) % `CHX_CW_W;
  return (42'(1) << first) | (42'(1) << second);
endfunction

task automatic plant_now(int set, int way, bit [`CHX_CW_W-1:0] flips);
  faults.push_back('{set: set, way: way, flips: flips, index: 0, plru: 0});
  wait_cycles(12);
  check(faults.size() == 0, $sformatf("fault in set %0d planted", set));
endtask

task automatic ecc_cases();
  int clean_set, tag_set, pres_set, victim;
  bit [`CHX_DIR_W-1:0] tag_victim, pres_victim;
  int ce_set, ue_set, pair_set, other_set, quar_set_a, scrub_ce_set, scrub_ue_set, spill_set;
  int base_ce, base_ue, base_bc, base_two;
  bit [11:0] clean_key, tag_key, pres_key, keys[3], key;

  // corrected error in the victim's tag and in its presence vector
  clean_set = 50 % NUM_SETS;
  tag_set   = 51 % NUM_SETS;
  pres_set  = 53 % NUM_SETS;
  fill_set(clean_set, 100, 16);
  fill_set(tag_set, 100, 16);
  fill_set(pres_set, 100, 16);
  drain();
  victim = sf_model::plru_victim(model.plru[tag_set], 16'hffff);
  tag_victim = model.dir[tag_set][victim];
  plant_now(tag_set, victim, one_flip(0, `CHX_TAG_W - 1));
  victim = sf_model::plru_victim(model.plru[pres_set], 16'hffff);
  pres_victim = model.dir[pres_set][victim];
  plant_now(pres_set, victim, one_flip(`CHX_TAG_W, `CHX_TAG_W + `CHX_PRES_W - 1));
  base_ce   = corrected;
  clean_key = next_key(3);
  send(3, `CHX_OP_READ_SHARED, make_line(clean_set, 900), 0, 0);
  tag_key = next_key(3);
  send(3, `CHX_OP_READ_SHARED, make_line(tag_set, 900), 0, 0);
  pres_key = next_key(3);
  send(3, `CHX_OP_READ_SHARED, make_line(pres_set, 900), 0, 0);
  drain();
  check(corrected == base_ce + 2, "two corrected victim errors reported");
  check(log_by_key.exists(clean_key) && log_by_key.exists(tag_key) && log_by_key.exists(pres_key),
        "victim passes decided");
  if (log_by_key.exists(
          clean_key
      ) && log_by_key.exists(
          tag_key
      ) && log_by_key.exists(
          pres_key
      )) begin
    // The three sets may fill in different orders, so the victim's line comes from the directory.
    check(
        log_by_key[tag_key].ev_valid && log_by_key[tag_key].ev_line[`CHX_LINE_TAG]
          == tag_victim[`CHX_DIR_TAG] && log_by_key[tag_key].ev_tgt == tag_victim[`CHX_DIR_PRES],
        "eviction with a corrected victim tag");
    check(
        log_by_key[pres_key].ev_valid && log_by_key[pres_key].ev_line[`CHX_LINE_TAG]
          == pres_victim[`CHX_DIR_TAG] && log_by_key[pres_key].ev_tgt == pres_victim[`CHX_DIR_PRES],
        "eviction with a corrected victim presence vector");
    check(
        log_by_key[clean_key].ev_valid && log_by_key[tag_key].plan == log_by_key[clean_key].plan
          && log_by_key[pres_key].plan == log_by_key[clean_key].plan,
        "victim plans as in the clean set");
    check(
        decided_at[tag_key] - issued_at[tag_key] == decided_at[clean_key] - issued_at[clean_key]
          && decided_at[pres_key] - issued_at[pres_key] == 4,
        "victim decision latency");
  end

  // clean, corrected and uncorrectable lookups decide in the same cycle after issue
  clean_set = 55 % NUM_SETS;
  ce_set = 57 % NUM_SETS;
  ue_set = 59 % NUM_SETS;
  fill_set(clean_set, 200, 4);
  fill_set(ce_set, 200, 4);
  fill_set(ue_set, 200, 4);
  drain();
  plant_now(ce_set, 1, one_flip(0, `CHX_CW_W - 1));
  plant_now(ue_set, 1, two_flips());
  base_ce = corrected;
  base_ue = uncorrectable;
  base_bc = broadcasts;
  keys[0] = next_key(4);
  send(4, `CHX_OP_READ_SHARED, make_line(clean_set, 950), 0, 0);
  keys[1] = next_key(5);
  send(5, `CHX_OP_READ_SHARED, make_line(ce_set, 950), 0, 0);
  keys[2] = next_key(6);
  send(6, `CHX_OP_READ_SHARED, make_line(ue_set, 950), 0, 0);
  drain();
  check(corrected == base_ce + 1 && uncorrectable == base_ue + 1 && broadcasts == base_bc + 1,
        "one corrected, one uncorrectable, one broadcast");
  foreach (keys[i]) begin
    check(decided_at.exists(keys[i]) && first_out_at.exists(keys[i]
          ) && decided_at[keys[i]] - issued_at[keys[i]] == 4 &&
              first_out_at[keys[i]] == decided_at[keys[i]],
          $sformatf("lookup %0d decided four cycles after issue", i));
  end
  check(model.quarantined(ue_set), "uncorrectable set quarantined");

  // a deferred write read two cycles later, with a corrected error left in the RAM row
  pair_set  = 61 % NUM_SETS;
  other_set = 62 % NUM_SETS;
  fill_set(pair_set, 300, 3);
  drain();
  plant_now(pair_set, 0, one_flip(0, `CHX_CW_W - 1));
  base_ce  = corrected;
  base_two = distance_two;
  send(0, `CHX_OP_READ_SHARED, make_line(pair_set, 303), 0, 0);
  send(1, `CHX_OP_READ_SHARED, make_line(other_set, 303), 0, 0);
  send(2, `CHX_OP_READ_SHARED, make_line(pair_set, 303), 0, 0);
  drain();
  check(distance_two == base_two + 1 && corrected == base_ce + 1,
        "pending row taken over the corrected RAM row");

  // the same with an uncorrectable way: the pass two cycles behind sees the quarantine
  quar_set_a = 63 % NUM_SETS;
  other_set  = 60 % NUM_SETS;
  for (int i = 0; i < 4; i++) send(i, `CHX_OP_READ_SHARED, make_line(quar_set_a, 400 + i), 0, 0);
  drain();
  plant_now(quar_set_a, 1, two_flips());
  base_bc  = broadcasts;
  base_two = distance_two;
  send(4, `CHX_OP_READ_SHARED, make_line(quar_set_a, 410), 0, 0);
  send(5, `CHX_OP_READ_SHARED, make_line(other_set, 410), 0, 0);
  key = next_key(6);
  send(6, `CHX_OP_READ_UNIQUE, make_line(quar_set_a, 401), 0, 0);
  drain();
  check(distance_two == base_two + 1 && broadcasts == base_bc + 2,
        "pass two cycles behind an uncorrectable pass broadcasts");
  check(log_by_key.exists(key) && log_by_key[key].broadcast && !log_by_key[key].ar_valid,
        "no memory read on a quarantined miss");
  send(7, `CHX_OP_READ_SHARED, make_line(quar_set_a, 411), 0, 0);
  send(9, `CHX_OP_WRITE_UNIQUE, make_line(quar_set_a, 412), 0, 0);
  send(2, `CHX_OP_READ_SHARED, make_line(quar_set_a, 402), 0, 0);
  drain();
  check(broadcasts == base_bc + 4, "later misses in a quarantined set broadcast, hits do not");

  // scrubber: one walk corrects and quarantines, a second walk finds the rows clean
  scrub_ce_set = 13 % NUM_SETS;
  scrub_ue_set = 15 % NUM_SETS;
  fill_set(scrub_ce_set, 500, 2);
  fill_set(scrub_ue_set, 500, 2);
  drain();
  plant_now(scrub_ce_set, 0, one_flip(0, `CHX_CW_W - 1));
  plant_now(scrub_ue_set, 1, two_flips());
  base_ce = corrected;
  base_ue = uncorrectable;
  tap_scrubs = 0;
  scrub_interval = 3;
  scrub_en = 1;
  scrub_gate = 1;
  wait_cycles(NUM_SETS * 3 + 40);
  check(tap_scrubs >= NUM_SETS && corrected == base_ce + 1 && uncorrectable == base_ue + 1, $sformatf(
        "first scrub walk: %0d passes", tap_scrubs));
  check(model.quarantined(scrub_ue_set), "scrub quarantined its set");
  tap_scrubs = 0;
  wait_cycles(NUM_SETS * 3 + 40);
  check(tap_scrubs >= NUM_SETS && corrected == base_ce + 1 && uncorrectable == base_ue + 1,
        "second scrub walk finds clean rows");
  scrub_en = 0;
  wait_cycles(3);
  tap_scrubs = 0;
  wait_cycles(40);
  check(tap_scrubs == 0 && !tap_scrub_req, "no scrub pass once disabled");
  scrub_gate = 0;
  wait_cycles(10);
  base_bc = broadcasts;
  send(0, `CHX_OP_READ_SHARED, make_line(scrub_ue_set, 501), 0, 0);
  send(1, `CHX_OP_READ_SHARED, make_line(scrub_ue_set, 500), 0, 0);
  drain();
  check(broadcasts == base_bc + 1, "scrubbed uncorrectable way read as quarantined");

  // exclusives: downgrading forwards, and stores that pass or fail on the monitor
  send(2, `CHX_OP_READ_UNIQUE, make_line(clean_set, 700), 0, 0);
  drain();
  key = next_key(9);
  send(9, `CHX_OP_READ_ONCE, make_line(clean_set, 700), 1, 0);
  drain();
  check(log_by_key.exists(key) && log_by_key[key].snp_flit[`CHX_SNP_OPCODE] == `CHX_SNP_SHARED_FWD
        && log_by_key[key].plan[`CHX_PLAN_ERR] == `CHX_ERR_OK
        && log_by_key[key].plan[`CHX_PLAN_MON_SET], "exclusive ReadOnce downgrades the owner");
  key = next_key(10);
  send(10, `CHX_OP_READ_ONCE, make_line(quar_set_a, 420), 1, 0);
  drain();
  check(log_by_key.exists(key
        ) && log_by_key[key].broadcast &&
            log_by_key[key].snp_flit[`CHX_SNP_OPCODE] == `CHX_SNP_SHARED_FWD,
        "exclusive ReadOnce broadcast downgrades");
  excl_hold_clean = 0;
  key = next_key(3);
  send(3, `CHX_OP_CLEAN_UNIQUE, make_line(clean_set, 200), 1, 0);
  drain();
  check(log_by_key.exists(key) && log_by_key[key].plan[`CHX_PLAN_ERR] == `CHX_ERR_EXFAIL
        && !log_by_key[key].snp_valid && !log_by_key[key].plan[`CHX_PLAN_MON_CLR],
        "failed exclusive CleanUnique");
  key = next_key(11);
  send(11, `CHX_OP_WRITE_UNIQUE, make_line(clean_set, 200), 1, 0);
  drain();
  check(log_by_key.exists(key) && log_by_key[key].plan[`CHX_PLAN_ERR] == `CHX_ERR_EXFAIL
        && log_by_key[key].plan[`CHX_PLAN_DATA_IN] && !log_by_key[key].plan[`CHX_PLAN_MEMWR] &&
            !log_by_key[key].snp_valid,
        "failed exclusive WriteUnique");
  // the store needs its requester present
  send(3, `CHX_OP_READ_SHARED, make_line(clean_set, 200), 0, 0);
  drain();
  excl_hold_clean = 1;
  key = next_key(3);
  send(3, `CHX_OP_CLEAN_UNIQUE, make_line(clean_set, 200), 1, 0);
  drain();
  check(log_by_key.exists(key) && log_by_key[key].plan[`CHX_PLAN_ERR] == `CHX_ERR_EXOK
        && log_by_key[key].plan[`CHX_PLAN_MON_CLR], "exclusive CleanUnique that passes");
  excl_hold_clean = 0;

  // copy-back plans as the pipeline decided them: only a planned memory write clears monitors
  key = next_key(0);
  send(0, `CHX_OP_WRITE_BACK, make_line(clean_set, 700), 0, 0);
  drain();
  check(copy_back_plan(key, 1, 0, 0), "WriteBack from an absent requester writes and clears nothing");
  key = next_key(2);
  send(2, `CHX_OP_WRITE_BACK, make_line(clean_set, 700), 0, 0);
  drain();
  check(copy_back_plan(key, 1, 1, 0), "WriteBack from the owner writes and clears");
  key = next_key(4);
  send(4, `CHX_OP_WRITE_BACK, make_line(quar_set_a, 430), 0, 0);
  drain();
  check(copy_back_plan(key, 1, 1, 1), "WriteBack missing a quarantined set writes and clears");
  key = next_key(3);
  send(3, `CHX_OP_EVICT, make_line(clean_set, 200), 0, 0);
  drain();
  check(copy_back_plan(key, 0, 0, 0), "Evict from the owner clears nothing");

  // a full table: the next set to enter it raises the overflow event
  spill_set = 17 % NUM_SETS;
  fill_set(spill_set, 600, 2);
  drain();
  check(model.quar_sets.size() == `CHX_QUAR_DEPTH, $sformatf(
        "%0d sets quarantined before the spill", model.quar_sets.size()));
  plant_now(spill_set, 0, two_flips());
  send(5, `CHX_OP_READ_SHARED, make_line(spill_set, 601), 0, 0);
  drain();
  check(model.quar_overflows == 1 && quar_overflow_seen == 1, $sformatf(
        "overflow seen %0d times, expected once", quar_overflow_seen));
  check(!model.quarantined(spill_set), "spilled set not in the table");
endtask
