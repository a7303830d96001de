// AXI4 memory behind one slice: fixed latency, random ready, out-of-order completion

typedef struct {
  bit [`CHX_ARID_W-1:0] id;
  line_t                line;
  longint unsigned      due;
  bit [1:0]             resp;
  int                   err_beat;  // the one beat that carries resp, or -1 for both
} rd_item_t;

typedef struct {
  bit [255:0] data;
  bit [31:0]  strb;
  bit         last;
} w_beat_t;

typedef struct {
  longint unsigned cycle;
  bit              write;
  int              id;
  bit [1:0]        resp;
} axi_err_t;

typedef struct {
  bit [`CHX_AWID_W-1:0] id;
  line_t                line;
  longint unsigned      due;
  line_data_t           data;
  bit [63:0]            mask;
  int                   beats;
  bit [1:0]             resp;
} wr_item_t;

class chx_axi_mem;
  int slice;
  chx_cfg cfg;
  chx_check chk;
  virtual chx_slice_if vif;
  line_data_t store[line_t];
  bit slverr_line[line_t];
  bit decerr_line[line_t];
  int slverr_beat[line_t];  // SLVERR on this beat of the line's reads only
  bit [1:0] bresp_line[line_t];

  rd_item_t rd_wait[$];
  rd_item_t rd_cur;
  int rd_beat;  // -1 when no burst is on R
  rd_item_t rd_open[$];  // bursts whose second beat is still owed
  wr_item_t aw_q[$];  // AW taken, W beats pending
  w_beat_t w_q[$];
  wr_item_t wr_wait[$];
  wr_item_t b_cur;
  bit b_busy;
  bit rd_id_busy[int];
  bit wr_id_busy[int];
  int writes_seen;
  bit ar_pending;  // ARVALID high without ARREADY in the last cycle
  longint unsigned ar_log[line_t][$];
  longint unsigned aw_log[line_t][$];

  // protocol checker: payload of a valid still waiting for its handshake
  bit ar_wait, aw_wait, w_wait;
  int w_covered;  // W beats that presented AWs still allow
  int strobes_dropped;
  bit [`CHX_ARID_W+`CHX_AXI_ADDR_W-1:0] ar_held;
  bit [`CHX_AWID_W+`CHX_AXI_ADDR_W-1:0] aw_held;
  bit [`CHX_DATA_W+`CHX_BE_W:0] w_held;
  bit w_taken;  // a W beat was taken at the falling edge for the coming rising edge
  w_beat_t w_taken_beat;
  longint unsigned ar_since, aw_since, w_since;
  longint unsigned fence_at;  // cycle c of a safe state, 0 while running normally
  int violations;
  axi_err_t err_sent[$];
  longint unsigned last_r, last_b;
  bit hold_ar, hold_aw, hold_w;  // keep a ready low, so that a valid waits at the port
  bit hold_b;  // send no B response, so that every AWID stays in use
  bit aw_waits_w;  // AWREADY waits for WVALID, as AXI allows a subordinate to
  bit interleave_r;  // every due burst sends its first beat, oldest first, before any second beat
  bit hold_r;  // start no R burst
  longint unsigned b_log[line_t][$];

  // occupancy for the monitors
  int rd_out, wr_out;
  int rd_out_max, wr_out_max;
  longint unsigned last_activity;

  function new(int slice, chx_cfg cfg, chx_check chk);
    this.slice = slice;
    this.cfg   = cfg;
    this.chk   = chk;
  endfunction

  // Drops every transfer in flight; the backing store survives a reset
  function void reset();
    rd_wait.delete();
    rd_open.delete();
    aw_q.delete();
    w_q.delete();
    wr_wait.delete();
    rd_id_busy.delete();
    wr_id_busy.delete();
    rd_beat = -1;
    b_busy = 0;
    ar_pending = 0;
    rd_out = 0;
    wr_out = 0;
    writes_seen = 0;
    ar_wait = 0;
    aw_wait = 0;
    w_wait = 0;
    w_taken = 0;
    w_covered = 0;
    strobes_dropped = 0;
    fence_at = 0;
    hold_ar = 0;
    hold_aw = 0;
    hold_w = 0;
    hold_b = 0;
    aw_waits_w = 0;
    interleave_r = 0;
    hold_r = 0;
    err_sent.delete();
    vif.arready = 0;
    vif.awready = 0;
    vif.wready  = 0;
    vif.rvalid  = 0;
    vif.rid     = '0;
    vif.rdata   = '0;
    vif.rresp   = '0;
    vif.rlast   = 0;
    vif.bvalid  = 0;
    vif.bid     = '0;
    vif.bresp   = '0;
  endfunction

  function line_data_t peek(line_t line);
    return store.exists(line) ? store[line] : chk.init_line(line);
  endfunction

  function bit write_pending(line_t line);
    foreach (aw_q[i]) if (aw_q[i].line == line) return 1;
    foreach (wr_wait[i]) if (wr_wait[i].line == line) return 1;
    return b_busy && b_cur.line == line;
  endfunction

  function int lat(int base);
    return base + (cfg.lat_jitter > 0 ? $urandom_range(cfg.lat_jitter) : 0);
  endfunction

  function bit chance(int pct);
    return pct >= 100 || $urandom_range(99) < pct;
  endfunction

  // Handshakes at the coming clock edge: the node's values of this cycle against the ones we drive
  function void handshakes();
    longint unsigned now = chx_log::cycle;
    line_t line;

    check_rules();

    if (vif.arvalid && vif.arready) begin
      rd_item_t r;
      line = vif.araddr[`CHX_PA_W-1:`CHX_OFFSET_W];
      if (vif.araddr[5:0] != 0 || vif.arlen != `CHX_AXI_LEN || vif.arsize != `CHX_AXI_SIZE ||
          vif.arburst != `CHX_AXI_BURST_INCR)
        chx_log::error($sformatf(
                       "slice %0d AR %h len %0d size %0d burst %0d",
                       slice,
                       vif.araddr,
                       vif.arlen,
                       vif.arsize,
                       vif.arburst
                       ));
      if (slice_of(line) != slice)
        chx_log::error($sformatf("slice %0d reads line %h", slice, line));
      if (rd_id_busy.exists(int'(vif.arid)))
        chx_log::error($sformatf("slice %0d ARID %0d reused", slice, vif.arid));
      if (write_pending(line))
        chx_log::error($sformatf("slice %0d read of %h passes its write", slice, line));
      rd_id_busy[int'(vif.arid)] = 1;
      ar_log[line].push_back(now);
      r.id = vif.arid;
      r.line = line;
      r.due = now + lat(cfg.rd_lat);
      r.resp = `CHX_AXI_OKAY;
      r.err_beat = -1;
      if (slverr_beat.exists(line)) begin
        r.resp = `CHX_AXI_SLVERR;
        r.err_beat = slverr_beat[line];
      end
      if (slverr_line.exists(line) || (cfg.err_pct > 0 && $urandom_range(99) < cfg.err_pct))
        r.resp = `CHX_AXI_SLVERR;
      if (decerr_line.exists(line)) r.resp = `CHX_AXI_DECERR;
      rd_wait.push_back(r);
      rd_out++;
      last_activity = now;
    end

    if (vif.rvalid && vif.rready) begin
      if (vif.rresp[1])
        err_sent.push_back('{cycle: now, write: 0, id: int'(vif.rid), resp: vif.rresp});
      last_r = now;
      if (interleave_r && rd_beat == 0) begin
        rd_open.push_back(rd_cur);
        rd_beat = -1;
      end else rd_beat++;
      if (rd_beat == 2) begin
        rd_id_busy.delete(int'(rd_cur.id));
        rd_beat = -1;
        rd_out--;
      end
      last_activity = now;
    end

    if (vif.awvalid && vif.awready) begin
      wr_item_t w;
      line = vif.awaddr[`CHX_PA_W-1:`CHX_OFFSET_W];
      if (vif.awaddr[5:0] != 0 || vif.awlen != `CHX_AXI_LEN || vif.awsize != `CHX_AXI_SIZE ||
          vif.awburst != `CHX_AXI_BURST_INCR)
        chx_log::error($sformatf(
                       "slice %0d AW %h len %0d size %0d burst %0d",
                       slice,
                       vif.awaddr,
                       vif.awlen,
                       vif.awsize,
                       vif.awburst
                       ));
      if (slice_of(line) != slice)
        chx_log::error($sformatf("slice %0d writes line %h", slice, line));
      if (wr_id_busy.exists(int'(vif.awid)))
        chx_log::error($sformatf("slice %0d AWID %0d reused", slice, vif.awid));
      if (write_pending(line))
        chx_log::error($sformatf("slice %0d second write of %h in flight", slice, line));
      wr_id_busy[int'(vif.awid)] = 1;
      aw_log[line].push_back(now);
      w.id = vif.awid;
      w.line = line;
      w.beats = 0;
      w.mask = '0;
      w.data = '0;
      w.resp = `CHX_AXI_OKAY;
      aw_q.push_back(w);
      wr_out++;
      last_activity = now;
    end

    // W beats may arrive ahead of their AW
    w_taken = vif.wvalid && vif.wready;
    if (w_taken) begin
      w_taken_beat = '{data: vif.wdata, strb: vif.wstrb, last: vif.wlast};
      w_q.push_back(w_taken_beat);
      last_activity = now;
    end
    while (aw_q.size() > 0 && w_q.size() > 0) begin
      w_beat_t wb = w_q.pop_front();
      int b = aw_q[0].beats;
      aw_q[0].data[b*256+:256] = wb.data;
      aw_q[0].mask[b*32+:32]   = wb.strb;
      aw_q[0].beats++;
      if (wb.last != (b == 1)) chx_log::error($sformatf("slice %0d WLAST on beat %0d", slice, b));
      if (b == 1) begin
        wr_item_t w = aw_q.pop_front();
        w.due = now + lat(cfg.wr_lat);
        if (writes_seen == 0) w.due += cfg.first_wr_extra;
        writes_seen++;
        wr_wait.push_back(w);
      end
    end
    if (w_q.size() > 8)
      chx_log::error($sformatf("slice %0d has %0d W beats without an AW", slice, w_q.size()));

    if (vif.bvalid && vif.bready) begin
      if (vif.bresp[1])
        err_sent.push_back('{cycle: now, write: 1, id: int'(vif.bid), resp: vif.bresp});
      last_b = now;
      b_log[b_cur.line].push_back(now);
      b_busy = 0;
      wr_id_busy.delete(int'(b_cur.id));
      wr_out--;
      last_activity = now;
    end

    ar_pending = vif.arvalid && !vif.arready;
  endfunction

  // A test hook forced between two edges can drop WSTRB of a presented W beat after we took the
  // beat at the falling edge, so its strobes are read again at the rising edge. The beat is the
  // newest in the W queue, beat 0 of the oldest open AW, or beat 1 of the newest write.
  function void check_edge();
    if (!w_taken) return;
    w_taken = 0;
    if (vif.wvalid !== 1'b1 || vif.wdata != w_taken_beat.data || vif.wlast != w_taken_beat.last ||
        (vif.wstrb != 0 && vif.wstrb != w_taken_beat.strb))
      violation("W beat changed beyond its strobes before its handshake edge");
    if (vif.wstrb == w_taken_beat.strb) return;
    if (w_q.size() > 0) w_q[$].strb = vif.wstrb;
    else if (aw_q.size() > 0 && aw_q[0].beats == 1) aw_q[0].mask[31:0] = vif.wstrb;
    else wr_wait[$].mask[63:32] = vif.wstrb;
  endfunction

  function void sample ();
    if (rd_out > rd_out_max) rd_out_max = rd_out;
    if (wr_out > wr_out_max) wr_out_max = wr_out;
  endfunction

  // Drive the next cycle's outputs
  function void drive();
    longint unsigned now = chx_log::cycle;

    // R: pick any due read, so IDs complete out of order
    if (rd_beat < 0 && !hold_r) begin
      int due_idx[$];
      foreach (rd_wait[i]) if (rd_wait[i].due <= now) due_idx.push_back(i);
      if (due_idx.size() > 0) begin
        int pick = interleave_r ? due_idx[0] : due_idx[$urandom_range(due_idx.size()-1)];
        rd_cur = rd_wait[pick];
        rd_wait.delete(pick);
        rd_beat = 0;
      end else if (rd_open.size() > 0) begin
        rd_cur  = rd_open.pop_front();
        rd_beat = 1;
      end
    end
    if (rd_beat >= 0 && (vif.rvalid || chance(cfg.rvalid_pct))) begin
      line_data_t d = peek(rd_cur.line);
      vif.rvalid = 1;
      vif.rid    = rd_cur.id;
      vif.rdata  = d[rd_beat*256+:256];
      vif.rresp  = rd_cur.err_beat < 0 || rd_cur.err_beat == rd_beat ? rd_cur.resp : `CHX_AXI_OKAY;
      vif.rlast  = rd_beat == 1;
    end else vif.rvalid = 0;

    // B: apply the write when its response is sent
    if (!b_busy && !hold_b) begin
      int due_idx[$];
      foreach (wr_wait[i]) if (wr_wait[i].due <= now) due_idx.push_back(i);
      if (due_idx.size() > 0) begin
        int pick = due_idx[$urandom_range(due_idx.size()-1)];
        line_data_t d;
        b_cur = wr_wait[pick];
        wr_wait.delete(pick);
        d = peek(b_cur.line);
        for (int i = 0; i < 64; i++) if (b_cur.mask[i]) d[i*8+:8] = b_cur.data[i*8+:8];
        store[b_cur.line] = d;
        b_busy = 1;
      end
    end
    vif.bvalid = b_busy;
    vif.bid = b_cur.id;
    vif.bresp = bresp_line.exists(b_cur.line) ? bresp_line[b_cur.line] : `CHX_AXI_OKAY;

    vif.arready = !hold_ar && chance(cfg.ready_pct);
    vif.awready = !hold_aw && chance(cfg.ready_pct) &&
        (!aw_waits_w || vif.wvalid || w_q.size() > 0);
    vif.wready = !hold_w && chance(cfg.ready_pct);
    handshakes();
  endfunction

  // AXI rules on the node's side, checked every cycle and in the safe state too
  function void check_rules();
    longint unsigned now = chx_log::cycle;
    bit [`CHX_ARID_W+`CHX_AXI_ADDR_W-1:0] ar = {vif.arid, vif.araddr};
    bit [`CHX_AWID_W+`CHX_AXI_ADDR_W-1:0] aw = {vif.awid, vif.awaddr};
    bit [`CHX_DATA_W+`CHX_BE_W:0] w = {vif.wdata, vif.wstrb, vif.wlast};

    // valid held with a stable payload until its handshake
    if (ar_wait && (!vif.arvalid || ar != ar_held))
      violation("ARVALID dropped or AR payload changed before ARREADY");
    if (aw_wait && (!vif.awvalid || aw != aw_held))
      violation("AWVALID dropped or AW payload changed before AWREADY");
    // a presented W beat that fails its port-buffer check keeps its data and drops its strobes
    if (w_wait && w != w_held && vif.wvalid && vif.wstrb == 0 &&
        {vif.wdata, vif.wlast} == {w_held[`CHX_DATA_W+`CHX_BE_W:`CHX_BE_W+1], w_held[0]})
      strobes_dropped++;
    else if (w_wait && (!vif.wvalid || w != w_held))
      violation("WVALID dropped or W payload changed before WREADY");
    // a W beat may go once its AW is presented, so an AW counts from its first cycle at the port
    if (vif.awvalid && !aw_wait) w_covered += 2;
    if (vif.wvalid && !w_wait && w_covered == 0) violation("W beat presented before its AW");
    if (vif.wvalid && vif.wready && w_covered > 0) w_covered--;
    if (vif.arvalid && !ar_wait) ar_since = now;
    if (vif.awvalid && !aw_wait) aw_since = now;
    if (vif.wvalid && !w_wait) w_since = now;

    // in the safe state only what was presented in cycle c, and the W beats that close bursts
    if (fence_at != 0) begin
      if (vif.arvalid && ar_since > fence_at) violation("new AR after the fence");
      if (vif.awvalid && aw_since > fence_at) violation("new AW after the fence");
      if (vif.wvalid && vif.wready && w_since > fence_at && (vif.wstrb != 0 || vif.wdata != 0))
        violation("W beat after the fence with data or strobes");
    end

    ar_wait = vif.arvalid && !vif.arready;
    aw_wait = vif.awvalid && !vif.awready;
    w_wait  = vif.wvalid && !vif.wready;
    ar_held = ar;
    aw_held = aw;
    w_held  = w;
  endfunction

  function void violation(string what);
    violations++;
    chx_log::error($sformatf("slice %0d AXI: %s", slice, what));
  endfunction

  // Write bursts whose AW or W beats are still incomplete
  function int open_bursts();
    return aw_q.size() + (w_q.size() + 1) / 2;
  endfunction

  function int pending();
    return rd_wait.size() + rd_open.size() + aw_q.size() + wr_wait.size() + (rd_beat >= 0) + b_busy;
  endfunction
endclass
