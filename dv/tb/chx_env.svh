// Testbench environment: agents, fabric, memories, monitor and checks

class chx_env;
  chx_cfg               cfg;
  chx_fabric            fab;
  chx_check             chk;
  chx_monitor           mon;
  chx_axi_mem           mem         [ 4];
  chx_cluster           cl          [ 8];
  chx_io_agent          io          [ 4];
  chx_agent             agents      [12];
  chx_sb_pkg::chx_sb_if sb;
  virtual chx_slice_if  vif         [ 4];
  virtual chx_apb_if    apb;
  virtual chx_obs_if    obs         [ 4];

  bit                   running;
  int                   rst_count;
  bit                   rst_drive;
  int                   rst_low;
  longint unsigned      idle_since;
  bit                   hung;
  int                   inject_slice      = -1;
  bit                   fence_check;

  function new(chx_cfg cfg, virtual chx_slice_if vif[4], virtual chx_apb_if apb,
               virtual chx_obs_if obs[4]);
    this.cfg = cfg;
    this.vif = vif;
    this.apb = apb;
    this.obs = obs;
    rst_drive = 1;
    chk = new;
    fab = new(cfg);
    mon = new(cfg, fab);
    fab.mon = mon;
    for (int k = 0; k < 4; k++) begin
      mem[k] = new(k, cfg, chk);
      mem[k].vif = vif[k];
      fab.vif[k] = vif[k];
      mon.vif[k] = vif[k];
      mon.obs[k] = obs[k];
      mon.mem[k] = mem[k];
      chk.mem[k] = mem[k];
    end
    for (int a = 0; a < 8; a++) begin
      cl[a] = new(a, cfg, fab, chk);
      agents[a] = cl[a];
      mon.cl[a] = cl[a];
    end
    for (int a = 0; a < 4; a++) begin
      io[a] = new(8 + a, cfg, fab, chk);
      agents[8+a] = io[a];
    end
    foreach (agents[a]) begin
      fab.agents[a] = agents[a];
      agents[a].mon = mon;
    end
  endfunction

  function void set_scoreboard(chx_sb_pkg::chx_sb_if sb);
    this.sb = sb;
    foreach (agents[a]) agents[a].sb = sb;
    if (sb != null) begin
      for (int k = 0; k < 4; k++) begin
        sb.connect(k, vif[k]);
        sb.connect_obs(k, obs[k]);
      end
      sb.connect_apb(apb);
    end
  endfunction

  function void reset_models();
    fab.reset();
    mon.reset();
    foreach (mem[k]) mem[k].reset();
    foreach (agents[a]) agents[a].reset();
    chk.reset_history();
    if (sb != null) sb.reset();
    apb.psel = 0;
    apb.penable = 0;
    apb.pwrite = 0;
    apb.paddr = '0;
    apb.pwdata = '0;
    apb.pstrb = '0;
  endfunction

  // One clock of the testbench, run at the falling edge
  function void tick();
    chx_log::cycle++;
    if (rst_count > 0) begin
      rst_count--;
      rst_drive = 0;
      running   = 0;
      reset_models();
      closed_in_reset();
      return;
    end
    if (!rst_drive) begin
      // first cycle after reset: our buffers start returning credits at once
      rst_drive = 1;
      running   = 1;
      rst_low   = 0;
      fab.start_credits();
      mon.enable = 1;
    end
    if (!running) return;
    fab.sample();
    foreach (mem[k]) mem[k].sample();
    mon.sample();
    if (fence_check) fenced();
    fab.deliver();
    foreach (agents[a]) agents[a].tick();
    fab.drive();
    foreach (mem[k]) mem[k].drive();
    watchdog();
  endfunction

  // Rising edge: W payloads that a hook may have changed since the falling edge
  function void edge_check();
    foreach (mem[k]) mem[k].check_edge();
  endfunction

  // Ports stay closed while the node is held in reset
  function void closed_in_reset();
    if (vif[0].rst_n) return;
    rst_low++;
    if (rst_low < 2) return;
    for (int k = 0; k < 4; k++)
    if (vif[k].s_req_crd || vif[k].s_rsp_crd != 0 || vif[k].s_dat_crd || vif[k].m_snp_valid ||
          vif[k].m_rsp_valid || vif[k].m_dat_valid || vif[k].arvalid || vif[k].awvalid || vif[k].wvalid ||
          vif[k].rready || vif[k].bready)
      chx_log::error($sformatf("slice %0d port open during reset", k));
    if (apb.pready) chx_log::error("APB ready during reset");
  endfunction

  // After a divergence slice 0 sends only error completions and owed grants
  function void fenced();
    if (vif[0].m_snp_valid) chx_log::error("snoop sent by a fenced slice");
    if (vif[0].m_rsp_valid) begin
      rsp_flit_t r = rsp_unpack(vif[0].m_rsp_flit);
      if (!(r.opcode == `CHX_RSP_PCRD_GRANT || (r.opcode == `CHX_RSP_COMP && r.err == `CHX_ERR_FAULT)))
        chx_log::error($sformatf("fenced slice sent %s status %0d", rsp_name(r.opcode), r.err));
    end
    if (vif[0].m_dat_valid) begin
      dat_flit_t d = dat_unpack(vif[0].m_dat_flit);
      if (d.err != `CHX_ERR_FAULT)
        chx_log::error("fenced slice sent CompData without error status");
    end
  endfunction

  // Writes still in a slice's write-back queue have not reached the memory model yet. A fenced
  // slice never sends them, so only running slices count them.
  function int outstanding();
    int n = fab.pending();
    foreach (agents[a]) n += agents[a].outstanding();
    foreach (mem[k]) n += mem[k].pending();
    foreach (obs[k]) if (vif[k].fault !== 1'b1) n += int'(obs[k].wbq_count);
    return n;
  endfunction

  // The stall is counted from the later of the last port activity and the end of the last idle
  // spell, so a request issued after a long quiet period is not taken for a hang
  function void watchdog();
    longint unsigned last = fab.last_activity;
    foreach (mem[k]) if (mem[k].last_activity > last) last = mem[k].last_activity;
    if (outstanding() == 0) begin
      idle_since = chx_log::cycle;
      return;
    end
    if (idle_since > last) last = idle_since;
    if (chx_log::cycle - last < cfg.wd_limit) return;
    if (!hung) begin
      chx_log::error(
          $sformatf(
          "no progress for %0d cycles with %0d items outstanding", cfg.wd_limit, outstanding()));
      dump_outstanding();
    end
    hung = 1;
  endfunction

  function void dump_outstanding();
    foreach (agents[a])
    foreach (agents[a].txns[id])
    $display(
        "  agent %0d txn %0d %s line %h since %0d%s",
        a,
        id,
        req_name(
            agents[a].txns[id].op
        ),
        agents[a].txns[id].line,
        agents[a].txns[id].start_cycle,
        agents[a].txns[id].retried ? " (retried)" : ""
    );
  endfunction

  // Final contents and coherence of every line touched
  function void final_check();
    foreach (chk.base[line]) begin
      int owners = 0, uniques = 0, holders = 0;
      line_data_t d = mem[slice_of(line)].peek(line);
      string where = "memory";
      foreach (cl[a]) begin
        int st = cl[a].state_of(line);
        if (st != `CHX_ST_I) holders++;
        if (st == `CHX_ST_M || st == `CHX_ST_O) begin
          owners++;
          d = cl[a].cache[line].data;
          where = $sformatf("cluster %0d", a);
        end
        if (st == `CHX_ST_M || st == `CHX_ST_E) uniques++;
      end
      if (owners > 1 || uniques > 1 || (uniques == 1 && holders > 1))
        chx_log::error($sformatf(
                       "line %h held by %0d agents with %0d unique and %0d dirty",
                       line,
                       holders,
                       uniques,
                       owners
                       ));
      else begin
        // clean copies must match memory
        foreach (cl[a])
        if (owners == 0 && cl[a].state_of(line) != `CHX_ST_I && cl[a].cache[line].data != d)
          chx_log::error($sformatf("cluster %0d clean copy of %h differs from memory", a, line));
      end
      chk.final_line(line, d, where);
    end
    if (sb != null) begin
      int n;
      foreach (cl[a]) foreach (cl[a].cache[line]) sb.load_done(a, line, cl[a].cache[line].data);
      n = sb.final_check();
      if (n != 0) chx_log::error($sformatf("scoreboard reports %0d mismatches", n));
    end
  endfunction

  function void report_agents();
    longint unsigned done = 0, retries = 0, errs = 0, lat = 0;
    foreach (agents[a]) begin
      done += agents[a].completed;
      retries += agents[a].retries;
      errs += agents[a].errors_seen;
      lat += agents[a].latency_sum;
    end
    $display(
        "requests: %0d completed, %0d retried, %0d error completions, mean latency %0.1f cycles",
        done, retries, errs, done > 0 ? real'(lat) / real'(done) : 0.0);
  endfunction
endclass
