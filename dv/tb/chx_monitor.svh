// Acceptance-to-port latency, throughput and occupancy of each slice

typedef struct {
  bit              valid;
  longint unsigned issue;
  line_t           line;
  longint unsigned first_out;
  bit              strict;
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
  int              hist_loose[int];
  longint unsigned passes, measured, strict_ok;
  int              snp_crd_hist[4][16];
  bit              ar_stall_hist[4][16];
  int              rd_busy_hist[4][16];
  bit              enable;
  bit              live[4][bit [11:0]];
  longint unsigned arrival[4][bit [11:0]];
  int              wait_hist[int];
  longint unsigned first_acc[4];
  longint unsigned lat_of[line_t];     // latest judged pass of each line
  longint unsigned acc_of[line_t];     // latest acceptance of each line

  // throughput window
  longint unsigned win_start, win_end;
  bit              in_window;
  longint unsigned acc_count[4], done_count[4];
  longint unsigned trk_sum[4], rd_sum[4], wr_sum[4], crd_sum[4], win_cycles;
  int              trk_max[4];

  function new(chx_cfg cfg, chx_fabric fab);
    this.cfg = cfg;
    this.fab = fab;
  endfunction

  function void reset();
    lat_of.delete();
    acc_of.delete();
    for (int k = 0; k < 4; k++) begin
      req_line[k].delete();
      live[k].delete();
      arrival[k].delete();
      trk_count[k] = 0;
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

  function bit resource_clear(int k, longint unsigned issue);
    longint unsigned now = chx_log::cycle;
    for (longint unsigned c = issue; c < now && c + 16 > now; c++) begin
      if (snp_crd_hist[k][c%16] < 1 || ar_stall_hist[k][c%16] || rd_busy_hist[k][c%16] >= 24)
        return 0;
    end
    return 1;
  endfunction

  // The first snoop or AR after the tracker's latest acceptance
  function void first_output(int k, int t, string what);
    if (pass[k][t].first_out != 0) return;
    pass[k][t].first_out = chx_log::cycle;
    pass[k][t].strict = resource_clear(k, pass[k][t].issue);
    pass[k][t].what = what;
  endfunction

  // Only the last acceptance decides a transaction, so a pass is judged at the release
  function void judge(int k, int t);
    longint unsigned lat;
    bit strict = pass[k][t].strict;
    pass[k][t].valid = 0;
    if (pass[k][t].first_out == 0) return;
    lat = pass[k][t].first_out - pass[k][t].issue;
    lat_of[pass[k][t].line] = lat;
    measured++;
    if (strict) begin
      strict_ok++;
      hist[int'(lat)] = hist.exists(int'(lat)) ? hist[int'(lat)] + 1 : 1;
    end else hist_loose[int'(lat)] = hist_loose.exists(int'(lat)) ? hist_loose[int'(lat)] + 1 : 1;
    if (lat < 8 || (strict && lat != 8))
      chx_log::error($sformatf("slice %0d tracker %0d line %h: %s %0d cycles after acceptance in %0d%s", k, t,
                               pass[k][t].line, pass[k][t].what, lat, pass[k][t].issue,
                               strict ? " with its resource free" : ""));
  endfunction

  function void sample();
    longint unsigned now = chx_log::cycle;
    if (!enable) return;
    for (int k = 0; k < 4; k++) begin
      snp_crd_hist[k][now%16] = fab.dut_snp_crd[k] + (vif[k].m_snp_valid ? 1 : 0);
      ar_stall_hist[k][now%16] = mem[k].ar_pending || !vif[k].arready;
      rd_busy_hist[k][now%16] = mem[k].rd_out;

      // first snoop or AR of the pending passes
      if (vif[k].m_snp_valid) begin
        snp_flit_t s = snp_unpack(vif[k].m_snp_flit);
        if (pass[k][s.txnid].valid && pass[k][s.txnid].issue < now) first_output(k, s.txnid, snp_name(s.opcode));
      end
      if (vif[k].arvalid && !mem[k].ar_pending) begin
        line_t line = vif[k].araddr[`CHX_PA_W-1:`CHX_OFFSET_W];
        for (int t = 0; t < 256; t++)
          if (pass[k][t].valid && pass[k][t].line == line && pass[k][t].issue < now) first_output(k, t, "AR");
      end

      // acceptance is reported one cycle after issue
      if (obs[k].rel_valid) begin
        if (pass[k][obs[k].rel_trk].valid) judge(k, int'(obs[k].rel_trk));
        if (trk_busy[k][obs[k].rel_trk]) trk_count[k]--;
        trk_busy[k][obs[k].rel_trk] = 0;
      end
      if (obs[k].acc_valid) begin
        bit [11:0] key = {obs[k].acc_agent, obs[k].acc_txnid};
        int t = int'(obs[k].acc_trk);
        passes++;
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
    $display("latency: %0d passes, %0d with a first snoop or AR, %0d with the resource free, %0d left out",
             passes, measured, strict_ok, measured - strict_ok);
    foreach (hist[l]) line = {line, $sformatf(" %0d:%0d", l, hist[l])};
    $display("latency histogram, resource free (cycles:count):%s", line);
    line = "";
    foreach (wait_hist[w]) line = {line, $sformatf(" %0d:%0d", w, wait_hist[w])};
    $display("arrival to first acceptance (cycles:count):%s", line);
    line = "";
    foreach (hist_loose[l]) line = {line, $sformatf(" %0d:%0d", l, hist_loose[l])};
    $display("latency histogram, resource held back (cycles:count):%s", line);
  endfunction

  function void report_throughput(string name, int slice);
    if (win_cycles == 0) return;
    $display("throughput %s, slice %0d, %0d cycles:", name, slice, win_cycles);
    $display("  first acceptances per cycle   %5.3f", real'(first_acc[slice]) / real'(win_cycles));
    $display("  completions per cycle         %5.3f", real'(done_count[slice]) / real'(win_cycles));
    $display("  passes per cycle              %5.3f", real'(acc_count[slice]) / real'(win_cycles));
    $display("  request trackers avg/max      %5.1f / %0d", real'(trk_sum[slice]) / real'(win_cycles),
             trk_max[slice]);
    $display("  read IDs avg/max              %5.1f / %0d", real'(rd_sum[slice]) / real'(win_cycles),
             mem[slice].rd_out_max);
    $display("  write IDs avg/max             %5.1f / %0d", real'(wr_sum[slice]) / real'(win_cycles),
             mem[slice].wr_out_max);
    $display("  s_req credits unused avg      %5.1f", real'(crd_sum[slice]) / real'(win_cycles));
  endfunction
endclass
