// Safe state and fault injection tests

chx_reg_model regm[4];
longint unsigned reset_at;
int worst_termination;
int worst_retried;
int open_at_fault;
int retried_at_fault;
int cut_finished;
bit orphan_w_ok;

task t_fault(string test);
  // In these tests the scoreboard judges every slice up to its fence, and nothing but the
  // fault manager sends an error completion
  bit model_judged = test inside {"fault_safe_random", "fault_rdq_random", "fault_portbuf_parity"} ||
                       $test$plusargs(
      "judge_model"
  );
  foreach (regm[k]) if (regm[k] == null) regm[k] = new(k);
  if (env.sb != null) env.sb.allow_fault_completions(!model_judged);
  worst_termination = -1;
  worst_retried = -1;
  open_at_fault = 0;
  retried_at_fault = 0;
  case (test)
    "fault_safe_random":       t_fault_safe_random();
    "fault_rdq_random":        t_fault_rdq_random();
    "divergence_at_grant_hit": t_divergence_at_grant_hit();
    "fault_retries_owed":      t_fault_retries_owed();
    "fault_safe_force":        t_fault_safe_force();
    "inj_array_single_write":  t_inj_array(0, `CHX_INJ_ARRAY_WRITE);
    "inj_array_single_read":   t_inj_array(0, `CHX_INJ_ARRAY_READ);
    "inj_array_double_write":  t_inj_array(1, `CHX_INJ_ARRAY_WRITE);
    "inj_array_double_read":   t_inj_array(1, `CHX_INJ_ARRAY_READ);
    "inj_cmp_record":          t_inj_cmp(0);
    "inj_cmp_fence":           t_inj_cmp(1);
    "inj_pipe_main_cycle":     t_inj_pipe(0, `CHX_PIPE_TRIG_CYCLE);
    "inj_pipe_shadow_cycle":   t_inj_pipe(1, `CHX_PIPE_TRIG_CYCLE);
    "inj_pipe_main_event":     t_inj_pipe(0, `CHX_PIPE_TRIG_ACC);
    "inj_pipe_shadow_event":   t_inj_pipe(1, `CHX_PIPE_TRIG_SNOOP);
    "fault_portbuf_parity":    t_fault_portbuf_parity();
    "fault_cfg_parity":        t_fault_cfg_parity();
    "fault_reset_safe_state":  t_fault_reset_safe_state();
    "wbq_safe_state_queued":   t_wbq_safe_state_queued();
    default:                   chx_log::error($sformatf("unknown fault test %s", test));
  endcase
  if (model_judged) model_verdict();
  if (worst_termination >= 0)
    $display(
        "TERMINATION %s %0d bound=%0d open_at_c=%0d retried_at_c=%0d retried_worst=%0d",
        test,
        worst_termination,
        termination_bound(),
        open_at_fault,
        retried_at_fault,
        worst_retried
    );
endtask

// helpers

// The directory model's reports on every slice up to its fence
task model_verdict();
  int n;
  if (env.sb == null) begin
    chx_log::error("no scoreboard to judge the directory model");
    return;
  end
  drain();
  n = env.sb.final_check();
  if (n != 0) chx_log::error($sformatf("scoreboard reports %0d mismatches", n));
endtask

task fault_reset();
  reset_dut();
  reset_at = chx_log::cycle;
  foreach (regm[k]) begin
    regm[k].reset();
    regm[k].set_status(1, 0, 0);
  end
endtask

// Reset with the first access each port allows. The APB setup phase is the first cycle after
// reset, and the cluster's request reaches s_req in the cycle after the third s_req credit, so
// it must issue in the next cycle and be accepted as at an idle slice.
task reset_first_access(int k, bit write, int offset, bit [31:0] wdata, int agent, line_t line,
                        output bit [31:0] rdata, output chx_txn t);
  bit err, apb_done;
  bit stopped = gen.stop;
  bit [31:0] value;
  longint unsigned arrival;
  gen.stop = 1;
  apb_done = 0;
  fork
    begin
      apb.transfer_after_reset(write, chx_apb_driver::addr_of(k, offset), wdata, value, err);
      apb_done = 1;
    end
  join_none
  env.rst_count = 6;
  while (env.rst_count > 0 || !env.running) cycles(1);
  reset_at = chx_log::cycle;
  env.mem[k].fence_at = 0;
  foreach (regm[j]) regm[j].reset();
  env.fab.req_direct[k] = 1;
  t = env.cl[agent].load(line);

  while (!apb_done) cycles(1);
  rdata = value;
  chx_log::info($sformatf(
                "reset released in %0d, APB %s of %h completed after %0d wait states",
                reset_at,
                write ? "write" : "read",
                offset,
                apb.waited
                ));
  if (err) chx_log::error("APB transfer in the first cycle after reset answered with PSLVERR");
  // the sweep lasts one cycle per set, and at least the 128 rows of the line-data buffer
  if (apb.waited < ((`CHX_NUM_SETS > 128) ? `CHX_NUM_SETS : 128))
    chx_log::error("APB transfer after reset completed before the sweep");
  if (write) void'(regm[k].write(offset, wdata, 4'hf));
  foreach (regm[j]) regm[j].set_status(1, 0, 0);

  wait_txn(t);
  arrival = env.fab.first_req_at[k];
  chx_log::info($sformatf(
                "slice %0d: first s_req credit in %0d, third in %0d, request at the port in %0d, accepted in %0d",
                k,
                env.fab.first_crd_at[k],
                env.fab.open_crd_at[k],
                arrival,
                env.mon.first_pass_cycle[k] - 1
                ));
  if (env.fab.open_crd_at[k] == 0 || arrival != env.fab.open_crd_at[k] + 1)
    chx_log::error("first request not in the cycle after the third s_req credit");
  if (env.mon.first_pass_cycle[k] != arrival + 2)
    chx_log::error($sformatf(
                   "first request after reset accepted in %0d, expected issue in %0d",
                   env.mon.first_pass_cycle[k] - 1,
                   arrival + 1
                   ));
  if (t.err != 0) chx_log::error("first request after reset answered with an error");
  gen.stop = stopped;
endtask

task reg_write(int k, int offset, bit [31:0] data, bit [3:0] strb = 4'hf);
  apb.write_reg(k, offset, data, strb);
  void'(regm[k].write(offset, data, strb));
endtask

task reg_expect(int k, int offset, bit [31:0] mask = 32'hffffffff);
  bit [31:0] got;
  apb.read_reg(k, offset, got);
  if ((got & mask) != (regm[k].read(offset) & mask))
    chx_log::error($sformatf(
                   "slice %0d %s reads %h, expected %h (mask %h)",
                   k,
                   chx_reg_model::desc[offset&'hffc].name,
                   got,
                   regm[k].read(
                       offset
                   ),
                   mask
                   ));
endtask

task arm_pipe(int k, int bit_index, bit shadow, int trigger, int count);
  reg_write(k, chx_reg_model::INJ_PIPE, {16'(count), shadow, 1'b0, 2'(trigger), 2'b0, 10'(bit_index)
            });
  reg_write(k, chx_reg_model::INJ_ARM, 32'h4);
endtask

task arm_cmp(int k, int group, bit fence);
  reg_write(k, chx_reg_model::INJ_CMP, {27'h0, fence, 4'(group)});
  reg_write(k, chx_reg_model::INJ_ARM, 32'h2);
endtask

task arm_array(int k, int set, int way, int bit0, int bit1, bit two_bits, int target);
  reg_write(k, chx_reg_model::INJ_ARRAY_SET, 32'(set));
  reg_write(k, chx_reg_model::INJ_ARRAY, {
            10'h0, 6'(bit1), 2'b0, 6'(bit0), 4'(way), 1'b0, two_bits, 2'(target)});
  reg_write(k, chx_reg_model::INJ_ARM, 32'h1);
endtask

// What keeps slice k open, for a termination above the bound
function string open_summary(int k);
  string items = "";
  int acks = 0;
  foreach (env.agents[a]) begin
    foreach (env.agents[a].txns[id])
    if (env.agents[a].txns[id].slice == k && txn_open(a, env.agents[a].txns[id])) begin
      string item;
      item = $sformatf(
          " agent %0d %s txn %0d from cycle %0d",
          a,
          req_name(
              env.agents[a].txns[id].op
          ),
          id,
          env.agents[a].txns[id].start_cycle
      );
      if (env.agents[a].txns[id].retried) item = {item, " retried"};
      items = {items, item};
    end
    foreach (env.agents[a].ack_q[i]) if (env.agents[a].ack_q[i].slice == k) acks++;
  end
  return $sformatf(
      "CompAcks %0d, to send %0d, memory %0d, write bursts %0d,%s",
      acks,
      env.fab.req_q[k].size() + env.fab.resend_q[k].size() + env.fab.rsp_q[k].size() +
                     env.fab.dat_q[k].size(),
      env.mem[k].pending(),
      env.mem[k].open_bursts(),
      items
  );
endfunction

// A transaction is open from its first send to its final response. An ordered write that an
// I/O agent has not sent yet, or one that Comp FAULT has ended but that the agent keeps in its
// ordering queue behind writes to other slices, is not open at this slice.
function bit txn_open(int a, chx_txn t);
  if (t.got_comp && t.err == `CHX_ERR_FAULT) return 0;
  if (a >= 8) foreach (env.io[a-8].wait_dbid[i]) if (env.io[a-8].wait_dbid[i] == t) return 0;
  return 1;
endfunction

// Flits still to be sent count as open, so an agent left without a credit shows up here
function int slice_open(int k);
  int n = 0;
  foreach (env.agents[a]) begin
    foreach (env.agents[a].txns[id])
    if (env.agents[a].txns[id].slice == k && txn_open(a, env.agents[a].txns[id])) n++;
    foreach (env.agents[a].ack_q[i]) if (env.agents[a].ack_q[i].slice == k) n++;
  end
  n += env.fab.req_q[k].size() + env.fab.resend_q[k].size() + env.fab.rsp_q[k].size() + env.fab.dat_q[k].size();
  return n + env.mem[k].pending() + (orphan_w_ok ? 0 : env.mem[k].open_bursts());
endfunction

// Bound on one answer of the memory model: latency, jitter and 32 reads queued on R
function int memory_bound();
  int lat = cfg.rd_lat > cfg.wr_lat ? cfg.rd_lat : cfg.wr_lat;
  return lat + cfg.lat_jitter + 2 * `CHX_AXI_RD_IDS;
endfunction

// Cycles after c by which every transaction of the slice must have ended, as the agents see it
function int termination_bound();
  return 64 + memory_bound() + 2 * cfg.link_lat + cfg.snp_delay_max + cfg.ack_delay_max;
endfunction

// Wait for the first divergent cycle of slice k
task wait_divergence(int k, int limit, output longint unsigned c);
  c = 0;
  for (int i = 0; i < limit && c == 0; i++) begin
    cycles(1);
    if (env.obs[k].divergence) c = chx_log::cycle;
    else if (env.vif[k].fault)
      chx_log::error($sformatf("slice %0d fault line high before any divergence", k));
  end
  if (c != 0) env.mem[k].fence_at = c;
endtask

// A rule broken in many cycles is reported at its first cycle only
bit reported[string];

function void once(string msg);
  string kind = msg.substr(0, 24);
  if (reported.exists(kind)) return;
  reported[kind] = 1;
  chx_log::error(msg);
endfunction

// Ports of slice k from cycle c+1 on, until every transaction of the slice has ended
task safe_state_watch(int k, longint unsigned c, int gen_cycles = 40);
  longint unsigned now, fault_at = 0, dat_first = 0, last_open = 0;
  int bound = termination_bound();
  int term;
  bit first_beat_pending;
  dat_flit_t first_beat;
  chx_txn at_fault[$];
  string last_items;
  bit cut[int];
  reported.delete();
  env.chk.fence_slice(k);

  // A watch that starts after c+1, behind wait_fault and a hook release, takes the rise of the
  // fault line from the row watch, because its own first sample is not the rise.
  if (rows_watched && env.vif[k].fault === 1'b1 && fault_rise[k] >= c) fault_at = fault_rise[k];

  // CompData whose beat 0 left by cycle c and whose beat 1 the fence cut
  foreach (env.fab.port_log[i]) begin
    port_event_t e = env.fab.port_log[i];
    dat_flit_t   d;
    if (e.slice != k || e.chan != CH_MDAT || e.cycle < reset_at || e.cycle > c) continue;
    d = dat_unpack(e.bits);
    if (d.beat) cut.delete(int'(d.agent) * 256 + int'(d.txnid));
    else cut[int'(d.agent)*256+int'(d.txnid)] = 1;
  end

  // transactions open at c, retried ones included
  foreach (env.agents[a])
    foreach (env.agents[a].txns[id])
      if (env.agents[a].txns[id].slice == k && txn_open(a, env.agents[a].txns[id])) begin
        at_fault.push_back(env.agents[a].txns[id]);
        open_at_fault++;
        if (env.agents[a].txns[id].retried) retried_at_fault++;
      end
  while (1) begin
    cycles(1);
    now = chx_log::cycle;
    if (now > c + gen_cycles) gen.stop = 1;
    if (fault_at == 0 && env.vif[k].fault) fault_at = now;
    if (now == c + 1) begin
      if (!env.vif[k].fault) once($sformatf("slice %0d fault low in c+1 (c %0d)", k, c));
      if (env.vif[k].m_snp_valid || env.vif[k].m_rsp_valid || env.vif[k].m_dat_valid || env.vif[k].s_req_crd ||
            env.vif[k].s_rsp_crd != 0 || env.vif[k].s_dat_crd || env.vif[k].rready || env.vif[k].bready)
        once($sformatf("slice %0d output active in c+1 (cycle %0d)", k, now));
    end
    if (now > c + 1 && !env.vif[k].fault)
      once($sformatf("slice %0d fault dropped in cycle %0d", k, now));
    if (now >= c + 2 && !(env.vif[k].rready && env.vif[k].bready))
      once($sformatf("slice %0d RREADY or BREADY low in cycle %0d of the safe state", k, now));
    if (env.vif[k].m_snp_valid)
      once($sformatf("slice %0d snoop in the safe state, cycle %0d", k, now));
    if (env.vif[k].m_rsp_valid) begin
      rsp_flit_t r = rsp_unpack(env.vif[k].m_rsp_flit);
      if (!(r.opcode == `CHX_RSP_PCRD_GRANT ||
              (r.opcode == `CHX_RSP_COMP && r.err == `CHX_ERR_FAULT && r.state == `CHX_ST_I)))
        once($sformatf(
             "slice %0d sent %s status %0d state %0d in the safe state, cycle %0d",
             k,
             rsp_name(
                 r.opcode
             ),
             r.err,
             r.state,
             now
             ));
    end
    if (first_beat_pending && !env.vif[k].m_dat_valid)
      once($sformatf("slice %0d error CompData beat 1 not in the cycle after beat 0 (%0d)", k, now
           ));
    if (env.vif[k].m_dat_valid) begin
      dat_flit_t d = dat_unpack(env.vif[k].m_dat_flit);
      if (d.opcode != `CHX_DAT_COMP_DATA || d.err != `CHX_ERR_FAULT || d.state != `CHX_ST_I || d.be != '1 ||
            d.data != 0)
        once($sformatf(
             "slice %0d m_dat in the safe state is not an error CompData (cycle %0d)", k, now));
      if (first_beat_pending) begin
        if (d.beat != 1 || d.agent != first_beat.agent || d.txnid != first_beat.txnid)
          once($sformatf("slice %0d error CompData beats do not pair (cycle %0d)", k, now));
        first_beat_pending = 0;
      end else if (d.beat && cut.exists(int'(d.agent) * 256 + int'(d.txnid))) begin
        cut.delete(int'(d.agent) * 256 + int'(d.txnid));
        cut_finished++;
      end else if (d.beat != 0)
        once($sformatf("slice %0d error CompData starts with beat 1 (%0d)", k, now));
      else begin
        first_beat_pending = 1;
        first_beat = d;
      end
    end
    for (int j = 0; j < 4; j++)
    if (j != k && env.vif[j].fault)
      once($sformatf("slice %0d fault while slice %0d is fenced", j, k));
    if (slice_open(k) > 0) begin
      last_open  = now;
      last_items = open_summary(k);
    end
    if (gen.stop && slice_open(k) == 0 && now > c + 8) break;
    if (now > c + bound + 2000) break;
  end
  if (fault_at == 0 || fault_at > c + 2)
    chx_log::error($sformatf(
                   "slice %0d fault line in cycle %0d after divergence in %0d", k, fault_at, c));
  term = int'(last_open + 1 - c);
  if (slice_open(k) > 0) begin
    chx_log::error(
        $sformatf(
        "slice %0d has %0d open items %0d cycles after the fault", k, slice_open(k), now - c));
    env.dump_outstanding();
    term = int'(now - c);
  end
  chx_log::info($sformatf(
                "slice %0d: divergence %0d, fault %0d, last transaction ended %0d cycles later (bound %0d)",
                k,
                c,
                fault_at,
                term,
                bound
                ));
  if (term > bound)
    chx_log::error(
        $sformatf(
        "slice %0d termination %0d cycles, bound %0d, open last: %s", k, term, bound, last_items));
  if (term > worst_termination) worst_termination = term;

  // requests retried before c end only after their grant, resend and error completion
  foreach (cut[key])
    chx_log::error($sformatf(
                   "slice %0d CompData to agent %0d txn %0d cut after beat 0 and never finished",
                   k,
                   key / 256,
                   key % 256
                   ));
  foreach (at_fault[i])
    if (at_fault[i].retried) begin
      int end_at = at_fault[i].done ? int'(at_fault[i].end_cycle - c) : int'(now - c);
      if (!at_fault[i].done)
        chx_log::error($sformatf(
                       "slice %0d: retried request of agent %0d txn %0d never ended",
                       k,
                       at_fault[i].agent,
                       at_fault[i].txnid
                       ));
      if (end_at > worst_retried) worst_retried = end_at;
    end
  completion_audit(k, reset_at);
endtask

// Port record of slice k since its reset: one final response per request, grants for every retry
function void completion_audit(int k, longint unsigned since);
  bit open [int];
  int beats[int];
  int owed [int];
  int fwd_agent[int], fwd_txn[int];
  int unanswered = 0;
  foreach (env.fab.port_log[i]) begin
    port_event_t e = env.fab.port_log[i];
    if (e.slice != k || e.cycle < since) continue;
    case (e.chan)
      CH_REQ: begin
        req_flit_t r = req_unpack(e.bits[`CHX_REQ_W-1:0]);
        int key = int'(r.srcid) * 256 + int'(r.txnid);
        if (r.allowretry) begin
          open[key]  = 1;
          beats[key] = 0;
        end
      end
      CH_SNP: begin
        snp_flit_t s = snp_unpack(e.bits[`CHX_SNP_W-1:0]);
        if (s.opcode inside {`CHX_SNP_SHARED_FWD, `CHX_SNP_UNIQUE_FWD, `CHX_SNP_ONCE_FWD}) begin
          fwd_agent[int'(s.txnid)] = int'(s.fwdid);
          fwd_txn[int'(s.txnid)]   = int'(s.fwdtxnid);
        end
      end
      CH_RSP: begin
        rsp_flit_t r = rsp_unpack(e.bits[`CHX_RSP_W-1:0]);
        if (r.opcode == `CHX_RSP_SNP_RESP_FWDED && fwd_agent.exists(int'(r.txnid))) begin
          int key = fwd_agent[int'(r.txnid)] * 256 + fwd_txn[int'(r.txnid)];
          if (open.exists(key) && open[key]) open[key] = 0;
        end
      end
      CH_MRSP: begin
        rsp_flit_t r = rsp_unpack(e.bits[`CHX_RSP_W-1:0]);
        int key = int'(r.agent) * 256 + int'(r.txnid);
        int oc = int'(r.agent) * 4 + int'(r.pcrdtype);
        case (r.opcode)
          `CHX_RSP_RETRY_ACK: owed[oc] = owed.exists(oc) ? owed[oc] + 1 : 1;
          `CHX_RSP_PCRD_GRANT: begin
            owed[oc] = owed.exists(oc) ? owed[oc] - 1 : -1;
            if (owed[oc] < 0)
              chx_log::error($sformatf(
                             "slice %0d PCrdGrant class %0d to agent %0d not owed (cycle %0d)",
                             k,
                             r.pcrdtype,
                             r.agent,
                             e.cycle
                             ));
          end
          `CHX_RSP_COMP, `CHX_RSP_COMP_DBID_RESP: begin
            // an error completion supersedes a CompData beat that already left
            if (!open.exists(key) || !open[key])
              chx_log::error($sformatf(
                             "slice %0d %s to agent %0d txn %0d with no open request (cycle %0d)",
                             k,
                             rsp_name(
                                 r.opcode
                             ),
                             r.agent,
                             r.txnid,
                             e.cycle
                             ));
            else if (beats[key] != 0 && !(r.opcode == `CHX_RSP_COMP && r.err == `CHX_ERR_FAULT))
              chx_log::error($sformatf(
                             "slice %0d %s to agent %0d txn %0d after a CompData beat (cycle %0d)",
                             k,
                             rsp_name(
                                 r.opcode
                             ),
                             r.agent,
                             r.txnid,
                             e.cycle
                             ));
            open[key] = 0;
          end
          default: ;
        endcase
      end
      CH_MDAT: begin
        dat_flit_t d = dat_unpack(e.bits);
        int key = int'(d.agent) * 256 + int'(d.txnid);
        if (!open.exists(key) || !open[key])
          chx_log::error($sformatf(
                         "slice %0d CompData beat %0d to agent %0d txn %0d with no open request (cycle %0d)",
                         k,
                         d.beat,
                         d.agent,
                         d.txnid,
                         e.cycle
                         ));
        else if (beats[key] != int'(d.beat))
          chx_log::error($sformatf(
                         "slice %0d CompData beat %0d to agent %0d txn %0d out of order (cycle %0d)",
                         k,
                         d.beat,
                         d.agent,
                         d.txnid,
                         e.cycle
                         ));
        else if (d.beat) open[key] = 0;
        else beats[key] = 1;
      end
      default: ;
    endcase
  end
  foreach (open[key])
  if (open[key]) begin
    unanswered++;
    if (unanswered <= 5)
      chx_log::error(
          $sformatf(
          "slice %0d request of agent %0d txn %0d has no final response", k, key / 256, key % 256));
  end
  foreach (owed[oc])
  if (owed[oc] > 0)
    chx_log::error(
        $sformatf(
        "slice %0d still owes %0d PCrdGrants of class %0d to agent %0d", k, owed[oc], oc % 4, oc / 4
        ));
endfunction

task expect_fatal_cause(int k, bit [5:0] cause);
  regm[k].fatal_event(cause);
  reg_expect(k, chx_reg_model::STATUS, 32'h7);
  reg_expect(k, chx_reg_model::FAULT_CAUSE);
endtask

task safe_traffic();
  gen.make_pool(48, 4, 4);
  gen.issue_pct = 30;
  gen.max_out = 6;
  cfg.snp_delay_max = 8;
  cfg.ack_delay_max = 4;
  cfg.lat_jitter = 40;
  cfg.rd_lat = 80;
  cfg.wr_lat = 80;
  cfg.ready_pct = 80;
endtask

function void allow_faults();
  fault_expected = 1;
  data_check = 0;
  errors_allowed = 1;
endfunction

// Divergence at a random cycle under random traffic, once in every slice
task t_fault_safe_random();
  int order[4] = '{0, 1, 2, 3};
  order.shuffle();
  allow_faults();
  safe_traffic();
  foreach (order[i]) begin
    int k = order[i];
    longint unsigned c;
    int kind = $urandom_range(3);
    fault_reset();
    gen.stop = 0;
    cycles(200 + $urandom_range(800));
    // pipeline flips of either copy, or a fencing comparator test
    if (kind == 3) arm_cmp(k, $urandom_range(11), 1);
    else arm_pipe(k, kind == 2 ? 1 : 0, kind != 0, `CHX_PIPE_TRIG_CYCLE, $urandom_range(300));
    wait_divergence(k, 1000, c);
    chx_log::info($sformatf(
                  "round %0d: slice %0d, %s, divergence in %0d",
                  i,
                  k,
                  kind == 3 ? "comparator test" : kind == 0 ? "main s_req_valid" :
                              kind == 1 ? "shadow s_req_valid" : "shadow s_rsp lane 0 valid",
                  c
                  ));
    if (c == 0) begin
      chx_log::error($sformatf("slice %0d: no divergence within 1000 cycles of the injection", k));
      continue;
    end
    if (kind == 3) regm[k].inj_event(1);
    else regm[k].inj_event(2);
    safe_state_watch(k, c);
    expect_fatal_cause(k, 4'b0001);
    reg_expect(k, chx_reg_model::STATUS, kind == 3 ? 32'h200 : 32'h400);
    gen.stop = 1;
    drain(4000);
  end
  fault_reset();
  env.mem[0].fence_at = 0;
endtask

// Design review row 18. Divergence at a random cycle under read-heavy traffic on many lines, so
// that reads sit in the read queue before and after their CompData when the slice is fenced
task t_fault_rdq_random();
  int order[4] = '{0, 1, 2, 3};
  order.shuffle();
  allow_faults();
  gen.make_pool(256, 32, 4);
  gen.issue_pct = 30;
  gen.max_out = 6;
  gen.load_w = 70;
  gen.store_w = 20;
  gen.evict_w = 10;
  gen.io_read_w = 80;
  gen.io_part_w = 15;
  gen.io_full_w = 5;
  cfg.snp_delay_max = 8;
  cfg.ack_delay_min = 2;
  cfg.ack_delay_max = 12;
  cfg.rd_lat = 120;
  cfg.wr_lat = 120;
  cfg.ready_pct = 90;
  foreach (order[i]) begin
    int k = order[i];
    longint unsigned c;
    int kind = $urandom_range(3);
    int queued;
    fault_reset();
    gen.stop = 0;
    cycles(300 + $urandom_range(900));
    if (kind == 3) arm_cmp(k, $urandom_range(11), 1);
    else arm_pipe(k, kind == 2 ? 1 : 0, kind != 0, `CHX_PIPE_TRIG_CYCLE, $urandom_range(300));
    wait_divergence(k, 1000, c);
    queued = int'(env.obs[k].rdq_count);
    chx_log::info($sformatf(
                  "round %0d: slice %0d, divergence in %0d with %0d read-queue entries in use",
                  i,
                  k,
                  c,
                  queued
                  ));
    if (c == 0) begin
      chx_log::error($sformatf("slice %0d: no divergence within 1000 cycles of the injection", k));
      continue;
    end
    if (kind == 3) regm[k].inj_event(1);
    else regm[k].inj_event(2);
    safe_state_watch(k, c);
    expect_fatal_cause(k, 4'b0001);
    reg_expect(k, chx_reg_model::STATUS, kind == 3 ? 32'h200 : 32'h400);
    gen.stop = 1;
    drain(4000);
  end
  fault_reset();
  env.mem[0].fence_at = 0;
endtask

// Divergence from the testbench force on the shadow's s_req_valid, slice 0 only
task t_fault_safe_force();
  longint unsigned c;
  allow_faults();
  safe_traffic();
  fault_reset();
  gen.stop = 0;
  cycles(300 + $urandom_range(1500));
  env.inject_slice = 0;
  wait_divergence(0, 200, c);
  if (c == 0) begin
    chx_log::error("no divergence from the forced shadow input");
    return;
  end
  safe_state_watch(0, c);
  expect_fatal_cause(0, 4'b0001);
endtask

// A divergence in the compare cycle of a PCrdGrant. Unanswered snoops hold the 55 general
// trackers, 54 of them on cluster 0 and the last on cluster 6. Cluster 6 alone is then let
// answer, so one tracker is freed and the grant leaves with no other s_rsp traffic near it.
task grant_setup(int set_base, int tag, ref chx_txn held[$], ref chx_txn probe, ref chx_txn last);
  chx_txn t[$];
  cfg.snp_delay_max = 0;
  cfg.ack_delay_max = 0;
  for (int i = 0; i < 5; i++) t.push_back(env.cl[0].load(mk(0, set_base + i, tag)));
  t.push_back(env.cl[6].load(mk(0, set_base + 20, tag)));
  foreach (t[i]) wait_txn(t[i]);
  cycles(50);
  env.cl[0].hold_snoops = 1;
  env.cl[6].hold_snoops = 1;
  for (int i = 0; i < 5; i++) begin
    for (int a = 1; a < 8; a++) held.push_back(env.cl[a].load(mk(0, set_base + i, tag)));
    for (int a = 0; a < 4; a++)
    if (!(i == 4 && a == 3)) held.push_back(env.io[a].read_once(mk(0, set_base + i, tag)));
  end
  cycles(100);
  last = env.io[3].read_once(mk(0, set_base + 20, tag));
  cycles(60);
  probe = env.cl[1].load(mk(0, set_base + 30, tag));
  cycles(60);
  if (!probe.retried) chx_log::error("the 56th general request was not retried");
endtask

function longint unsigned grant_after(longint unsigned since);
  foreach (env.fab.port_log[i]) begin
    port_event_t e = env.fab.port_log[i];
    if (e.chan == CH_MRSP && e.slice == 0 && e.cycle >= since && rsp_unpack(
            e.bits[`CHX_RSP_W-1:0]
        ).opcode == `CHX_RSP_PCRD_GRANT)
      return e.cycle;
  end
  return 0;
endfunction

task t_divergence_at_grant_hit();
  chx_txn held[$], probe, last;
  longint unsigned grant_port, release_at, c, compare;
  int delay;
  allow_faults();

  // calibration: from cluster 6's release to the grant at m_rsp
  fault_reset();
  grant_setup(100, 3, held, probe, last);
  release_at = chx_log::cycle;
  env.cl[6].hold_snoops = 0;
  for (int i = 0; i < 100 && grant_after(release_at) == 0; i++) cycles(1);
  grant_port = grant_after(release_at);
  if (grant_port == 0) begin
    chx_log::error("no PCrdGrant after cluster 6 answered its snoop");
    return;
  end
  delay = int'(grant_port - release_at);
  chx_log::info(
      $sformatf(
      "calibration: snoop released in %0d, PCrdGrant at m_rsp in %0d", release_at, grant_port));
  env.cl[0].hold_snoops = 0;
  wait_txn(last, 2000);
  foreach (held[i]) wait_txn(held[i], 2000);
  wait_txn(probe, 2000);
  held.delete();
  drain(4000);

  // trigger on the grant: shadow s_rsp lane 0 valid inverted one cycle after the grant leaves the core
  fault_reset();
  grant_setup(100, 3, held, probe, last);
  arm_pipe(0, 1, 1, `CHX_PIPE_TRIG_GRANT, 1);
  cycles(20);
  release_at = chx_log::cycle;
  env.cl[6].hold_snoops = 0;
  wait_divergence(0, 200, c);
  compare = release_at + delay - 1;
  chx_log::info($sformatf(
                "snoop released in %0d, grant compare cycle expected %0d, divergence %0d",
                release_at,
                compare,
                c
                ));
  if (c == 0) begin
    chx_log::error("no divergence from the grant trigger");
    env.cl[0].hold_snoops = 0;
    return;
  end
  if (c != compare)
    chx_log::error($sformatf("divergence in %0d, not in the grant's compare cycle %0d", c, compare
                   ));
  else chx_log::info("divergence hit the grant's compare cycle");
  if (grant_after(c) != 0 && grant_after(c) == c + 1)
    chx_log::error($sformatf("the PCrdGrant compared in cycle %0d reached m_rsp", c));
  // the held snoops are answered, so forwarding entries can close
  env.cl[0].hold_snoops = 0;
  regm[0].inj_event(2);
  safe_state_watch(0, c);
  if (!probe.done) chx_log::error("the retried request was never answered");
  else if (probe.err != `CHX_ERR_FAULT)
    chx_log::error("the retried request was answered without error status");
  if (probe.resends == 0) chx_log::error("the retried request was answered without a resend");
  expect_fatal_cause(0, 4'b0001);
  reg_expect(0, chx_reg_model::STATUS, 32'h400);
endtask

// Divergence while retries are owed: 55 general trackers are held by unanswered snoops, so the
// general class reaches its limit of four retries out and the other requests are held. Each
// retried request ends only after a grant, a resend and an error completion.
task t_fault_retries_owed();
  chx_txn held[$], probes[$];
  longint unsigned c;
  int              owed = 0;
  allow_faults();
  fault_reset();
  cfg.snp_delay_max = 0;
  cfg.ack_delay_max = 0;
  hold_general(100, 3, held);
  for (int round = 0; round < 2; round++)
    for (int a = 1; a < 12; a++)
      probes.push_back(a < 8 ? env.cl[a].load(mk(0, 200 + round * 16 + a, 3)
                       ) : env.io[a-8].read_once(mk(0, 200 + round * 16 + a, 3)));
  cycles(150);
  foreach (probes[i]) if (probes[i].retried && !probes[i].done) owed++;
  chx_log::info($sformatf("%0d of %0d requests retried before the divergence", owed, probes.size()
                ));
  if (owed < 4) chx_log::error($sformatf("only %0d requests retried before the divergence", owed));
  // A flipped s_req_valid finds the request buffer full of held requests and may never
  // diverge, so a fencing comparator test places the divergence.
  arm_cmp(0, $urandom_range(11), 1);
  wait_divergence(0, 500, c);
  if (c == 0) begin
    chx_log::error("no divergence from the comparator test");
    return;
  end
  // the held snoops are answered, so the forwarding entries can close
  env.cl[0].hold_snoops = 0;
  regm[0].inj_event(1);
  safe_state_watch(0, c);
  foreach (probes[i])
    if (probes[i].retried && (!probes[i].done || probes[i].err != `CHX_ERR_FAULT || probes[i].resends == 0))
      chx_log::error($sformatf(
                     "retried request of agent %0d not granted, resent and answered with an error",
                     probes[i].agent
                     ));
  expect_fatal_cause(0, 4'b0001);
endtask

// Array injection: single flips are corrected and counted, double flips are uncorrectable
task t_inj_array(bit two_bits, int target);
  int k = seed % 4;
  int set = 40 + $urandom_range(40);
  int way = $urandom_range(15);
  int bit0 = two_bits ? $urandom_range(41) : 35 + $urandom_range(6);
  int bit1 = (bit0 + 1 + $urandom_range(40)) % 42;
  bit [31:0] ce, ue, status;
  chx_txn t[$];
  fault_reset();
  reg_write(k, chx_reg_model::IRQ_ENABLE, 32'h1f);

  // three lines of the set are held before the injection
  for (int a = 0; a < 3; a++) t.push_back(env.cl[a].load(mk(k, set, 300 + a)));
  foreach (t[i]) wait_txn(t[i]);
  t.delete();
  cycles(40);
  arm_array(k, set, way, bit0, bit1, two_bits, target);
  cycles(10);
  chx_log::info($sformatf(
                "slice %0d set %0d way %0d bits %0d%s, target %s",
                k,
                set,
                way,
                bit0,
                two_bits ? $sformatf(
                    " and %0d", bit1
                ) : "",
                target == `CHX_INJ_ARRAY_WRITE ? "write" : "read"
                ));

  // a write target needs a row write first, then a read
  if (target == `CHX_INJ_ARRAY_WRITE) begin
    t.push_back(env.cl[4].load(mk(k, set, 310)));
    foreach (t[i]) wait_txn(t[i]);
    t.delete();
    cycles(20);
  end
  t.push_back(env.cl[5].load(mk(k, set, 300)));
  foreach (t[i]) wait_txn(t[i]);
  t.delete();
  cycles(20);
  // later passes see a good row
  t.push_back(env.cl[6].store(mk(k, set, 301)));
  t.push_back(env.cl[7].load(mk(k, set, 302)));
  foreach (t[i]) wait_txn(t[i]);
  cycles(40);

  regm[k].inj_event(0);
  apb.read_reg(k, chx_reg_model::CE_LOG, ce);
  apb.read_reg(k, chx_reg_model::UE_LOG, ue);
  if (!two_bits) begin
    regm[k].ecc_event(0, set, way, 1 << (bit0 - 35), 0);
    reg_expect(k, chx_reg_model::CE_COUNT);
    reg_expect(k, chx_reg_model::CE_LOG);
    reg_expect(k, chx_reg_model::UE_COUNT);
    reg_expect(k, chx_reg_model::UE_LOG);
  end else begin
    int weight = $countones(ue[14:8]);
    regm[k].ecc_event(1, set, way, ue[14:8], 0);
    reg_expect(k, chx_reg_model::UE_COUNT);
    reg_expect(k, chx_reg_model::UE_LOG);
    reg_expect(k, chx_reg_model::CE_COUNT);
    reg_expect(k, chx_reg_model::CE_LOG);
    if (weight == 0 || weight % 2 != 0)
      chx_log::error($sformatf("two_bits-error syndrome %h has odd or zero weight", ue[14:8]));
    // quarantine, where built, holds the set
    apb.read_reg(k, chx_reg_model::STATUS, status);
    chx_log::info($sformatf("quarantine entries in use: %0d", status[6:4]));
    for (int n = 0; n < 4; n++) begin
      bit [31:0] q;
      apb.read_reg(k, chx_reg_model::QUAR_ENTRY0 + 4 * n, q);
      if (q[0] && q[25:16] != 10'(set))
        chx_log::error($sformatf(
                       "quarantine entry %0d holds set %0d, expected %0d", n, q[25:16], set));
    end
  end
  reg_expect(k, chx_reg_model::STATUS, 32'h0f07);
  reg_expect(k, chx_reg_model::IRQ_STATUS);
  if (env.vif[k].irq != regm[k].irq())
    chx_log::error($sformatf("slice %0d irq %0d, expected %0d", k, env.vif[k].irq, regm[k].irq()));
  if (env.vif[k].fault) chx_log::error($sformatf("slice %0d fault after an array injection", k));
  // more traffic on the set, data checked at the end
  gen.make_pool(32, 2, 0);
  gen.issue_pct = 20;
  cycles(1500);
endtask

// Comparator test: recorded only, or fencing the slice
task t_inj_cmp(bit fence);
  int k = seed % 4;
  int group = $urandom_range(11);
  longint unsigned c;
  fault_reset();
  reg_write(k, chx_reg_model::IRQ_ENABLE, 32'h10);
  safe_traffic();
  gen.stop = 0;
  cycles(300);
  if (fence) allow_faults();
  arm_cmp(k, group, fence);
  chx_log::info($sformatf("comparator test on slice %0d group %0d fence %0d", k, group, fence));
  if (!fence) begin
    for (int i = 0; i < 2000; i++) begin
      cycles(1);
      if (env.obs[k].divergence)
        chx_log::error($sformatf(
                       "divergence from a recording comparator test (cycle %0d)", chx_log::cycle));
    end
    regm[k].inj_event(1);
    regm[k].inj_event(3);
    reg_expect(k, chx_reg_model::STATUS, 32'h0f07);
    reg_expect(k, chx_reg_model::IRQ_STATUS);
    reg_expect(k, chx_reg_model::FAULT_CAUSE);
    if (!env.vif[k].irq) chx_log::error("no interrupt for the comparator test");
    reg_write(k, chx_reg_model::IRQ_STATUS, 32'h10);
    cycles(2);
    if (env.vif[k].irq) chx_log::error("interrupt still high after its status bit was cleared");
    cycles(1000);
    return;
  end
  wait_divergence(k, 3000, c);
  if (c == 0) begin
    chx_log::error("no divergence from a fencing comparator test");
    return;
  end
  regm[k].inj_event(1);
  regm[k].inj_event(3);
  safe_state_watch(k, c);
  expect_fatal_cause(k, 4'b0001);
  reg_expect(k, chx_reg_model::STATUS, 32'h0200);
endtask

// Pipeline test on either copy, at a cycle count or on an event
task t_inj_pipe(bit shadow, int trigger);
  int k = seed % 4;
  int count = trigger == `CHX_PIPE_TRIG_CYCLE ? 50 + $urandom_range(400) : $urandom_range(3);
  longint unsigned c;
  fault_reset();
  safe_traffic();
  gen.stop = 0;
  cycles(300);
  allow_faults();
  arm_pipe(k, 0, shadow, trigger, count);
  chx_log::info($sformatf(
                "pipeline test on slice %0d, %s copy, trigger %0d, count %0d",
                k,
                shadow ? "shadow" : "main",
                trigger,
                count
                ));
  wait_divergence(k, 1500, c);
  if (c == 0) begin
    chx_log::error("no divergence from the pipeline test");
    return;
  end
  regm[k].inj_event(2);
  safe_state_watch(k, c);
  expect_fatal_cause(k, 4'b0001);
  reg_expect(k, chx_reg_model::STATUS, 32'h0400);
endtask

// Apply a test hook of the specification. The hook takes effect at the next falling edge, so
// it is in effect from the cycle after this one, which is returned as c.
task hook_at(int k, string name, bit [31:0] value, output longint unsigned c);
  // an APB transfer returns at a falling edge, so start from a rising one
  cycles(1);
  c = chx_log::cycle + 1;
  chx_hook::request(name, k, 0, value);
  cycles(1);
endtask

// A fatal error from a hook under traffic: the safe state from c, then the cause in FAULT_CAUSE
task hook_fatal_round(int k, string name, bit [31:0] value, bit [5:0] cause);
  longint unsigned c;
  hook_at(k, name, value, c);
  env.mem[k].fence_at = c;
  chx_log::info($sformatf("slice %0d: %s in effect from cycle %0d", k, name, c));
  // a held valid must still complete, so the ready comes back a few cycles into the safe state
  fork
    begin
      repeat (4) @(posedge env.vif[k].clk);
      env.mem[k].hold_ar = 0;
      env.mem[k].hold_aw = 0;
      env.mem[k].hold_w  = 0;
    end
  join_none
  safe_state_watch(k, c);
  if (chx_hook::applied != c)
    chx_log::error($sformatf("hook %s applied in %0d, not %0d", name, chx_hook::applied, c));
  expect_fatal_cause(k, cause);
endtask

// Wait until a valid of the chosen AXI channel is held at the port by its low ready. A valid
// seen with its ready still high may be taken in that cycle and leave the buffer empty, so
// only a valid with its ready low counts.
task hold_axi_valid(int k, int channel);
  int waited = 0;
  string what = channel == 0 ? "AR" : channel == 1 ? "AW" : "W";
  case (channel)
    0: env.mem[k].hold_ar = 1;
    1: env.mem[k].hold_aw = 1;
    default: env.mem[k].hold_w = 1;
  endcase
  while (waited < 3000 && !axi_valid_held(
      k, channel
  )) begin
    cycles(1);
    waited++;
  end
  if (waited >= 3000)
    chx_log::error($sformatf("slice %0d: no %s valid to hold within 3000 cycles", k, what));
  cycles(1 + $urandom_range(3));
  if (!axi_valid_held(k, channel))
    chx_log::error($sformatf("slice %0d: %s valid not held when the hook is applied", k, what));
endtask

function bit axi_valid_held(int k, int channel);
  case (channel)
    0: return env.vif[k].arvalid && !env.vif[k].arready;
    1: return env.vif[k].awvalid && !env.vif[k].awready;
    default: return env.vif[k].wvalid && !env.vif[k].wready;
  endcase
endfunction

// Parity and pointer hooks of the AR, AW and W port buffers, each from reset under traffic.
// Parity is forced while the buffer holds an entry, the pointer copy at any time.
task t_fault_portbuf_parity();
  string names[6] = '{
      "ar_parity",
      "aw_parity",
      "w_parity",
      "ar_pointer",
      "aw_pointer",
      "w_pointer"
  };
  int order[6] = '{0, 1, 2, 3, 4, 5};
  int k = seed % 4;
  int channel;
  string name;
  order.shuffle();
  allow_faults();
  // No loop-local variables here: with them Verilator aborted in free() after the first round
  foreach (order[i]) begin
    channel = order[i] % 3;
    name = names[order[i]];
    fault_reset();
    safe_traffic();
    gen.stop = 0;
    cycles(300 + $urandom_range(300));
    if (order[i] < 3) hold_axi_valid(k, channel);
    // W beats that ran ahead of an AW are left at the memory once the AW buffer stops
    orphan_w_ok = channel == 1;
    hook_fatal_round(k, name, 0, 4'b0010);
    orphan_w_ok = 0;
    gen.stop = 1;
  end
  fault_reset();
endtask

// Configuration parity under traffic: a stored field bit, a parity bit and an arm pulse
task t_fault_cfg_parity();
  string fields[4] = '{
      "scrub_interval_reg",
      "irq_enable_reg",
      "inj_pipe_count_reg",
      "inj_array_set_reg"
  };
  string parity[4] = '{
      "scrub_interval_par_reg",
      "irq_enable_par_reg",
      "inj_pipe_par_reg",
      "inj_cmp_par_reg"
  };
  int widths[4] = '{16, 5, 16, 10};
  int k = seed % 4;
  int pick = $urandom_range(3);
  allow_faults();
  for (int round = 0; round < 3; round++) begin
    fault_reset();
    safe_traffic();
    gen.stop = 0;
    cycles(300 + $urandom_range(500));
    case (round)
      0: hook_fatal_round(k, fields[pick], 32'h1 << $urandom_range(widths[pick] - 1), 4'b0100);
      1: hook_fatal_round(k, parity[pick], 32'h1, 4'b0100);
      default: hook_fatal_round(k, "inj_arm_reg", 32'h1 << $urandom_range(2), 4'b0100);
    endcase
    gen.stop = 1;
  end
  fault_reset();
endtask

// Reset in the safe state, then an APB access and a request in the first cycle after it
task t_fault_reset_safe_state();
  int k = seed % 4;
  longint unsigned c;
  bit [31:0] value;
  chx_txn t;
  allow_faults();
  fault_reset();
  safe_traffic();
  gen.stop = 0;
  cycles(400);
  arm_pipe(k, 0, 1, `CHX_PIPE_TRIG_CYCLE, 20);
  wait_divergence(k, 1000, c);
  if (c == 0) begin
    chx_log::error("no divergence");
    return;
  end
  regm[k].inj_event(2);
  safe_state_watch(k, c);
  expect_fatal_cause(k, 4'b0001);

  // reset in the safe state, then the first accesses
  reset_first_access(k, 0, chx_reg_model::FAULT_CAUSE, 0, 0, mk(k, 9, 99), value, t);
  expect_eq("FAULT_CAUSE after reset", value, 0);
  if (env.vif[k].fault) chx_log::error("fault line still high after reset");
  reg_expect(k, chx_reg_model::STATUS);
  reg_expect(k, chx_reg_model::FAULT_CAUSE);
  fault_expected = 0;
  gen.stop = 0;
  cycles(1500);
endtask
