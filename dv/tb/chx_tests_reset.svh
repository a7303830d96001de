// First accesses after a short reset, and a reset of a fenced slice under traffic

task run_reset(output bit found);
  found = 1;
  case (name)
    "reset_first_write": t_reset_first_write();
    "reset_first_read":  t_reset_first_read();
    "reset_after_fence": t_reset_after_fence();
    default:             found = 0;
  endcase
endtask

// rst_n low for the specified minimum of 4 cycles. We return in the first cycle after reset with
// the next request to slice k held for the cycle after its third s_req credit.
task reset_short(int k);
  gen.stop = 1;
  env.rst_count = 4;
  while (env.rst_count > 0 || !env.running) cycles(1);
  reset_at = chx_log::cycle;
  foreach (regm[j])
    if (regm[j] != null) begin
      regm[j].reset();
      regm[j].set_status(1, 0, 0);
    end
  env.fab.req_direct[k] = 1;
endtask

// The first request reached s_req in the cycle after the third credit and issued in the next
function void check_first_issue(int k, int round);
  longint unsigned arrival = env.fab.first_req_at[k];
  chx_log::info($sformatf(
                "round %0d, slice %0d: reset released in %0d, third s_req credit in %0d, request at the port in %0d, accepted in %0d",
                round,
                k,
                reset_at,
                env.fab.open_crd_at[k],
                arrival,
                env.mon.first_pass_cycle[k] - 1
                ));
  if (env.fab.open_crd_at[k] == 0 || arrival != env.fab.open_crd_at[k] + 1)
    chx_log::error($sformatf(
                   "round %0d: first request not in the cycle after the third credit", round));
  else if (env.mon.first_pass_cycle[k] != arrival + 2)
    chx_log::error($sformatf(
                   "round %0d: first request accepted in %0d, expected issue in %0d",
                   round,
                   env.mon.first_pass_cycle[k] - 1,
                   arrival + 1
                   ));
endfunction

// Memory contents once the write has passed AW, W and B
function line_data_t merged(line_data_t old, line_data_t data, bit [63:0] mask);
  line_data_t d = old;
  for (int b = 0; b < 64; b++) if (mask[b]) d[b*8+:8] = data[b*8+:8];
  return d;
endfunction

// WriteUnique of agent 8 as the first access after each reset. DBIDResp comes 8 cycles after
// acceptance and both data beats follow at once, so at 64 sets they reach the slice while the
// line-data buffer may still be sweeping. Whole-line and partial writes alternate.
task t_reset_first_write();
  cfg.wr_lat = 20;
  cfg.lat_jitter = 0;
  reset_dut();
  for (int round = 0; round < 8; round++) begin
    int k = (seed + round) % 4;
    bit full = round % 2 == 1;
    line_t x = mk(k, 40 + round, 300 + round);
    int writes;
    line_data_t old_data, want, got;
    chx_txn t;
    if (full) env.chk.full_line[x] = 1;
    reset_short(k);
    old_data = env.mem[k].peek(x);
    writes = writes_of(x);
    t = env.io[0].write_unique(x, full, 0);
    wait_txn(t, 2000);
    check_first_issue(k, round);
    for (int i = 0; i < 2000 && (writes_of(x) == writes || env.outstanding() > 0); i++) cycles(1);
    if (t.err != `CHX_ERR_OK)
      chx_log::error($sformatf(
                     "round %0d: WriteUnique of %h completed with status %0d", round, x, t.err));
    if (writes_of(x) != writes + 1)
      chx_log::error(
          $sformatf(
          "round %0d: %0d memory writes of %h, expected 1", round, writes_of(x) - writes, x));
    want = merged(old_data, t.wdata, t.wmask);
    got  = env.mem[k].peek(x);
    if (got != want)
      chx_log::error($sformatf(
                     "round %0d: %s write of %h reached memory as %h, expected %h",
                     round,
                     full ? "whole-line" : "partial",
                     x,
                     got,
                     want
                     ));
  end
endtask

// ReadShared of a line that no agent holds as the first access after each reset, with memory
// answering the AR after 2 to 40 cycles so that the R beats meet every step of the data sweep
task t_reset_first_read();
  cfg.lat_jitter = 0;
  reset_dut();
  for (int round = 0; round < 20; round++) begin
    int k = (seed + round) % 4;
    line_t x = mk(k, 20 + round, 400 + round);
    chx_txn t;
    cfg.rd_lat = 2 + 2 * round;
    reset_short(k);
    t = env.cl[0].load(x);
    wait_txn(t, 2000);
    check_first_issue(k, round);
    if (!t.done) continue;
    if (t.err != `CHX_ERR_OK)
      chx_log::error($sformatf(
                     "round %0d: CompData of %h with status %0d, memory latency %0d",
                     round,
                     x,
                     t.err,
                     cfg.rd_lat
                     ));
    else if (t.data != env.mem[k].peek(x))
      chx_log::error(
          $sformatf(
          "round %0d: CompData of %h is %h, memory holds %h", round, x, t.data, env.mem[k].peek(x)
          ));
  end
endtask

// Random traffic, a one-cycle flip of the shadow's s_req_valid that fences slice k, 3,000 cycles
// of traffic into the fenced slice, then a reset and a first access. The slice must come back
// and serve every request without an error. Four rounds, each on the next slice.
task t_reset_after_fence();
  foreach (regm[j]) if (regm[j] == null) regm[j] = new(j);
  fault_reset();
  safe_traffic();
  errors_allowed = 1;
  data_check = 0;
  for (int round = 0; round < 4; round++) begin
    int k = (seed + round) % 4;
    int count = 5 + 6 * round;
    int errors = 0;
    longint unsigned c;
    chx_txn t;
    chx_txn probes[$];

    // fence under traffic
    if (env.sb != null) env.sb.allow_fault_completions(1);
    gen.stop = 0;
    cycles(400);
    fault_expected = 1;
    arm_pipe(k, 0, 1, `CHX_PIPE_TRIG_CYCLE, count);
    wait_divergence(k, 1000, c);
    if (c == 0) begin
      chx_log::error($sformatf("round %0d: no divergence from the pipeline test", round));
      return;
    end
    env.chk.fence_slice(k);
    cycles(3000);
    foreach (env.agents[a]) errors += int'(env.agents[a].errors_seen);
    chx_log::info($sformatf(
                  "round %0d: slice %0d fenced in %0d, %0d error completions before reset",
                  round,
                  k,
                  c,
                  errors
                  ));
    if (errors == 0)
      chx_log::error($sformatf("round %0d: no traffic reached the fenced slice", round));

    // reset and first access
    reset_short(k);
    if (env.sb != null) env.sb.allow_fault_completions(0);
    fault_expected = 0;
    foreach (env.agents[a]) env.agents[a].errors_seen = 0;
    t = env.cl[round].load(mk(k, 50 + round, 500 + round));
    wait_txn(t);
    check_first_issue(k, round);
    if (t.err != `CHX_ERR_OK)
      chx_log::error(
          $sformatf("round %0d: first request after reset answered with status %0d", round, t.err));

    // the slice serves traffic again
    gen.stop = 0;
    cycles(1500);
    for (int a = 0; a < 8; a++)
    probes.push_back(env.cl[a].load(mk(k, 56 + a, 600 + 8 * round + a)));
    foreach (probes[i]) begin
      wait_txn(probes[i]);
      if (probes[i].err != `CHX_ERR_OK)
        chx_log::error($sformatf(
                       "round %0d: agent %0d read of %h after reset with status %0d",
                       round,
                       probes[i].agent,
                       probes[i].line,
                       probes[i].err
                       ));
    end
    errors = 0;
    foreach (env.agents[a]) errors += int'(env.agents[a].errors_seen);
    if (errors != 0)
      chx_log::error($sformatf("round %0d: %0d error completions after reset", round, errors));
  end
endtask
