// Reference model of the directory as stage D sees it, one pass at a time in decision order

typedef struct {
  bit                   valid;
  bit [`CHX_PASS_W-1:0] kind;
  bit [7:0]             trk;
  bit [`CHX_REQ_W-1:0]  req;
  longint               cycle;
} sf_pass_t;

typedef struct {
  bit                   chain;
  bit [7:0]             tail;
  bit [15:0]            busy;
  bit                   ev_avail;
  bit [7:0]             ev_idx;
  bit                   wbq;
  bit [`CHX_WBQ_W-1:0]  wbq_idx;
  bit                   rdq;
  bit [`CHX_RDQ_W-1:0]  rdq_idx;
  bit                   excl_hold;
} sf_answers_t;

typedef struct {
  bit                   d_valid;
  bit [`CHX_ACT_W-1:0]  action;
  bit [3:0]             way;
  bit                   way_valid;
  bit [`CHX_PLAN_W-1:0] plan;
  bit                   ev_valid;
  bit [`CHX_LINE_W-1:0] ev_line;
  bit [`CHX_PRES_W-1:0] ev_tgt;
  bit                   snp_valid;
  bit [`CHX_SNP_W-1:0]  snp_flit;
  bit                   ar_valid;
  bit                   broadcast;
  bit [`CHX_DIR_W-1:0]  row[16];
  bit [`CHX_PLRU_W-1:0] plru;
  bit                   ce;
  bit                   ue;
  bit                   index_err;
  bit [3:0]             err_way;
  bit [`CHX_ECC_W-1:0]  syndrome;
  bit [3:0]             ce_way;
  bit [`CHX_ECC_W-1:0]  ce_syndrome;
  int                   ce_count;
  int                   ue_count;
  bit                   quar_overflow;
} sf_result_t;

class sf_model;
  int                   slice_id;

  // directory rows as software sees them
  bit [ `CHX_DIR_W-1:0] dir            []   [16];
  bit [`CHX_PLRU_W-1:0] plru           [];

  // faults planted in the RAM copy of a row, seen by the next pass to that set
  bit                   fault          [];
  bit [ `CHX_ECC_W-1:0] fault_syndrome []   [16];
  bit [           15:0] fault_bad      [];
  bit [           15:0] fault_fixed    [];
  bit                   fault_index    [];
  bit                   fault_plru     [];

  // quarantine table in insertion order, and the table as the pass in D found it
  int                   quar_sets      [$ ];
  int                   quar_before    [$ ];
  int                   quar_overflows;

  localparam bit [`CHX_DIR_W-1:0] H[7] = '{
      `CHX_HSIAO_ROW0,
      `CHX_HSIAO_ROW1,
      `CHX_HSIAO_ROW2,
      `CHX_HSIAO_ROW3,
      `CHX_HSIAO_ROW4,
      `CHX_HSIAO_ROW5,
      `CHX_HSIAO_ROW6
  };

  function new(int sets, int slice);
    slice_id = slice;
    dir = new[sets];
    plru = new[sets];
    fault = new[sets];
    fault_syndrome = new[sets];
    fault_bad = new[sets];
    fault_fixed = new[sets];
    fault_index = new[sets];
    fault_plru = new[sets];
    foreach (dir[s]) begin
      foreach (dir[s][w]) dir[s][w] = '0;
      plru[s]  = '0;
      fault[s] = 0;
    end
  endfunction

  function void clear_faults();
    foreach (fault[s]) fault[s] = 0;
  endfunction

  function void clear_quarantine();
    quar_sets.delete();
    quar_before.delete();
  endfunction

  function bit quarantined(int set);
    foreach (quar_sets[i]) if (quar_sets[i] == set) return 1;
    return 0;
  endfunction

  static function bit [`CHX_ECC_W-1:0] check_bits(bit [`CHX_DIR_W-1:0] data);
    for (int i = 0; i < 7; i++) check_bits[i] = ^(data & H[i]);
  endfunction

  // a codeword with the given bits flipped, decoded by the syndrome definition
  function void plant(int set, int way, bit [`CHX_CW_W-1:0] flips);
    bit [`CHX_CW_W-1:0] word;
    bit [`CHX_ECC_W-1:0] syndrome;
    int weight;
    word = {check_bits(dir[set][way]), dir[set][way]} ^ flips;
    syndrome = word[`CHX_CW_CHECK] ^ check_bits(word[`CHX_CW_DATA]);
    weight = $countones(syndrome);
    if (!fault[set]) begin
      fault_bad[set]   = '0;
      fault_fixed[set] = '0;
      fault_index[set] = 0;
      fault_plru[set]  = 0;
    end
    fault[set] = 1;
    fault_syndrome[set][way] = syndrome;
    // weight 1 is a check bit, weight 3 is a data column, anything else cannot be corrected
    if (weight == 1 || weight == 3) fault_fixed[set][way] = 1;
    else if (weight != 0) fault_bad[set][way] = 1;
  endfunction

  function void plant_index(int set);
    if (!fault[set]) begin
      fault_bad[set]   = '0;
      fault_fixed[set] = '0;
      fault_plru[set]  = 0;
    end
    fault[set] = 1;
    fault_index[set] = 1;
  endfunction

  // a PLRU parity error restarts the set's PLRU bits from zero and is not reported
  function void plant_plru(int set);
    if (!fault[set]) begin
      fault_bad[set]   = '0;
      fault_fixed[set] = '0;
      fault_index[set] = 0;
    end
    fault[set] = 1;
    fault_plru[set] = 1;
  endfunction

  // tree PLRU, node n with children 2n+1 and 2n+2, ways below nodes 7 to 14
  static function bit subtree_free(int node, bit [15:0] eligible);
    int first, count;
    int depth = 0;
    int n = node;
    while (n > 0) begin
      n = (n - 1) / 2;
      depth++;
    end
    count = 16 >> depth;
    first = (node - ((1 << depth) - 1)) * count;
    for (int w = first; w < first + count; w++) if (eligible[w]) return 1;
    return 0;
  endfunction

  static function int plru_victim(bit [`CHX_PLRU_W-1:0] bits, bit [15:0] eligible);
    int node = 0;
    for (int level = 0; level < 4; level++) begin
      int left = 2 * node + 1;
      int right = 2 * node + 2;
      bit go_right;
      if (level == 3) begin
        bit left_ok = eligible[2*(node-7)];
        bit right_ok = eligible[2*(node-7)+1];
        go_right = (bits[node] && right_ok) || !left_ok;
        return 2 * (node - 7) + (go_right ? 1 : 0);
      end
      go_right = (bits[node] && subtree_free(right, eligible)) || !subtree_free(left, eligible);
      node = go_right ? right : left;
    end
    return -1;
  endfunction

  static function bit [`CHX_PLRU_W-1:0] plru_touch(bit [`CHX_PLRU_W-1:0] bits, int way);
    int node = 0;
    for (int level = 3; level >= 0; level--) begin
      bit right = way[level];
      bits[node] = !right;
      node = 2 * node + 1 + (right ? 1 : 0);
    end
    return bits;
  endfunction

  static function int lowest(bit [7:0] mask);
    for (int i = 0; i < 8; i++) if (mask[i]) return i;
    return -1;
  endfunction

  function sf_result_t decide(sf_pass_t pass, sf_answers_t ans);
    sf_result_t r;
    bit [`CHX_LINE_W-1:0] line = pass.req[`CHX_REQ_ADDR];
    int set = line[11:2];
    bit [21:0] tag = line[`CHX_LINE_TAG];
    int opcode = pass.req[`CHX_REQ_OPCODE];
    int src = pass.req[`CHX_REQ_SRCID];
    bit excl = pass.req[`CHX_REQ_EXCL];
    bit order = pass.req[`CHX_REQ_ORDER];
    bit [15:0] bad = '0;
    bit [7:0] me, holders, others;
    int hit_way = -1;
    int fwd;
    bit cluster = src < 8;
    bit io = src >= 8 && src < 12;
    bit allowed, error, request, sweep;
    bit [`CHX_DIR_W-1:0] entry, mine;
    int target_way = -1;
    bit changes = 0;
    bit allocate = 0;
    bit [2:0] snoop;
    bit excl_read, excl_store, excl_fail, quarantine;
    bit [`CHX_ERR_W-1:0] done_err;

    r = '{default: '0};
    request = pass.kind == `CHX_PASS_NEW || pass.kind == `CHX_PASS_REPLAY;
    sweep = pass.kind == `CHX_PASS_SWEEP;
    foreach (r.row[w]) r.row[w] = dir[set][w];
    r.plru = plru[set];

    // a planted fault is seen once, by this pass
    if (fault[set] && !sweep && fault_plru[set]) r.plru = '0;
    if (fault[set] && !sweep) begin
      bad = fault_index[set] ? 16'hffff : fault_bad[set];
      // corrected entries count beside uncorrectable ones, and a row-address mismatch counts
      // once with no corrected entry
      r.ue = bad != 0;
      r.index_err = fault_index[set];
      r.ce = !r.index_err && (fault_fixed[set] & ~fault_bad[set]) != 0;
      r.ce_count = r.index_err ? 0 : $countones(fault_fixed[set] & ~fault_bad[set]);
      r.ue_count = r.index_err ? 1 : $countones(fault_bad[set]);
      for (int w = 15; w >= 0; w--) begin
        if (fault_fixed[set][w] && !fault_bad[set][w]) begin
          r.err_way  = w;
          r.syndrome = fault_syndrome[set][w];
          r.ce_way = w;
          r.ce_syndrome = fault_syndrome[set][w];
        end
      end
      for (int w = 15; w >= 0; w--) begin
        if (fault_bad[set][w]) begin
          r.err_way  = w;
          r.syndrome = fault_syndrome[set][w];
        end
      end
    end
    fault[set] = 0;
    if (sweep) begin
      r.ce = 0;
      r.ue = 0;
      r.index_err = 0;
    end

    foreach (r.row[w]) if (bad[w]) r.row[w] = '0;

    // a set with a bad way enters the quarantine table, unless the table is full
    quar_before = quar_sets;
    quarantine  = bad != 0 || quarantined(set);
    if (!sweep && bad != 0 && !quarantined(set)) begin
      if (quar_sets.size() < `CHX_QUAR_DEPTH) begin
        quar_sets.push_back(set);
      end else begin
        r.quar_overflow = 1;
        quar_overflows++;
      end
    end

    if (sweep) begin
      foreach (r.row[w]) r.row[w] = '0;
      r.plru = '0;
      commit(set, r);
      return r;
    end
    if (!request) begin
      commit(set, r);
      return r;
    end

    r.d_valid = 1;
    for (int w = 0; w < 16; w++) begin
      if (hit_way < 0 && !bad[w] && r.row[w][`CHX_DIR_STATE] !=
          `CHX_DIR_INVALID
          && r.row[w][`CHX_DIR_TAG] == tag) begin
        hit_way = w;
      end
    end

    me = cluster ? 8'(1 << src) : 8'h00;
    entry = hit_way >= 0 ? r.row[hit_way] : '0;
    holders = hit_way >= 0 ? entry[`CHX_DIR_PRES] : 8'h00;
    others = holders & ~me;
    if (others != 0) begin
      int owner = entry[`CHX_DIR_OWNER];
      fwd = others[owner] ? owner : lowest(others);
    end
    mine = {`CHX_DIR_UNIQUE, 3'(src), me, tag};

    case (opcode)
      `CHX_OP_READ_SHARED, `CHX_OP_READ_UNIQUE, `CHX_OP_CLEAN_UNIQUE, `CHX_OP_WRITE_BACK,
      `CHX_OP_EVICT:
      allowed = cluster;
      `CHX_OP_READ_ONCE, `CHX_OP_WRITE_UNIQUE: allowed = io;
      default: allowed = 0;
    endcase
    error = !allowed || line[1:0] != 2'(slice_id);
    excl_read = excl && opcode inside {`CHX_OP_READ_SHARED, `CHX_OP_READ_ONCE};
    excl_store = excl && opcode inside {`CHX_OP_CLEAN_UNIQUE, `CHX_OP_WRITE_UNIQUE};
    excl_fail = excl_store && (!ans.excl_hold ||
                               (opcode == `CHX_OP_CLEAN_UNIQUE && (holders & me) == 0));
    done_err = excl_store ? `CHX_ERR_EXOK : `CHX_ERR_OK;
    r.broadcast = !error && !excl_fail && hit_way < 0 && quarantine;

    // CleanUnique from an agent that no longer holds the line is a ReadUnique
    if (opcode == `CHX_OP_CLEAN_UNIQUE && (holders & me) == 0) opcode = `CHX_OP_READ_UNIQUE;

    if (error) begin
      r.plan[`CHX_PLAN_RSP_NOW] = 1;
      r.plan[`CHX_PLAN_RSP_OP] = `CHX_RSP_COMP;
      r.plan[`CHX_PLAN_ERR] = `CHX_ERR_FAULT;
    end else if (excl_fail && opcode == `CHX_OP_WRITE_UNIQUE) begin
      r.plan[`CHX_PLAN_RSP_NOW] = 1;
      r.plan[`CHX_PLAN_RSP_OP] = `CHX_RSP_DBID_RESP;
      r.plan[`CHX_PLAN_ERR] = `CHX_ERR_EXFAIL;
      r.plan[`CHX_PLAN_DATA_IN] = 1;
      r.plan[`CHX_PLAN_COMP_AFTER] = 1;
      r.plan[`CHX_PLAN_COMPACK] = order;
    end else if (excl_fail) begin
      r.plan[`CHX_PLAN_RSP_NOW] = 1;
      r.plan[`CHX_PLAN_RSP_OP] = `CHX_RSP_COMP;
      r.plan[`CHX_PLAN_STATE] = `CHX_ST_I;
      r.plan[`CHX_PLAN_ERR] = `CHX_ERR_EXFAIL;
      r.plan[`CHX_PLAN_COMPACK] = 1;
    end else begin
      case (opcode)
        `CHX_OP_READ_SHARED: begin
          r.plan[`CHX_PLAN_COMPACK] = 1;
          r.plan[`CHX_PLAN_ERR] = done_err;
          r.plan[`CHX_PLAN_MON_SET] = excl_read;
          snoop = `CHX_SNP_SHARED_FWD;
          if (r.broadcast) begin
            forward(r, 8'hff & ~me);
            r.plan[`CHX_PLAN_STATE] = `CHX_ST_S;
          end else if (others == 0) begin
            r.plan[`CHX_PLAN_MEMRD] = 1;
            r.plan[`CHX_PLAN_STATE] = `CHX_ST_E;
            r.plan[`CHX_PLAN_MON_CLR] = 1;
            allocate = hit_way < 0;
            entry = mine;
            changes = 1;
          end else begin
            forward(r, 8'(1 << fwd));
            r.plan[`CHX_PLAN_STATE] = `CHX_ST_S;
            entry[`CHX_DIR_PRES] = holders | me;
            if (entry[`CHX_DIR_STATE] == `CHX_DIR_UNIQUE) begin
              entry[`CHX_DIR_STATE] = `CHX_DIR_OWNED;
              entry[`CHX_DIR_OWNER] = fwd;
            end
            changes = 1;
          end
        end
        `CHX_OP_READ_UNIQUE: begin
          r.plan[`CHX_PLAN_COMPACK] = 1;
          r.plan[`CHX_PLAN_STATE] = `CHX_ST_E;
          r.plan[`CHX_PLAN_ERR] = done_err;
          r.plan[`CHX_PLAN_MON_CLR] = 1;
          snoop = `CHX_SNP_UNIQUE_FWD;
          if (r.broadcast) begin
            forward(r, 8'hff & ~me);
          end else begin
            if (others == 0) begin
              r.plan[`CHX_PLAN_MEMRD] = 1;
              allocate = hit_way < 0;
            end else if ($countones(others) == 1) begin
              forward(r, others);
            end else begin
              snoop = `CHX_SNP_INVALID;
              r.plan[`CHX_PLAN_SNP1] = 1;
              r.plan[`CHX_PLAN_SNP1_TGT] = others & ~8'(1 << fwd);
              r.plan[`CHX_PLAN_SNP2] = 1;
              r.plan[`CHX_PLAN_SNP2_OP] = `CHX_SNP_UNIQUE_FWD;
              r.plan[`CHX_PLAN_SNP2_TGT] = 8'(1 << fwd);
              r.plan[`CHX_PLAN_MEMRD_NOFWD] = 1;
            end
            entry   = mine;
            changes = 1;
          end
        end
        `CHX_OP_CLEAN_UNIQUE: begin
          r.plan[`CHX_PLAN_COMPACK] = 1;
          r.plan[`CHX_PLAN_STATE] = `CHX_ST_E;
          r.plan[`CHX_PLAN_RSP_OP] = `CHX_RSP_COMP;
          r.plan[`CHX_PLAN_ERR] = done_err;
          r.plan[`CHX_PLAN_MON_CLR] = 1;
          snoop = `CHX_SNP_INVALID;
          if (others != 0) begin
            r.plan[`CHX_PLAN_SNP1] = 1;
            r.plan[`CHX_PLAN_SNP1_TGT] = others;
            r.plan[`CHX_PLAN_COMP_AFTER] = 1;
          end else begin
            r.plan[`CHX_PLAN_RSP_NOW] = 1;
          end
          entry   = mine;
          changes = 1;
        end
        `CHX_OP_READ_ONCE: begin
          r.plan[`CHX_PLAN_STATE] = `CHX_ST_I;
          r.plan[`CHX_PLAN_ERR] = done_err;
          r.plan[`CHX_PLAN_MON_SET] = excl_read;
          snoop = `CHX_SNP_ONCE_FWD;
          if (r.broadcast) begin
            // an exclusive read downgrades whichever cluster may hold the line unique
            if (excl) snoop = `CHX_SNP_SHARED_FWD;
            forward(r, 8'hff);
          end else if (others == 0) begin
            r.plan[`CHX_PLAN_MEMRD] = 1;
          end else begin
            forward(r, 8'(1 << fwd));
            if (excl && entry[`CHX_DIR_STATE] == `CHX_DIR_UNIQUE) begin
              snoop = `CHX_SNP_SHARED_FWD;
              entry[`CHX_DIR_STATE] = `CHX_DIR_OWNED;
              entry[`CHX_DIR_OWNER] = fwd;
              changes = 1;
            end
          end
        end
        `CHX_OP_WRITE_BACK, `CHX_OP_EVICT: begin
          bit [7:0] rest = holders & ~me;
          r.plan[`CHX_PLAN_RSP_NOW] = 1;
          r.plan[`CHX_PLAN_RSP_OP] = opcode == `CHX_OP_WRITE_BACK ?
          `CHX_RSP_COMP_DBID_RESP
          : `CHX_RSP_COMP;
          r.plan[`CHX_PLAN_DATA_IN] = opcode == `CHX_OP_WRITE_BACK;
          r.plan[`CHX_PLAN_MEMWR] = opcode == `CHX_OP_WRITE_BACK && ((holders & me) != 0 || r.broadcast);
          // only a WriteBack that plans a memory write clears other monitors
          r.plan[`CHX_PLAN_MON_CLR] = r.plan[`CHX_PLAN_MEMWR];
          if ((holders & me) != 0) begin
            changes = 1;
            entry[`CHX_DIR_PRES] = rest;
            if (rest == 0) begin
              entry = '0;
            end else if (entry[`CHX_DIR_OWNER] == 3'(src)) begin
              entry[`CHX_DIR_OWNER] = lowest(rest);
              entry[`CHX_DIR_STATE] = `CHX_DIR_SHARED;
            end
          end
        end
        `CHX_OP_WRITE_UNIQUE: begin
          r.plan[`CHX_PLAN_RSP_NOW] = 1;
          r.plan[`CHX_PLAN_RSP_OP] = `CHX_RSP_DBID_RESP;
          r.plan[`CHX_PLAN_DATA_IN] = 1;
          r.plan[`CHX_PLAN_COMP_AFTER] = 1;
          r.plan[`CHX_PLAN_MEMWR] = 1;
          r.plan[`CHX_PLAN_COMPACK] = order;
          r.plan[`CHX_PLAN_ERR] = done_err;
          r.plan[`CHX_PLAN_MON_CLR] = 1;
          snoop = `CHX_SNP_INVALID;
          if (r.broadcast || others != 0) begin
            r.plan[`CHX_PLAN_SNP1] = 1;
            r.plan[`CHX_PLAN_SNP1_TGT] = r.broadcast ? 8'hff : others;
          end
          if (!r.broadcast && others != 0) begin
            entry   = '0;
            changes = 1;
          end
        end
        default: ;
      endcase
    end

    // action, with a victim when the line needs a new way
    if (error) r.action = `CHX_ACT_ERROR;
    else if (ans.chain) r.action = `CHX_ACT_CHAIN;
    else if (ans.wbq) r.action = `CHX_ACT_WAIT_WR;
    else if (ans.rdq) r.action = `CHX_ACT_WAIT_RD;
    else r.action = `CHX_ACT_RUN;

    target_way = hit_way;
    if (r.action == `CHX_ACT_RUN && allocate) begin
      bit [15:0] free_ways = '0;
      for (int w = 0; w < 16; w++) begin
        if (r.row[w][`CHX_DIR_STATE] == `CHX_DIR_INVALID || bad[w]) begin
          free_ways[w] = 1;
        end
      end
      if (free_ways != 0) begin
        for (int w = 15; w >= 0; w--) if (free_ways[w]) target_way = w;
      end else if (ans.busy == 16'hffff) begin
        r.action = `CHX_ACT_REPLAY;
      end else begin
        target_way = plru_victim(r.plru, ~ans.busy);
        if (!ans.ev_avail) begin
          r.action = `CHX_ACT_REPLAY;
        end else begin
          r.ev_valid = 1;
          r.ev_line  = {r.row[target_way][`CHX_DIR_TAG], line[11:0]};
          r.ev_tgt   = r.row[target_way][`CHX_DIR_PRES];
        end
      end
    end

    if (r.action == `CHX_ACT_RUN) begin
      bit touch;
      touch = (opcode inside {`CHX_OP_READ_SHARED, `CHX_OP_READ_UNIQUE, `CHX_OP_CLEAN_UNIQUE}
               && target_way >= 0 && !excl_fail)
            || (opcode == `CHX_OP_READ_ONCE && hit_way >= 0);
      if (!r.broadcast && target_way >= 0) begin
        r.way = target_way;
        r.way_valid = 1;
        if (changes) r.row[target_way] = entry;
      end
      if (touch && !r.broadcast) r.plru = plru_touch(r.plru, target_way);
      r.snp_valid = r.plan[`CHX_PLAN_SNP1];
      r.snp_flit  = {line, 8'h00, 4'h0, pass.trk, r.plan[`CHX_PLAN_SNP1_TGT], snoop};
      if (snoop inside {`CHX_SNP_SHARED_FWD, `CHX_SNP_UNIQUE_FWD, `CHX_SNP_ONCE_FWD}) begin
        r.snp_flit[`CHX_SNP_FWDID] = pass.req[`CHX_REQ_SRCID];
        r.snp_flit[`CHX_SNP_FWDTXNID] = pass.req[`CHX_REQ_TXNID];
      end
      r.ar_valid = r.plan[`CHX_PLAN_MEMRD];
    end else if (!error && hit_way >= 0) begin
      // a waiting pass still names the way of its line
      r.way = hit_way;
      r.way_valid = 1;
    end

    commit(set, r);
    return r;
  endfunction

  static function void forward(ref sf_result_t r, input bit [7:0] targets);
    r.plan[`CHX_PLAN_SNP1] = 1;
    r.plan[`CHX_PLAN_SNP1_TGT] = targets;
    r.plan[`CHX_PLAN_SNP1_FWD] = 1;
    r.plan[`CHX_PLAN_MEMRD_NOFWD] = 1;
  endfunction

  function void commit(int set, sf_result_t r);
    foreach (r.row[w]) dir[set][w] = r.row[w];
    plru[set] = r.plru;
  endfunction

endclass
