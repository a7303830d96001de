// Acceptance-to-port latency, throughput and occupancy of each slice

typedef struct {
  bit              valid;
  longint unsigned issue;
  line_t           line;
  longint unsigned first_out;
  longint unsigned due;
  string           what;
} pass_t;

// A pass whose read moved to the read queue, waiting for its AR at the port
typedef struct {
  bit    has_pass;
  int    trk;
  pass_t pass;
} moved_t;

// One issued request or replay pass, by the issue cycle that its acceptance event gives
typedef struct {
  line_t line;
  int    agent;
  bit    replay;
} issue_t;

// Occupancy of one pool over the throughput window
class chx_pool_stat;
  string           name;
  int              size;
  longint unsigned sum;
  int              peak;
  longint unsigned allocs;
  longint unsigned life_sum;
  longint unsigned life_n;

  function new(string name, int size);
    this.name = name;
    this.size = size;
  endfunction

  function void clear();
    sum = 0;
    peak = 0;
    allocs = 0;
    life_sum = 0;
    life_n = 0;
  endfunction

  function void add(int now_in_use);
    sum += now_in_use;
    if (now_in_use > peak) peak = now_in_use;
  endfunction

  function void lifetime(longint unsigned cycles);
    life_sum += cycles;
    life_n++;
  endfunction

  // Lifetimes measured per entry where the entry is seen to start and end, otherwise
  // Little's law over the allocations counted in the window
  function void report(string test, longint unsigned window, real rate);
    real avg = real'(sum) / real'(window);
    real life = life_n > 0 ? real'(life_sum) / real'(life_n) : allocs > 0 ? avg * real'(window) / real'(allocs) : 0.0;
    $display("POOL %s %-26s size=%0d avg=%0.1f max=%0d life=%0.1f at_0.85=%0.1f", test, name, size,
             avg, peak, life, rate > 0.0 ? avg * 0.85 / rate : 0.0);
  endfunction
endclass

class chx_monitor;
  chx_cfg cfg;
  chx_fabric fab;
  chx_axi_mem mem[4];
  virtual chx_obs_if obs[4];
  virtual chx_slice_if vif[4];
  chx_cluster cl[8];

  line_t req_line[4][bit [11:0]];
  pass_t pass[4][256];
  bit trk_busy[4][256];
  int trk_count[4];
  int hist[int];
  longint unsigned passes, measured, on_time;
  bit enable;
  bit live[4][bit [11:0]];
  longint unsigned arrival[4][bit [11:0]];
  int wait_hist[int];
  longint unsigned first_acc[4];
  longint unsigned first_pass_cycle[4];
  longint unsigned ar_accepted[4];
  bit ar_was_valid[4];
  moved_t moved_q[4][$];
  longint unsigned lat_of[line_t];  // latest judged pass of each line
  longint unsigned acc_of[line_t];  // latest acceptance of each line
  longint unsigned rel_cycles[4][int][$];  // release events of each tracker
  bit log_issues;
  issue_t issue_log[4][longint unsigned];
  string resource_log[4][longint unsigned];  // m_snp credits, read IDs and read-queue entries

  // pools of slice 0 under the reference traffic
  chx_pool_stat pools[string];
  int pool_of_trk[4][256];  // 0 free, 1 general, 2 copy-back, 3 eviction, 4 rebuild
  longint unsigned trk_since[4][256];
  longint unsigned rdq_since[4][256];
  bit req_op_read[4][bit [11:0]];
  bit req_op_snoop[4][bit [11:0]];
  bit req_op_copyback[4][bit [11:0]];
  int req_opcode[4][bit [11:0]];
  int res_delta[4][longint unsigned][4];
  longint unsigned req_arrived[4];

  // throughput window
  longint unsigned win_start, win_end;
  bit in_window;
  longint unsigned acc_count[4], done_count[4], retry_count[4];
  longint unsigned trk_sum[4], rd_sum[4], wr_sum[4], crd_sum[4], win_cycles;
  int trk_max[4];
  longint unsigned mix_acc[4][7], mix_hit[4][7];
  // hit or miss of every first acceptance, kept for the generator until it takes them
  bit keep_hits;
  bit seen_hit[4][bit [11:0]];

  function new(chx_cfg cfg, chx_fabric fab);
    this.cfg = cfg;
    this.fab = fab;
  endfunction

  function void reset();
    lat_of.delete();
    acc_of.delete();
    foreach (rel_cycles[k]) rel_cycles[k].delete();
    foreach (issue_log[k]) issue_log[k].delete();
    foreach (resource_log[k]) resource_log[k].delete();
    for (int k = 0; k < 4; k++) begin
      req_line[k].delete();
      req_opcode[k].delete();
      res_delta[k].delete();
      in_use_then[k].delete();
      ar_hold_q[k].delete();
      req_arrived[k] = 0;
      for (int r = 0; r < 4; r++) res_open[k][r] = 0;
      for (int c = 0; c < 5; c++) cls_count[k][c] = 0;
      for (int t = 0; t < 256; t++) pool_of_trk[k][t] = 0;
      live[k].delete();
      arrival[k].delete();
      seen_hit[k].delete();
      trk_count[k] = 0;
      first_pass_cycle[k] = 0;
      ar_accepted[k] = 0;
      ar_was_valid[k] = 0;
      moved_q[k].delete();
      for (int t = 0; t < 256; t++) begin
        pass[k][t].valid = 0;
        trk_busy[k][t]   = 0;
      end
    end
  endfunction

  function void note_arrival(int slice, req_flit_t r);
    arrival[slice][{r.srcid, r.txnid}] = chx_log::cycle;
  endfunction

  function void note_request(int slice, req_flit_t r);
    bit [11:0] key = {r.srcid, r.txnid};
    req_line[slice][key] = r.addr;
    req_opcode[slice][key] = int'(r.opcode);
    req_op_read[slice][key] = r.opcode inside {`CHX_OP_READ_SHARED, `CHX_OP_READ_UNIQUE, `CHX_OP_CLEAN_UNIQUE,
                                               `CHX_OP_READ_ONCE};
    req_op_snoop[slice][key] = req_op_read[slice][key] || r.opcode == `CHX_OP_WRITE_UNIQUE;
    req_op_copyback[slice][key] = r.opcode inside {`CHX_OP_WRITE_BACK, `CHX_OP_EVICT};
  endfunction

  // The first snoop or AR after the tracker's latest acceptance. An AR queued behind one that
  // waited for ARREADY past cycle 7 is due in the cycle after that one was taken.
  function pass_t first_output(int k, pass_t p, string what);
    if (p.first_out != 0) return p;
    p.first_out = chx_log::cycle;
    p.what = what;
    p.due = p.issue + 8;
    if (what == "AR" && ar_accepted[k] + 1 > p.due) p.due = ar_accepted[k] + 1;
    return p;
  endfunction

  // Only the last acceptance decides a transaction, so a pass is judged at the release, or at its
  // AR once it has moved to the read queue. Every pass that sends a first snoop or AR sends it
  // exactly 8 cycles after issue, whatever the load.
  function void judge(int k, int t);
    pass[k][t].valid = 0;
    judge_pass(k, t, pass[k][t]);
  endfunction

  function void judge_pass(int k, int t, pass_t p);
    longint unsigned lat;
    if (p.first_out == 0) return;
    lat = p.first_out - p.issue;
    lat_of[p.line] = lat;
    measured++;
    hist[int'(lat)] = hist.exists(int'(lat)) ? hist[int'(lat)] + 1 : 1;
    if (p.first_out == p.due) on_time++;
    else
      chx_log::error($sformatf(
                     "slice %0d tracker %0d line %h: %s in cycle %0d, %0d cycles after issue in %0d, expected cycle %0d",
                     k,
                     t,
                     p.line,
                     p.what,
                     p.first_out,
                     lat,
                     p.issue,
                     p.due
                     ));
  endfunction

  // Snoops of passes still open when the test ends
  function void judge_open();
    for (int k = 0; k < 4; k++)
    for (int t = 0; t < 256; t++)
    if (pass[k][t].valid && pass[k][t].first_out != 0 && pass[k][t].what != "AR") judge(k, t);
  endfunction

  // Pools as the stage I table of the specification reserves them: a pass that may read holds a
  // read ID, an AR port-buffer entry and a read-queue entry from issue, and a pass that may snoop
  // an m_snp credit. What the pass does not use goes back in stage D (cycle 4). A first read keeps
  // its ID and entry until the move (cycle 5), where rid_count and rdq_count take over, and its
  // AR entry until the AR handshake. A first snoop keeps its credit until it leaves in cycle 8.
  // A reservation is known for sure only some cycles later, so the sums run 12 cycles behind.
  localparam int RES_ID = 0, RES_AR = 1, RES_RDQ = 2, RES_SNP = 3, RES_LAG = 12;
  int              res_open   [4]                  [4];
  int              in_use_then[4][longint unsigned]    [4];
  int              cls_count  [4]                  [5];
  longint unsigned ar_hold_q  [4]                  [$];

  function void bump(int k, int r, longint unsigned at, int by);
    if (!res_delta[k].exists(at)) for (int i = 0; i < 4; i++) res_delta[k][at][i] = 0;
    res_delta[k][at][r] += by;
  endfunction

  function void reserve(int k, int r, longint unsigned from, longint unsigned to);
    bump(k, r, from, 1);
    bump(k, r, to, -1);
  endfunction

  function void pool_event_release(int k, int t, longint unsigned now);
    string names[5] = '{
        "",
        "general trackers",
        "copy-back trackers",
        "eviction trackers",
        "rebuild tracker"
    };
    int c = pool_of_trk[k][t];
    if (c == 0) return;
    cls_count[k][c]--;
    if (in_window && k == 0) pools[names[c]].lifetime(now - trk_since[k][t]);
    pool_of_trk[k][t] = 0;
  endfunction

  function void pool_event_alloc(int k, int t, int c, longint unsigned since);
    string names[5] = '{
        "",
        "general trackers",
        "copy-back trackers",
        "eviction trackers",
        "rebuild tracker"
    };
    if (pool_of_trk[k][t] != 0) return;
    pool_of_trk[k][t] = c;
    trk_since[k][t]   = since;
    cls_count[k][c]++;
    if (in_window && k == 0) pools[names[c]].allocs++;
  endfunction

  function void pool_sample(int k, longint unsigned now);
    // evictions and the rebuild hold a tracker from their snoop, the nearest the ports show
    if (vif[k].m_snp_valid) begin
      snp_flit_t s = snp_unpack(vif[k].m_snp_flit);
      int t = int'(s.txnid);
      if (s.opcode == `CHX_SNP_CLEAN_INV) pool_event_alloc(k, t, 3, now);
      else if (s.opcode == `CHX_SNP_CLEAN_INV_SET) pool_event_alloc(k, t, 4, now);
      else if (pass[k][t].valid && pass[k][t].first_out == 0 && pass[k][t].issue + 8 == now)
        reserve(k, RES_SNP, pass[k][t].issue + 4, now);
      if (in_window && k == 0) pools["m_snp credits"].allocs++;
    end
    if (obs[k].move_valid) begin
      int t = int'(obs[k].move_trk);
      int q = int'(obs[k].move_rdq);
      if (pass[k][t].valid && pass[k][t].first_out == 0 && pass[k][t].issue + 5 == now) begin
        longint unsigned d = pass[k][t].issue + 4;
        reserve(k, RES_ID, d, now);
        reserve(k, RES_RDQ, d, now);
        bump(k, RES_AR, d, 1);
        ar_hold_q[k].push_back(0);
      end else ar_hold_q[k].push_back(now);
      rdq_since[k][q] = now;
      if (in_window && k == 0) pools["read-queue entries"].allocs++;
    end
    if (obs[k].rdq_rel_valid) begin
      int q = int'(obs[k].rdq_rel_idx);
      if (in_window && k == 0) pools["read-queue entries"].lifetime(now - rdq_since[k][q]);
    end
    // an AR entry is free again after its handshake, which the memory model shows a cycle late
    if (ar_was_valid[k] && !mem[k].ar_pending && ar_hold_q[k].size() > 0) begin
      longint unsigned from = ar_hold_q[k].pop_front();
      if (from != 0) reserve(k, RES_AR, from, now);
      else bump(k, RES_AR, now, -1);
      if (in_window && k == 0) begin
        pools["AR port-buffer entries"].allocs++;
        pools["read IDs"].allocs++;
      end
    end
    if (vif[k].s_req_valid) req_arrived[k]++;
    if (obs[k].rel_valid) pool_event_release(k, int'(obs[k].rel_trk), now);
    if (obs[k].acc_valid) begin
      bit [11:0] key = {obs[k].acc_agent, obs[k].acc_txnid};
      int t = int'(obs[k].acc_trk);
      longint unsigned issue = now - 1;
      pool_event_alloc(k, t, req_op_copyback[k].exists(key) && req_op_copyback[k][key] ? 2 : 1,
                       issue);
      if (req_op_read[k].exists(key) && req_op_read[k][key]) begin
        reserve(k, RES_ID, issue, issue + 4);
        reserve(k, RES_AR, issue, issue + 4);
        reserve(k, RES_RDQ, issue, issue + 4);
      end
      if (req_op_snoop[k].exists(key) && req_op_snoop[k][key])
        reserve(k, RES_SNP, issue, issue + 4);
    end

    // what was in use RES_LAG cycles ago, now that its reservations are settled
    in_use_then[k][now] = '{
        int'(obs[k].rid_count),
        0,
        int'(obs[k].rdq_count),
        cfg.snp_depth - fab.dut_snp_crd[k]
    };
    if (now >= RES_LAG && in_use_then[k].exists(now - RES_LAG)) begin
      longint unsigned then = now - RES_LAG;
      if (res_delta[k].exists(then)) begin
        for (int r = 0; r < 4; r++) res_open[k][r] += res_delta[k][then][r];
        res_delta[k].delete(then);
      end
      if (in_window && k == 0) begin
        pools["read IDs"].add(in_use_then[k][then][RES_ID] + res_open[k][RES_ID]);
        pools["AR port-buffer entries"].add(res_open[k][RES_AR]);
        pools["read-queue entries"].add(in_use_then[k][then][RES_RDQ] + res_open[k][RES_RDQ]);
        pools["m_snp credits"].add(in_use_then[k][then][RES_SNP] + res_open[k][RES_SNP]);
      end
      in_use_then[k].delete(then);
    end
    if (in_window && k == 0) begin
      pools["general trackers"].add(cls_count[k][1]);
      pools["copy-back trackers"].add(cls_count[k][2]);
      pools["eviction trackers"].add(cls_count[k][3]);
      pools["AWIDs"].add(mem[k].wr_out);
      pools["write-back queue"].add(int'(obs[k].wbq_count));
      pools["request buffer"].add(`CHX_REQ_DEPTH - fab.crd_seen[k] + int'(req_arrived[k]));
      if (vif[k].s_req_valid) pools["request buffer"].allocs++;
      if (vif[k].awvalid && vif[k].awready) pools["AWIDs"].allocs++;
      if (vif[k].awvalid && vif[k].awready) pools["write-back queue"].allocs++;
    end
  endfunction

  function void sample ();
    longint unsigned now = chx_log::cycle;
    if (!enable) return;
    for (int k = 0; k < 4; k++) begin
      pool_sample(k, now);
      if (log_issues)
        resource_log[k][now] = $sformatf(
            "m_snp credits %0d, read IDs %0d, read-queue entries %0d, trackers %0d",
            fab.dut_snp_crd[k],
            obs[k].rid_count,
            obs[k].rdq_count,
            trk_count[k]
        );

      // first snoop or AR of the pending passes
      if (vif[k].m_snp_valid) begin
        snp_flit_t s = snp_unpack(vif[k].m_snp_flit);
        if (pass[k][s.txnid].valid && pass[k][s.txnid].issue < now)
          pass[k][s.txnid] = first_output(k, pass[k][s.txnid], snp_name(s.opcode));
      end
      if (vif[k].m_rsp_valid && in_window) begin
        rsp_flit_t r = rsp_unpack(vif[k].m_rsp_flit);
        if (r.opcode == `CHX_RSP_RETRY_ACK) retry_count[k]++;
      end
      // The memory model takes an AR after this sample, so a handshake shows one cycle later
      if (ar_was_valid[k] && !mem[k].ar_pending) ar_accepted[k] = now - 1;
      ar_was_valid[k] = vif[k].arvalid;

      // ARs leave the port buffer in the order of their move events. A move of a pass that has
      // sent nothing is that pass's first read.
      if (vif[k].arvalid && !mem[k].ar_pending) begin
        if (moved_q[k].size() == 0)
          chx_log::error($sformatf("slice %0d AR with no move event before it", k));
        else begin
          moved_t m = moved_q[k].pop_front();
          if (m.has_pass) begin
            m.pass = first_output(k, m.pass, "AR");
            judge_pass(k, m.trk, m.pass);
          end
        end
      end
      if (obs[k].move_valid) begin
        moved_t m;
        int t = int'(obs[k].move_trk);
        m.trk = t;
        m.has_pass = pass[k][t].valid && pass[k][t].first_out == 0;
        if (m.has_pass) begin
          m.pass = pass[k][t];
          pass[k][t].valid = 0;
        end
        moved_q[k].push_back(m);
      end

      // acceptance is reported one cycle after issue
      if (obs[k].rel_valid) begin
        rel_cycles[k][int'(obs[k].rel_trk)].push_back(chx_log::cycle);
        if (pass[k][obs[k].rel_trk].valid) judge(k, int'(obs[k].rel_trk));
        if (trk_busy[k][obs[k].rel_trk]) trk_count[k]--;
        trk_busy[k][obs[k].rel_trk] = 0;
      end
      if (obs[k].acc_valid) begin
        bit [11:0] key = {obs[k].acc_agent, obs[k].acc_txnid};
        int t = int'(obs[k].acc_trk);
        passes++;
        if (first_pass_cycle[k] == 0) first_pass_cycle[k] = now;
        // an earlier pass of this tracker must not have sent its snoop
        if (pass[k][t].valid && pass[k][t].first_out != 0 && pass[k][t].what != "AR")
          chx_log::error($sformatf(
                         "slice %0d tracker %0d line %h: %s in cycle %0d from the pass issued in %0d, which was accepted again in %0d",
                         k,
                         t,
                         pass[k][t].line,
                         pass[k][t].what,
                         pass[k][t].first_out,
                         pass[k][t].issue,
                         now - 1
                         ));
        if (log_issues && req_line[k].exists(key))
          issue_log[k][now-1] = '{
              line: req_line[k][key],
              agent: int'(obs[k].acc_agent),
              replay: live[k].exists(key)
          };
        if (!live[k].exists(key)) begin
          live[k][key] = 1;
          if (arrival[k].exists(key)) begin
            int w = int'(now - 1 - arrival[k][key]);
            wait_hist[w] = wait_hist.exists(w) ? wait_hist[w] + 1 : 1;
          end
          if (in_window) first_acc[k]++;
          count_mix(k, key);
        end
        if (in_window) acc_count[k]++;
        if (!trk_busy[k][t]) trk_count[k]++;
        trk_busy[k][t] = 1;
        if (req_line[k].exists(key)) begin
          pass[k][t].valid = 1;
          pass[k][t].issue = now - 1;
          pass[k][t].line = req_line[k][key];
          pass[k][t].first_out = 0;
          acc_of[req_line[k][key]] = now - 1;
        end else
          chx_log::error($sformatf(
                         "slice %0d accepted agent %0d txn %0d that was never sent",
                         k,
                         obs[k].acc_agent,
                         obs[k].acc_txnid
                         ));
      end

      if (in_window) begin
        trk_sum[k] += trk_count[k];
        rd_sum[k] += mem[k].rd_out;
        wr_sum[k] += mem[k].wr_out;
        if (trk_count[k] > trk_max[k]) trk_max[k] = trk_count[k];
        crd_sum[k] += fab.crd_req[k];
      end
    end
    if (in_window) win_cycles++;
  endfunction

  // Mix of the first acceptances. A hit is a line that another cluster holds, or that the
  // requester of a CleanUnique or WriteBack still holds, as the agents' caches show it in the
  // acceptance cycle. An Evict is sent only for a held line and counts as a hit.
  function void count_mix(int k, bit [11:0] key);
    int op;
    line_t line;
    int agent = int'(key[11:8]);
    bit hit = 0;
    if (!req_opcode[k].exists(key) || !req_line[k].exists(key)) return;
    op   = req_opcode[k][key];
    line = req_line[k][key];
    if (op > 6) return;
    case (op)
      `CHX_OP_CLEAN_UNIQUE: hit = agent < 8 && cl[agent].state_of(line) != `CHX_ST_I;
      `CHX_OP_WRITE_BACK:
      hit = agent < 8 && cl[agent].wbb.exists(line) && cl[agent].wbb[line].state != `CHX_ST_I;
      `CHX_OP_EVICT: hit = 1;
      default:
      foreach (cl[b])
      if (b != agent && (cl[b].state_of(
              line
          ) != `CHX_ST_I || (cl[b].wbb.exists(
              line
          ) && cl[b].wbb[line].state != `CHX_ST_I)))
        hit = 1;
    endcase
    if (keep_hits) seen_hit[k][key] = hit;
    if (!in_window) return;
    mix_acc[k][op]++;
    if (hit) mix_hit[k][op]++;
  endfunction

  function longint unsigned mix_total(int k);
    longint unsigned sum = 0;
    for (int op = 0; op < 7; op++) sum += mix_acc[k][op];
    return sum;
  endfunction

  function void report_mix(string name, int slice);
    string line = "";
    longint unsigned total = mix_total(slice);
    longint unsigned hits = 0;
    if (total == 0) return;
    for (int op = 0; op < 7; op++) begin
      hits += mix_hit[slice][op];
      line = {
        line,
        $sformatf(
            " %s=%0.1f%%/%0.1f%%",
            req_name(
                op
            ),
            100.0 * real'(mix_acc[slice][op]) / real'(total),
            mix_acc[slice][op] > 0 ?
                                  100.0 * real'(mix_hit[slice][op]) / real'(mix_acc[slice][op]) : 0.0
        )
      };
    end
    $display("MIX %s slice=%0d accepted=%0d hit=%0.1f%%%s", name, slice, total,
             100.0 * real'(hits) / real'(total), line);
  endfunction

  function void request_done(chx_txn t);
    live[t.slice].delete({4'(t.agent), t.txnid});
    if (in_window) done_count[t.slice]++;
  endfunction

  function void open_window();
    in_window  = 1;
    win_cycles = 0;
    if (pools.size() == 0) begin
      pools["general trackers"] = new("general trackers", 55);
      pools["copy-back trackers"] = new("copy-back trackers", 59);
      pools["eviction trackers"] = new("eviction trackers", 63);
      pools["read-queue entries"] = new("read-queue entries", 48);
      pools["read IDs"] = new("read IDs", 32);
      pools["AR port-buffer entries"] = new("AR port-buffer entries", `CHX_AR_BUF_DEPTH);
      pools["AWIDs"] = new("AWIDs", 16);
      pools["write-back queue"] = new("write-back queue", `CHX_WBQ_DEPTH);
      pools["m_snp credits"] = new("m_snp credits", cfg.snp_depth);
      pools["request buffer"] = new("request buffer", `CHX_REQ_DEPTH);
      pools["rebuild tracker"] = new("rebuild tracker", 1);
    end
    foreach (pools[n]) pools[n].clear();
    for (int k = 0; k < 4; k++) begin
      acc_count[k] = 0;
      first_acc[k] = 0;
      done_count[k] = 0;
      retry_count[k] = 0;
      trk_sum[k] = 0;
      rd_sum[k] = 0;
      wr_sum[k] = 0;
      crd_sum[k] = 0;
      trk_max[k] = 0;
      for (int op = 0; op < 7; op++) begin
        mix_acc[k][op] = 0;
        mix_hit[k][op] = 0;
      end
      mem[k].rd_out_max = 0;
      mem[k].wr_out_max = 0;
    end
  endfunction

  function void close_window();
    in_window = 0;
  endfunction

  function void report_latency();
    string line = "";
    judge_open();
    $display("latency: %0d passes, %0d with a first snoop or AR, %0d of them on time, %0d missed",
             passes, measured, on_time, measured - on_time);
    foreach (hist[l]) line = {line, $sformatf(" %0d:%0d", l, hist[l])};
    $display("latency histogram (cycles:count):%s", line);
    line = "";
    foreach (wait_hist[w]) line = {line, $sformatf(" %0d:%0d", w, wait_hist[w])};
    $display("arrival to first acceptance (cycles:count):%s", line);
  endfunction

  // Every pool of the slice, with its lifetime and its occupancy scaled to 0.85 requests per cycle
  function void report_pools(string name, int slice);
    real rate = win_cycles > 0 ? real'(first_acc[slice]) / real'(win_cycles) : 0.0;
    if (slice != 0) return;
    foreach (pools[n]) if (n != "rebuild tracker") pools[n].report(name, win_cycles, rate);
  endfunction

  // One fixed-format line per measured slice, quoted by the README
  function void report_throughput(string name, int slice);
    real cycles_r = real'(win_cycles);
    if (win_cycles == 0) begin
      chx_log::error("throughput window is empty");
      return;
    end
    $display(
        "THROUGHPUT %s %5.3f slice=%0d window=%0d completions=%5.3f passes=%5.3f trackers_avg=%0.1f trackers_max=%0d read_ids_avg=%0.1f read_ids_max=%0d write_ids_avg=%0.1f write_ids_max=%0d retries=%0d req_credits_unused_avg=%0.1f",
        name, real'(first_acc[slice]) / cycles_r, slice, win_cycles,
        real'(done_count[slice]) / cycles_r, real'(acc_count[slice]) / cycles_r,
        real'(trk_sum[slice]) / cycles_r, trk_max[slice], real'(rd_sum[slice]) / cycles_r,
        mem[slice].rd_out_max, real'(wr_sum[slice]) / cycles_r, mem[slice].wr_out_max,
        retry_count[slice], real'(crd_sum[slice]) / cycles_r);
  endfunction
endclass
