// Set rebuild meeting a general retry that has been owed for many grant slots

// m_rsp flits of slice k from cycle from to cycle upto (excluded), by opcode and class, -1 for any
function int rebuild_mrsp_count(int k, int op, int cls, longint unsigned from,
                                longint unsigned upto);
  int n = 0;
  foreach (env.fab.port_log[i]) begin
    port_event_t e = env.fab.port_log[i];
    rsp_flit_t   r;
    if (e.slice != k || e.chan != CH_MRSP || e.cycle < from || e.cycle >= upto) continue;
    r = rsp_unpack(e.bits[`CHX_RSP_W-1:0]);
    if ((op < 0 || r.opcode == 3'(op)) && (cls < 0 || r.pcrdtype == 2'(cls))) n++;
  end
  return n;
endfunction

function longint unsigned rebuild_snoop_at(line_t set_addr, longint unsigned since);
  foreach (env.fab.port_log[i])
  if (env.fab.port_log[i].chan == CH_SNP && env.fab.port_log[i].cycle >= since) begin
    snp_flit_t s = snp_unpack(env.fab.port_log[i].bits[`CHX_SNP_W-1:0]);
    if (s.opcode == `CHX_SNP_CLEAN_INV_SET && s.addr == set_addr) return env.fab.port_log[i].cycle;
  end
  return 0;
endfunction

// At 16 trackers seven general requests parked behind a rebuild leave available at 9, so an
// eighth general request is retried and its grant cannot go before the rebuild ends. Cluster 2
// then gives up its line of the set, Evict on odd seeds and WriteBack on even ones, well after
// the retry has been owed for 16 grant slots. The rebuild waits for that copy-back, so it must be
// admitted by the copy-back bound alone. Cluster 2 sits on its SnpCleanInvSet until the retry is
// owed_min cycles old, so the case does not rest on the memory latency.
task t_rebuild_grant_hold();
  int slice = 1, set = 37;
  int parked_agents[7] = '{0, 1, 3, 4, 5, 6, 7};
  int rebuild_trk = `CHX_NUM_TRK - 1;
  int owed_min = 40;
  int waited, open;
  bit dirty = seed % 2 == 0;
  bit valid, rebuild;
  line_t line = mk(slice, set, 1);
  line_t set_addr = mk(slice, set, 0);
  line_t read_line = mk(slice, set, 2);
  chx_txn read_t, eighth, copy_back;
  chx_txn parked[$];
  longint unsigned since, retry_at = 0, snoop_at = 0, arrived_at = 0, accepted_at = 0;
  longint unsigned release_at = 0, all_done_at = 0;

  // A candidate in hand is accepted within 224 cycles of becoming one when credits, read IDs and
  // ARREADY never run short, as here, and its Comp or first read leaves 8 cycles later. After the
  // release a parked request replays and reads memory. The eighth request waits for one replay to
  // move to the read queue, for its grant and resend, and is then read like the others, so every
  // request ends within two acceptance waits, the memory latency and 64 cycles of links, data
  // beats and CompAck.
  int accept_bound = 224;
  int copy_back_bound;
  longint unsigned done_bound;

  cfg.cache_lines = 16;
  reset_dut();
  copy_back_bound = accept_bound + 8 + 4 * cfg.link_lat + 16;

  // line of the set held by cluster 2 alone
  if (dirty) wait_txn(env.cl[2].store(line));
  else wait_txn(env.cl[2].load(line));
  expect_state(2, line, dirty ? `CHX_ST_M : `CHX_ST_E);

  // The ReadOnce of another line finds the error and then reads memory. Its read-queue entry
  // keeps SnpCleanInvSet back.
  env.cl[2].hold_set_snoops = 1;
  ecc_arm_array(slice, set, seed % 16, 1, 1);
  note_quarantine(slice, set);
  since  = chx_log::cycle;
  read_t = env.io[0].read_once(read_line);
  waited = 0;
  do begin
    cycles(4);
    waited += 4;
    quar_entry(slice, set, valid, rebuild);
  end while (!(valid && rebuild) && waited < 600 && !env.hung);
  if (!(valid && rebuild)) begin
    chx_log::error($sformatf(
                   "set %0d: entry valid %0d, rebuild %0d %0d cycles after the error",
                   set,
                   valid,
                   rebuild,
                   waited
                   ));
    env.cl[2].hold_set_snoops = 0;
    return;
  end
  while (env.mon.trk_count[slice] > 0 && waited < 1000 && !env.hung) begin
    cycles(1);
    waited++;
  end

  // seven general requests of the set park
  foreach (parked_agents[i])
    parked.push_back(env.cl[parked_agents[i]].load(mk(slice, set, 10 + i)));
  waited = 0;
  while (env.mon.trk_count[slice] < 7 && waited < 300 && !env.hung) begin
    cycles(1);
    waited++;
  end
  cycles(20);
  expect_eq("live trackers with the general requests parked", env.mon.trk_count[slice], 7);
  expect_eq("general RetryAcks before the eighth request", rebuild_mrsp_count(
            slice, `CHX_RSP_RETRY_ACK, 0, since, chx_log::cycle), 0);
  foreach (parked[i])
    if (parked[i].done)
      chx_log::error(
          $sformatf(
          "cluster %0d ReadShared %h ended under the rebuild", parked[i].agent, parked[i].line));
  if (read_t.done)
    chx_log::error("the ReadOnce that found the error ended before the general pool was parked");

  // the eighth general request is retried and stays owed
  eighth = env.io[1].read_once(mk(slice, 50, 3));
  waited = 0;
  while (!eighth.retried && !eighth.done && waited < 300 && !env.hung) begin
    cycles(1);
    waited++;
  end
  foreach (env.fab.port_log[i])
    if (retry_at == 0 && env.fab.port_log[i].chan == CH_MRSP && env.fab.port_log[i].cycle >= since) begin
      rsp_flit_t r = rsp_unpack(env.fab.port_log[i].bits[`CHX_RSP_W-1:0]);
      if (r.opcode == `CHX_RSP_RETRY_ACK && r.agent == 4'(eighth.agent) && r.txnid == eighth.txnid)
        retry_at = env.fab.port_log[i].cycle;
    end
  if (!eighth.retried || retry_at == 0) begin
    chx_log::error(
        $sformatf(
        "the eighth general request with 7 trackers parked was not retried (done %0d)", eighth.done
        ));
    env.cl[2].hold_set_snoops = 0;
    return;
  end

  // SnpCleanInvSet out, retry owed for owed_min cycles, then cluster 2 answers
  waited = 0;
  while ((snoop_at == 0 || chx_log::cycle < retry_at + owed_min) && waited < 3000 && !env.hung) begin
    cycles(1);
    waited++;
    if (snoop_at == 0) snoop_at = rebuild_snoop_at(set_addr, since);
  end
  if (snoop_at == 0)
    chx_log::error($sformatf("no SnpCleanInvSet %0d cycles after the error", waited));
  else if (read_t.done && snoop_at + cfg.link_lat < read_t.end_cycle)
    chx_log::error($sformatf(
                   "SnpCleanInvSet in cycle %0d, before the ReadOnce's CompData ended it in %0d",
                   snoop_at,
                   read_t.end_cycle - cfg.link_lat
                   ));
  env.cl[2].hold_set_snoops = 0;
  waited = 0;
  while (copy_back == null && waited < 8) begin
    cycles(1);
    waited++;
    foreach (env.cl[2].txns[id])
    if (env.cl[2].txns[id].line == line && env.cl[2].txns[id].cls == 1)
      copy_back = env.cl[2].txns[id];
  end
  if (copy_back == null) begin
    chx_log::error($sformatf("cluster 2 sent no copy-back of %h for SnpCleanInvSet", line));
    return;
  end
  if (copy_back.op != (dirty ? `CHX_OP_WRITE_BACK : `CHX_OP_EVICT))
    chx_log::error($sformatf("cluster 2 gave up %h with %s", line, req_name(copy_back.op)));

  // the copy-back is admitted by its own bound while the rebuild runs
  waited = 0;
  while (!copy_back.done && waited < copy_back_bound && !env.hung) begin
    cycles(1);
    waited++;
  end
  arrived_at = request_at(2, copy_back.op, line, since);
  if (!copy_back.done)
    chx_log::error($sformatf(
                   "%s of %h at the slice in %0d not done %0d cycles after it was sent",
                   req_name(
                       copy_back.op
                   ),
                   line,
                   arrived_at,
                   copy_back_bound
                   ));
  if (copy_back.retried)
    chx_log::error(
        $sformatf(
        "%s of %h got RetryAck during the rebuild with available at 9", req_name(copy_back.op), line
        ));
  if (copy_back.done) begin
    accepted_at = env.mon.acc_of.exists(line) ? env.mon.acc_of[line] : 0;
    if (accepted_at < arrived_at || accepted_at > arrived_at + accept_bound)
      chx_log::error($sformatf(
                     "%s of %h at the slice in %0d, accepted in %0d",
                     req_name(
                         copy_back.op
                     ),
                     line,
                     arrived_at,
                     accepted_at
                     ));
  end

  // the case really happened: the retry owed past 16 grant slots with no general grant
  if (arrived_at == 0 || arrived_at < retry_at + 17)
    chx_log::error($sformatf(
                   "copy-back at the slice in %0d, only %0d cycles after the general RetryAck",
                   arrived_at,
                   arrived_at - retry_at
                   ));
  expect_eq("general PCrdGrants while the retry was owed before the copy-back", rebuild_mrsp_count(
            slice, `CHX_RSP_PCRD_GRANT, 0, retry_at, arrived_at + 1), 0);

  // the rebuild ends once cluster 2 has answered
  waited = 0;
  while (release_at == 0 && waited < 400 && !env.hung) begin
    cycles(1);
    waited++;
    if (env.mon.rel_cycles[slice].exists(
            rebuild_trk
        ) && env.mon.rel_cycles[slice][rebuild_trk].size() > 0)
      release_at = env.mon.rel_cycles[slice][rebuild_trk][0];
  end
  if (release_at == 0) begin
    chx_log::error(
        $sformatf(
        "no rebuild release in %0d cycles after the wait for the copy-back of %h", waited, line));
    return;
  end
  if (accepted_at != 0 && accepted_at >= release_at)
    chx_log::error(
        $sformatf(
        "copy-back accepted in %0d, after the rebuild release in %0d", accepted_at, release_at));
  foreach (parked[i])
    if (parked[i].done && parked[i].end_cycle <= release_at)
      chx_log::error($sformatf(
                     "cluster %0d ReadShared %h ended in %0d, before the release in %0d",
                     parked[i].agent,
                     parked[i].line,
                     parked[i].end_cycle,
                     release_at
                     ));
  if (eighth.done && eighth.end_cycle <= release_at)
    chx_log::error("the eighth general request ended before the rebuild release");

  // every request is accepted and ends
  done_bound = release_at + 2 * (accept_bound + 8) + cfg.rd_lat + 64;
  do begin
    open = eighth.done ? 0 : 1;
    foreach (parked[i]) if (!parked[i].done) open++;
    if (open > 0) cycles(1);
  end while (open > 0 && chx_log::cycle < done_bound && !env.hung);
  all_done_at = chx_log::cycle;
  foreach (parked[i])
    if (!parked[i].done)
      chx_log::error($sformatf(
                     "cluster %0d ReadShared %h not done by cycle %0d, release in %0d",
                     parked[i].agent,
                     parked[i].line,
                     done_bound,
                     release_at
                     ));
  if (!eighth.done)
    chx_log::error(
        $sformatf(
        "the eighth general request not done by cycle %0d, release in %0d", done_bound, release_at
        ));
  expect_eq("resends of the eighth general request", eighth.resends, 1);
  expect_eq("copy-back RetryAcks", rebuild_mrsp_count(
            slice, `CHX_RSP_RETRY_ACK, 1, since, chx_log::cycle), 0);

  chx_log::info($sformatf(
                "%s: general RetryAck in %0d, SnpCleanInvSet in %0d, copy-back at the slice in %0d (retry owed %0d cycles, %0d m_rsp flits between), accepted in %0d, release in %0d, every request done by %0d",
                dirty ? "WriteBack" : "Evict",
                retry_at,
                snoop_at,
                arrived_at,
                arrived_at - retry_at,
                rebuild_mrsp_count(
                    slice, -1, -1, retry_at + 1, arrived_at
                ),
                accepted_at,
                release_at,
                all_done_at
                ));
  rebuild_release_gaps(slice, since);
  settle_rebuilds();
  expect_eq("SnpCleanInvSet flits", count_snoops(`CHX_SNP_CLEAN_INV_SET, set_addr, 8'hff, since),
            1);
  expect_eq("memory reads of the ReadOnce that found the error", reads_of(read_line), 1);
  expect_reg("UE_COUNT", slice, 'h0c4, 0, 32, 1);
  expect_reg("STATUS.QUAR_COUNT", slice, 'h00c, 4, 3, 0);
  expect_state(2, line, `CHX_ST_I);
  expect_rebuilt(slice, set, 40, 2);
endtask

// First m_rsp flit of slice k with this opcode to an agent's TxnID from a cycle on, 0 for none
function longint unsigned rebuild_rsp_at(int k, int op, int agent, bit [7:0] txnid,
                                         longint unsigned since);
  foreach (env.fab.port_log[i]) begin
    port_event_t e = env.fab.port_log[i];
    rsp_flit_t   r;
    if (e.slice != k || e.chan != CH_MRSP || e.cycle < since) continue;
    r = rsp_unpack(e.bits[`CHX_RSP_W-1:0]);
    if (r.opcode == 3'(op) && r.agent == 4'(agent) && r.txnid == txnid) return e.cycle;
  end
  return 0;
endfunction

// Clusters whose answer to SnpCleanInvSet of the rebuild tracker has reached slice k
function bit [7:0] rebuild_answered(int k, longint unsigned since);
  bit [7:0] seen = '0;
  foreach (env.fab.port_log[i]) begin
    port_event_t e = env.fab.port_log[i];
    rsp_flit_t   r;
    if (e.slice != k || e.chan != CH_RSP || e.cycle < since) continue;
    r = rsp_unpack(e.bits[`CHX_RSP_W-1:0]);
    if (r.opcode == `CHX_RSP_SNP_RESP && int'(r.txnid) == `CHX_NUM_TRK - 1 && r.agent < 8)
      seen[r.agent[2:0]] = 1;
  end
  return seen;
endfunction

// Cluster 2 sends a request that ends with Comp FAULT and then the WriteBack that the rebuild of
// set 37 waits for, while the copy-back grant is due and available stays at 5.
//
// Cluster 7 leaves every snoop unanswered, so T-9 general reads of its lines keep their trackers
// and the general bound stops them at 9 available. Four WriteBacks whose data is held take the
// pool to 5, and a fifth WriteBack gets RetryAck of class 1, because a copy-back first send needs
// more than 5 plus the owed copy-backs. Its grant needs more than 5 as well, so after 16 grant
// slots, here any 16 cycles, the copy-back grant is due. The set was quarantined before, and of
// the eight answers to its SnpCleanInvSet only that of cluster 2 is missing. Cluster 2 now sends a
// ReadOnce, a reserved opcode or a line of slice 0 (by seed), which ends with Comp FAULT, and then
// gives up its dirty line of the set with WriteBack. Requests of one agent issue in arrival order,
// so the WriteBack cannot issue before the Comp FAULT request.
//
// For 200 cycles nothing is released. No tracker frees, so no copy-back PCrdGrant goes, the
// WriteBack is not accepted and the rebuild does not end. While the copy-back grant is due a Comp
// FAULT request needs more than 6 available after the cycle's grant, so it cannot issue before a
// tracker frees, and the WriteBack waits behind it. The held data is then released one WriteBack
// every 40 cycles and the snoops last. The first release makes 6 available, the due grant goes
// and leaves 5, and from the next cycle the Comp FAULT request needs only more than 1. The
// WriteBack, or its RetryAck, grant and resend, the answer of cluster 2 and the end of the
// rebuild must follow. Each of them is watched for 1,000 cycles, a limit of this test and not of
// the specification. Every request ends and the set is empty afterwards.
task t_rebuild_fault_hold();
  int slice = 1, set = 37;
  int faulter = 2, holder = 7, late = 5;
  int data_held[4] = '{0, 1, 3, 4};
  int readers[9] = '{0, 1, 3, 4, 5, 6, 9, 10, 11};
  int general_held = `CHX_NUM_TRK - 9;
  int rebuild_trk = `CHX_NUM_TRK - 1;
  int owed_min = 40, quiet_for = 200, release_gap = 40, watch = 1000;
  int kind = seed % 3;
  int waited;
  line_t line = mk(slice, set, 1);
  line_t read_line = mk(slice, set, 2);
  line_t set_addr = mk(slice, set, 0);
  line_t fault_line;
  line_t x[$], y[5];
  chx_txn prep[$], reads[$], held_wb[4];
  chx_txn read_t, refused, fault_t, copy_back;
  bit [7:0] answered, others;
  longint unsigned since, snoop_at = 0, retry_at = 0, sent_at, fault_arrived = 0;
  longint unsigned wb_arrived = 0, hold_end, first_release, snoop_release;
  longint unsigned fault_issue, fault_comp, grant_at, wb_retry, wb_grant, wb_comp, wb_issue;
  longint unsigned release_at = 0, first_free = 0;
  string kinds[3] = '{"ReadOnce", "reserved opcode 7", "ReadShared of a slice 0 line"};

  errors_allowed = 1;
  cfg.cache_lines = 64;
  cfg.rd_lat = 16;
  cfg.wr_lat = 16;
  reset_dut();
  env.mon.log_issues = 1;

  // lines: cluster 2 holds one of the set in M, cluster 7 the general ones, five copy-backs
  for (int i = 0; i < general_held; i++)
    x.push_back(mk(slice, (set + 1 + i) % `CHX_NUM_SETS, 3 + i / `CHX_NUM_SETS));
  foreach (y[j]) y[j] = mk(slice, (set + 1 + j) % `CHX_NUM_SETS, 20);
  prep.push_back(env.cl[faulter].store(line));
  foreach (x[i]) prep.push_back(env.cl[holder].store(x[i]));
  foreach (data_held[j]) prep.push_back(env.cl[data_held[j]].store(y[j]));
  prep.push_back(env.cl[late].store(y[4]));
  foreach (prep[i]) wait_txn(prep[i]);
  prep.delete();
  expect_state(faulter, line, `CHX_ST_M);

  // rebuild of set 37 waiting for cluster 2 alone
  others = 8'hff & ~(8'h1 << faulter);
  env.cl[faulter].hold_set_snoops = 1;
  ecc_arm_array(slice, set, seed % 16, 1, 1);
  note_quarantine(slice, set);
  since  = chx_log::cycle;
  read_t = env.io[0].read_once(read_line);
  waited = 0;
  do begin
    cycles(1);
    waited++;
    if (snoop_at == 0) snoop_at = rebuild_snoop_at(set_addr, since);
    answered = snoop_at != 0 ? rebuild_answered(slice, snoop_at) : '0;
  end while (answered != others && waited < 2000 && !env.hung);
  if (answered != others) begin
    chx_log::error($sformatf(
                   "SnpCleanInvSet in cycle %0d, answers from clusters %b after %0d cycles",
                   snoop_at,
                   answered,
                   waited
                   ));
    env.cl[faulter].hold_set_snoops = 0;
    return;
  end
  wait_txn(read_t);
  while (env.mon.trk_count[slice] > 0 && waited < 3000 && !env.hung) begin
    cycles(1);
    waited++;
  end
  expect_eq("live trackers before the hold", env.mon.trk_count[slice], 0);

  // general reads wait on cluster 7, then four WriteBacks wait for their data
  env.cl[holder].hold_snoops = 1;
  foreach (x[i]) begin
    int a = readers[i%9];
    reads.push_back(a < 8 ? env.cl[a].load(x[i]) : env.io[a-8].read_once(x[i]));
  end
  waited = 0;
  while (env.mon.trk_count[slice] < general_held && waited < 1000 && !env.hung) begin
    cycles(1);
    waited++;
  end
  foreach (data_held[j]) begin
    env.cl[data_held[j]].hold_wb_data = 1;
    held_wb[j] = env.cl[data_held[j]].evict(y[j]);
  end
  waited = 0;
  while (env.mon.trk_count[slice] < general_held + 4 && waited < 1000 && !env.hung) begin
    cycles(1);
    waited++;
  end
  cycles(20);
  expect_eq("live trackers with 5 available", env.mon.trk_count[slice], general_held + 4);
  expect_eq("RetryAcks before the fifth WriteBack", rebuild_mrsp_count(
            slice, `CHX_RSP_RETRY_ACK, -1, since, chx_log::cycle), 0);

  // the fifth WriteBack is retried, and its retry stays owed past 16 grant slots
  refused = env.cl[late].evict(y[4]);
  waited  = 0;
  while (!refused.retried && !refused.done && waited < 300 && !env.hung) begin
    cycles(1);
    waited++;
  end
  retry_at = rebuild_rsp_at(slice, `CHX_RSP_RETRY_ACK, late, refused.txnid, since);
  if (!refused.retried || retry_at == 0) begin
    chx_log::error(
        $sformatf(
        "WriteBack of cluster %0d with 5 available was not retried (done %0d)", late, refused.done
        ));
    env.cl[faulter].hold_set_snoops = 0;
    env.cl[holder].hold_snoops = 0;
    foreach (data_held[j]) env.cl[data_held[j]].hold_wb_data = 0;
    return;
  end
  while (chx_log::cycle < retry_at + owed_min && !env.hung) cycles(1);

  // the Comp FAULT request reaches the slice, then cluster 2 answers SnpCleanInvSet
  fault_line = mk(kind == 2 ? 0 : slice, (set + 20) % `CHX_NUM_SETS, 21);
  sent_at = chx_log::cycle;
  case (kind)
    0: fault_t = env.cl[faulter].raw(`CHX_OP_READ_ONCE, fault_line, slice);
    1: fault_t = env.cl[faulter].raw(7, fault_line, slice);
    default: fault_t = env.cl[faulter].raw(`CHX_OP_READ_SHARED, fault_line, slice);
  endcase
  waited = 0;
  while (fault_arrived == 0 && waited < 100 && !env.hung) begin
    cycles(1);
    waited++;
    if (env.mon.arrival[slice].exists(
            {4'(faulter), fault_t.txnid}
        ) && env.mon.arrival[slice][{4'(faulter), fault_t.txnid}] >= sent_at)
      fault_arrived = env.mon.arrival[slice][{4'(faulter), fault_t.txnid}];
  end
  env.cl[faulter].hold_set_snoops = 0;
  waited = 0;
  while (copy_back == null && waited < 8) begin
    cycles(1);
    waited++;
    foreach (env.cl[faulter].txns[id])
    if (env.cl[faulter].txns[id].line == line && env.cl[faulter].txns[id].cls == 1)
      copy_back = env.cl[faulter].txns[id];
  end
  if (fault_arrived == 0 || copy_back == null) begin
    chx_log::error($sformatf(
                   "Comp FAULT request at the slice in %0d, copy-back of %h %s",
                   fault_arrived,
                   line,
                   copy_back == null ? "not sent" : "sent"
                   ));
    env.cl[holder].hold_snoops = 0;
    foreach (data_held[j]) env.cl[data_held[j]].hold_wb_data = 0;
    return;
  end
  if (copy_back.op != `CHX_OP_WRITE_BACK)
    chx_log::error($sformatf("cluster %0d gave up %h with %s", faulter, line, req_name(copy_back.op)
                   ));

  // nothing frees for a while
  hold_end = chx_log::cycle + quiet_for;
  while (chx_log::cycle < hold_end && !env.hung) cycles(1);
  wb_arrived = request_at(faulter, `CHX_OP_WRITE_BACK, line, sent_at);
  expect_eq("live trackers at the end of the quiet spell", env.mon.trk_count[slice],
            general_held + 4);
  expect_eq("copy-back PCrdGrants in the quiet spell", rebuild_mrsp_count(
            slice, `CHX_RSP_PCRD_GRANT, 1, since, chx_log::cycle), 0);
  if (wb_arrived == 0) chx_log::error($sformatf("WriteBack of %h never reached the slice", line));
  if (copy_back.done) chx_log::error($sformatf("WriteBack of %h accepted with 5 available", line));
  if (env.mon.rel_cycles[slice].exists(
          rebuild_trk
      ) && env.mon.rel_cycles[slice][rebuild_trk].size() > 0 &&
          env.mon.rel_cycles[slice][rebuild_trk][$] >= since)
    chx_log::error("rebuild released before cluster 2 gave up its line");

  // held data one WriteBack at a time, then the snoops
  first_release = chx_log::cycle;
  foreach (data_held[j]) begin
    env.cl[data_held[j]].hold_wb_data = 0;
    for (int c = 0; c < release_gap && !env.hung; c++) cycles(1);
  end
  snoop_release = chx_log::cycle;
  env.cl[holder].hold_snoops = 0;

  // the Comp FAULT request, the WriteBack and the rebuild end
  waited = 0;
  while ((!fault_t.done || !copy_back.done || release_at == 0) &&
         chx_log::cycle < first_release + watch && !env.hung) begin
    cycles(1);
    if (env.mon.rel_cycles[slice].exists(rebuild_trk))
      foreach (env.mon.rel_cycles[slice][rebuild_trk][i])
      if (release_at == 0 && env.mon.rel_cycles[slice][rebuild_trk][i] >= hold_end)
        release_at = env.mon.rel_cycles[slice][rebuild_trk][i];
  end
  if (!fault_t.done)
    chx_log::error(
        $sformatf(
        "Comp FAULT request at the slice in %0d not done by %0d", fault_arrived, chx_log::cycle));
  else begin
    expect_eq("status of the Comp FAULT request", fault_t.err, `CHX_ERR_FAULT);
    expect_eq("data beats of the Comp FAULT request", fault_t.beats, 0);
  end
  if (!copy_back.done)
    chx_log::error(
        $sformatf(
        "WriteBack of %h at the slice in %0d not accepted by %0d", line, wb_arrived, chx_log::cycle
        ));
  if (release_at == 0) chx_log::error($sformatf("no rebuild release by %0d", chx_log::cycle));

  // every request ends
  waited = 0;
  while (waited < watch && !env.hung) begin
    int open = refused.done ? 0 : 1;
    foreach (reads[i]) if (!reads[i].done) open++;
    foreach (held_wb[j]) if (!held_wb[j].done) open++;
    if (open == 0) break;
    cycles(1);
    waited++;
  end
  foreach (reads[i])
    if (!reads[i].done)
      chx_log::error($sformatf(
                     "agent %0d read of %h not done %0d cycles after the snoops were released",
                     reads[i].agent,
                     reads[i].line,
                     chx_log::cycle - snoop_release
                     ));
  if (!refused.done) chx_log::error($sformatf("retried WriteBack of cluster %0d not done", late));
  expect_eq("resends of the retried WriteBack", refused.resends, 1);
  if (copy_back.retried) begin
    expect_eq("resends of the WriteBack of cluster 2", copy_back.resends, 1);
    expect_eq("copy-back PCrdGrants to cluster 2", count_class(`CHX_RSP_PCRD_GRANT, 1, faulter), 1);
  end
  foreach (env.agents[a])
    expect_eq($sformatf("error completions of agent %0d", a), env.agents[a].errors_seen,
              a == faulter ? 1 : 0);

  // what the ports show of the order
  fault_issue = fair_issue_of(slice, faulter, fault_line, fault_arrived, chx_log::cycle);
  fault_comp = rebuild_rsp_at(slice, `CHX_RSP_COMP, faulter, fault_t.txnid, sent_at);
  grant_at = 0;
  foreach (env.fab.port_log[i]) begin
    port_event_t e = env.fab.port_log[i];
    rsp_flit_t   r = rsp_unpack(e.bits[`CHX_RSP_W-1:0]);
    if (grant_at == 0 && e.slice == slice && e.chan == CH_MRSP && e.cycle >= retry_at &&
        r.opcode == `CHX_RSP_PCRD_GRANT && r.pcrdtype == 1)
      grant_at = e.cycle;
  end
  wb_retry = rebuild_rsp_at(slice, `CHX_RSP_RETRY_ACK, faulter, copy_back.txnid, sent_at);
  wb_grant = 0;
  foreach (env.fab.port_log[i]) begin
    port_event_t e = env.fab.port_log[i];
    rsp_flit_t   r = rsp_unpack(e.bits[`CHX_RSP_W-1:0]);
    if (wb_grant == 0 && e.slice == slice && e.chan == CH_MRSP && e.cycle >= sent_at &&
        r.opcode == `CHX_RSP_PCRD_GRANT && r.pcrdtype == 1 && r.agent == 4'(faulter))
      wb_grant = e.cycle;
  end
  wb_comp = rebuild_rsp_at(slice, `CHX_RSP_COMP_DBID_RESP, faulter, copy_back.txnid, sent_at);
  chx_log::info($sformatf(
                "%s: copy-back RetryAck of cluster %0d in %0d, Comp FAULT request at the slice in %0d (%0d cycles later, no copy-back PCrdGrant before %0d), issued in %0d, Comp in %0d",
                kinds[kind],
                late,
                retry_at,
                fault_arrived,
                fault_arrived - retry_at,
                grant_at,
                fault_issue,
                fault_comp
                ));
  chx_log::info($sformatf(
                "WriteBack of cluster 2 at the slice in %0d, RetryAck in %0d, PCrdGrant in %0d, CompDBIDResp in %0d; first release in %0d, rebuild release in %0d, snoops released in %0d",
                wb_arrived,
                wb_retry,
                wb_grant,
                wb_comp,
                first_release,
                release_at,
                snoop_release
                ));
  wb_issue = fair_issue_of(slice, faulter, line, sent_at, chx_log::cycle);
  if (fault_issue == 0 || wb_issue == 0 || wb_issue < fault_issue)
    chx_log::error(
        $sformatf(
        "cluster 2 requests issued in %0d (Comp FAULT) and %0d (WriteBack)", fault_issue, wb_issue
        ));
  // nothing frees before the first release, so the due grant still kept the request waiting then
  foreach (env.mon.rel_cycles[slice][t])
    foreach (env.mon.rel_cycles[slice][t][i])
      if (env.mon.rel_cycles[slice][t][i] >= hold_end &&
          (first_free == 0 || env.mon.rel_cycles[slice][t][i] < first_free))
        first_free = env.mon.rel_cycles[slice][t][i];
  chx_log::info($sformatf(
                "Comp FAULT request waited %0d cycles at the slice, first tracker release seen in %0d",
                fault_issue - fault_arrived,
                first_free
                ));
  if (first_free == 0 || fault_issue < first_free)
    chx_log::error($sformatf(
                   "Comp FAULT request issued in %0d with the copy-back grant due, first tracker release seen in %0d",
                   fault_issue,
                   first_free
                   ));
  if (fault_arrived < retry_at + 17)
    chx_log::error($sformatf(
                   "Comp FAULT request at the slice only %0d cycles after the copy-back RetryAck",
                   fault_arrived - retry_at
                   ));
  if (release_at != 0 && wb_comp != 0 && release_at < wb_comp)
    chx_log::error(
        $sformatf(
        "rebuild released in %0d, before the CompDBIDResp of cluster 2 in %0d", release_at, wb_comp
        ));
  env.mon.log_issues = 0;

  rebuild_release_gaps(slice, since);
  settle_rebuilds();
  expect_eq("SnpCleanInvSet flits", count_snoops(`CHX_SNP_CLEAN_INV_SET, set_addr, 8'hff, since),
            1);
  expect_reg("UE_COUNT", slice, 'h0c4, 0, 32, 1);
  expect_reg("STATUS.QUAR_COUNT", slice, 'h00c, 4, 3, 0);
  expect_state(faulter, line, `CHX_ST_I);
  expect_rebuilt(slice, set, 40, 6);
endtask
