// Directed, random and measurement tests, selected by name

class chx_tests;
  chx_env        env;
  chx_cfg        cfg;
  chx_gen        gen;
  chx_apb_driver apb;
  string         name;
  int            seed;
  bit            data_check      = 1;
  bit            fault_expected;
  bit            errors_allowed;
  bit            skip_drain;

  function new(chx_env env, string name, int seed);
    this.env = env;
    this.cfg = env.cfg;
    this.name = name;
    this.seed = seed;
    gen = new(env);
    apb = new(env.apb);
  endfunction

  // helpers

  function line_t mk(int slice, int set, int tag);
    line_t l = '0;
    l[`CHX_LINE_SLICE] = 2'(slice);
    l[`CHX_LINE_SET]   = 10'(set);
    l[`CHX_LINE_TAG]   = 22'(tag);
    return l;
  endfunction

  task cycles(int n);
    repeat (n) begin
      @(posedge env.vif[0].clk);
      if (!fault_expected && env.running)
        for (int k = 0; k < 4; k++)
        if (env.vif[k].fault) begin
          chx_log::error($sformatf("fault line of slice %0d raised", k));
          fault_expected = 1;
        end
      if (!gen.stop && env.running) gen.step();
    end
  endtask

  task reset_dut(int n = 8);
    int waited = 0;
    // a few clocks before the first reset let the start-up state settle
    if (chx_log::cycle < 4) cycles(4);
    env.rst_count = n;
    cycles(n + 2);
    // the node opens its ports after the tag-RAM sweep
    while (!ports_open()) begin
      cycles(1);
      waited++;
      if (waited > 8000) begin
        chx_log::error("no credits returned after reset");
        return;
      end
    end
  endtask

  function bit ports_open();
    for (int k = 0; k < 4; k++)
    if (env.fab.crd_req[k] == 0 && env.fab.req_link[k].size() == 0) return 0;
    return 1;
  endfunction

  task wait_txn(chx_txn t, int limit = 4000);
    int waited = 0;
    while (!t.done && waited < limit) begin
      cycles(1);
      waited++;
    end
    if (!t.done)
      chx_log::error(
          $sformatf(
          "agent %0d %s %h not done after %0d cycles", t.agent, req_name(t.op), t.line, limit));
    while (env.agents[t.agent].ack_pending(t.line)) cycles(1);
  endtask

  task drain(int limit = 20000);
    int waited = 0;
    gen.stop = 1;
    while (env.outstanding() > 0 && waited < limit && !env.hung) begin
      cycles(1);
      waited++;
    end
    if (env.outstanding() > 0) begin
      if (!env.hung) begin
        chx_log::error($sformatf(
                       "%0d items still outstanding after %0d cycles", env.outstanding(), limit));
        env.dump_outstanding();
      end
    end
    cycles(4);
    // A read-queue entry can end some cycles after its CompAck when several arrive together
    for (int i = 0; i < 64 && env.sb != null && env.sb.open_items() > 0; i++) cycles(1);
  endtask

  function int count_snoops(int op, line_t line, int tgt = -1, longint unsigned since = 0);
    int n = 0;
    foreach (env.fab.port_log[i]) begin
      port_event_t e = env.fab.port_log[i];
      snp_flit_t   s;
      if (e.chan != CH_SNP || e.cycle < since) continue;
      s = snp_unpack(e.bits[`CHX_SNP_W-1:0]);
      if (s.addr == line && (op < 0 || s.opcode == 3'(op)) && (tgt < 0 || s.tgtvec[tgt])) n++;
    end
    return n;
  endfunction

  function longint unsigned snoop_cycle(int op, line_t line);
    foreach (env.fab.port_log[i]) begin
      port_event_t e = env.fab.port_log[i];
      snp_flit_t   s = snp_unpack(e.bits[`CHX_SNP_W-1:0]);
      if (e.chan == CH_SNP && s.addr == line && s.opcode == 3'(op)) return e.cycle;
    end
    return 0;
  endfunction

  function int count_dat_in(int op, int agent = -1);
    int n = 0;
    foreach (env.fab.port_log[i]) begin
      port_event_t e = env.fab.port_log[i];
      dat_flit_t   d;
      if (e.chan != CH_DAT) continue;
      d = dat_unpack(e.bits);
      if (d.opcode == 3'(op) && (agent < 0 || d.agent == 4'(agent))) n++;
    end
    return n;
  endfunction

  function int count_mrsp(int op, int agent = -1);
    int n = 0;
    foreach (env.fab.port_log[i]) begin
      port_event_t e = env.fab.port_log[i];
      rsp_flit_t   r;
      if (e.chan != CH_MRSP) continue;
      r = rsp_unpack(e.bits[`CHX_RSP_W-1:0]);
      if (r.opcode == 3'(op) && (agent < 0 || r.agent == 4'(agent))) n++;
    end
    return n;
  endfunction

  function int reads_of(line_t line);
    return env.mem[slice_of(line)].ar_log.exists(line) ?
        env.mem[slice_of(line)].ar_log[line].size() : 0;
  endfunction

  function int writes_of(line_t line);
    return env.mem[slice_of(line)].aw_log.exists(line) ?
        env.mem[slice_of(line)].aw_log[line].size() : 0;
  endfunction

  function void expect_eq(string what, longint got, longint want);
    if (got != want) chx_log::error($sformatf("%s: got %0d, expected %0d", what, got, want));
  endfunction

  function void expect_state(int agent, line_t line, int st);
    int got = env.cl[agent].state_of(line);
    if (got != st)
      chx_log::error(
          $sformatf(
          "cluster %0d line %h in %s, expected %s", agent, line, state_name(got), state_name(st)));
  endfunction

  // Run one test and print its verdict
  task run();
    chx_log::info($sformatf("test %s seed %0d", name, seed));
    cfg.log_ports = 1;
    if (name inside {"error_wrong_slice", "error_slverr", "malformed_beat", "rdq_read_error"} &&
        env.sb != null)
      env.sb.allow_fault_completions(1);
    case (name)
      "smoke": t_smoke();
      "read_miss": t_read_miss();
      "read_hit_fwd": t_read_hit_fwd();
      "read_hit_owned": t_read_hit_owned();
      "read_unique_two_phase": t_read_unique_two_phase();
      "clean_unique": t_clean_unique();
      "clean_unique_as_read_unique": t_clean_unique_as_read_unique();
      "write_back": t_write_back();
      "write_back_cancel": t_write_back_cancel();
      "evict": t_evict();
      "write_unique_full": t_write_unique_full();
      "write_unique_partial": t_write_unique_partial();
      "ordered_litmus_two_slice": t_ordered_write_litmus();
      "retry_general": t_retry(0);
      "retry_copyback": t_retry(1);
      "error_wrong_slice": t_error_wrong_slice();
      "error_slverr": t_error_slverr();
      "malformed_beat": t_malformed_beat();
      "proto_unmatched_live_beat": t_proto_unmatched_live_beat();
      "proto_snoop_answer_wrong_agent": t_proto_snoop_answer_wrong_agent();
      "proto_snoop_bad_state": t_proto_snoop_bad_state();
      "malformed_writeunique_dirty": t_malformed_writeunique_dirty();
      "chain_link_end": t_chain_link_end();
      "litmus_mp_two_phase": t_litmus_mp_two_phase();
      "wb_then_wu_ooo": t_wb_then_wu_ooo();
      "latency_constant":
      t_latency_constant($test$plusargs("arready_low"), $test$plusargs("snp_full"));
      "latency_arready_low": t_latency_constant(1, 0);
      "latency_snp_full": t_latency_constant(0, 1);
      "rready_credit_hold": t_rready_credit_hold();
      "divergence_fence": t_divergence_fence();
      "reset_x_no_false_divergence": t_reset_x();
      "deferred_write_read2": t_deferred_write_read2();
      "reset_mid_traffic": t_reset_mid_traffic();
      "random_mix": t_random_mix(0);
      "random_init": t_random_mix(1);
      "axi_aw_waits_w": t_axi_aw_waits_w();
      "throughput_ref": t_throughput(2, 0, 0);
      "throughput_link2": t_throughput(2, 0, 0);
      "throughput_link3": t_throughput(3, 0, 0);
      "throughput_allread": t_throughput(2, 1, 0);
      "throughput_owned": t_throughput(2, 0, 1);
      "ordered_cross_deadlock": t_ordered_cross_deadlock();
      "evict_retry_refetch": t_evict_retry_refetch();
      "snoop_starvation": t_snoop_starvation();
      "backinv_writeback_race": t_backinv_writeback_race();
      "divergence_at_grant": t_divergence_at_grant();
      "rebuild_buffer_full": t_rebuild_buffer_full();
      "rebuild_clean_unique": t_rebuild_clean_unique();
      "rebuild_copyback_reserve": t_rebuild_copyback_reserve();
      "rebuild_snoop_traffic": t_rebuild_snoop_traffic();
      "rebuild_queue": t_rebuild_queue();
      "rebuild_grant_hold": t_rebuild_grant_hold();
      "rebuild_fault_hold": t_rebuild_fault_hold();
      "fault_safe_random", "fault_rdq_random", "fault_safe_force", "divergence_at_grant_hit", "inj_array_single_write", "inj_array_single_read", "inj_array_double_write", "inj_array_double_read", "inj_cmp_record", "inj_cmp_fence", "inj_pipe_main_cycle", "inj_pipe_shadow_cycle", "inj_pipe_main_event", "inj_pipe_shadow_event", "fault_portbuf_parity", "fault_cfg_parity", "fault_reset_safe_state", "fault_retries_owed", "wbq_safe_state_queued":
      t_fault(name);
      "regs_reset_values", "regs_write_strobe", "regs_pslverr", "regs_logs_counters", "regs_irq", "regs_counter_saturation", "regs_cfg_parity", "regs_first_cycle_after_reset":
      t_regs(name);
      default: begin
        bit found;
        run_excl_ecc(found);
        if (!found) run_rdq(found);
        if (!found) run_cov(found);
        if (!found) run_wbq(found);
        if (!found) run_data(found);
        if (!found) run_reset(found);
        if (!found) run_fair(found);
        if (!found) chx_log::error($sformatf("unknown test %s", name));
      end
    endcase
    if (!env.hung && !skip_drain) drain();
    if (data_check && !env.hung && !skip_drain) env.final_check();
    env.report_agents();
    if (!errors_allowed)
      foreach (env.agents[a])
        if (env.agents[a].errors_seen > 0)
          chx_log::error($sformatf(
                         "agent %0d got %0d error completions", a, env.agents[a].errors_seen));
    env.mon.report_latency();
    if (chx_log::errors == 0) $display("PASS %s", name);
    else $display("FAIL %s (%0d errors)", name, chx_log::errors);
  endtask

  `include "chx_tests_directed.svh"
  `include "chx_tests_system.svh"
  `include "chx_tests_fault.svh"
  `include "chx_tests_regs.svh"
  `include "chx_tests_excl.svh"
  `include "chx_tests_ecc.svh"
  `include "chx_tests_proto.svh"
  `include "chx_tests_rdq.svh"
  `include "chx_tests_cov.svh"
  `include "chx_tests_wbq.svh"
  `include "chx_tests_data.svh"
  `include "chx_tests_reset.svh"
  `include "chx_tests_fair.svh"
  `include "chx_tests_grant_rebuild.svh"
endclass
