// Unmatched and malformed flits sent on purpose

task proto_setup();
  foreach (regm[k]) if (regm[k] == null) regm[k] = new(k);
  if (env.sb != null) env.sb.allow_fault_completions(1);
  fault_reset();
endtask

// Watch the slice's s_rsp lanes until the flit arrives. The agents' own flits are found the same
// way, so the test knows the lane that PROTO_LOG must show.
task proto_watch_rsp(int k, rsp_flit_t r, int limit, output int lane, output longint unsigned at);
  bit [`CHX_RSP_W-1:0] bits = rsp_pack(r);
  lane = -1;
  at   = 0;
  for (int i = 0; i < limit && lane < 0; i++) begin
    cycles(1);
    for (int l = 0; l < 2; l++)
    if (env.vif[k].s_rsp_valid[l] === 1'b1 && env.vif[k].s_rsp_flit[l*`CHX_RSP_W+:`CHX_RSP_W] == bits) begin
      lane = l;
      at   = chx_log::cycle;
    end
  end
  if (lane < 0)
    chx_log::error($sformatf(
                   "slice %0d: %s from agent %0d for tracker %0d never reached s_rsp",
                   k,
                   rsp_name(
                       r.opcode
                   ),
                   r.agent,
                   r.txnid
                   ));
endtask

task proto_send_rsp(int k, int agent, int op, int txnid, int state, output int lane,
                    output longint unsigned at);
  rsp_flit_t r = '{
      opcode: 3'(op),
      agent: 4'(agent),
      txnid: 8'(txnid),
      state: 3'(state),
      default: 0
  };
  env.fab.send_rsp(k, r);
  proto_watch_rsp(k, r, 100, lane, at);
endtask

// Two beats go back to back on s_dat, whoever sends them
task proto_send_dat(int k, dat_flit_t beats[2], output longint unsigned at[2]);
  int seen = 0;
  at[0] = 0;
  at[1] = 0;
  env.fab.send_dat(k, beats);
  for (int i = 0; i < 100 && seen < 2; i++) begin
    cycles(1);
    if (env.vif[k].s_dat_valid === 1'b1 && env.vif[k].s_dat_flit == dat_pack(beats[seen])) begin
      at[seen] = chx_log::cycle;
      seen++;
    end
  end
  if (seen < 2) chx_log::error($sformatf("slice %0d: stray data beats never reached s_dat", k));
  cycles(4);
endtask

function dat_flit_t proto_beat(int op, int agent, int txnid, int beat, bit [255:0] data);
  return
  '{
      opcode: 3'(op),
      agent: 4'(agent),
      txnid: 8'(txnid),
      beat: beat[0],
      be: '1,
      data: data,
      default: 0
  }
  ;
endfunction

task proto_wait_snoop(int k, int op, line_t line, longint unsigned since, output snp_flit_t s);
  bit found = 0;
  for (int i = 0; i < 300 && !found; i++) begin
    cycles(1);
    for (int j = env.fab.port_log.size() - 1; j >= 0 && !found; j--) begin
      port_event_t e = env.fab.port_log[j];
      if (e.cycle < since) break;
      if (e.chan != CH_SNP || e.slice != k) continue;
      s = snp_unpack(e.bits[`CHX_SNP_W-1:0]);
      found = s.addr == line && s.opcode == 3'(op);
    end
  end
  if (!found) chx_log::error($sformatf("slice %0d: no %s for %h", k, snp_name(op), line));
endtask

// The tracker of a pass of the line, from the acceptance probe
task proto_wait_tracker(int k, line_t line, output int trk);
  trk = -1;
  for (int i = 0; i < 200 && trk < 0; i++) begin
    cycles(1);
    for (int t = 0; t < 256; t++)
    if (env.mon.pass[k][t].valid && env.mon.pass[k][t].line == line) trk = t;
  end
  if (trk < 0) chx_log::error($sformatf("slice %0d: no acceptance of %h", k, line));
endtask

function int mdat_to(int k, int agent, int txnid);
  int n = 0;
  foreach (env.fab.port_log[i]) begin
    port_event_t e = env.fab.port_log[i];
    dat_flit_t   d;
    if (e.chan != CH_MDAT || e.slice != k) continue;
    d = dat_unpack(e.bits);
    if (d.agent == 4'(agent) && d.txnid == 8'(txnid)) n++;
  end
  return n;
endfunction

task proto_check_regs(int k);
  cycles(10);
  reg_expect(k, chx_reg_model::PROTO_LOG);
  reg_expect(k, chx_reg_model::PROTO_ERR_COUNT);
  reg_expect(k, chx_reg_model::IRQ_STATUS);
endtask

function void expect_errors(int agent, int n);
  expect_eq($sformatf("error completions of agent %0d", agent), env.agents[agent].errors_seen, n);
endfunction

// Beats that name a live tracker which expects no data from their agent are dropped
task t_proto_unmatched_live_beat();
  int    k = 1;
  line_t x = mk(k, 40, 5);
  line_t y = mk(k, 41, 5);
  chx_txn rd, wu;
  int              trk;
  dat_flit_t       beats [2];
  dat_flit_t       head;
  longint unsigned at    [2];
  line_data_t      junk;
  longint unsigned lane1;
  proto_setup();
  for (int w = 0; w < 16; w++) junk[w*32+:32] = 32'hbad0_0000 | 32'(w);

  // ReadShared of cluster 1, waiting for cluster 0's answer to its forwarding snoop. A read
  // miss would leave its tracker at the move to the read queue.
  wait_txn(env.cl[0].load(x));
  env.cl[0].hold_snoops = 1;
  rd = env.cl[1].load(x);
  proto_wait_tracker(k, x, trk);
  for (int i = 0; i < 100 && count_snoops(`CHX_SNP_SHARED_FWD, x, 0) == 0; i++) cycles(1);
  if (trk < 0) return;

  // one beat from a cluster that was never snooped and one from an I/O agent
  beats[0] = proto_beat(`CHX_DAT_SNP_RESP_DATA, 3, trk, 0, junk[255:0]);
  beats[1] = proto_beat(`CHX_DAT_NCB_WR_DATA, 10, trk, 1, junk[511:256]);
  proto_send_dat(k, beats, at);
  regm[k].proto_event(3, `CHX_PCHAN_DAT, `CHX_DAT_SNP_RESP_DATA, `CHX_PERR_UNMATCHED);
  regm[k].proto_event(10, `CHX_PCHAN_DAT, `CHX_DAT_NCB_WR_DATA, `CHX_PERR_UNMATCHED);

  // a whole copy-back transfer from the requester, which owes no data
  head = proto_beat(`CHX_DAT_CB_WR_DATA, 1, trk, 0, '0);
  dat_split(head, junk, '1, beats);
  proto_send_dat(k, beats, at);
  regm[k].proto_event(1, `CHX_PCHAN_DAT, `CHX_DAT_CB_WR_DATA, `CHX_PERR_UNMATCHED);
  regm[k].proto_event(1, `CHX_PCHAN_DAT, `CHX_DAT_CB_WR_DATA, `CHX_PERR_UNMATCHED);
  if (rd.done) chx_log::error("ReadShared of X ended before cluster 0 answered its snoop");

  env.cl[0].hold_snoops = 0;
  wait_txn(rd);
  expect_eq("ReadShared status", rd.err, `CHX_ERR_OK);
  expect_state(1, x, `CHX_ST_S);
  if (env.cl[1].state_of(x) == `CHX_ST_S && env.cl[1].cache[x].data != env.mem[k].peek(x))
    chx_log::error("ReadShared data differs from memory");
  cycles(200);
  expect_eq("memory writes of X", writes_of(x), 0);
  proto_check_regs(k);

  // WriteUnique of agent 8 whose data waits, hit by write data of agent 9
  lane1 = lane_value(env.mem[k].peek(y), 1);
  env.io[0].hold_data = 1;
  wu = env.io[0].write_unique(y, 0, 0);
  for (int i = 0; i < 200 && !wu.got_dbid; i++) cycles(1);
  if (!wu.got_dbid) begin
    chx_log::error("no DBIDResp for the WriteUnique of Y");
    env.io[0].hold_data = 0;
    return;
  end
  trk = int'(wu.dbid);
  head = '{opcode: `CHX_DAT_NCB_WR_DATA, agent: 4'd9, txnid: 8'(trk), default: 0};
  junk = '0;
  junk[(8+8)*8+:64] = 64'hdead_0000_0000_0001;
  dat_split(head, junk, lane_mask(1), beats);
  proto_send_dat(k, beats, at);
  regm[k].proto_event(9, `CHX_PCHAN_DAT, `CHX_DAT_NCB_WR_DATA, `CHX_PERR_UNMATCHED);
  regm[k].proto_event(9, `CHX_PCHAN_DAT, `CHX_DAT_NCB_WR_DATA, `CHX_PERR_UNMATCHED);

  // single beats from two clusters, no snoop being out
  beats[0] = proto_beat(`CHX_DAT_SNP_RESP_DATA, 2, trk, 0, '1);
  beats[1] = proto_beat(`CHX_DAT_CB_WR_DATA, 5, trk, 1, '1);
  proto_send_dat(k, beats, at);
  regm[k].proto_event(2, `CHX_PCHAN_DAT, `CHX_DAT_SNP_RESP_DATA, `CHX_PERR_UNMATCHED);
  regm[k].proto_event(5, `CHX_PCHAN_DAT, `CHX_DAT_CB_WR_DATA, `CHX_PERR_UNMATCHED);
  if (wu.done) chx_log::error("WriteUnique of Y ended before its own data was sent");

  env.io[0].hold_data = 0;
  wait_txn(wu);
  expect_eq("WriteUnique status", wu.err, `CHX_ERR_OK);
  cycles(300);
  expect_eq("memory writes of Y", writes_of(y), 1);
  expect_eq("lane 0 of Y", lane_value(env.mem[k].peek(y), 0), wu.lane_seq);
  expect_eq("lane 1 of Y", lane_value(env.mem[k].peek(y), 1), lane1);
  proto_check_regs(k);
endtask

// Answers from an agent that was not snooped, and a second answer, are dropped
task t_proto_snoop_answer_wrong_agent();
  int    k = 2;
  line_t x = mk(k, 42, 5);
  line_t y = mk(k, 43, 5);
  chx_txn rd, wu;
  snp_flit_t s;
  int        lane;
  longint unsigned since, at, late, comp, first;
  proto_setup();

  // cluster 0 holds X in E and answers SnpSharedFwd 150 cycles late
  wait_txn(env.cl[0].load(x));
  cfg.slow_snp_agent = 0;
  cfg.slow_snp_cycles = 150;
  since = chx_log::cycle;
  rd = env.cl[1].load(x);
  proto_wait_snoop(k, `CHX_SNP_SHARED_FWD, x, since, s);

  // cluster 2 and I/O agent 8 answer in its place
  proto_send_rsp(k, 2, `CHX_RSP_SNP_RESP, s.txnid, `CHX_ST_I, lane, at);
  regm[k].proto_event(2, lane, `CHX_RSP_SNP_RESP, `CHX_PERR_UNMATCHED);
  cycles(5);
  proto_send_rsp(k, 8, `CHX_RSP_SNP_RESP_FWDED, s.txnid, `CHX_ST_S, lane, at);
  regm[k].proto_event(8, lane, `CHX_RSP_SNP_RESP_FWDED, `CHX_PERR_UNMATCHED);
  if (rd.done) chx_log::error("ReadShared of X ended before cluster 0 answered");

  wait_txn(rd);
  late = rsp_cycle(CH_RSP, k, `CHX_RSP_SNP_RESP_FWDED, 0, s.txnid, since);
  if (late == 0) chx_log::error("cluster 0 never answered its SnpSharedFwd");
  expect_eq("ReadShared status", rd.err, `CHX_ERR_OK);
  expect_state(0, x, `CHX_ST_S);
  expect_state(1, x, `CHX_ST_S);
  expect_eq("memory reads of X", reads_of(x), 1);
  expect_eq("CompData from the home for the forwarded read", mdat_to(k, 1, rd.txnid), 0);
  proto_check_regs(k);
  cfg.slow_snp_agent = -1;
  cycles(50);

  // clusters 2 and 3 share Y, cluster 3 answers late and cluster 2 answers twice
  wait_txn(env.cl[2].load(y));
  wait_txn(env.cl[3].load(y));
  cfg.slow_snp_agent = 3;
  cfg.slow_snp_cycles = 150;
  since = chx_log::cycle;
  wu = env.io[1].write_unique(y, 0, 0);
  proto_wait_snoop(k, `CHX_SNP_INVALID, y, since, s);
  first = 0;
  for (int i = 0; i < 100 && first == 0; i++) begin
    cycles(1);
    first = rsp_cycle(CH_RSP, k, `CHX_RSP_SNP_RESP, 2, s.txnid, since);
  end
  if (first == 0) chx_log::error("cluster 2 never answered its SnpInvalid");
  proto_send_rsp(k, 2, `CHX_RSP_SNP_RESP, s.txnid, `CHX_ST_I, lane, at);
  regm[k].proto_event(2, lane, `CHX_RSP_SNP_RESP, `CHX_PERR_UNMATCHED);

  wait_txn(wu);
  late = rsp_cycle(CH_RSP, k, `CHX_RSP_SNP_RESP, 3, s.txnid, since);
  comp = rsp_cycle(CH_MRSP, k, `CHX_RSP_COMP, 9, wu.txnid, since);
  if (late == 0 || comp <= late)
    chx_log::error($sformatf("Comp of the WriteUnique in %0d, cluster 3 answered in %0d", comp, late
                   ));
  expect_eq("WriteUnique status", wu.err, `CHX_ERR_OK);
  expect_state(2, y, `CHX_ST_I);
  expect_state(3, y, `CHX_ST_I);
  cycles(300);
  expect_eq("lane 1 of Y", lane_value(env.mem[k].peek(y), 1), wu.lane_seq);
  proto_check_regs(k);
  cfg.slow_snp_agent = -1;
endtask

// A snoop answer with a STATE the rules do not allow ends the request with Comp FAULT
task t_proto_snoop_bad_state();
  int    k = 3;
  line_t z = mk(k, 44, 5);
  line_t w = mk(k, 45, 5);
  chx_txn wu, rd;
  snp_flit_t s;
  int        lane;
  longint unsigned since, at, late, comp, data_in, old_lane, now_lane;
  errors_allowed = 1;
  proto_setup();

  // clusters 4 and 5 share Z, cluster 4 answers SnpInvalid with state S, cluster 5 late
  wait_txn(env.cl[4].load(z));
  wait_txn(env.cl[5].load(z));
  old_lane = lane_value(env.mem[k].peek(z), 2);
  env.cl[4].answer_state = `CHX_ST_S;
  cfg.slow_snp_agent = 5;
  cfg.slow_snp_cycles = 80;
  since = chx_log::cycle;
  wu = env.io[2].write_unique(z, 0, 0);
  proto_wait_snoop(k, `CHX_SNP_INVALID, z, since, s);
  proto_watch_rsp(
      k,
      '{opcode: `CHX_RSP_SNP_RESP, agent: 4'd4, txnid: s.txnid, state: `CHX_ST_S, default: 0},
      50, lane, at);
  if (lane >= 0) regm[k].proto_event(4, lane, `CHX_RSP_SNP_RESP, `CHX_PERR_STATE);

  wait_txn(wu);
  late = rsp_cycle(CH_RSP, k, `CHX_RSP_SNP_RESP, 5, s.txnid, since);
  comp = rsp_cycle(CH_MRSP, k, `CHX_RSP_COMP, 10, wu.txnid, since);
  data_in = 0;
  foreach (env.fab.port_log[i]) begin
    port_event_t e = env.fab.port_log[i];
    dat_flit_t   d;
    if (e.chan != CH_DAT || e.slice != k || e.cycle < since) continue;
    d = dat_unpack(e.bits);
    if (d.agent == 4'd10 && d.txnid == s.txnid) data_in = e.cycle;
  end
  expect_eq("WriteUnique status", wu.err, `CHX_ERR_FAULT);
  if (late == 0 || data_in == 0 || comp <= late || comp <= data_in)
    chx_log::error(
        $sformatf(
        "Comp FAULT in %0d, cluster 5 answered in %0d, last data beat in %0d", comp, late, data_in
        ));
  expect_state(4, z, `CHX_ST_I);
  expect_state(5, z, `CHX_ST_I);
  // each enabled byte is old or new
  cycles(300);
  now_lane = lane_value(env.mem[k].peek(z), 2);
  if (now_lane != old_lane && now_lane != wu.lane_seq)
    chx_log::error($sformatf(
                   "lane 2 of Z is %0d after the faulted write, was %0d, written %0d",
                   now_lane,
                   old_lane,
                   wu.lane_seq
                   ));
  if (now_lane == wu.lane_seq) env.chk.lane_written(z, 2, wu.lane_seq);
  proto_check_regs(k);
  cfg.slow_snp_agent = -1;

  // cluster 6 holds W in E, forwards and answers SnpRespFwded with state I. The home reports it
  // and takes the forward as made, so the read ends normally.
  wait_txn(env.cl[6].load(w));
  env.cl[6].answer_state = `CHX_ST_I;
  since = chx_log::cycle;
  rd = env.cl[7].load(w);
  proto_wait_snoop(k, `CHX_SNP_SHARED_FWD, w, since, s);
  proto_watch_rsp(k,
                  '{
                      opcode: `CHX_RSP_SNP_RESP_FWDED,
                      agent: 4'd6,
                      txnid: s.txnid,
                      state: `CHX_ST_I,
                      default: 0
                  },
                  50, lane, at);
  if (lane >= 0) regm[k].proto_event(6, lane, `CHX_RSP_SNP_RESP_FWDED, `CHX_PERR_STATE);

  wait_txn(rd, 1000);
  cycles(20);
  expect_eq("ReadShared status", rd.err, `CHX_ERR_OK);
  expect_eq("Comp to the requester", count_comp_to(k, 7, rd.txnid, since), 0);
  expect_eq("CompData from the home", mdat_to(k, 7, rd.txnid), 0);
  if (rsp_cycle(CH_RSP, k, `CHX_RSP_COMP_ACK, 7, s.txnid, since) == 0)
    chx_log::error("no CompAck from cluster 7 at the slice");
  expect_state(6, w, `CHX_ST_S);
  expect_state(7, w, `CHX_ST_S);
  proto_check_regs(k);

  cycles(100);
  expect_errors(10, 1);
  foreach (env.agents[a]) if (a != 10) expect_errors(a, 0);
endtask

function int count_comp_to(int k, int agent, int txnid, longint unsigned since);
  int n = 0;
  foreach (env.fab.port_log[i]) begin
    port_event_t e = env.fab.port_log[i];
    rsp_flit_t   r;
    if (e.chan != CH_MRSP || e.slice != k || e.cycle < since) continue;
    r = rsp_unpack(e.bits[`CHX_RSP_W-1:0]);
    if (r.opcode == `CHX_RSP_COMP && r.agent == 4'(agent) && r.txnid == 8'(txnid)) n++;
  end
  return n;
endfunction

// A WriteUnique over a line held M, with one good and one bad (ERR) write beat. Memory gets the
// dirty line with the good beat's enabled bytes replaced.
task t_malformed_writeunique_dirty();
  int k = 0;
  errors_allowed = 1;
  proto_setup();
  // good beat 0 before the snoop data, then good beat 1 after it
  malformed_dirty_round(k, mk(k, 46, 5), 0, 1);
  malformed_dirty_round(k, mk(k, 47, 5), 3, 0);
  cycles(100);
  expect_errors(8, 1);
  expect_errors(11, 1);
  foreach (env.agents[a]) if (a != 8 && a != 11) expect_errors(a, 0);
endtask

task malformed_dirty_round(int k, line_t x, int io, int bad_beat);
  chx_txn wu;
  line_data_t dirty, want, got;
  bit              [63:0] extra = bad_beat ? 64'hff << 48 : lane_mask(1);
  int                     snp_beats;
  longint unsigned        since;

  // cluster 2 holds X in M
  wait_txn(env.cl[2].store(x));
  expect_state(2, x, `CHX_ST_M);
  dirty = env.cl[2].cache[x].data;
  since = chx_log::cycle;
  snp_beats = count_dat_in(`CHX_DAT_SNP_RESP_DATA, 2);
  if (bad_beat) begin
    cfg.slow_snp_agent  = 2;
    cfg.slow_snp_cycles = 60;
  end else env.io[io].hold_data = 1;

  // the bad beat also enables bytes, which must stay old
  wu = env.io[io].write_unique(x, 0, 0);
  for (int b = 0; b < 64; b++) if (extra[b]) wu.wdata[b*8+:8] = 8'hc0 | 8'(b);
  wu.wmask |= extra;
  env.io[io].err_beat = bad_beat;

  if (!bad_beat) begin
    for (int i = 0; i < 300 && count_dat_in(`CHX_DAT_SNP_RESP_DATA, 2) < snp_beats + 2; i++)
    cycles(1);
    env.io[io].hold_data = 0;
  end
  wait_txn(wu);
  cfg.slow_snp_agent = -1;
  expect_eq("WriteUnique status", wu.err, `CHX_ERR_FAULT);
  expect_state(2, x, `CHX_ST_I);
  regm[k].proto_event(8 + io, `CHX_PCHAN_DAT, `CHX_DAT_NCB_WR_DATA, `CHX_PERR_ERR);

  cycles(300);
  want = dirty;
  want[(8+8*io)*8+:64] = wu.wdata[(8+8*io)*8+:64];
  got = env.mem[k].peek(x);
  expect_eq("memory writes of the line", writes_of(x), 1);
  for (int b = 0; b < 64; b++)
    if (got[b*8+:8] != want[b*8+:8]) begin
      chx_log::error($sformatf(
                     "line %h byte %0d is %02h in memory, expected %02h (dirty %02h)",
                     x,
                     b,
                     got[b*8+:8],
                     want[b*8+:8],
                     dirty[b*8+:8]
                     ));
      break;
    end
  env.chk.lane_written(x, io, wu.lane_seq);
  proto_check_regs(k);
endtask
