// Acceptance-to-port latency, throughput and occupancy of each slice

typedef struct {
  bit              valid;
  longint unsigned issue;
  line_t           line;
  longint unsigned first_out;
  longint unsigned due;
  string           what;
} pass_t;

class chx_monitor;
  chx_cfg            cfg;
  chx_fabric         fab;
  chx_axi_mem        mem[4];
  virtual chx_obs_if obs[4];
  virtual chx_slice_if vif[4];

  line_t           req_line[4][bit [11:0]];
  pass_t           pass[4][256];
  bit              trk_busy[4][256];
  int              trk_count[4];
  int              hist[int];
  longint unsigned passes, measured, on_time;
  bit              enable;
  bit              live[4][bit [11:0]];
  longint unsigned arrival[4][bit [11:0]];
  int              wait_hist[int];
  longint unsigned first_acc[4];
  longint unsigned first_pass_cycle[4];
  longint unsigned ar_accepted[4];
  longint unsigned ar_floor[4];
  bit              ar_was_valid[4];
  longint unsigned lat_of[line_t];     // latest judged pass of each line
  longint unsigned acc_of[line_t];     // latest acceptance of each line
  longint unsigned rel_cycles[4][int][$];  // release events of each tracker

  // throughput window
  longint unsigned win_start, win_end;
  bit              in_window;
  longint unsigned acc_count[4], done_count[4], retry_count[4];
  longint unsigned trk_sum[4], rd_sum[4], wr_sum[4], crd_sum[4], win_cycles;
  int              trk_max[4];

  function new(chx_cfg cfg, chx_fabric fab);
    this.cfg = cfg;
    this.fab = fab;
  endfunction

  function void reset();
    lat_of.delete();
    acc_of.delete();
    foreach (rel_cycles[k]) rel_cycles[k].delete();
    for (int k = 0; k < 4; k++) begin
      req_line[k].delete();
      live[k].delete();
      arrival[k].delete();
      trk_count[k] = 0;
      first_pass_cycle[k] = 0;
      ar_accepted[k] = 0;
      ar_floor[k] = 0;
      ar_was_valid[k] = 0;
      for (int t = 0; t < 256; t++) begin
        pass[k][t].valid = 0;
        trk_busy[k][t] = 0;
      end
    end
  endfunction

  function void note_arrival(int slice, req_flit_t r);
    arrival[slice][{r.srcid, r.txnid}] = chx_log::cycle;
  endfunction

  function void note_request(int slice, req_flit_t r);
    req_line[slice][{r.srcid, r.txnid}] = r.addr;
  endfunction

  // The first snoop or AR after the tracker's latest acceptance. An AR queued behind one that
  // waited for ARREADY past cycle 7 is due in the cycle after that one was taken.
  function void first_output(int k, int t, string what);
    if (pass[k][t].first_out != 0) return;
    pass[k][t].first_out = chx_log::cycle;
    pass[k][t].what = what;
    pass[k][t].due = pass[k][t].issue + 8;
    if (what == "AR" && ar_accepted[k] + 1 > pass[k][t].due) pass[k][t].due = ar_accepted[k] + 1;
  endfunction

  // Only the last acceptance decides a transaction, so a pass is judged at the release. Every pass
  // that sends a first snoop or AR sends it exactly 8 cycles after issue, whatever the load.
  function void judge(int k, int t);
    longint unsigned lat;
    pass[k][t].valid = 0;
    if (pass[k][t].first_out == 0) return;
    lat = pass[k][t].first_out - pass[k][t].issue;
    lat_of[pass[k][t].line] = lat;
    measured++;
    hist[int'(lat)] = hist.exists(int'(lat)) ? hist[int'(lat)] + 1 : 1;
    if (pass[k][t].first_out == pass[k][t].due) on_time++;
    else
      chx_log::error($sformatf("slice %0d tracker %0d line %h: %s in cycle %0d, %0d cycles after issue in %0d, expected cycle %0d",
                               k, t, pass[k][t].line, pass[k][t].what, pass[k][t].first_out, lat,
                               pass[k][t].issue, pass[k][t].due));
  endfunction

  // Snoops of passes still open when the test ends. Their ARs are left to the scoreboard, because a
  // waiting pass of the same line can take another tracker's AR.
  function void judge_open();
    for (int k = 0; k < 4; k++)
      for (int t = 0; t < 256; t++)
        if (pass[k][t].valid && pass[k][t].first_out != 0 && pass[k][t].what != "AR") judge(k, t);
  endfunction

  function void sample();
    longint unsigned now = chx_log::cycle;
    if (!enable) return;
    for (int k = 0; k < 4; k++) begin
      // first snoop or AR of the pending passes
      if (vif[k].m_snp_valid) begin
        snp_flit_t s = snp_unpack(vif[k].m_snp_flit);
        if (pass[k][s.txnid].valid && pass[k][s.txnid].issue < now) first_output(k, s.txnid, snp_name(s.opcode));
      end
      if (vif[k].m_rsp_valid && in_window) begin
        rsp_flit_t r = rsp_unpack(vif[k].m_rsp_flit);
        if (r.opcode == `CHX_RSP_RETRY_ACK) retry_count[k]++;
      end
      // The memory model takes an AR after this sample, so a handshake shows one cycle later
      if (ar_was_valid[k] && !mem[k].ar_pending) ar_accepted[k] = now - 1;
      ar_was_valid[k] = vif[k].arvalid;

      // An AR names no tracker, and a pass of its line that waits for the line can look due too.
      // The AR buffer is a queue, so an AR shown with no handshake in the cycle before entered it
      // in this cycle, and one shown behind a handshake entered no earlier than the AR before it.
      // The oldest pass within those bounds takes the AR. When none fits, the pass issued 8
      // cycles before, else the oldest one, takes it and is judged late.
      if (vif[k].arvalid && !mem[k].ar_pending) begin
        line_t line = vif[k].araddr[`CHX_PA_W-1:`CHX_OFFSET_W];
        bit queued = ar_accepted[k] == now - 1;
        int owner = -1;
        bit owner_fits;
        for (int t = 0; t < 256; t++)
          if (pass[k][t].valid && pass[k][t].line == line && pass[k][t].issue < now && pass[k][t].first_out == 0) begin
            longint unsigned entry = pass[k][t].issue + 8;
            bit fits = queued ? entry >= ar_floor[k] && entry <= now : entry == now;
            if (owner < 0 || (fits && !owner_fits) ||
                (fits == owner_fits && (fits ? pass[k][t].issue < pass[k][owner].issue :
                                        pass[k][t].issue + 8 == now ||
                                        (pass[k][owner].issue + 8 != now && pass[k][t].issue < pass[k][owner].issue)))) begin
              owner = t;
              owner_fits = fits;
            end
          end
        if (!queued) ar_floor[k] = now;
        else if (owner >= 0 && owner_fits && pass[k][owner].issue + 8 > ar_floor[k]) ar_floor[k] = pass[k][owner].issue + 8;
        if (owner >= 0) first_output(k, owner, "AR");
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
          chx_log::error($sformatf("slice %0d tracker %0d line %h: %s in cycle %0d from the pass issued in %0d, which was accepted again in %0d",
                                   k, t, pass[k][t].line, pass[k][t].what, pass[k][t].first_out,
                                   pass[k][t].issue, now - 1));
        if (!live[k].exists(key)) begin
          live[k][key] = 1;
          if (arrival[k].exists(key)) begin
            int w = int'(now - 1 - arrival[k][key]);
            wait_hist[w] = wait_hist.exists(w) ? wait_hist[w] + 1 : 1;
          end
          if (in_window) first_acc[k]++;
        end
        if (in_window) acc_count[k]++;
        if (!trk_busy[k][t]) trk_count[k]++;
        trk_busy[k][t] = 1;
        if (req_line[k].exists(key)) begin
          pass[k][t].valid = 1;
          pass[k][t].issue = now - 1;
          pass[k][t].line  = req_line[k][key];
          pass[k][t].first_out = 0;
          acc_of[req_line[k][key]] = now - 1;
        end else chx_log::error($sformatf("slice %0d accepted agent %0d txn %0d that was never sent", k,
                                          obs[k].acc_agent, obs[k].acc_txnid));
      end

      if (in_window) begin
        trk_sum[k] += trk_count[k];
        rd_sum[k]  += mem[k].rd_out;
        wr_sum[k]  += mem[k].wr_out;
        if (trk_count[k] > trk_max[k]) trk_max[k] = trk_count[k];
        crd_sum[k] += fab.crd_req[k];
      end
    end
    if (in_window) win_cycles++;
  endfunction

  function void request_done(chx_txn t);
    live[t.slice].delete({4'(t.agent), t.txnid});
    if (in_window) done_count[t.slice]++;
  endfunction

  function void open_window();
    in_window = 1;
    win_cycles = 0;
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

  // One fixed-format line per measured slice, quoted by the README
  function void report_throughput(string name, int slice);
    real cycles_r = real'(win_cycles);
    if (win_cycles == 0) begin
      chx_log::error("throughput window is empty");
      return;
    end
    $display("THROUGHPUT %s %5.3f slice=%0d window=%0d completions=%5.3f passes=%5.3f trackers_avg=%0.1f trackers_max=%0d read_ids_avg=%0.1f read_ids_max=%0d write_ids_avg=%0.1f write_ids_max=%0d retries=%0d req_credits_unused_avg=%0.1f",
             name, real'(first_acc[slice]) / cycles_r, slice, win_cycles, real'(done_count[slice]) / cycles_r,
             real'(acc_count[slice]) / cycles_r, real'(trk_sum[slice]) / cycles_r, trk_max[slice],
             real'(rd_sum[slice]) / cycles_r, mem[slice].rd_out_max, real'(wr_sum[slice]) / cycles_r,
             mem[slice].wr_out_max, retry_count[slice], real'(crd_sum[slice]) / cycles_r);
  endfunction
endclass
