// Random traffic: a mixed pool of contended lines, or the reference mix on fresh lines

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
  int hit_pct = 64;
  int wu_hit_pct = 17;
  int per_cycle = 4;
  bit [21:0] fresh_tag = 22'h100;
  int ref_slice = 0;
  bit owned_bias;
  int op_count[7];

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

  function line_t fresh();
    line_t l = '0;
    fresh_tag++;
    l[`CHX_LINE_SLICE] = 2'(ref_mix ? ref_slice : $urandom_range(3));
    l[`CHX_LINE_SET]   = 10'($urandom_range(1023));
    l[`CHX_LINE_TAG]   = fresh_tag;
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

  // Reference mix in percent of requests: ReadShared 45, ReadUnique 10, ReadOnce 15,
  // CleanUnique 5, Evict 15, WriteBack 4, WriteUnique 6
  function void ref_step();
    int p = $urandom_range(99);
    chx_cluster c = env.cl[$urandom_range(7)];
    chx_io_agent io = env.io[$urandom_range(3)];
    line_t line;
    if (p < 55) begin
      if (c.outstanding() >= max_out) return;
      if (c.full()) begin
        if (c.pick_held(0, line)) void'(c.evict(line));
        return;
      end
      line = target_line(hit_pct, c.id);
      if (c.line_busy(line) || c.state_of(line) != `CHX_ST_I) return;
      if (p < 45) void'(c.load(line));
      else void'(c.store(line));
      op_count[p<45?`CHX_OP_READ_SHARED : `CHX_OP_READ_UNIQUE]++;
    end else if (p < 70) begin
      if (io.outstanding() >= max_out) return;
      line = target_line(hit_pct, -1);
      if (io.line_busy(line)) return;
      void'(io.read_once(line));
      op_count[`CHX_OP_READ_ONCE]++;
    end else if (p < 75) begin
      if (c.outstanding() >= max_out || !c.pick_held(3, line)) return;
      void'(c.store(line));
      op_count[`CHX_OP_CLEAN_UNIQUE]++;
    end else if (p < 90) begin
      if (c.outstanding() >= max_out || !c.pick_held(1, line)) return;
      void'(c.evict(line));
      op_count[`CHX_OP_EVICT]++;
    end else if (p < 94) begin
      if (all_read || c.outstanding() >= max_out || !c.pick_held(2, line)) return;
      void'(c.evict(line));
      op_count[`CHX_OP_WRITE_BACK]++;
    end else begin
      bit full;
      if (all_read || io.outstanding() >= max_out) return;
      line = target_line(wu_hit_pct, -1);
      if (io.line_busy(line)) return;
      // whole-line writes only on fresh lines, which no cluster will store to
      full = line[`CHX_LINE_TAG] > 22'h100 && !env.chk.base.exists(line) && $urandom_range(1);
      if (full) env.chk.full_line[line] = 1;
      void'(io.write_unique(line, full, 0));
      op_count[`CHX_OP_WRITE_UNIQUE]++;
    end
  endfunction

  function line_t target_line(int pct, int self);
    line_t line;
    if ($urandom_range(99) < pct && held_elsewhere(self, line)) return line;
    return fresh();
  endfunction

  function bit held_elsewhere(int self, output line_t line);
    for (int tries = 0; tries < 6; tries++) begin
      int b = $urandom_range(7);
      if (b == self) continue;
      if (owned_bias && tries < 4) begin
        if (env.cl[b].pick_held(2, line)) return 1;
      end else if (env.cl[b].pick_held(4, line)) return 1;
    end
    return 0;
  endfunction

  function void report();
    int total = 0;
    foreach (op_count[i]) total += op_count[i];
    if (total == 0) return;
    $display("generated mix:%s", mix_line(total));
  endfunction

  function string mix_line(int total);
    string s = "";
    foreach (op_count[i])
    s = {s, $sformatf(" %s %0.1f%%", req_name(i), 100.0 * op_count[i] / total)};
    return s;
  endfunction
endclass
