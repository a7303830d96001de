// Transaction-level directory model of one node (all four slices)

// Flit fields are narrower than the int arguments used to build and check them
/* verilator lint_off WIDTH */

typedef bit [`CHX_LINE_W-1:0] chx_line_t;
typedef bit [511:0] chx_data_t;

typedef struct packed {
  bit [`CHX_PRES_W-1:0]   pres;
  bit [`CHX_OWNER_W-1:0]  owner;
  bit [`CHX_DIR_ST_W-1:0] state;
} chx_dir_t;

// What the home must do for one request, decided from the directory entry
// that the request finds when its pass runs.
class chx_ref_plan;
  bit                           fault;
  bit                           snp1;
  bit       [`CHX_SNP_OP_W-1:0] snp1_op;
  bit       [  `CHX_PRES_W-1:0] snp1_tgt;
  bit                           snp1_fwd;
  bit                           snp2;
  bit       [`CHX_SNP_OP_W-1:0] snp2_op;
  bit       [  `CHX_PRES_W-1:0] snp2_tgt;
  bit                           memrd;
  bit                           memrd_nofwd;
  bit                           rsp_now;
  bit       [`CHX_RSP_OP_W-1:0] rsp_op;
  bit                           comp_after;
  bit       [    `CHX_ST_W-1:0] state;
  bit                           data_in;
  bit                           memwr;
  bit                           compack;
  bit                           excl;
  bit                           excl_known;
  bit                           excl_pass;
  bit                           bcast;
  int                           eff_op;
  chx_dir_t                     old_dir;
  chx_dir_t                     new_dir;

  function string show();
    string s;
    s = fault ? "fault" : "";
    if (bcast) s = {s, " quarantined miss"};
    if (snp1)
      s = {s, $sformatf(" snp1 op%0d tgt %02h%s", snp1_op, snp1_tgt, snp1_fwd ? " fwd" : "")};
    if (snp2) s = {s, $sformatf(" snp2 op%0d tgt %02h", snp2_op, snp2_tgt)};
    if (memrd) s = {s, " memrd"};
    if (rsp_now) s = {s, $sformatf(" rsp%0d", rsp_op)};
    if (comp_after) s = {s, " comp_after"};
    if (compack) s = {s, " compack"};
    if (memwr) s = {s, " memwr"};
    return $sformatf(
        "%s state %0d dir %0d/%02h/%0d -> %0d/%02h/%0d",
        s,
        state,
        old_dir.state,
        old_dir.pres,
        old_dir.owner,
        new_dir.state,
        new_dir.pres,
        new_dir.owner
    );
  endfunction
endclass

class chx_dir_model;
  chx_dir_t  dir           [     chx_line_t];
  int        set_fill[int];
  int        num_sets                                           = `CHX_NUM_SETS;
  int        num_ways                                           = `CHX_NUM_WAYS;

  // Exclusive monitors, one per agent in each slice
  bit        mon_valid     [`CHX_NUM_SLICES] [`CHX_NUM_AGENTS];
  chx_line_t mon_line      [`CHX_NUM_SLICES] [`CHX_NUM_AGENTS];

  function void clear();
    dir.delete();
    set_fill.delete();
    foreach (mon_valid[s, a]) mon_valid[s][a] = 0;
  endfunction

  function new();
    clear();
  endfunction

  function chx_dir_t lookup(chx_line_t line);
    chx_dir_t e = '0;
    if (dir.exists(line)) e = dir[line];
    return e;
  endfunction

  // Slice and set of a line, the set taken from the low bits of PA[17:8]
  function int set_key(chx_line_t line);
    return int'(line[`CHX_LINE_SLICE]) * 65536 + int'((line >> 2) % num_sets);
  endfunction

  function void store(chx_line_t line, chx_dir_t e);
    int key = set_key(line);
    bit had = dir.exists(line);
    bit has = e.state != `CHX_DIR_INVALID && e.pres != 0;
    if (!set_fill.exists(key)) set_fill[key] = 0;
    if (had && !has) set_fill[key]--;
    if (!had && has) set_fill[key]++;
    if (has) dir[line] = e;
    else dir.delete(line);
  endfunction

  static function int lowest(bit [`CHX_PRES_W-1:0] v);
    for (int i = 0; i < `CHX_PRES_W; i++) if (v[i]) return i;
    return -1;
  endfunction

  static function bit permitted(int agent, int opcode);
    bit cluster = agent < `CHX_NUM_CLUSTERS;
    if (agent >= `CHX_NUM_AGENTS) return 0;
    case (opcode)
      `CHX_OP_READ_SHARED, `CHX_OP_READ_UNIQUE, `CHX_OP_CLEAN_UNIQUE,
      `CHX_OP_WRITE_BACK, `CHX_OP_EVICT:
      return cluster;
      `CHX_OP_READ_ONCE, `CHX_OP_WRITE_UNIQUE: return !cluster;
      default: return 0;
    endcase
  endfunction

  // Removing a holder leaves the entry Invalid when nobody remains, and
  // Shared under the lowest remaining holder when the owner itself left.
  static function chx_dir_t remove(chx_dir_t e, int agent);
    chx_dir_t n = e;
    if (agent >= `CHX_PRES_W || !e.pres[agent]) return n;
    n.pres[agent] = 1'b0;
    if (n.pres == 0) n = '0;
    else if (e.owner == agent) begin
      n.owner = lowest(n.pres);
      n.state = `CHX_DIR_SHARED;
    end
    return n;
  endfunction

  // Clearing of other agents' monitors on a write or unique grant
  function void mon_clear_others(int slice, int agent, chx_line_t line);
    for (int a = 0; a < `CHX_NUM_AGENTS; a++)
    if (a != agent && mon_valid[slice][a] && mon_line[slice][a] == line) mon_valid[slice][a] = 0;
  endfunction

  // Home decision for a request whose pass runs now. The entry is not
  // changed here. With quar_miss set the line misses the valid ways of a
  // quarantined set, whatever the model still lists for it.
  function chx_ref_plan decide(int slice, int agent, int opcode, bit excl, chx_line_t line,
                               bit quar_miss = 0);
    chx_ref_plan p = new;
    chx_dir_t e = quar_miss ? '0 : lookup(line);
    bit [`CHX_PRES_W-1:0] req_bit = (agent < `CHX_PRES_W) ? (`CHX_PRES_W'(1) << agent) : '0;
    bit [`CHX_PRES_W-1:0] others = e.pres & ~req_bit;
    int fwd = others[e.owner] ? int'(e.owner) : lowest(others);
    bit [`CHX_PRES_W-1:0] fwd_bit = (fwd >= 0) ? (`CHX_PRES_W'(1) << fwd) : '0;
    bit hit = e.state != `CHX_DIR_INVALID && e.pres != 0;
    int op = opcode;

    p.old_dir = lookup(line);
    p.new_dir = e;
    p.excl = excl;
    p.eff_op = opcode;

    if (int'(line[`CHX_LINE_SLICE]) != slice || !permitted(agent, opcode)) begin
      p.fault   = 1;
      p.rsp_now = 1;
      p.rsp_op  = `CHX_RSP_COMP;
      return p;
    end

    // exclusive store outcome, an exclusive CleanUnique from an absent requester failing
    if (excl && (op == `CHX_OP_CLEAN_UNIQUE || op == `CHX_OP_WRITE_UNIQUE)) begin
      p.excl_known = 1;
      p.excl_pass  = mon_valid[slice][agent] && mon_line[slice][agent] == line;
      if (op == `CHX_OP_CLEAN_UNIQUE && !e.pres[agent]) p.excl_pass = 0;
    end

    if (op == `CHX_OP_CLEAN_UNIQUE && !e.pres[agent]) begin
      op = `CHX_OP_READ_UNIQUE;
      if (!(p.excl_known && !p.excl_pass)) p.eff_op = op;
    end

    if (quar_miss) begin
      quarantined_miss(p, agent, op, excl);
      if (p.excl_known && !p.excl_pass) fail_exclusive(p);
      return p;
    end

    case (op)
      `CHX_OP_READ_SHARED: begin
        p.compack = 1;
        if (!hit || others == 0) begin
          p.memrd         = 1;
          p.state         = `CHX_ST_E;
          p.new_dir.pres  = req_bit;
          p.new_dir.owner = agent;
          p.new_dir.state = `CHX_DIR_UNIQUE;
        end else begin
          p.snp1         = 1;
          p.snp1_op      = `CHX_SNP_SHARED_FWD;
          p.snp1_fwd     = 1;
          p.snp1_tgt     = (e.state == `CHX_DIR_UNIQUE) ? (`CHX_PRES_W'(1) << e.owner) : fwd_bit;
          p.memrd_nofwd  = 1;
          p.state        = `CHX_ST_S;
          p.new_dir.pres = e.pres | req_bit;
          if (e.state == `CHX_DIR_UNIQUE) p.new_dir.state = `CHX_DIR_OWNED;
        end
      end

      `CHX_OP_READ_UNIQUE: begin
        p.compack       = 1;
        p.state         = `CHX_ST_E;
        p.new_dir.pres  = req_bit;
        p.new_dir.owner = agent;
        p.new_dir.state = `CHX_DIR_UNIQUE;
        if (!hit || others == 0) p.memrd = 1;
        else if ($countones(others) == 1) begin
          p.snp1        = 1;
          p.snp1_op     = `CHX_SNP_UNIQUE_FWD;
          p.snp1_fwd    = 1;
          p.snp1_tgt    = others;
          p.memrd_nofwd = 1;
        end else begin
          p.snp1        = 1;
          p.snp1_op     = `CHX_SNP_INVALID;
          p.snp1_tgt    = others & ~fwd_bit;
          p.snp2        = 1;
          p.snp2_op     = `CHX_SNP_UNIQUE_FWD;
          p.snp2_tgt    = fwd_bit;
          p.memrd_nofwd = 1;
        end
      end

      `CHX_OP_CLEAN_UNIQUE: begin
        p.compack       = 1;
        p.state         = `CHX_ST_E;
        p.new_dir.pres  = req_bit;
        p.new_dir.owner = agent;
        p.new_dir.state = `CHX_DIR_UNIQUE;
        if (others == 0) begin
          p.rsp_now = 1;
          p.rsp_op  = `CHX_RSP_COMP;
        end else begin
          p.snp1       = 1;
          p.snp1_op    = `CHX_SNP_INVALID;
          p.snp1_tgt   = others;
          p.comp_after = 1;
        end
      end

      `CHX_OP_READ_ONCE: begin
        p.state = `CHX_ST_I;
        if (!hit) p.memrd = 1;
        else if (excl && e.state == `CHX_DIR_UNIQUE) begin
          // An exclusive read may not leave another agent unique, so the
          // owner gets a downgrading forward and the entry becomes Owned.
          p.snp1          = 1;
          p.snp1_op       = `CHX_SNP_SHARED_FWD;
          p.snp1_fwd      = 1;
          p.snp1_tgt      = `CHX_PRES_W'(1) << e.owner;
          p.memrd_nofwd   = 1;
          p.new_dir.state = `CHX_DIR_OWNED;
        end else begin
          p.snp1        = 1;
          p.snp1_op     = `CHX_SNP_ONCE_FWD;
          p.snp1_fwd    = 1;
          p.snp1_tgt    = fwd_bit;
          p.memrd_nofwd = 1;
        end
      end

      `CHX_OP_WRITE_BACK: begin
        p.rsp_now = 1;
        p.rsp_op  = `CHX_RSP_COMP_DBID_RESP;
        p.data_in = 1;
        p.memwr   = e.pres[agent];
        p.new_dir = remove(e, agent);
      end

      `CHX_OP_EVICT: begin
        p.rsp_now = 1;
        p.rsp_op  = `CHX_RSP_COMP;
        p.new_dir = remove(e, agent);
      end

      `CHX_OP_WRITE_UNIQUE: begin
        p.rsp_now    = 1;
        p.rsp_op     = `CHX_RSP_DBID_RESP;
        p.data_in    = 1;
        p.memwr      = 1;
        p.comp_after = 1;
        if (hit) begin
          p.snp1     = 1;
          p.snp1_op  = `CHX_SNP_INVALID;
          p.snp1_tgt = e.pres;
          p.new_dir  = '0;
        end
      end

      default: ;
    endcase

    // A failed exclusive store changes nothing and is answered at once
    if (p.excl_known && !p.excl_pass) fail_exclusive(p);
    return p;
  endfunction

  // A miss in a quarantined set acts as if every other cluster held the
  // line, never reads memory on the strength of the miss and records no entry.
  function void quarantined_miss(chx_ref_plan p, int agent, int op, bit excl);
    bit [`CHX_PRES_W-1:0] req_bit = (agent < `CHX_PRES_W) ? (`CHX_PRES_W'(1) << agent) : '0;
    bit [`CHX_PRES_W-1:0] others = ~req_bit;
    p.bcast   = 1;
    p.new_dir = '0;
    case (op)
      `CHX_OP_READ_SHARED, `CHX_OP_READ_UNIQUE, `CHX_OP_READ_ONCE: begin
        p.snp1        = 1;
        p.snp1_fwd    = 1;
        p.snp1_tgt    = others;
        p.memrd_nofwd = 1;
        p.compack     = op != `CHX_OP_READ_ONCE;
        case (op)
          `CHX_OP_READ_SHARED: begin
            p.snp1_op = `CHX_SNP_SHARED_FWD;
            p.state   = `CHX_ST_S;
          end
          `CHX_OP_READ_UNIQUE: begin
            p.snp1_op = `CHX_SNP_UNIQUE_FWD;
            p.state   = `CHX_ST_E;
          end
          default: begin
            p.snp1_op = excl ? `CHX_SNP_SHARED_FWD : `CHX_SNP_ONCE_FWD;
            p.state   = `CHX_ST_I;
          end
        endcase
      end
      `CHX_OP_WRITE_BACK: begin
        p.rsp_now = 1;
        p.rsp_op  = `CHX_RSP_COMP_DBID_RESP;
        p.data_in = 1;
        p.memwr   = 1;
      end
      `CHX_OP_EVICT: begin
        p.rsp_now = 1;
        p.rsp_op  = `CHX_RSP_COMP;
      end
      `CHX_OP_WRITE_UNIQUE: begin
        p.rsp_now    = 1;
        p.rsp_op     = `CHX_RSP_DBID_RESP;
        p.data_in    = 1;
        p.memwr      = 1;
        p.comp_after = 1;
        p.snp1       = 1;
        p.snp1_op    = `CHX_SNP_INVALID;
        p.snp1_tgt   = '1;
      end
      default: ;
    endcase
  endfunction

  function void fail_exclusive(chx_ref_plan p);
    p.excl_known  = 1;
    p.excl_pass   = 0;
    p.snp1        = 0;
    p.snp2        = 0;
    p.memrd       = 0;
    p.memrd_nofwd = 0;
    p.memwr       = 0;
    p.comp_after  = 0;
    p.rsp_now     = 1;
    p.bcast       = 0;
    p.new_dir     = p.old_dir;
    if (p.data_in) p.rsp_op = `CHX_RSP_DBID_RESP;
    else begin
      // a failed exclusive CleanUnique still ends with the requester's CompAck
      p.rsp_op  = `CHX_RSP_COMP;
      p.state   = `CHX_ST_I;
      p.compack = 1;
    end
  endfunction

  // Directory and monitor update in serialization order
  function void apply(int slice, int agent, int opcode, bit excl, chx_line_t line, chx_ref_plan p);
    if (p.fault) return;
    if (p.excl_known && !p.excl_pass) return;
    store(line, p.new_dir);

    if (excl && (opcode == `CHX_OP_READ_SHARED || opcode == `CHX_OP_READ_ONCE)) begin
      mon_valid[slice][agent] = 1;
      mon_line[slice][agent]  = line;
    end

    // the WriteBack rule needs its requester present, which a pass planning a memory write shows
    case (opcode)
      `CHX_OP_READ_UNIQUE, `CHX_OP_CLEAN_UNIQUE, `CHX_OP_WRITE_UNIQUE:
      mon_clear_others(slice, agent, line);
      `CHX_OP_WRITE_BACK: if (p.memwr) mon_clear_others(slice, agent, line);
      `CHX_OP_READ_SHARED: if (p.state == `CHX_ST_E) mon_clear_others(slice, agent, line);
      default: ;
    endcase
    if (p.excl_known && p.excl_pass) mon_valid[slice][agent] = 0;
  endfunction

  // Back-invalidation of a victim: the entry is gone from the snoop filter
  function void evict(chx_line_t line);
    store(line, '0);
  endfunction

  // Lines the model lists in one set
  function void lines_of_set(int key, ref chx_line_t lines[$]);
    lines.delete();
    foreach (dir[l]) if (set_key(l) == key) lines.push_back(l);
  endfunction
endclass
/* verilator lint_on WIDTH */
