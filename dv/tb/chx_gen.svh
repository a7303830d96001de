// Random traffic: a mixed pool of contended lines, or the reference mix

class chx_gen;
  chx_env env;
  line_t pool[$];
  line_t full_pool[$];
  int issue_pct = 20;
  int max_out = 4;
  int load_w = 45;
  int store_w = 35;
  int evict_w = 20;
  int io_read_w = 50;
  int io_part_w = 35;
  int io_full_w = 15;
  int ordered_pct = 30;
  bit io_enable = 1;
  bit stop = 1;

  // reference mix
  bit ref_mix;
  bit all_read;  // every miss is a memory read (no WriteUnique, no WriteBack)
  int per_cycle = 4;
  bit [21:0] fresh_tag = 22'h100;
  int fresh_set_min = 0;
  int fresh_set_max = 1023;
  bit bank_per_agent;  // a cluster's fresh lines all sit in tag-RAM bank (cluster mod 4)
  int ref_slice = 0;
  bit owned_bias;
  int op_count[7];

  // Lines meet: hits are drawn from every line a cluster holds, whatever requests other agents
  // have in flight for it, and the hit quota follows the hits measured at acceptance
  bit lines_meet;
  line_t known[$];  // lines the clusters asked for
  line_t dirty[$];  // lines the clusters asked to store to
  bit is_dirty[line_t];
  int meet_count[7];
  int meet_with[8];  // by the other agent's request, 7 for a CompAck alone
  int full_count;
  // Requests sent and not yet accepted, by agent and TxnID, with their type and whether they
  // were sent as hits. The monitor gives the hit or miss of each at its acceptance.
  int pending_op[bit [11:0]];
  bit pending_hit[bit [11:0]];
  int hits_pending[7];
  int hits_measured[7];
  int kept_sent[7], kept_seen[7];  // sent hits accepted, and still hits at acceptance
  int since_sent[7], since_seen[7];  // the same since the restart
  // hit quota counted from a restart, so that a shortfall of the warm-up is not made up later
  int base_sent[7];
  real base_hits[7];

  // what a listed line must be for the requester
  localparam int HELD_OTHER = 0;  // held by another cluster, I at the requester
  localparam int DIRTY_OTHER = 1;  // same, and held in O or M
  localparam int SHARED_DIRTY = 2;  // S or O at the requester, and some cluster holds it in O

  // A CleanUnique or WriteBack is a hit only while its requester still holds the line, so no
  // request that invalidates other copies is sent while another agent has one of them in flight
  // on the line, in either order. Other requests still meet on the line.
  localparam int INVALIDATES = (1 << `CHX_OP_READ_UNIQUE) | (1 << `CHX_OP_CLEAN_UNIQUE) |
      (1 << `CHX_OP_WRITE_UNIQUE);
  localparam int NEEDS_HOLD = (1 << `CHX_OP_CLEAN_UNIQUE) | (1 << `CHX_OP_WRITE_BACK);

  function new(chx_env env);
    this.env = env;
  endfunction

  // A pool of lines that collide in sets and slices
  function void make_pool(int lines, int sets, int full_lines);
    stop = 0;
    for (int i = 0; i < lines; i++) begin
      line_t l = '0;
      l[`CHX_LINE_SLICE] = 2'(i % 4);
      l[`CHX_LINE_SET]   = 10'((i / 4) % sets);
      l[`CHX_LINE_TAG]   = 22'(16 + i / (4 * sets));
      pool.push_back(l);
    end
    for (int i = 0; i < full_lines; i++) begin
      line_t l = '0;
      l[`CHX_LINE_SLICE] = 2'(i % 4);
      l[`CHX_LINE_SET]   = 10'(8 + i);
      l[`CHX_LINE_TAG]   = 22'h3000 + 22'(i);
      full_pool.push_back(l);
      env.chk.full_line[l] = 1;
    end
  endfunction

  function line_t fresh(int self = -1);
    line_t l = '0;
    fresh_tag++;
    l[`CHX_LINE_SLICE] = 2'(ref_mix ? ref_slice : $urandom_range(3));
    l[`CHX_LINE_SET]   = 10'($urandom_range(fresh_set_max, fresh_set_min));
    if (bank_per_agent && self >= 0) l[`CHX_LINE_BANK] = 2'(self);
    l[`CHX_LINE_TAG] = fresh_tag;
    return l;
  endfunction

  function bit pick_free(chx_agent a, output line_t line);
    for (int tries = 0; tries < 8; tries++) begin
      line = pool[$urandom_range(pool.size()-1)];
      if (!a.line_busy(line)) return 1;
    end
    return 0;
  endfunction

  function void step();
    if (stop) return;
    if (lines_meet) take_accepted();
    if (ref_mix) begin
      for (int n = 0; n < per_cycle; n++) ref_step();
      return;
    end
    foreach (env.cl[a]) if ($urandom_range(99) < issue_pct) cluster_op(env.cl[a]);
    if (io_enable) foreach (env.io[a]) if ($urandom_range(99) < issue_pct) io_op(env.io[a]);
  endfunction

  function void cluster_op(chx_cluster c);
    line_t line;
    int pick = $urandom_range(load_w + store_w + evict_w - 1);
    if (c.outstanding() >= max_out) return;
    if (c.full() || pick >= load_w + store_w) begin
      if (c.pick_held(0, line)) void'(c.evict(line));
      return;
    end
    if (pick < load_w && full_pool.size() > 0 && $urandom_range(9) == 0) begin
      line = full_pool[$urandom_range(full_pool.size()-1)];
      if (!c.line_busy(line)) void'(c.load(line));
      return;
    end
    if (!pick_free(c, line)) return;
    if (pick < load_w) void'(c.load(line));
    else void'(c.store(line));
  endfunction

  function void io_op(chx_io_agent a);
    line_t line;
    int pick = $urandom_range(io_read_w + io_part_w + io_full_w - 1);
    bit ordered = $urandom_range(99) < ordered_pct;
    if (a.outstanding() >= max_out) return;
    if (pick >= io_read_w + io_part_w && full_pool.size() > 0) begin
      line = full_pool[$urandom_range(full_pool.size()-1)];
      if (a.line_busy(line)) return;
      void'(a.write_unique(line, 1, ordered));
      return;
    end
    if (!pick_free(a, line)) return;
    if (pick < io_read_w) void'(a.read_once(line));
    else void'(a.write_unique(line, 0, ordered));
  endfunction

  // Reference mix by opcode: ReadShared, ReadUnique, CleanUnique, ReadOnce, WriteBack, Evict,
  // WriteUnique, each with its hit rate in percent
  int ref_share[7] = '{45, 10, 5, 15, 4, 15, 6};
  int ref_hit[7] = '{64, 64, 100, 64, 100, 100, 17};
  int quota_slack = 8;
  int hit_count[7];

  function int share_of(int op);
    if (all_read && op inside {`CHX_OP_WRITE_BACK, `CHX_OP_WRITE_UNIQUE}) return 0;
    return ref_share[op];
  endfunction

  function int share_total();
    int sum = 0;
    for (int op = 0; op < 7; op++) sum += share_of(op);
    return sum;
  endfunction

  // A draw whose type is ahead of its share is drawn again, and a type that cannot be sent
  // for a while holds the others back. Without this the mix follows the agents that have room,
  // which the slice serves round-robin, and not the table.
  function bit ahead(int op);
    int sent = 0;
    foreach (op_count[i]) sent += op_count[i];
    return op_count[op] * share_total() >= share_of(op) * sent + quota_slack * share_total();
  endfunction

  function int draw_op();
    int total = share_total();
    for (int tries = 0; tries < 4; tries++) begin
      int p = $urandom_range(total - 1);
      for (int op = 0; op < 7; op++) begin
        if (p < share_of(op)) begin
          if (!ahead(op)) return op;
          break;
        end
        p -= share_of(op);
      end
    end
    return -1;
  endfunction

  // Hits are spread evenly over the requests of each type. When no line is free for a hit,
  // a miss may go instead while misses are less than quota_slack ahead of their share.
  function bit want_hit(int op);
    return (hits_so_far(op) - base_hits[op]) * 100.0 <
        real'(ref_hit[op] * (op_count[op] - base_sent[op] + 1));
  endfunction

  function bit miss_allowed(int op);
    int  sent = op_count[op] - base_sent[op];
    real misses = real'(sent) - hits_so_far(op) + base_hits[op];
    return misses * 100.0 < real'((100 - ref_hit[op]) * (sent + 1) + quota_slack * 100);
  endfunction

  function void restart_hit_quota();
    for (int op = 0; op < 7; op++) begin
      base_hits[op]  = hits_so_far(op);
      base_sent[op]  = op_count[op];
      since_sent[op] = 0;
      since_seen[op] = 0;
    end
  endfunction

  // Takes the acceptances the monitor has seen since the last cycle
  function void take_accepted();
    bit [11:0] done[$];
    foreach (pending_op[key]) begin
      int op = pending_op[key];
      bit seen;
      if (!env.mon.seen_hit[ref_slice].exists(key)) continue;
      seen = env.mon.seen_hit[ref_slice][key];
      env.mon.seen_hit[ref_slice].delete(key);
      if (seen) hits_measured[op]++;
      if (pending_hit[key]) begin
        hits_pending[op]--;
        kept_sent[op]++;
        since_sent[op]++;
        if (seen) begin
          kept_seen[op]++;
          since_seen[op]++;
        end
      end
      done.push_back(key);
    end
    foreach (done[i]) begin
      pending_op.delete(done[i]);
      pending_hit.delete(done[i]);
    end
  endfunction

  function void note_pending(int op, bit hit, chx_txn t);
    bit [11:0] key;
    if (!lines_meet || t == null || t.done) return;
    key = {4'(t.agent), t.txnid};
    pending_op[key] = op;
    pending_hit[key] = hit;
    if (hit) hits_pending[op]++;
  endfunction

  // A hit sent for a line that meets another request can be a miss by its acceptance, when the
  // last holder lets the line go first. The hits that count are therefore those measured at
  // acceptance, plus the hits sent and not yet accepted, scaled by the share of sent hits that
  // were still hits at acceptance (since the restart, once it has 50 of them).
  function real hits_so_far(int op);
    real kept = 1.0;
    if (!lines_meet) return real'(hit_count[op]);
    if (since_sent[op] >= 50) kept = real'(since_seen[op]) / real'(since_sent[op]);
    else if (kept_sent[op] > 0) kept = real'(kept_seen[op]) / real'(kept_sent[op]);
    return real'(hits_measured[op]) + kept * real'(hits_pending[op]);
  endfunction

  function void ref_step();
    int op = draw_op();
    bit hit, sent;
    if (op < 0) return;
    hit  = want_hit(op);
    sent = ref_send(op, hit);
    if (!sent && hit && ref_hit[op] < 100 && miss_allowed(op)) begin
      hit  = 0;
      sent = ref_send(op, 0);
    end
    if (sent) begin
      op_count[op]++;
      if (hit) hit_count[op]++;
    end
  endfunction

  // Another agent has a request of the line in flight, or its CompAck on the way: the other
  // request's type, 7 for a CompAck alone, or -1
  function int meets(line_t line, int self);
    int other = -1;
    foreach (env.agents[a]) begin
      if (a == self) continue;
      if (env.agents[a].busy.exists(line)) return env.agents[a].busy[line].op;
      if (env.agents[a].line_busy(line) || env.agents[a].ack_in_fabric(line)) other = 7;
    end
    return other;
  endfunction

  // Another agent has a request of one of the types in the mask in flight for the line
  function bit other_in_flight(line_t line, int self, int mask);
    if (mask == 0) return 0;
    foreach (env.agents[a])
    if (a != self && env.agents[a].busy.exists(line) && mask[env.agents[a].busy[line].op]) return 1;
    return 0;
  endfunction

  function void note_sent(int op, line_t line, int self);
    int other;
    if (!lines_meet) return;
    other = meets(line, self);
    if (other >= 0) begin
      meet_count[op]++;
      meet_with[other]++;
    end
    if (op inside {`CHX_OP_READ_UNIQUE, `CHX_OP_CLEAN_UNIQUE} && !is_dirty.exists(line)) begin
      is_dirty[line] = 1;
      dirty.push_back(line);
    end
  endfunction

  function bit ref_send(int op, bit hit);
    chx_cluster c = env.cl[$urandom_range(7)];
    chx_io_agent io = env.io[$urandom_range(3)];
    line_t line;
    case (op)
      `CHX_OP_READ_SHARED, `CHX_OP_READ_UNIQUE: begin
        if (c.outstanding() >= max_out) return 0;
        if (c.full()) begin
          if (c.pick_held(0, line)) void'(c.evict(line));
          return 0;
        end
        if (!ref_line(hit, c, op, line)) return 0;
        if (lines_meet && !hit) known.push_back(line);
        note_sent(op, line, c.id);
        if (op == `CHX_OP_READ_SHARED) note_pending(op, hit, c.load(line));
        else note_pending(op, hit, c.store(line));
      end
      `CHX_OP_READ_ONCE: begin
        if (io.outstanding() >= max_out || !ref_line(hit, io, op, line)) return 0;
        note_sent(op, line, io.id);
        note_pending(op, hit, io.read_once(line));
      end
      `CHX_OP_CLEAN_UNIQUE: begin
        if (c.outstanding() >= max_out || !pick_own(c, 3, line)) return 0;
        note_sent(op, line, c.id);
        note_pending(op, hit, c.store(line));
      end
      `CHX_OP_EVICT, `CHX_OP_WRITE_BACK: begin
        if (c.outstanding() >= max_out) return 0;
        if (!pick_own(c, op == `CHX_OP_EVICT ? 1 : 2, line)) return 0;
        note_sent(op, line, c.id);
        note_pending(op, hit, c.evict(line));
      end
      default: begin
        bit full;
        if (io.outstanding() >= max_out || !ref_line(hit, io, op, line)) return 0;
        note_sent(op, line, io.id);
        // Whole-line writes go only to fresh lines, which no cluster will store to. Every other
        // one is whole while misses allow it, so half of them are partial.
        full = !hit && !env.chk.base.exists(line) && full_count * 2 < op_count[op] + 1;
        if (full) begin
          env.chk.full_line[line] = 1;
          full_count++;
        end
        note_pending(op, hit, io.write_unique(line, full, 0));
      end
    endcase
    return 1;
  endfunction

  // A line held by another cluster and not by the requester, or a fresh line for a miss
  function bit ref_line(bit hit, chx_agent requester, int op, output line_t line);
    int self = requester.id < 8 ? requester.id : -1;
    int avoid = INVALIDATES[op] ? NEEDS_HOLD : 0;
    if (!hit) begin
      line = fresh(self);
      return 1;
    end
    if (lines_meet) begin
      if (owned_bias && pick_listed(1, requester, DIRTY_OTHER, avoid, line)) return 1;
      return pick_listed(0, requester, HELD_OTHER, avoid, line);
    end
    for (int tries = 0; tries < 8; tries++) begin
      int b = $urandom_range(7);
      if (b == self) continue;
      if (!env.cl[b].pick_held(owned_bias && tries < 6 ? 2 : 4, line)) continue;
      if (!quiet(line)) continue;
      if (self >= 0 && env.cl[self].state_of(line) != `CHX_ST_I) continue;
      return 1;
    end
    return 0;
  endfunction

  // Held lines are taken only while no agent has a request for them in flight, so the holders
  // that a request finds at its acceptance are those it was sent for
  function bit quiet(line_t line);
    foreach (env.agents[a])
    if (env.agents[a].line_busy(line) || env.agents[a].ack_in_fabric(line)) return 0;
    return 1;
  endfunction

  function bit pick_quiet(chx_cluster c, int kind, output line_t line);
    for (int tries = 0; tries < 4; tries++) if (c.pick_held(kind, line) && quiet(line)) return 1;
    return 0;
  endfunction

  // A line of the cluster's own for CleanUnique (kind 3), Evict (1) or WriteBack (2)
  function bit pick_own(chx_cluster c, int kind, output line_t line);
    line_t cand[$];
    int avoid = kind == 3 ? INVALIDATES | NEEDS_HOLD : kind == 2 ? INVALIDATES : 0;
    if (!lines_meet) return pick_quiet(c, kind, line);
    if (owned_bias && kind == 3 && pick_listed(1, c, SHARED_DIRTY, avoid, line)) return 1;
    foreach (c.cache[l]) begin
      int st = c.cache[l].state;
      if (c.line_busy(l) || c.ack_in_fabric(l)) continue;
      if (kind == 1 && !(st == `CHX_ST_S || st == `CHX_ST_E)) continue;
      if (kind == 2 && !(st == `CHX_ST_M || st == `CHX_ST_O)) continue;
      if (kind == 3 && !(st == `CHX_ST_S || st == `CHX_ST_O)) continue;
      if (other_in_flight(l, c.id, avoid)) continue;
      cand.push_back(l);
    end
    if (cand.size() == 0) return 0;
    line = cand[$urandom_range(cand.size()-1)];
    return 1;
  endfunction

  // Highest state of the line at any cluster but self: 0 none, 1 clean, 2 O or M
  function int held_by_other(line_t line, int self);
    int held = 0;
    foreach (env.cl[b]) begin
      int st;
      if (b == self) continue;
      st = env.cl[b].state_of(line);
      if (st == `CHX_ST_I && env.cl[b].wbb.exists(line)) st = env.cl[b].wbb[line].state;
      if (st == `CHX_ST_M || st == `CHX_ST_O) return 2;
      if (st != `CHX_ST_I) held = 1;
    end
    return held;
  endfunction

  function bit busy_anywhere(line_t line);
    foreach (env.agents[a]) if (env.agents[a].line_busy(line)) return 1;
    return 0;
  endfunction

  // A dirty line is taken for throughput_owned only while no other agent has a request or
  // CompAck of it in flight, and the ordinary draw, which may meet, is the fallback
  function bit fits(line_t line, chx_agent requester, int kind, int avoid);
    int self = requester.id < 8 ? requester.id : -1;
    int st = self >= 0 ? env.cl[self].state_of(line) : `CHX_ST_I;
    bit own = requester.line_busy(line) || requester.ack_in_fabric(line);
    if (own || other_in_flight(line, requester.id, avoid)) return 0;
    if (kind != HELD_OTHER && meets(line, requester.id) >= 0) return 0;
    if (kind == SHARED_DIRTY)
      return (st == `CHX_ST_S && held_by_other(line, self) == 2) || st == `CHX_ST_O;
    if (st != `CHX_ST_I) return 0;
    return held_by_other(line, self) > kind;
  endfunction

  // A random line of the known list (0) or the dirty list (1) that fits, found from a random
  // start. Lines that nobody holds (in O or M, for the dirty list) and nobody asks for leave it.
  function bit pick_listed(int list, chx_agent requester, int kind, int avoid, output line_t line);
    int n = list == 0 ? known.size() : dirty.size();
    int start, dead[$];
    bit found = 0;
    if (n == 0) return 0;
    start = $urandom_range(n - 1);
    for (int i = 0; i < n && !found; i++) begin
      int at = (start + i) % n;
      line_t l = list == 0 ? known[at] : dirty[at];
      if (fits(l, requester, kind, avoid)) begin
        line  = l;
        found = 1;
      end else if (held_by_other(l, -1) <= list && !busy_anywhere(l)) dead.push_back(at);
    end
    dead.sort();
    for (int i = dead.size() - 1; i >= 0; i--) begin
      if (list == 0) begin
        known[dead[i]] = known[known.size()-1];
        void'(known.pop_back());
      end else begin
        is_dirty.delete(dirty[dead[i]]);
        dirty[dead[i]] = dirty[dirty.size()-1];
        void'(dirty.pop_back());
      end
    end
    return found;
  endfunction

  function void report();
    int total = 0;
    string s = "";
    foreach (op_count[i]) total += op_count[i];
    if (total == 0) return;
    $display("generated mix:%s", mix_line(total));
    $display("generated hit rates:%s", hit_line());
    if (!lines_meet) return;
    foreach (op_count[i])
    if (op_count[i] > 0)
      s = {s, $sformatf(" %s %0.1f%%", req_name(i), 100.0 * meet_count[i] / op_count[i])};
    $display("sent while another agent had the line in flight:%s", s);
    s = "";
    foreach (meet_with[i])
    if (meet_with[i] > 0)
      s = {s, $sformatf(" %s %0d", i < 7 ? req_name(i) : "CompAck", meet_with[i])};
    $display("requests met, by the other agent's request:%s", s);
    $display(
        "lines held by the clusters: %0d, copies %0d, lines listed %0d, dirty lines listed %0d",
        held_lines(), held_copies(), known.size(), dirty.size());
    if (op_count[`CHX_OP_WRITE_UNIQUE] > 0)
      $display(
          "WriteUnique partial %0.1f%%", 100.0 - 100.0 * full_count / op_count[`CHX_OP_WRITE_UNIQUE]
      );
  endfunction

  function int held_lines();
    bit seen[line_t];
    foreach (env.cl[b]) foreach (env.cl[b].cache[l]) seen[l] = 1;
    return seen.size();
  endfunction

  function int held_copies();
    int n = 0;
    foreach (env.cl[b]) n += env.cl[b].cache.size();
    return n;
  endfunction

  function string mix_line(int total);
    string s = "";
    foreach (op_count[i])
    s = {s, $sformatf(" %s %0.1f%%", req_name(i), 100.0 * op_count[i] / total)};
    return s;
  endfunction

  function string hit_line();
    string s = "";
    foreach (op_count[i])
    if (op_count[i] > 0)
      s = {s, $sformatf(" %s %0.1f%%", req_name(i), 100.0 * hit_count[i] / op_count[i])};
    return s;
  endfunction
endclass
