// Reference model of the tracker, written from the core contract

typedef logic [`CHX_REQ_W-1:0] trk_req_t;
typedef logic [`CHX_PLAN_W-1:0] trk_plan_t;
typedef logic [`CHX_LINE_W-1:0] trk_line_t;

// action ports, also used to index the fairness counters
typedef enum int {
  PORT_SNP = 0,
  PORT_RSP = 1,
  PORT_RD  = 2,
  PORT_WR  = 3,
  PORT_RPL = 4
} trk_port_e;

class trk_entry;
  bit                          used;
  bit                          evict;
  int                          cls;
  trk_req_t                    req;
  trk_plan_t                   plan;

  // line hazard
  bit                          in_cam;
  bit                          tail;
  bit                          has_next;
  int                          next;
  bit                          chain_wait;
  bit                          write_wait;
  int                          wid;
  bit                          replay;
  bit                          in_pipe;

  // recorded way
  bit                          way_valid;
  int                          set;
  int                          way;

  // due items
  bit                          run;
  bit                          rsp_now;
  bit                          comp;
  bit                          snp2;

  // snoop phase: agents owing an answer, agents whose snoop data has started, and the snoop
  bit        [`CHX_PRES_W-1:0] pend;
  bit        [`CHX_PRES_W-1:0] open;
  bit        [`CHX_PRES_W-1:0] open_beat;
  bit        [`CHX_PRES_W-1:0] open_bad;
  int                          kind;
  bit                          bcast;

  // requester's write transfer
  bit                          req_open;
  int                          req_beat;
  bit                          req_bad;
  int                          req_op;
  bit                          nofwd;
  bit                          fwded;
  bit                          read_due;
  bit                          read_sent;
  bit                          cdat;
  bit                          data;
  bit                          cancel;
  bit                          snp_data;
  bit                          write_sent;
  bit                          wrq;
  bit                          ack;
  bit                          moved;
  bit                          read_wait;
  int                          rdq_idx;
  bit                          fault;
  bit                          clear;

  // set rebuild
  bit                          park;
  bit                          rebuild;
  bit                          cleared;
  bit                          fresh;

  int                          wait_grants[5];

  function trk_line_t line();
    return req[`CHX_REQ_ADDR];
  endfunction

  function void reset();
    used = 0;
    evict = 0;
    in_cam = 0;
    tail = 0;
    has_next = 0;
    chain_wait = 0;
    write_wait = 0;
    replay = 0;
    in_pipe = 0;
    way_valid = 0;
    run = 0;
    rsp_now = 0;
    comp = 0;
    snp2 = 0;
    pend = '0;
    open = '0;
    req_open = 0;
    bcast = 0;
    nofwd = 0;
    fwded = 0;
    read_due = 0;
    read_sent = 0;
    cdat = 0;
    data = 0;
    cancel = 0;
    snp_data = 0;
    write_sent = 0;
    wrq = 0;
    ack = 0;
    moved = 0;
    read_wait = 0;
    rdq_idx = 0;
    fault = 0;
    park = 0;
    rebuild = 0;
    cleared = 0;
    fresh = 0;
    foreach (wait_grants[p]) wait_grants[p] = 0;
  endfunction
endclass

class tracker_model;
  int        n;
  bit        rdq_in_set;
  int        handovers;
  trk_entry  e          [];
  string     errors     [$              ];
  int        fair_limit;

  // exclusive monitors, one per agent
  bit        mon_valid  [`CHX_NUM_AGENTS];
  trk_line_t mon_line   [`CHX_NUM_AGENTS];

  function new(int num);
    n = num;
    e = new[n];
    foreach (e[i]) begin
      e[i] = new();
      e[i].reset();
      e[i].clear = 1;
    end
    fair_limit = n + 3;
    foreach (mon_valid[a]) mon_valid[a] = 0;
  endfunction

  // The monitor of the agent holds the line.
  function bit excl_hold(int agent, trk_line_t l);
    return agent < `CHX_NUM_AGENTS && mon_valid[agent] && mon_line[agent] == l;
  endfunction

  // Monitor rules, applied when a pass runs: an exclusive read sets its agent's monitor, a
  // write or unique acquisition clears every other monitor on the line, and a passing
  // exclusive store clears its own as well. A failed exclusive changes nothing.
  function void excl_update(int i, trk_plan_t plan);
    int op = int'(e[i].req[`CHX_REQ_OPCODE]);
    int agent = int'(e[i].req[`CHX_REQ_SRCID]);
    bit excl = e[i].req[`CHX_REQ_EXCL];
    trk_line_t l = e[i].line();
    bit store = excl && (op == `CHX_OP_CLEAN_UNIQUE || op == `CHX_OP_WRITE_UNIQUE);
    bit writes = op == `CHX_OP_READ_UNIQUE || op == `CHX_OP_CLEAN_UNIQUE ||
        ((op == `CHX_OP_WRITE_UNIQUE || op == `CHX_OP_WRITE_BACK) && plan[`CHX_PLAN_MEMWR]) ||
        plan[`CHX_PLAN_MON_CLR];
    if (store && plan[`CHX_PLAN_ERR] == `CHX_ERR_EXFAIL) return;
    if (writes) begin
      foreach (mon_valid[a])
      if (mon_valid[a] && mon_line[a] == l && (a != agent || store)) mon_valid[a] = 0;
    end
    if (excl && (op == `CHX_OP_READ_SHARED || op == `CHX_OP_READ_ONCE) &&
        agent < `CHX_NUM_AGENTS) begin
      mon_valid[agent] = 1;
      mon_line[agent]  = l;
    end
  endfunction

  // write opcode that the request's data must carry
  function bit write_op_ok(int i, int op);
    if (e[i].req[`CHX_REQ_OPCODE] == `CHX_OP_WRITE_BACK)
      return op == `CHX_DAT_CB_WR_DATA || op == `CHX_DAT_CB_WR_CANCEL;
    return op == `CHX_DAT_NCB_WR_DATA;
  endfunction

  static function bit forwarding(int kind);
    return kind == `CHX_SNP_SHARED_FWD || kind == `CHX_SNP_UNIQUE_FWD || kind == `CHX_SNP_ONCE_FWD;
  endfunction

  // STATE of a snoop answer that the cluster rules allow for the entry's snoop
  function bit state_ok(int i, bit fwded, int state);
    int kind = e[i].kind;
    if (!fwded)
      return state == `CHX_ST_I || (state == `CHX_ST_S && e[i].bcast &&
                                    (kind == `CHX_SNP_SHARED_FWD || kind == `CHX_SNP_ONCE_FWD));
    case (kind)
      `CHX_SNP_SHARED_FWD: return state == `CHX_ST_S || state == `CHX_ST_O;
      `CHX_SNP_UNIQUE_FWD: return state == `CHX_ST_I;
      `CHX_SNP_ONCE_FWD:
      return state == `CHX_ST_S || state == `CHX_ST_E || state == `CHX_ST_O || state == `CHX_ST_M;
      default: return 0;
    endcase
  endfunction

  function bit owes(int i, int agent);
    return e[i].run && agent < `CHX_PRES_W && e[i].pend[agent];
  endfunction

  function void fail(string msg);
    errors.push_back(msg);
  endfunction

  static function int count_ones(logic [`CHX_PRES_W-1:0] v);
    int c = 0;
    for (int k = 0; k < `CHX_PRES_W; k++) c += int'(v[k]);
    return c;
  endfunction

  // pool, in which the highest entry belongs to the rebuild and always counts as free
  function int free_count();
    int c = 1;
    for (int i = 0; i < n - 1; i++) if (!e[i].used) c++;
    return c;
  endfunction

  function int lowest_free();
    for (int i = 0; i < n - 1; i++) if (!e[i].used) return i;
    return -1;
  endfunction

  function int highest_free();
    for (int i = n - 2; i >= 0; i--) if (!e[i].used) return i;
    return -1;
  endfunction

  // set rebuild
  function bit rebuild_active();
    return e[n-1].used;
  endfunction

  function int rebuild_set();
    trk_line_t l = e[n-1].line();
    return int'(l[`CHX_LINE_SET]);
  endfunction

  // No entry other than copy-backs, parked requests and the rebuild itself holds the set. A
  // request accepted after the start may still be on its way to stage D, where it will park.
  function bit rebuild_quiet();
    if (rdq_in_set) return 0;
    for (int i = 0; i < n - 1; i++) begin
      trk_line_t l = e[i].line();
      if (e[i].used && !e[i].park && e[i].cls != `CHX_CLASS_COPYBACK &&
          !(e[i].fresh && e[i].in_pipe) &&
          int'(l[`CHX_LINE_SET]) == rebuild_set())
        return 0;
    end
    return 1;
  endfunction

  function bit rebuild_ready();
    trk_entry x = e[n-1];
    return x.used && x.run && x.pend == 0 && !x.snp2 && !x.cleared;
  endfunction

  function void rebuild_start(trk_line_t l);
    trk_plan_t plan = '0;
    trk_entry  x = e[n-1];
    if (x.used) fail("rebuild started while the rebuild tracker is busy");
    x.reset();
    x.used = 1;
    x.rebuild = 1;
    x.cls = `CHX_CLASS_SCRUB;
    x.req = '0;
    x.req[`CHX_REQ_ADDR] = l;
    plan[`CHX_PLAN_SNP2] = 1'b1;
    plan[`CHX_PLAN_SNP2_OP] = `CHX_SNP_CLEAN_INV_SET;
    plan[`CHX_PLAN_SNP2_TGT] = '1;
    start_plan(n - 1, plan, 0);
  endfunction

  function void rebuild_clear();
    if (!rebuild_ready()) fail("rebuild cleared before its answers are in");
    e[n-1].cleared = 1;
  endfunction

  // A parked pass gives up its line, and its chain successor replays at once.
  function void park(int i);
    e[i].in_pipe = 0;
    e[i].way_valid = 0;
    e[i].park = 1;
    e[i].in_cam = 0;
    e[i].tail = 0;
    if (e[i].has_next) begin
      e[e[i].next].chain_wait = 0;
      e[e[i].next].replay = 1;
      e[i].has_next = 0;
    end
  endfunction

  function bit evict_avail();
    return free_count() > `CHX_RSV_SCRUB && highest_free() != lowest_free();
  endfunction

  function int replay_count();
    int c = 0;
    foreach (e[i]) if (e[i].replay) c++;
    return c;
  endfunction

  function int live_count();
    int c = 0;
    foreach (e[i]) if (e[i].used) c++;
    return c;
  endfunction

  function bit line_held(trk_line_t l);
    foreach (e[i]) if (e[i].in_cam && e[i].line() == l) return 1;
    return 0;
  endfunction

  // way recorded for a line by any entry that holds it
  function bit line_way(trk_line_t l, output int way);
    way = 0;
    foreach (e[i]) begin
      if (e[i].in_cam && e[i].way_valid && e[i].line() == l) begin
        way = e[i].way;
        return 1;
      end
    end
    return 0;
  endfunction

  // stage D lookups
  function void lookup(int trk, trk_line_t l, int set, output bit chain, output int tail,
                       output logic [`CHX_NUM_WAYS-1:0] busy);
    chain = 0;
    tail  = 0;
    busy  = '0;
    foreach (e[i]) begin
      if (e[i].in_cam && e[i].tail && e[i].line() == l) begin
        chain = 1;
        tail  = i;
      end
      if (e[i].way_valid && e[i].set == set) busy[e[i].way] = 1'b1;
    end
    if (e[trk].in_cam) chain = 0;
  endfunction

  // what an entry may send now
  function bit snoops_done(int i);
    return e[i].pend == 0 && e[i].open == 0 && !e[i].snp2;
  endfunction

  function bit write_needed(int i);
    return (e[i].plan[`CHX_PLAN_MEMWR] && !e[i].cancel && !e[i].fault) || e[i].snp_data;
  endfunction

  function bit may_send(int i, trk_port_e p);
    trk_entry x = e[i];
    if (!x.run) return 0;
    case (p)
      PORT_SNP: return x.snp2 && x.pend == 0 && x.open == 0 && (!x.rebuild || rebuild_quiet());
      PORT_RSP: return x.rsp_now || (x.comp && snoops_done(i) && !x.data);
      PORT_RD:  return x.read_due;
      PORT_WR:  return snoops_done(i) && !x.data && write_needed(i) && !x.write_sent;
      default:  return 0;
    endcase
  endfunction

  function bit done(int i);
    trk_entry x = e[i];
    return x.run && !x.rsp_now && !x.comp && snoops_done(
        i
    ) && !x.nofwd && !x.read_due && !x.cdat && !x.data && (!write_needed(
        i
    ) || x.write_sent) && !x.wrq && (!x.ack || x.fault) && (!x.rebuild || x.cleared);
  endfunction

  // allocation by the issue stage
  function void allocate(int i, trk_req_t req, int cls);
    if (e[i].used) fail($sformatf("allocation of live entry %0d", i));
    e[i].reset();
    e[i].used = 1;
    e[i].req = req;
    e[i].cls = cls;
    e[i].in_pipe = 1;
    e[i].fresh = e[n-1].used;
  endfunction

  function void take_replay(int i);
    if (!e[i].replay) fail($sformatf("replay of entry %0d that is not in the replay vector", i));
    e[i].replay  = 0;
    e[i].in_pipe = 1;
    foreach (e[k]) begin
      if (k != i && e[k].replay) begin
        e[k].wait_grants[PORT_RPL]++;
        if (e[k].wait_grants[PORT_RPL] > fair_limit)
          fail($sformatf("entry %0d passed over %0d times for replay", k, e[k].wait_grants[PORT_RPL]
               ));
      end
    end
    e[i].wait_grants[PORT_RPL] = 0;
  endfunction

  function void start_plan(int i, trk_plan_t plan, int snp_op);
    trk_entry x = e[i];
    x.plan = plan;
    x.run = 1;
    x.rsp_now = plan[`CHX_PLAN_RSP_NOW];
    x.comp = plan[`CHX_PLAN_COMP_AFTER];
    x.snp2 = plan[`CHX_PLAN_SNP2] && plan[`CHX_PLAN_SNP2_TGT] != 0;
    x.pend = plan[`CHX_PLAN_SNP1] ? plan[`CHX_PLAN_SNP1_TGT] : '0;
    x.open = '0;
    x.kind = snp_op;
    x.bcast = plan[`CHX_PLAN_SNP1] && plan[`CHX_PLAN_SNP1_FWD] &&
        count_ones(plan[`CHX_PLAN_SNP1_TGT]) > 1;
    x.req_open = 0;
    x.nofwd = plan[`CHX_PLAN_MEMRD_NOFWD];
    x.cdat = plan[`CHX_PLAN_MEMRD];
    x.data = plan[`CHX_PLAN_DATA_IN];
    x.ack = plan[`CHX_PLAN_COMPACK];
    x.fwded = 0;
    x.read_due = 0;
    x.read_sent = 0;
    x.cancel = 0;
    x.snp_data = 0;
    x.write_sent = 0;
    x.wrq = 0;
    x.fault = 0;
  endfunction

  function void enter_line(int i);
    if (!e[i].in_cam) begin
      e[i].in_cam = 1;
      e[i].tail = 1;
      e[i].has_next = 0;
    end
  endfunction

  // stage D decision
  function void decide(int i, int action, int tail, int wid, int set, int way, bit way_valid,
                       trk_plan_t plan, int snp_op);
    trk_plan_t fault_plan = '0;
    e[i].in_pipe = 0;
    e[i].way_valid = way_valid;
    e[i].set = set;
    e[i].way = way;
    case (action)
      `CHX_ACT_RUN: begin
        if (e[i].cls != `CHX_CLASS_SCRUB) enter_line(i);
        start_plan(i, plan, snp_op);
        excl_update(i, plan);
      end
      `CHX_ACT_CHAIN: begin
        e[i].in_cam = 1;
        e[i].tail = 1;
        e[i].has_next = 0;
        e[i].chain_wait = 1;
        e[tail].tail = 0;
        e[tail].has_next = 1;
        e[tail].next = i;
      end
      `CHX_ACT_WAIT_WR: begin
        enter_line(i);
        e[i].write_wait = 1;
        e[i].wid = wid;
      end
      `CHX_ACT_WAIT_RD: begin
        enter_line(i);
        e[i].read_wait = 1;
        e[i].rdq_idx   = wid;
      end
      `CHX_ACT_REPLAY: e[i].replay = 1;
      `CHX_ACT_ERROR: begin
        fault_plan[`CHX_PLAN_RSP_NOW] = 1'b1;
        fault_plan[`CHX_PLAN_RSP_OP] = `CHX_RSP_COMP;
        fault_plan[`CHX_PLAN_STATE] = `CHX_ST_I;
        fault_plan[`CHX_PLAN_ERR] = `CHX_ERR_FAULT;
        start_plan(i, fault_plan, 0);
      end
      default: ;
    endcase
  endfunction

  function void evict(int i, trk_line_t l, logic [`CHX_PRES_W-1:0] tgt);
    trk_plan_t plan = '0;
    if (e[i].used) fail($sformatf("eviction into live entry %0d", i));
    e[i].reset();
    e[i].used = 1;
    e[i].evict = 1;
    e[i].cls = `CHX_CLASS_EVICT;
    e[i].req = '0;
    e[i].req[`CHX_REQ_ADDR] = l;
    plan[`CHX_PLAN_SNP2] = 1'b1;
    plan[`CHX_PLAN_SNP2_OP] = `CHX_SNP_CLEAN_INV;
    plan[`CHX_PLAN_SNP2_TGT] = tgt;
    enter_line(i);
    start_plan(i, plan, 0);
  endfunction

  // release seen on rel_valid
  function void release_entry(int i);
    if (!e[i].used) fail($sformatf("release of free entry %0d", i));
    else if (!done(i)) fail($sformatf("release of entry %0d with items still due", i));
    if (e[i].rebuild) begin
      foreach (e[k]) begin
        if (e[k].park) begin
          e[k].park   = 0;
          e[k].replay = 1;
        end
      end
    end
    if (e[i].has_next) begin
      int s = e[i].next;
      e[s].chain_wait = 0;
      // A head whose read is still queued hands the queue entry to its successor.
      if (e[i].moved) begin
        e[s].read_wait = 1;
        e[s].rdq_idx   = e[i].rdq_idx;
        handovers++;
      end else begin
        e[s].replay = 1;
      end
      if (e[i].way_valid) begin
        e[s].way_valid = 1;
        e[s].set = e[i].set;
        e[s].way = e[i].way;
      end
    end
    e[i].reset();
    e[i].clear = 1;
  endfunction

  function void write_done(int wid);
    foreach (e[i]) begin
      if (e[i].write_wait && e[i].wid == wid) begin
        e[i].write_wait = 0;
        e[i].replay = 1;
      end
    end
  endfunction

  // The late read is decided once, when the last snoop answer of the forwarding phase is in.
  function void resolve();
    foreach (e[i]) begin
      if (e[i].run && e[i].nofwd && snoops_done(i)) begin
        e[i].nofwd = 0;
        e[i].read_due = !e[i].fwded && !e[i].fault;
      end
    end
  endfunction

  // Events return 1 when the flit is not expected, which the tracker must flag and drop.
  // Responses return RSP_TAKEN, RSP_UNMATCHED, or a misfit for a response that fits nothing the
  // entry waits for and is taken as malformed: as the CompAck when the requester sends it, else
  // as a snoop answer.
  localparam int RSP_TAKEN = 0;
  localparam int RSP_UNMATCHED = 1;
  localparam int RSP_MISFIT_ACK = 2;
  localparam int RSP_MISFIT_SNOOP = 3;

  // Responses are matched by sender: a snoop answer only from an agent that owes one, a CompAck
  // only from the requester. bad_state reports a taken answer whose STATE the rules forbid.
  function int rsp_event(int i, int op, int err, int agent, int state, output bit bad_state);
    trk_entry x = e[i];
    bit fits = op == `CHX_RSP_SNP_RESP || (op == `CHX_RSP_SNP_RESP_FWDED && forwarding(x.kind));
    bit from_requester = x.run && x.ack && agent == int'(x.req[`CHX_REQ_SRCID]);
    bad_state = 0;
    if (!x.run || !(owes(i, agent) || from_requester)) return RSP_UNMATCHED;
    if (x.clear) fail($sformatf("response for entry %0d before its slot was cleared", i));
    if (owes(i, agent) && fits) begin
      x.pend[agent] = 0;
      if (op == `CHX_RSP_SNP_RESP_FWDED) x.fwded = 1;
      bad_state = !state_ok(i, op == `CHX_RSP_SNP_RESP_FWDED, state);
      // after a forward the requester has its final response, so a bad SnpRespFwded is only
      // reported
      if (op == `CHX_RSP_SNP_RESP && (err != `CHX_ERR_OK || bad_state)) begin
        x.fault = 1;
        x.comp  = !x.rebuild;
      end
      return RSP_TAKEN;
    end
    if (op == `CHX_RSP_COMP_ACK && from_requester) begin
      x.ack = 0;
      return RSP_TAKEN;
    end
    if (from_requester) begin
      x.ack = 0;
      return RSP_MISFIT_ACK;
    end
    if (owes(i, agent)) begin
      x.pend[agent] = 0;
      x.fault = 1;
      x.comp = !x.rebuild;
      return RSP_MISFIT_SNOOP;
    end
    return RSP_UNMATCHED;
  endfunction

  // One data beat, judged after the responses of its cycle. It belongs to the requester's write
  // while write data is due from that agent, else to the snoop answer that its sender owes or has
  // started. Returns the report reason or -1, and whether the line keeps its bytes.
  function int dat_beat(int i, int agent, int op, int beat, bit err_bad, bit be_bad, bit state_bad,
                        output bit keep, output bit snoop);
    trk_entry x = e[i];
    bit req_side = x.run && x.data && agent == int'(x.req[`CHX_REQ_SRCID]);
    bit snp_side = !req_side && x.run && !x.rebuild && agent < `CHX_PRES_W &&
        (x.pend[agent] || x.open[agent]);
    bit second;
    bit first_bad;
    bit repeated;
    bit op_bad;
    int reason = -1;
    keep  = 0;
    snoop = snp_side;
    if (!req_side && !snp_side) return `CHX_PERR_UNMATCHED;
    if (x.clear) fail($sformatf("data for entry %0d before its slot was cleared", i));
    second = req_side ? x.req_open : x.open[agent];
    first_bad = req_side ? x.req_bad : x.open_bad[agent];
    repeated = second && (req_side ? x.req_beat : int'(x.open_beat[agent])) == beat;
    if (req_side) op_bad = !write_op_ok(i, op) || (second && !x.req_bad && op != x.req_op);
    else
      op_bad = op != `CHX_DAT_SNP_RESP_DATA ||
        !(x.kind == `CHX_SNP_INVALID || x.kind == `CHX_SNP_CLEAN_INV);
    if (err_bad) reason = `CHX_PERR_ERR;
    else if (be_bad) reason = `CHX_PERR_BE;
    else if (repeated) reason = `CHX_PERR_BEAT;
    else if (op_bad) reason = `CHX_PERR_OPCODE;
    else if (snp_side && state_bad) reason = `CHX_PERR_STATE;
    // Only a good beat lands in the line, so a failed WriteUnique keeps the bytes of its good
    // beats beside any dirty snoop data.
    keep = reason < 0 && (req_side ?
        (op == `CHX_DAT_CB_WR_DATA || op == `CHX_DAT_NCB_WR_DATA) : op == `CHX_DAT_SNP_RESP_DATA);

    if (!second) begin
      if (req_side) begin
        x.req_open = 1;
        x.req_beat = beat;
        x.req_bad  = reason >= 0;
        x.req_op   = op;
      end else begin
        x.pend[agent] = 0;
        x.open[agent] = 1;
        x.open_beat[agent] = 1'(beat);
        x.open_bad[agent] = reason >= 0;
      end
      return reason;
    end

    // the second beat ends the transfer
    first_bad = first_bad || reason >= 0;
    if (req_side) begin
      x.req_open = 0;
      x.data = 0;
      if (op == `CHX_DAT_CB_WR_CANCEL || first_bad) x.cancel = 1;
    end else begin
      x.open[agent] = 0;
      if (!first_bad) x.snp_data = 1;
    end
    if (first_bad) begin
      x.fault = 1;
      x.comp  = 1;
    end
    return reason;
  endfunction

  // The read moves to the queue, which takes its CompData and its CompAck.
  function void move_event(int i, int q);
    if (!e[i].cdat) fail($sformatf("move of entry %0d that has no read", i));
    e[i].cdat = 0;
    e[i].ack = 0;
    e[i].moved = 1;
    e[i].rdq_idx = q;
  endfunction

  function void rdq_end(int q);
    foreach (e[i]) begin
      if (e[i].read_wait && e[i].rdq_idx == q) begin
        e[i].read_wait = 0;
        e[i].replay = 1;
      end
      if (e[i].moved && e[i].rdq_idx == q) e[i].moved = 0;
    end
  endfunction

  function void wrq_event(int i);
    if (!e[i].wrq) fail($sformatf("write-queue event for entry %0d that expects none", i));
    e[i].wrq = 0;
  endfunction

  function void slot_clear(int i);
    if (!e[i].clear) fail($sformatf("slot clear for entry %0d that is already clean", i));
    e[i].clear = 0;
  endfunction

  // Fairness: an entry that may use a port is passed over at most fair_limit times.
  function void granted(int w, trk_port_e p);
    foreach (e[k]) begin
      if (k == w) continue;
      if (may_send(k, p)) begin
        e[k].wait_grants[p]++;
        if (e[k].wait_grants[p] > fair_limit)
          fail($sformatf(
               "entry %0d passed over %0d times on port %s", k, e[k].wait_grants[p], p.name()));
      end else begin
        e[k].wait_grants[p] = 0;
      end
    end
    e[w].wait_grants[p] = 0;
  endfunction

  // expected flits
  function void snoop_flit(logic [`CHX_SNP_W-1:0] f);
    int i = int'(f[`CHX_SNP_TXNID]);
    trk_entry x;
    if (i >= n) begin
      fail($sformatf("snoop flit names entry %0d", i));
      return;
    end
    x = e[i];
    if (!may_send(i, PORT_SNP)) fail($sformatf("snoop flit from entry %0d not due", i));
    if (f[`CHX_SNP_OPCODE] != x.plan[`CHX_PLAN_SNP2_OP] ||
        f[`CHX_SNP_TGTVEC] != x.plan[`CHX_PLAN_SNP2_TGT] || f[`CHX_SNP_ADDR] != x.line())
      fail($sformatf("snoop flit of entry %0d: %h", i, f));
    if (!x.evict && (f[`CHX_SNP_FWDID] != x.req[`CHX_REQ_SRCID] ||
                     f[`CHX_SNP_FWDTXNID] != x.req[`CHX_REQ_TXNID]))
      fail($sformatf("snoop flit of entry %0d names the wrong requester: %h", i, f));
    granted(i, PORT_SNP);
    x.snp2  = 0;
    x.pend  = x.plan[`CHX_PLAN_SNP2_TGT];
    x.kind  = int'(x.plan[`CHX_PLAN_SNP2_OP]);
    x.bcast = 0;
  endfunction

  function void rsp_flit(logic [`CHX_RSP_W-1:0] f);
    int i = int'(f[`CHX_RSP_DBID]);
    trk_entry x;
    logic [`CHX_RSP_W-1:0] want = '0;
    if (i >= n) begin
      fail($sformatf("response flit names entry %0d", i));
      return;
    end
    x = e[i];
    if (!may_send(i, PORT_RSP)) begin
      fail($sformatf("response flit from entry %0d not due", i));
      return;
    end
    want[`CHX_RSP_AGENT] = x.req[`CHX_REQ_SRCID];
    want[`CHX_RSP_TXNID] = x.req[`CHX_REQ_TXNID];
    want[`CHX_RSP_DBID]  = i[`CHX_DBID_W-1:0];
    want[`CHX_RSP_STATE] = x.plan[`CHX_PLAN_STATE];
    want[`CHX_RSP_ERR]   = x.plan[`CHX_PLAN_ERR];
    if (x.rsp_now) begin
      want[`CHX_RSP_OPCODE] = x.plan[`CHX_PLAN_RSP_OP];
      // the plan's status belongs to the Comp, a DBIDResp carries OK
      if (x.plan[`CHX_PLAN_RSP_OP] == `CHX_RSP_DBID_RESP) want[`CHX_RSP_ERR] = `CHX_ERR_OK;
    end else begin
      want[`CHX_RSP_OPCODE] = `CHX_RSP_COMP;
      if (x.fault) begin
        want[`CHX_RSP_ERR]   = `CHX_ERR_FAULT;
        want[`CHX_RSP_STATE] = `CHX_ST_I;
      end
    end
    if (f != want) fail($sformatf("response flit of entry %0d: got %h want %h", i, f, want));
    granted(i, PORT_RSP);
    if (x.rsp_now) x.rsp_now = 0;
    else x.comp = 0;
  endfunction

  function void read_flit(int i, trk_line_t l);
    if (!may_send(i, PORT_RD)) fail($sformatf("late read from entry %0d not due", i));
    if (l != e[i].line()) fail($sformatf("late read of entry %0d has line %h", i, l));
    granted(i, PORT_RD);
    e[i].read_due = 0;
    e[i].read_sent = 1;
    e[i].cdat = 1;
  endfunction

  function void write_flit(int i, trk_line_t l);
    if (!may_send(i, PORT_WR)) fail($sformatf("memory write from entry %0d not due", i));
    if (l != e[i].line()) fail($sformatf("memory write of entry %0d has line %h", i, l));
    granted(i, PORT_WR);
    e[i].write_sent = 1;
    e[i].wrq = 1;
  endfunction
endclass
