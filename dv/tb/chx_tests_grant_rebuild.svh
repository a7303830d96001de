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
