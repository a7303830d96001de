// SoC fabric model between the agents and the four slices

typedef class chx_agent;
typedef class chx_monitor;

typedef struct {
  longint unsigned due;
  bit [`CHX_DAT_W-1:0] bits;
  int target;
} link_item_t;

typedef struct {
  longint unsigned cycle;
  int slice;
  int chan;
  bit [`CHX_DAT_W-1:0] bits;
} port_event_t;

// port log channel codes
typedef enum int {
  CH_REQ = 0, CH_RSP = 1, CH_DAT = 2, CH_SNP = 3, CH_MRSP = 4, CH_MDAT = 5, CH_AR = 6, CH_AW = 7
} chan_t;

class chx_fabric;
  // s_req credits in hand that a first send needs, by class
  localparam int GENERAL_CREDITS = 3;
  localparam int COPY_BACK_CREDITS = 2;
  localparam int REQ_DEPTH = 16;
  localparam int RETRY_LAG = 7;

  chx_cfg cfg;
  virtual chx_slice_if vif[4];
  chx_agent agents[12];
  chx_monitor mon;

  // inbound queues and credits
  bit [`CHX_REQ_W-1:0] req_q[4][$];
  bit [`CHX_REQ_W-1:0] resend_q[4][$];
  bit [`CHX_RSP_W-1:0] rsp_q[4][$];
  dat_flit_t           dat_q[4][$];
  int crd_req[4];
  int crd_rsp[4][2];
  int crd_dat[4];
  link_item_t req_link[4][$];
  link_item_t rsp_link[4][2][$];
  link_item_t dat_link[4][$];
  longint unsigned dat_next[4];
  longint unsigned crd_in_link[4][4][$];   // s_req, s_rsp lane 0, lane 1, s_dat

  // outbound links, buffers and credit returns
  link_item_t snp_link[4][$];
  link_item_t mrsp_link[4][$];
  link_item_t mdat_link[4][$];
  bit [`CHX_SNP_W-1:0] snp_buf[4][$];
  bit [`CHX_RSP_W-1:0] mrsp_buf[4][$];
  bit [`CHX_DAT_W-1:0] mdat_buf[4][$];
  int crd_owed[4][3];
  longint unsigned crd_out_link[4][3][$];
  bit crd_enable;
  bit mdat_hold;
  int hold_req_agent = -1;  // first sends of this agent wait in req_q until released

  // First request after reset, sent in the cycle after the third s_req credit reaches the port,
  // the first cycle in which the reserve lets a general first send go
  int                  ack_watch_agent[4] = '{-1, -1, -1, -1};
  int                  ack_watch_offset[4];
  bit                  ack_watch_done[4];
  bit                  req_direct[4];
  bit                  direct_pending[4];
  bit [`CHX_REQ_W-1:0] direct_flit[4];
  int                  crd_seen[4];
  longint unsigned     first_crd_at[4];
  longint unsigned     open_crd_at[4];
  longint unsigned     first_req_at[4];

  // agent to agent
  link_item_t fwd_link[$];

  // counters for monitors
  int dut_snp_crd[4];
  longint unsigned last_activity;
  port_event_t port_log[$];

  // agent-rule checks at the port
  line_t cb_line[int][bit [7:0]];
  int    ord_wait[int];

  // SnpCleanInvSet delivered and not yet answered, by agent and set, with the snoop's TxnID
  bit [7:0] set_snoop_open[int][bit [11:0]];
  // CleanUniques of the line outstanding when a copy-back was sent for SnpCleanInvSet
  bit    cb_beside[int][bit [7:0]][bit [7:0]];

  // first sends on the link or in the request buffer, by agent and TxnID, and their class
  bit    first_open[4][bit [11:0]];
  int    general_count[4];

  function new(chx_cfg cfg);
    this.cfg = cfg;
  endfunction

  function void reset();
    for (int k = 0; k < 4; k++) begin
      req_q[k].delete();
      resend_q[k].delete();
      rsp_q[k].delete();
      dat_q[k].delete();
      req_link[k].delete();
      dat_link[k].delete();
      snp_link[k].delete();
      mrsp_link[k].delete();
      mdat_link[k].delete();
      snp_buf[k].delete();
      mrsp_buf[k].delete();
      mdat_buf[k].delete();
      crd_req[k] = 0;
      crd_dat[k] = 0;
      req_direct[k] = 0;
      direct_pending[k] = 0;
      ack_watch_agent[k] = -1;
      ack_watch_done[k] = 0;
      crd_seen[k] = 0;
      first_crd_at[k] = 0;
      open_crd_at[k] = 0;
      first_req_at[k] = 0;
      dat_next[k] = 0;
      dut_snp_crd[k] = 0;
      for (int l = 0; l < 2; l++) begin
        crd_rsp[k][l] = 0;
        rsp_link[k][l].delete();
      end
      for (int c = 0; c < 4; c++) crd_in_link[k][c].delete();
      for (int c = 0; c < 3; c++) begin
        crd_owed[k][c] = 0;
        crd_out_link[k][c].delete();
      end
    end
    fwd_link.delete();
    foreach (first_open[k]) begin
      first_open[k].delete();
      general_count[k] = 0;
    end
    cb_line.delete();
    set_snoop_open.delete();
    cb_beside.delete();
    ord_wait.delete();
    crd_enable = 0;
    hold_req_agent = -1;
    drive_idle();
  endfunction

  // Our receive buffers announce their depth once the node is out of reset
  function void start_credits();
    crd_enable = 1;
    for (int k = 0; k < 4; k++) begin
      crd_owed[k][0] = cfg.snp_depth;
      crd_owed[k][1] = cfg.mrsp_depth;
      crd_owed[k][2] = cfg.mdat_depth;
    end
  endfunction

  function void drive_idle();
    for (int k = 0; k < 4; k++) begin
      vif[k].s_req_valid = 0;
      vif[k].s_req_flit  = '0;
      vif[k].s_rsp_valid = 0;
      vif[k].s_rsp_flit  = '0;
      vif[k].s_dat_valid = 0;
      vif[k].s_dat_flit  = '0;
      vif[k].m_snp_crd   = 0;
      vif[k].m_rsp_crd   = 0;
      vif[k].m_dat_crd   = 0;
    end
  endfunction

  // agent side
  function void send_req(int slice, req_flit_t r);
    int a = int'(r.srcid);
    if ((r.opcode == `CHX_OP_WRITE_BACK || r.opcode == `CHX_OP_EVICT) && a < 12 &&
        set_snoop_open.exists(a) && set_snoop_open[a].exists(r.addr[11:0]))
      foreach (agents[a].txns[id])
        if (agents[a].txns[id].op == `CHX_OP_CLEAN_UNIQUE && agents[a].txns[id].line == r.addr)
          cb_beside[a][r.txnid][id] = 1;
    req_q[slice].push_back(req_pack(r));
  endfunction

  // A granted resend takes the next s_req credit, ahead of new requests
  function void send_resend(int slice, req_flit_t r);
    resend_q[slice].push_back(req_pack(r));
  endfunction

  // Put a response on the s_rsp port in the cycle given, ahead of the link, with a credit in hand
  function bit inject_rsp(int slice, rsp_flit_t r, longint unsigned at);
    link_item_t it;
    for (int l = 0; l < 2; l++)
      if (crd_rsp[slice][l] > 0) begin
        crd_rsp[slice][l]--;
        it.due  = at;
        it.bits = rsp_pack(r);
        it.target = slice;
        rsp_link[slice][l].push_front(it);
        return 1;
      end
    return 0;
  endfunction

  function void send_rsp(int slice, rsp_flit_t r);
    int a = int'(r.agent);
    if (r.opcode == `CHX_RSP_SNP_RESP && set_snoop_open.exists(a))
      foreach (set_snoop_open[a][key])
        if (key[1:0] == 2'(slice) && set_snoop_open[a][key] == r.txnid) set_snoop_open[a].delete(key);
    rsp_q[slice].push_back(rsp_pack(r));
  endfunction

  // A response still waiting for a credit or on its link
  function bit rsp_waiting(int slice, rsp_flit_t r);
    bit [`CHX_RSP_W-1:0] bits = rsp_pack(r);
    foreach (rsp_q[slice][i]) if (rsp_q[slice][i] == bits) return 1;
    for (int l = 0; l < 2; l++)
    foreach (rsp_link[slice][l][i]) if (rsp_link[slice][l][i].bits[`CHX_RSP_W-1:0] == bits) return 1;
    return 0;
  endfunction

  function void send_dat(int slice, dat_flit_t beats[2]);
    dat_q[slice].push_back(beats[0]);
    dat_q[slice].push_back(beats[1]);
  endfunction

  function void forward_dat(int target, dat_flit_t beats[2]);
    for (int b = 0; b < 2; b++) begin
      link_item_t it;
      it.due = chx_log::cycle + cfg.link_lat + b;
      it.bits = dat_pack(beats[b]);
      it.target = target;
      fwd_link.push_back(it);
    end
  endfunction

  function void log_port(int slice, chan_t chan, bit [`CHX_DAT_W-1:0] bits);
    port_event_t e;
    if (!cfg.log_ports) return;
    e.cycle = chx_log::cycle;
    e.slice = slice;
    e.chan  = int'(chan);
    e.bits  = bits;
    port_log.push_back(e);
  endfunction

  // Sample the node's outputs of this cycle
  function void sample();
    longint unsigned now = chx_log::cycle;
    for (int k = 0; k < 4; k++) begin
      link_item_t it;
      it.target = k;
      if (vif[k].s_req_crd) begin
        if (first_crd_at[k] == 0) first_crd_at[k] = now;
        crd_seen[k]++;
        if (crd_seen[k] == GENERAL_CREDITS) open_crd_at[k] = now;
        if (req_direct[k] && crd_seen[k] >= GENERAL_CREDITS && req_q[k].size() > 0) begin
          direct_flit[k] = req_q[k].pop_front();
          direct_pending[k] = 1;
          req_direct[k] = 0;
        end else crd_in_link[k][0].push_back(now + cfg.link_lat + cfg.crd_delay);
      end
      if (vif[k].s_rsp_crd[0]) crd_in_link[k][1].push_back(now + cfg.link_lat + cfg.crd_delay);
      if (vif[k].s_rsp_crd[1]) crd_in_link[k][2].push_back(now + cfg.link_lat + cfg.crd_delay);
      if (vif[k].s_dat_crd) crd_in_link[k][3].push_back(now + cfg.link_lat + cfg.crd_delay);
      if (vif[k].m_snp_valid) begin
        it.due  = now + cfg.link_lat;
        it.bits = vif[k].m_snp_flit;
        snp_link[k].push_back(it);
        log_port(k, CH_SNP, it.bits);
        dut_snp_crd[k]--;
        last_activity = now;
      end
      if (mon != null && mon.obs[k].acc_valid) close_first(k, {mon.obs[k].acc_agent, mon.obs[k].acc_txnid});
      if (vif[k].m_rsp_valid) begin
        rsp_flit_t r = rsp_unpack(vif[k].m_rsp_flit);
        it.due  = now + cfg.link_lat;
        it.bits = vif[k].m_rsp_flit;
        if (r.opcode != `CHX_RSP_PCRD_GRANT) close_first(k, {r.agent, r.txnid});
        rule_rsp(r);
        mrsp_link[k].push_back(it);
        log_port(k, CH_MRSP, it.bits);
        last_activity = now;
      end
      if (vif[k].m_dat_valid) begin
        dat_flit_t d = dat_unpack(vif[k].m_dat_flit);
        // CompAck of a watched agent's read, at the slice a set number of cycles after beat 1
        if (d.beat && int'(d.agent) == ack_watch_agent[k] && d.dbid >= `CHX_NUM_TRK) begin
          rsp_flit_t a = '{opcode: `CHX_RSP_COMP_ACK, agent: d.agent, txnid: d.dbid, default: 0};
          if (!inject_rsp(k, a, now + ack_watch_offset[k]))
            chx_log::error($sformatf("slice %0d: no s_rsp credit for the timed CompAck", k));
          ack_watch_agent[k] = -1;
          ack_watch_done[k] = 1;
        end
        it.due  = now + cfg.link_lat;
        it.bits = vif[k].m_dat_flit;
        mdat_link[k].push_back(it);
        log_port(k, CH_MDAT, it.bits);
        last_activity = now;
      end
    end
  endfunction

  // Deliver arrivals to our buffers and the agents
  function void deliver();
    longint unsigned now = chx_log::cycle;
    for (int k = 0; k < 4; k++) begin
      for (int c = 0; c < 4; c++)
        while (crd_in_link[k][c].size() > 0 && crd_in_link[k][c][0] <= now) begin
          void'(crd_in_link[k][c].pop_front());
          case (c)
            0: crd_req[k]++;
            1: crd_rsp[k][0]++;
            2: crd_rsp[k][1]++;
            default: crd_dat[k]++;
          endcase
        end
      while (snp_link[k].size() > 0 && snp_link[k][0].due <= now)
        snp_buf[k].push_back(snp_link[k].pop_front().bits[`CHX_SNP_W-1:0]);
      while (mrsp_link[k].size() > 0 && mrsp_link[k][0].due <= now)
        mrsp_buf[k].push_back(mrsp_link[k].pop_front().bits[`CHX_RSP_W-1:0]);
      while (mdat_link[k].size() > 0 && mdat_link[k][0].due <= now)
        mdat_buf[k].push_back(mdat_link[k].pop_front().bits);
      if (snp_buf[k].size() > cfg.snp_depth) chx_log::error($sformatf("slice %0d m_snp sent without credit", k));
      if (mrsp_buf[k].size() > cfg.mrsp_depth) chx_log::error($sformatf("slice %0d m_rsp sent without credit", k));
      if (mdat_buf[k].size() > cfg.mdat_depth) chx_log::error($sformatf("slice %0d m_dat sent without credit", k));

      // snoops are replicated per target vector
      if (snp_buf[k].size() > 0 && !hold() && !(cfg.snp_hold_pct > 0 && $urandom_range(99) < cfg.snp_hold_pct))
      begin
        snp_flit_t s = snp_unpack(snp_buf[k].pop_front());
        if (s.tgtvec == 0) chx_log::error($sformatf("slice %0d snoop with empty target vector", k));
        for (int a = 0; a < 8; a++)
          if (s.tgtvec[a]) begin
            if (s.opcode == `CHX_SNP_CLEAN_INV_SET) set_snoop_open[a][s.addr[11:0]] = s.txnid;
            agents[a].recv_snp(k, s);
          end
        crd_owed[k][0]++;
      end
      if (mrsp_buf[k].size() > 0 && !hold()) begin
        rsp_flit_t r = rsp_unpack(mrsp_buf[k].pop_front());
        // a SRCID above 11 names no agent, and its Comp FAULT is dropped here
        if (r.agent < 12) agents[r.agent].recv_rsp(k, r);
        else if (!(r.opcode == `CHX_RSP_COMP && r.err == `CHX_ERR_FAULT))
          chx_log::error($sformatf("slice %0d m_rsp to agent %0d", k, r.agent));
        crd_owed[k][1]++;
      end
      if (mdat_buf[k].size() > 0 && !hold() && !mdat_hold) begin
        dat_flit_t d = dat_unpack(mdat_buf[k].pop_front());
        if (d.agent < 12) agents[d.agent].recv_dat(k, d);
        else chx_log::error($sformatf("slice %0d m_dat to agent %0d", k, d.agent));
        crd_owed[k][2]++;
      end
    end
    while (fwd_link.size() > 0 && fwd_link[0].due <= now) begin
      link_item_t it = fwd_link.pop_front();
      agents[it.target].recv_dat(-1, dat_unpack(it.bits));
    end
  endfunction

  // Agent rules: no request to a line with an own copy-back pending, ordered writes one DBIDResp apart
  function void check_rules(req_flit_t r);
    int a = int'(r.srcid);
    // A CleanUnique outstanding when its cluster gave the line up for SnpCleanInvSet may arrive
    // after that copy-back, because copy-backs pass general requests here
    if (cb_line.exists(a))
      foreach (cb_line[a][id])
        if (cb_line[a][id] == r.addr && id != r.txnid &&
            !(r.opcode == `CHX_OP_CLEAN_UNIQUE && cb_beside.exists(a) && cb_beside[a].exists(id) &&
              cb_beside[a][id].exists(r.txnid)))
          chx_log::error($sformatf("agent %0d sent %s for %h while its copy-back is pending", a,
                                   req_name(r.opcode), r.addr));
    if (r.opcode == `CHX_OP_WRITE_BACK || r.opcode == `CHX_OP_EVICT) cb_line[a][r.txnid] = r.addr;
    if (r.opcode == `CHX_OP_WRITE_UNIQUE && r.order) begin
      if (ord_wait.exists(a) && ord_wait[a] != int'(r.txnid))
        chx_log::error($sformatf("agent %0d sent an ordered write before the previous DBIDResp", a));
      ord_wait[a] = int'(r.txnid);
    end
  endfunction

  function void rule_rsp(rsp_flit_t r);
    int a = int'(r.agent);
    if (r.opcode == `CHX_RSP_COMP || r.opcode == `CHX_RSP_COMP_DBID_RESP)
      if (cb_line.exists(a) && cb_line[a].exists(r.txnid)) begin
        cb_line[a].delete(r.txnid);
        if (cb_beside.exists(a)) cb_beside[a].delete(r.txnid);
      end
    if ((r.opcode == `CHX_RSP_DBID_RESP || r.opcode == `CHX_RSP_COMP) && ord_wait.exists(a) &&
        ord_wait[a] == int'(r.txnid))
      ord_wait.delete(a);
  endfunction

  static function bit general_first(bit [`CHX_REQ_W-1:0] bits);
    req_flit_t r = req_unpack(bits);
    return r.allowretry && r.opcode != `CHX_OP_WRITE_BACK && r.opcode != `CHX_OP_EVICT;
  endfunction

  static function int credits_needed(bit [`CHX_REQ_W-1:0] bits);
    req_flit_t r = req_unpack(bits);
    if (!r.allowretry) return 1;
    return general_first(bits) ? GENERAL_CREDITS : COPY_BACK_CREDITS;
  endfunction

  // First sends are counted from their credit until their acceptance event or their RetryAck. A
  // RetryAck leaves the slice some cycles after it freed the entry (up to four in the core's
  // response queue and two in the output delay), and an acceptance event comes a cycle late, so
  // this count may run up to 7 above the buffer's. The exact bounds of 14 and 15 are asserted on
  // the buffer itself by the ingress checker.
  function void note_sent(int slice, bit [`CHX_REQ_W-1:0] bits, int credits);
    req_flit_t r = req_unpack(bits);
    if (credits < credits_needed(bits))
      chx_log::error($sformatf("slice %0d: request sent with %0d credits in hand, the reserve asks for %0d",
                               slice, credits, credits_needed(bits)));
    if (!r.allowretry) return;
    first_open[slice][{r.srcid, r.txnid}] = general_first(bits);
    if (general_first(bits)) general_count[slice]++;
    if (general_count[slice] > REQ_DEPTH + 1 - GENERAL_CREDITS + RETRY_LAG)
      chx_log::error($sformatf("slice %0d has %0d general first sends on the link or in its buffer, above %0d",
                               slice, general_count[slice], REQ_DEPTH + 1 - GENERAL_CREDITS + RETRY_LAG));
    if (first_open[slice].size() > REQ_DEPTH + 1 - COPY_BACK_CREDITS + RETRY_LAG)
      chx_log::error($sformatf("slice %0d has %0d first sends on the link or in its buffer, above %0d",
                               slice, first_open[slice].size(), REQ_DEPTH + 1 - COPY_BACK_CREDITS + RETRY_LAG));
  endfunction

  function void close_first(int slice, bit [11:0] key);
    if (!first_open[slice].exists(key)) return;
    if (first_open[slice][key]) general_count[slice]--;
    first_open[slice].delete(key);
  endfunction

  // The next request for the link: a resend, else the oldest first send that the credits in hand
  // allow and no hold keeps back, so copy-backs pass general requests that wait for credits
  function int next_req(int slice);
    if (crd_req[slice] == 0) return -2;
    if (resend_q[slice].size() > 0) return -1;
    for (int i = 0; i < req_q[slice].size(); i++)
      if (crd_req[slice] >= credits_needed(req_q[slice][i]) &&
          int'(req_unpack(req_q[slice][i]).srcid) != hold_req_agent)
        return i;
    return -2;
  endfunction

  function bit hold();
    return cfg.hold_pct > 0 && ($urandom_range(99) < cfg.hold_pct);
  endfunction

  // Move queued flits onto the links and drive this cycle's port inputs
  function void drive();
    longint unsigned now = chx_log::cycle;
    for (int k = 0; k < 4; k++) begin
      link_item_t it;
      int pick = next_req(k);
      if (pick >= -1) begin
        it.due  = now + cfg.link_lat;
        if (pick < 0) it.bits = resend_q[k].pop_front();
        else begin
          it.bits = req_q[k][pick];
          req_q[k].delete(pick);
        end
        note_sent(k, it.bits[`CHX_REQ_W-1:0], crd_req[k]);
        crd_req[k]--;
        req_link[k].push_back(it);
      end
      for (int l = 0; l < 2; l++)
        if (rsp_q[k].size() > 0 && crd_rsp[k][l] > 0) begin
          crd_rsp[k][l]--;
          it.due  = now + cfg.link_lat;
          it.bits = rsp_q[k].pop_front();
          rsp_link[k][l].push_back(it);
        end
      // beats go back to back, or one at a time with gaps and interleaving under back-pressure
      if (cfg.hold_pct == 0) begin
        if (dat_q[k].size() > 1 && crd_dat[k] > 1 && dat_next[k] <= now + cfg.link_lat) begin
          crd_dat[k] -= 2;
          for (int b = 0; b < 2; b++) begin
            it.due  = now + cfg.link_lat + b;
            it.bits = dat_pack(dat_q[k].pop_front());
            dat_link[k].push_back(it);
          end
          dat_next[k] = now + cfg.link_lat + 2;
        end
      end else if (dat_q[k].size() > 0 && crd_dat[k] > 0 && dat_next[k] <= now + cfg.link_lat && !hold()) begin
        if (dat_q[k].size() > 2 && dat_q[k][0].beat && !dat_q[k][1].beat && $urandom_range(3) == 0) begin
          dat_flit_t other = dat_q[k][1];
          dat_q[k].delete(1);
          dat_q[k].push_front(other);
        end
        crd_dat[k]--;
        it.due  = now + cfg.link_lat;
        it.bits = dat_pack(dat_q[k].pop_front());
        dat_link[k].push_back(it);
        dat_next[k] = now + cfg.link_lat + 1;
      end

      // port inputs
      vif[k].s_req_valid = 0;
      vif[k].s_rsp_valid = 0;
      vif[k].s_dat_valid = 0;
      if (direct_pending[k] && open_crd_at[k] < now) begin
        direct_pending[k] = 0;
        first_req_at[k] = now;
        it.due  = now;
        it.bits = '0;
        it.bits[`CHX_REQ_W-1:0] = direct_flit[k];
        note_sent(k, direct_flit[k], crd_seen[k]);
        req_link[k].push_front(it);
      end
      if (req_link[k].size() > 0 && req_link[k][0].due <= now) begin
        it = req_link[k].pop_front();
        check_rules(req_unpack(it.bits[`CHX_REQ_W-1:0]));
        if (mon != null) mon.note_arrival(k, req_unpack(it.bits[`CHX_REQ_W-1:0]));
        vif[k].s_req_valid = 1;
        vif[k].s_req_flit = it.bits[`CHX_REQ_W-1:0];
        log_port(k, CH_REQ, it.bits);
        last_activity = now;
      end
      for (int l = 0; l < 2; l++)
        if (rsp_link[k][l].size() > 0 && rsp_link[k][l][0].due <= now) begin
          it = rsp_link[k][l].pop_front();
          vif[k].s_rsp_valid[l] = 1;
          vif[k].s_rsp_flit[l*`CHX_RSP_W+:`CHX_RSP_W] = it.bits[`CHX_RSP_W-1:0];
          log_port(k, CH_RSP, it.bits);
          last_activity = now;
        end
      if (dat_link[k].size() > 0 && dat_link[k][0].due <= now) begin
        it = dat_link[k].pop_front();
        vif[k].s_dat_valid = 1;
        vif[k].s_dat_flit = it.bits;
        log_port(k, CH_DAT, it.bits);
        last_activity = now;
      end

      // our credit returns, one pulse per channel per cycle
      for (int c = 0; c < 3; c++)
        if (crd_enable && crd_owed[k][c] > 0) begin
          crd_owed[k][c]--;
          crd_out_link[k][c].push_back(now + cfg.link_lat + cfg.crd_delay);
        end
      vif[k].m_snp_crd = 0;
      vif[k].m_rsp_crd = 0;
      vif[k].m_dat_crd = 0;
      if (crd_out_link[k][0].size() > 0 && crd_out_link[k][0][0] <= now) begin
        void'(crd_out_link[k][0].pop_front());
        vif[k].m_snp_crd = 1;
        dut_snp_crd[k]++;
      end
      if (crd_out_link[k][1].size() > 0 && crd_out_link[k][1][0] <= now) begin
        void'(crd_out_link[k][1].pop_front());
        vif[k].m_rsp_crd = 1;
      end
      if (crd_out_link[k][2].size() > 0 && crd_out_link[k][2][0] <= now) begin
        void'(crd_out_link[k][2].pop_front());
        vif[k].m_dat_crd = 1;
      end
    end
  endfunction

  function int pending();
    int n = fwd_link.size();
    for (int k = 0; k < 4; k++)
      n += req_q[k].size() + resend_q[k].size() + direct_pending[k] + rsp_q[k].size() + dat_q[k].size()
         + req_link[k].size()
         + dat_link[k].size()
         + rsp_link[k][0].size() + rsp_link[k][1].size() + snp_link[k].size() + mrsp_link[k].size()
         + mdat_link[k].size() + snp_buf[k].size() + mrsp_buf[k].size() + mdat_buf[k].size();
    return n;
  endfunction
endclass
