// Tests for cover bins that the other tests leave empty

task run_cov(output bit found);
  found = 1;
  case (name)
    "proto_repeated_beat":           t_proto_repeated_beat();
    "proto_copyback_partial_be":     t_proto_copyback_partial_be();
    "snoop_shared_answer_broadcast": t_snoop_shared_answer_broadcast();
    "inj_pipe_main_grant":           t_inj_pipe_grant(0);
    "inj_pipe_shadow_grant":         t_inj_pipe_grant(1);
    "inj_pipe_main_snoop":           cov_inj_pipe(0, `CHX_PIPE_TRIG_SNOOP);
    "inj_pipe_shadow_acceptance":    cov_inj_pipe(1, `CHX_PIPE_TRIG_ACC);
    default:                         found = 0;
  endcase
endtask

// helpers

task cov_fault_setup();
  foreach (regm[k]) if (regm[k] == null) regm[k] = new(k);
  if (env.sb != null) env.sb.allow_fault_completions(1);
  worst_termination = -1;
  worst_retried = -1;
  open_at_fault = 0;
  retried_at_fault = 0;
endtask

task cov_inj_pipe(bit shadow, int trigger);
  cov_fault_setup();
  t_inj_pipe(shadow, trigger);
endtask

// SnpResp answers with state S from one agent on slice k since a cycle
function int shared_answers(int k, int agent, longint unsigned since);
  int n = 0;
  foreach (env.fab.port_log[i]) begin
    port_event_t e = env.fab.port_log[i];
    rsp_flit_t   r;
    if (e.chan != CH_RSP || e.slice != k || e.cycle < since) continue;
    r = rsp_unpack(e.bits[`CHX_RSP_W-1:0]);
    if (r.opcode == `CHX_RSP_SNP_RESP && r.agent == 4'(agent) && r.state == `CHX_ST_S) n++;
  end
  return n;
endfunction

// A WriteUnique of I/O agent 8 whose held write data is changed before it is sent
task malformed_write(int k, line_t x, int beat1_opcode, bit beat1_index, bit partial_be,
                     int reason);
  chx_txn wu;
  wb_send_t item;
  longint unsigned at[2];
  longint unsigned old_lane = lane_value(env.mem[k].peek(x), 0);
  env.io[0].hold_data = 1;
  wu = env.io[0].write_unique(x, 0, 0);
  for (int i = 0; i < 200 && env.io[0].held_data.size() == 0; i++) cycles(1);
  env.io[0].hold_data = 0;
  if (env.io[0].held_data.size() == 0) begin
    chx_log::error($sformatf("no DBIDResp for the WriteUnique of %h", x));
    return;
  end
  item = env.io[0].held_data.pop_front();
  item.beats[1].opcode = 3'(beat1_opcode);
  item.beats[1].beat = beat1_index;
  if (partial_be) item.beats[1].be = 32'h0000_ffff;
  proto_send_dat(k, item.beats, at);
  regm[k].proto_event(8, `CHX_PCHAN_DAT, beat1_opcode, reason);

  wait_txn(wu);
  expect_eq("WriteUnique status", wu.err, `CHX_ERR_FAULT);
  cycles(300);
  // a WriteUnique that ends with Comp FAULT leaves its enabled bytes old or new
  if (!(lane_value(env.mem[k].peek(x), 0) inside {old_lane, wu.lane_seq}))
    chx_log::error($sformatf(
                   "lane 0 of %h after the malformed write: %0d, expected %0d or %0d",
                   x,
                   lane_value(
                       env.mem[k].peek(x), 0
                   ),
                   old_lane,
                   wu.lane_seq
                   ));
  proto_check_regs(k);

  // the line is free again
  wu = env.io[0].write_unique(x, 0, 0);
  wait_txn(wu);
  expect_eq("status of the next WriteUnique", wu.err, `CHX_ERR_OK);
endtask

// Beat 1 of a NonCopyBackWrData pair repeats BEAT 0
task t_proto_repeated_beat();
  int k = 0;
  proto_setup();
  errors_allowed = 1;
  malformed_write(k, mk(k, 44, 5), `CHX_DAT_NCB_WR_DATA, 0, 0, `CHX_PERR_BEAT);
  expect_errors(8, 1);
endtask

// Beat 1 comes as CopyBackWrData with half its bytes enabled. BE is judged ahead of the opcode,
// so the report gives the byte-enable reason.
task t_proto_copyback_partial_be();
  int k = 3;
  proto_setup();
  errors_allowed = 1;
  malformed_write(k, mk(k, 45, 5), `CHX_DAT_CB_WR_DATA, 1, 1, `CHX_PERR_BE);
  expect_errors(8, 1);
endtask

// Clusters 1 and 2 share X when its way turns uncorrectable. Set 51 is quarantined first with
// its rebuild held, so set 50 stays quarantined without a rebuild and every request of X
// broadcasts. Each round from reset corrupts the next way until a round hits X's own way.
task t_snoop_shared_answer_broadcast();
  int k = 1;
  line_t x = mk(k, 50, 3);
  chx_txn rd, ro;
  longint unsigned since;
  bit own = 0;
  for (int way = 0; way < 16 && !own; way++) begin
    reset_dut();
    hold_rebuild_answers(1);
    ecc_arm_array(k, 51, way, 1, 1);
    wait_txn(env.cl[0].load(mk(k, 51, 1)));
    wait_txn(env.cl[1].load(x));
    wait_txn(env.cl[2].load(x));
    expect_state(1, x, `CHX_ST_S);
    expect_state(2, x, `CHX_ST_S);
    ecc_arm_array(k, 50, way, 1, 1);
    note_quarantine(k, 50);
    since = chx_log::cycle;
    rd = env.cl[3].load(x);
    wait_txn(rd);
    expect_state(3, x, `CHX_ST_S);
    if (broadcast_seen(x, since)) begin
      own = 1;
      chx_log::info($sformatf("line %h sits in way %0d", x, way));
      expect_eq("SnpSharedFwd targets", snoop_targets(`CHX_SNP_SHARED_FWD, x, since), 8'hf7);
      expect_eq("SnpResp S of cluster 1 to SnpSharedFwd", shared_answers(k, 1, since), 1);
      expect_eq("SnpResp S of cluster 2 to SnpSharedFwd", shared_answers(k, 2, since), 1);
      if (env.cl[3].state_of(x) == `CHX_ST_S && env.cl[3].cache[x].data != env.mem[k].peek(x))
        chx_log::error("ReadShared data differs from memory");

      // the line is still outside the snoop filter, so a ReadOnce broadcasts too
      since = chx_log::cycle;
      ro = env.io[1].read_once(x);
      wait_txn(ro);
      expect_eq("ReadOnce status", ro.err, `CHX_ERR_OK);
      expect_eq("SnpOnceFwd targets", snoop_targets(`CHX_SNP_ONCE_FWD, x, since), 8'hff);
      for (int a = 1; a <= 3; a++)
      expect_eq($sformatf("SnpResp S of cluster %0d to SnpOnceFwd", a), shared_answers(k, a, since),
                1);
      if (ro.data != env.mem[k].peek(x)) chx_log::error("ReadOnce data differs from memory");
    end
    release_rebuilds();
  end
  if (!own) chx_log::error("no round corrupted the way of X");
endtask

// The pipeline test on either copy, fired by the main copy's PCrdGrant. The general pool of slice
// 0 is filled and released as in divergence_at_grant, so the grant follows the release.
task t_inj_pipe_grant(bit shadow);
  chx_txn probe, held[$];
  longint unsigned release_at, c;
  cov_fault_setup();
  fault_reset();
  cfg.snp_delay_max = 0;
  cfg.ack_delay_max = 0;
  allow_faults();
  arm_pipe(0, 0, shadow, `CHX_PIPE_TRIG_GRANT, 0);
  grant_round(100, 3, release_at, probe, held);
  wait_divergence(0, 1500, c);
  if (c == 0) begin
    chx_log::error("no divergence from the pipeline test on a grant");
    return;
  end
  regm[0].inj_event(2);
  safe_state_watch(0, c);
  expect_fatal_cause(0, 4'b0001);
  reg_expect(0, chx_reg_model::STATUS, 32'h0400);
endtask
