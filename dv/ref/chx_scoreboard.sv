// Reference scoreboard of the node, with its port monitors and directory model
//
// chx_ref_pkg::chx_scoreboard extends the testbench's hook class
// chx_sb_pkg::chx_sb_if. The calls are:
//
//   call                               when
//   ---------------------------------  --------------------------------------------
//   new()                              once, before the first reset
//   connect(k, slice_vif)              once per slice, starts the port monitor
//   connect_obs(k, obs_vif)            once per slice, acceptance and release probe
//   reset()                            whenever the testbench applies reset
//   cache_state_changed, store_done,   from the agents, as chx_sb_if describes
//   load_done, write_done,
//   error_completion
//   connect_apb(apb_vif)               once, to follow the array injections armed over APB
//   quarantine(k, set, on)             a test that forces a tag error on a set
//   allow_fault_completions(on)        a test that sends malformed flits
//   final_check()                      after traffic has drained, prints the report
//                                      and returns the violation count
//   errors, tag_errors(tag)            violation counts, in total and per tag
//
// We sample every channel at the rising edge, before the design's registers
// update, so inputs driven at the falling edge meet the outputs of the same
// edge. A request is serialized at the last acceptance of its tracker before
// the first flit of its flow, and the directory model moves in that order.
// Every AR follows a move event of the probe, which names its transaction,
// and CompData from memory and its CompAck carry the read-queue entry that
// the move named (home ID 64 plus the entry).
// The first snoop or AR must be at the port exactly 8 cycles after issue,
// whatever the credits, ARREADY and open reads. The one exception is AXI's:
// an AR queued behind one that waited for ARREADY past cycle 7 shows in the
// cycle after that one was taken. Line data follow the testbench
// layout: a store counter in bytes 0 to 7 and one 64-bit lane per I/O agent.
// Before final_check() the testbench reports every line a cluster still holds
// with load_done(), so dirty copies are compared with their real data.
//
// A double-bit array injection armed over APB makes its set a suspect. Until a
// broadcast shows the quarantine, a miss may read memory or broadcast, and any
// line listed in the set may have lost its way. Once the set is quarantined a
// miss must broadcast, and a listed line is settled by its next pass. The
// rebuild ends the quarantine when every cluster has answered SnpCleanInvSet.
//
// Acceptance and release probes come from the main core, which a pipeline
// injection can corrupt. A probe event is used only once its own compare cycle
// (two cycles after the probe) has passed without a divergence.

// Flit fields are narrower than the int agents, opcodes and trackers used here
/* verilator lint_off WIDTH */
package chx_ref_pkg;
  import chx_sb_pkg::*;

  `include "chx_defines.vh"
  `include "chx_ref_model.svh"

  localparam int FIRST_LATENCY = 8;
  localparam int HISTORY_DEPTH = 64;
  localparam int FIRST_CREDIT_LIMIT = 1100;
  localparam int HISTORY_CYCLES = 256;
  localparam int PROBE_COMPARE_DELAY = 2;
  localparam int INJ_ARRAY_SET_OFFSET = 'h040;
  localparam int INJ_ARRAY_OFFSET = 'h044;
  localparam int INJ_ARM_OFFSET = 'h050;
  localparam int CODEWORD_BITS = 42;
  localparam int RDQ_DEPTH = 48;
  // read-data FIFO ring of 8 beats: a read may be split once the other 7 slots have taken R beats
  // after its first beat
  localparam int RDATA_FIFO_BEATS = 8;
  localparam int MOVE_TO_AR = 3;

  typedef struct {
    longint cycle;
    int     slice;
    bit     acc;
    int     acc_trk;
    int     acc_agent;
    int     acc_txnid;
    bit     rel;
    int     rel_trk;
    bit     rel_early;
    bit     move;
    int     move_trk;
    int     move_rdq;
    int     move_agent;
    int     move_txnid;
    bit     move_ack;
    bit     rdq_end;
    int     rdq_idx;
  } chx_probe_t;

  typedef struct {
    longint    cycle;
    chx_data_t data;
    bit [63:0] known;
  } chx_version_t;

  typedef struct {
    chx_line_t line;
    int        awid;
  } chx_aw_t;

  typedef struct {
    chx_line_t line;
    chx_data_t data;
    bit [63:0] strobe;
  } chx_write_t;

  // A byte in either may hold data or alt. An optional write may also never come. The bytes in
  // settle become the line's latest value when the write reaches memory.
  typedef struct {
    chx_data_t data;
    bit [63:0] strobe;
    int        serial;
    bit [63:0] either;
    chx_data_t alt;
    bit        optional;
    bit [63:0] settle;
  } chx_wr_expect_t;

  class chx_ref_txn;
    int                            serial;
    int                            slice;
    int                            agent;
    int                            txnid;
    int                            opcode;
    int                            eff_op;
    bit                            excl;
    bit                            order;
    chx_line_t                     line;
    bit                            evict;
    bit                            rebuild;
    longint                        answered_at;
    bit                            parked;
    longint                        issues           [$];
    int                            trk                   = -1;
    bit                            resolved;
    bit                            retried;
    bit                            done;
    bit                            released;
    longint                        released_at;
    longint                        run_issue;
    chx_ref_plan                   plan;

    // snoop phases
    bit                            snp1_seen;
    bit                            snp2_seen;
    bit          [`CHX_PRES_W-1:0] wait1;
    bit          [`CHX_PRES_W-1:0] wait2;
    bit                            fwd_answered;
    bit                            fwded;
    int                            snp1_op_seen;
    int                            snp2_op_seen;
    bit                            snp1_bcast;
    int                            snp_beats[int];
    int                            snp_op0[int];
    bit          [            1:0] snp_got[int];
    bit                            snp_bad[int];
    chx_data_t                     snp_data;
    bit          [           63:0] snp_mask;

    // memory read and the read-queue entry it moved to
    bit                            ar_seen;
    bit                            moved;
    int                            rdq                   = -1;
    longint                        move_at;
    longint                        compack_at;
    bit                            rdq_ended;
    int                            r_beats;
    bit                            r_err;
    bit          [            1:0] r_err_beat;
    bit                            split;
    longint                        r0_taken;
    chx_data_t                     rdata;

    // toward the requester
    bit          [            1:0] cdat_mask;
    bit          [            1:0] cdat_ok_mask;
    bit                            cdat_fault;
    int                            comp_count;
    int                            dbid_count;
    int                            compack_count;
    bit                            fault_seen;
    bit                            compack_optional;

    // requester data
    bit          [            1:0] data_mask;
    bit          [            1:0] cancel_mask;
    bit          [            1:0] bad_mask;
    bit                            malformed;
    bit                            bad_answer;
    int                            req_op0               = -1;
    chx_data_t                     slot;
    bit          [           63:0] req_mask;
    chx_data_t                     good_slot;
    bit          [           63:0] good_mask;
    bit                            wr_pushed;

    function string name();
      if (evict) return $sformatf("eviction trk %0d line %h", trk, line);
      if (rebuild) return $sformatf("rebuild trk %0d line %h", trk, line);
      return $sformatf(
          "slice %0d agent %0d txn %0d op %0d line %h", slice, agent, txnid, opcode, line
      );
    endfunction

    function bit snoops_done();
      if (plan == null) return 0;
      if (plan.snp1 && !(snp1_seen && wait1 == 0)) return 0;
      if (plan.snp2 && !(snp2_seen && wait2 == 0)) return 0;
      return 1;
    endfunction

    // Everything the agents still owe the home
    function bit inbound_done();
      if (evict || rebuild) return wait1 == 0;
      if (!resolved) return 0;
      if (plan.snp1 && snp1_seen && wait1 != 0) return 0;
      if (plan.snp2 && snp2_seen && wait2 != 0) return 0;
      if (plan.data_in && dbid_count + comp_count > 0 && (data_mask | cancel_mask | bad_mask) != 2'b11 &&
          !fault_seen)
        return 0;
      // a malformed transaction ends with Comp FAULT and no CompAck
      if (plan.compack && compack_count == 0 && !fault_seen && !malformed) return 0;
      return 1;
    endfunction

    // What the tracker itself still waits for. After the move the CompAck is owed to the
    // read-queue entry, so a moved read's tracker may go before it.
    function bit tracker_done(bit move_pending = 0);
      if (!(moved || move_pending) || evict || rebuild) return inbound_done();
      if (!resolved) return 0;
      if (plan.snp1 && snp1_seen && wait1 != 0) return 0;
      if (plan.snp2 && snp2_seen && wait2 != 0) return 0;
      if (plan.data_in && dbid_count + comp_count > 0 && (data_mask | cancel_mask | bad_mask) != 2'b11 &&
          !fault_seen)
        return 0;
      return 1;
    endfunction
  endclass

  class chx_scoreboard extends chx_sb_if;

    // knobs
    int num_trk = `CHX_NUM_TRK;
    int max_shown = 10;
    bit verbose;
    bit faults_allowed;
    bit trace_on;
    chx_line_t trace_line;

    // connections
    virtual chx_slice_if ports[int];
    virtual chx_obs_if probes[int];
    virtual chx_apb_if apb_vif;
    bit running;
    virtual chx_slice_if clk_vif;

    chx_dir_model model = new();

    // results
    int errors;
    int tag_count[string];
    longint cycle;
    longint stat[string];
    longint lat_hist[int];

    // transactions
    int serial;
    chx_ref_txn act[int];
    chx_ref_txn live[int];
    bit done_key[int];
    chx_ref_txn trk_map[int];
    chx_ref_txn unresolved[$];
    chx_ref_txn line_owner[chx_line_t];
    bit [`CHX_PRES_W-1:0] line_stale[chx_line_t];
    bit quar_on[int];
    bit quar_pending[int];
    bit entry_unsure[chx_line_t];
    bit rebuild_run[int];
    int rebuild_gap_max;
    bit [31:0] inj_set_reg[int];
    bit [31:0] inj_array_reg[int];
    chx_probe_t probe_q[$];
    bit diverged[int];
    bit snp_seen_valid;
    int snp_seen_op;
    bit [`CHX_PRES_W-1:0] snp_seen_tgt;
    int retry_owed[int];
    int grant_held[int];
    int data_faults[int];
    longint strobe_drop_at[int];

    // memory side, per slice
    chx_ref_txn ar_map[int];
    chx_ref_txn rdq[int][int];
    longint rdq_free_at[int][int];
    chx_ref_txn move_q[int][$];
    longint move_seen[int][$];
    chx_aw_t aw_q[int][$];
    chx_write_t w_q[int][$];
    chx_data_t w_data[int];
    bit [63:0] w_strobe[int];
    int w_beat[int];
    chx_write_t wr_out[int];
    int wr_busy[chx_line_t];
    chx_wr_expect_t wr_expect[chx_line_t][$];
    int rd_ids[int];
    longint r_taken[int];
    bit ar_wait[int];
    bit aw_wait[int];
    bit w_wait[int];
    logic [58:0] ar_last[int];
    logic [57:0] aw_last[int];
    logic [288:0] w_last[int];

    // memory image from completed writes and the serial value of each line
    chx_data_t mem_data[chx_line_t];
    bit [63:0] mem_known[chx_line_t];
    chx_data_t gold_data[chx_line_t];
    bit [63:0] gold_known[chx_line_t];
    chx_version_t history[chx_line_t][$];
    bit line_unsure[chx_line_t];

    // agents' view
    int cache_st[chx_line_t][int];
    chx_data_t agent_val[int][chx_line_t];
    longint agent_seen[int][chx_line_t];
    longint ro_run[int][chx_line_t];

    // credits held by each sender, and the last cycle of starvation
    int crd_req[int];
    int crd_rsp[int][2];
    int crd_dat[int];
    int crd_snp[int];
    int crd_mrsp[int];
    int crd_mdat[int];
    bit in_reset[int];
    int reset_cycles[int];
    int since_reset[int];
    bit seen_reset[int];
    bit fenced[int];
    bit got_credit[int];
    longint ar_taken[int];

    // ------------------------------------------------------------------
    // reporting

    function void fail(string tag, string msg);
      errors++;
      if (!tag_count.exists(tag)) tag_count[tag] = 0;
      tag_count[tag]++;
      if (tag_count[tag] <= max_shown) $display("[%0d] REF ERROR %s: %s", cycle, tag, msg);
    endfunction

    // A test that sends malformed flits on purpose only counts them
    function void inbound_malformed(string msg);
      if (faults_allowed) count("malformed flits sent by the test");
      else fail("FIELD", msg);
    endfunction

    // A flit that matches nothing is dropped by the slice
    function void inbound_unmatched(string msg);
      if (faults_allowed) count("unmatched flits sent by the test");
      else fail("UNMATCHED", msg);
    endfunction

    function void count(string name);
      if (!stat.exists(name)) stat[name] = 0;
      stat[name]++;
    endfunction

    function int tag_errors(string tag);
      return tag_count.exists(tag) ? tag_count[tag] : 0;
    endfunction

    // +sb_verbose prints every run of the model, +sb_line=<hex> every port event of one line
    function new();
      if ($test$plusargs("sb_verbose")) verbose = 1;
      if ($value$plusargs("sb_line=%h", trace_line)) trace_on = 1;
    endfunction

    function void trace(chx_line_t line, string msg);
      if (trace_on && line == trace_line) $display("[%0d] REF trace %s", cycle, msg);
    endfunction

    // ------------------------------------------------------------------
    // connection

    virtual function void connect(int slice, virtual chx_slice_if vif);
      ports[slice] = vif;
      in_reset[slice] = 1;
      if (!running) begin
        running = 1;
        clk_vif = vif;
        fork
          monitor();
        join_none
      end
    endfunction

    function void connect_obs(int slice, virtual chx_obs_if obs);
      probes[slice] = obs;
    endfunction

    virtual function void connect_apb(virtual chx_apb_if apb);
      apb_vif = apb;
    endfunction

    virtual function void quarantine(int slice, int set, bit on);
      if (on) suspect_set(slice * 65536 + set);
    endfunction

    // Every line the set lists may sit in the corrupted way
    function void suspect_set(int key);
      chx_line_t lines[$];
      quar_pending[key] = 1;
      model.lines_of_set(key, lines);
      foreach (lines[i]) entry_unsure[lines[i]] = 1;
      count("double-bit injections armed");
    endfunction

    function bit set_suspect(int key);
      return quar_on.exists(key) || quar_pending.exists(key);
    endfunction

    function void quarantine_seen(int key);
      if (quar_on.exists(key)) return;
      quar_on[key] = 1;
      quar_pending.delete(key);
      count("quarantines seen");
    endfunction

    // Register writes that arm an array injection, as the slice stores them
    function void on_apb();
      int k, offset;
      bit [31:0] value, mask;
      if (apb_vif == null || apb_vif.rst_n !== 1'b1) begin
        inj_set_reg.delete();
        inj_array_reg.delete();
        return;
      end
      if (!(apb_vif.psel === 1'b1 && apb_vif.penable === 1'b1 && apb_vif.pready === 1'b1 &&
            apb_vif.pwrite === 1'b1 && apb_vif.pslverr !== 1'b1))
        return;
      k = int'(apb_vif.paddr[13:12]);
      offset = int'(apb_vif.paddr[11:0]) & ~3;
      for (int b = 0; b < 4; b++) mask[b*8+:8] = apb_vif.pstrb[b] ? 8'hff : 8'h00;
      value = apb_vif.pwdata;
      if (!inj_set_reg.exists(k)) inj_set_reg[k] = 0;
      if (!inj_array_reg.exists(k)) inj_array_reg[k] = 0;
      case (offset)
        INJ_ARRAY_SET_OFFSET: inj_set_reg[k] = (inj_set_reg[k] & ~mask) | (value & mask & 32'h3ff);
        INJ_ARRAY_OFFSET:
        inj_array_reg[k] = (inj_array_reg[k] & ~mask) | (value & mask & 32'h003f_3ff7);
        INJ_ARM_OFFSET: begin
          int bit0 = int'(inj_array_reg[k][13:8]);
          int bit1 = int'(inj_array_reg[k][21:16]);
          if (apb_vif.pstrb[0] && value[0] && inj_array_reg[k][2] && bit0 < CODEWORD_BITS &&
              bit1 < CODEWORD_BITS && bit0 != bit1)
            suspect_set(k * 65536 + int'(inj_set_reg[k][9:0]) % model.num_sets);
        end
        default: ;
      endcase
    endfunction

    function void allow_fault_completions(bit on);
      faults_allowed = on;
    endfunction

    virtual function void expect_data_faults(int slice, int beats);
      if (!data_faults.exists(slice)) data_faults[slice] = 0;
      data_faults[slice] += beats;
    endfunction

    // ------------------------------------------------------------------
    // reset

    virtual function void reset();
      chx_line_t line;
      quar_on.delete();
      quar_pending.delete();
      entry_unsure.delete();
      rebuild_run.delete();
      probe_q.delete();
      diverged.delete();
      act.delete();
      live.delete();
      done_key.delete();
      trk_map.delete();
      unresolved.delete();
      line_owner.delete();
      line_stale.delete();
      retry_owed.delete();
      grant_held.delete();
      data_faults.delete();
      strobe_drop_at.delete();
      ar_map.delete();
      rdq.delete();
      rdq_free_at.delete();
      move_q.delete();
      move_seen.delete();
      aw_q.delete();
      w_q.delete();
      w_beat.delete();
      rd_ids.delete();
      r_taken.delete();
      wr_expect.delete();
      cache_st.delete();
      agent_val.delete();
      agent_seen.delete();
      ro_run.delete();
      model.clear();

      // Writes cut by the reset may or may not have reached memory
      foreach (wr_out[id]) begin
        line = wr_out[id].line;
        mem_known.delete(line);
        line_unsure[line] = 1;
      end
      foreach (wr_busy[l]) line_unsure[l] = 1;
      wr_out.delete();
      wr_busy.delete();

      // Caches are empty after reset, so memory holds the latest value
      gold_data  = mem_data;
      gold_known = mem_known;
      history.delete();
      foreach (gold_known[l]) push_version(l);
    endfunction

    function void reset_slice(int k);
      crd_req[k]    = 0;
      crd_rsp[k][0] = 0;
      crd_rsp[k][1] = 0;
      crd_dat[k]    = 0;
      crd_snp[k]    = 0;
      crd_mrsp[k]   = 0;
      crd_mdat[k]   = 0;
      ar_wait[k] = 0;
      aw_wait[k] = 0;
      w_wait[k]  = 0;
      ar_taken[k] = 0;
    endfunction

    // ------------------------------------------------------------------
    // keys and small helpers

    function bit is_fenced(int k);
      return fenced.exists(k) && fenced[k];
    endfunction

    static function int txn_key(int slice, int agent, int txnid);
      return (slice << 12) | ((agent & 15) << 8) | (txnid & 255);
    endfunction

    static function int trk_key(int slice, int trk);
      return (slice << 8) | (trk & 255);
    endfunction

    function int slice_set(chx_line_t line);
      return model.set_key(line);
    endfunction

    static function bit [63:0] beat_mask(int beat);
      return beat ? {32'hffff_ffff, 32'h0} : {32'h0, 32'hffff_ffff};
    endfunction

    static function bit [63:0] expand_be(bit [`CHX_BE_W-1:0] be, int beat);
      return beat ? {be, 32'h0} : {32'h0, be};
    endfunction

    static function bit same_bytes(chx_data_t a, chx_data_t b, bit [63:0] mask);
      for (int i = 0; i < 64; i++) if (mask[i] && a[i*8+:8] != b[i*8+:8]) return 0;
      return 1;
    endfunction

    static function int first_diff(chx_data_t a, chx_data_t b, bit [63:0] mask);
      for (int i = 0; i < 64; i++) if (mask[i] && a[i*8+:8] != b[i*8+:8]) return i;
      return -1;
    endfunction

    static function chx_data_t merge(chx_data_t old, chx_data_t data, bit [63:0] mask);
      chx_data_t r = old;
      for (int i = 0; i < 64; i++) if (mask[i]) r[i*8+:8] = data[i*8+:8];
      return r;
    endfunction

    // ------------------------------------------------------------------
    // serial line values

    function void push_version(chx_line_t line);
      chx_version_t v;
      v.cycle = cycle;
      v.data  = gold_data[line];
      v.known = gold_known[line];
      history[line].push_back(v);
      if (history[line].size() > HISTORY_DEPTH) void'(history[line].pop_front());
    endfunction

    function void gold_write(chx_line_t line, chx_data_t data, bit [63:0] mask);
      if (!gold_known.exists(line)) begin
        gold_known[line] = '0;
        gold_data[line]  = '0;
      end
      gold_data[line]  = merge(gold_data[line], data, mask);
      gold_known[line] = gold_known[line] | mask;
      push_version(line);
    endfunction

    // First sight of a line in memory fills the bytes nobody has written
    function void gold_learn(chx_line_t line, chx_data_t data, bit [63:0] mask);
      bit [63:0] fresh;
      if (!gold_known.exists(line)) begin
        gold_known[line] = '0;
        gold_data[line]  = '0;
      end
      fresh = mask & ~gold_known[line];
      if (fresh == 0) return;
      gold_data[line]  = merge(gold_data[line], data, fresh);
      gold_known[line] = gold_known[line] | fresh;
      if (history.exists(line) && history[line].size() > 0) begin
        history[line][$].data  = gold_data[line];
        history[line][$].known = gold_known[line];
      end else push_version(line);
    endfunction

    function bit gold_matches(chx_line_t line, chx_data_t data, bit [63:0] mask);
      if (!gold_known.exists(line)) return 1;
      return same_bytes(gold_data[line], data, mask & gold_known[line]);
    endfunction

    // A ReadOnce may return any value from its serialization point on. The
    // result is the cycle of the youngest matching version, or -1.
    function longint version_of(chx_line_t line, chx_data_t data, longint since);
      int first = 0;
      if (!history.exists(line) || history[line].size() == 0) return since;
      for (int i = 0; i < history[line].size(); i++) if (history[line][i].cycle <= since) first = i;
      for (int i = history[line].size() - 1; i >= first; i--)
      if (same_bytes(history[line][i].data, data, history[line][i].known))
        return history[line][i].cycle;
      return -1;
    endfunction

    // ------------------------------------------------------------------
    // serialization and the model

    function void resolve(chx_ref_txn t, string why);
      chx_ref_txn prev;
      if (t.resolved) return;
      t.resolved = 1;
      foreach (unresolved[i])
      if (unresolved[i] == t) begin
        unresolved.delete(i);
        break;
      end

      if (t.issues.size() == 0) begin
        fail("NO_ACCEPT", $sformatf("%s: %s before any acceptance", t.name(), why));
        t.run_issue = cycle;
      end else t.run_issue = t.issues[$];

      if (t.parked)
        fail("REBUILD", $sformatf(
             "%s runs after the rebuild without a new acceptance (%s)", t.name(), why));
      t.plan = plan_for(t, why);
      if (rebuild_run.exists(
              slice_set(t.line)
          ) && !t.plan.fault && !(t.opcode inside {`CHX_OP_WRITE_BACK, `CHX_OP_EVICT}))
        fail("REBUILD", $sformatf("%s runs while its set is rebuilt (%s)", t.name(), why));
      if (t.opcode == `CHX_OP_WRITE_UNIQUE && t.order && !t.plan.fault) t.plan.compack = 1;
      if (!t.plan.fault) begin
        if (line_owner.exists(t.line)) begin
          prev = line_owner[t.line];
          if (prev != t && !prev.inbound_done())
            fail("ORDER", $sformatf(
                 "%s runs while %s still waits for its agents", t.name(), prev.name()));
        end
        line_owner[t.line] = t;
        if (!line_stale.exists(t.line)) line_stale[t.line] = '0;
        line_stale[t.line] |= t.plan.old_dir.pres & ~t.plan.new_dir.pres &
                              ((t.plan.snp1 ? t.plan.snp1_tgt : '0) | (t.plan.snp2 ? t.plan.snp2_tgt : '0));
      end
      t.eff_op = t.plan.eff_op;
      model.apply(t.slice, t.agent, t.opcode, t.excl, t.line, t.plan);
      if (quar_pending.exists(slice_set(t.line)) && model.dir.exists(t.line))
        entry_unsure[t.line] = 1;
      t.compack_optional = t.plan.excl && !t.plan.excl_known;

      if (t.opcode == `CHX_OP_READ_ONCE && t.agent < `CHX_NUM_AGENTS)
        ro_run[t.agent][t.line] = cycle;
      count($sformatf("run op %0d", t.opcode));
      if (verbose) $display("[%0d] REF run %s (%s):%s", cycle, t.name(), why, t.plan.show());
      trace(t.line, $sformatf("run %s (%s):%s", t.name(), why, t.plan.show()));
    endfunction

    // The plan for a request in a suspect set. A line the model lists for sure
    // hits as usual, a miss in a quarantined set broadcasts, and the rest is
    // settled by the first flit: a snoop that only the broadcast explains
    // shows that the line missed the valid ways.
    function chx_ref_plan plan_for(chx_ref_txn t, string why);
      int key = slice_set(t.line);
      bit listed = model.dir.exists(t.line);
      bit unsure = entry_unsure.exists(t.line);
      bit pb_match, pe_match;
      chx_ref_plan pe, pb;
      pe = model.decide(t.slice, t.agent, t.opcode, t.excl, t.line);
      if (pe.fault || !set_suspect(key) || (listed && !unsure)) return pe;
      pb = model.decide(t.slice, t.agent, t.opcode, t.excl, t.line, 1);
      if (quar_on.exists(key) && !listed) return pb;

      pb_match = why == "snoop" && pb.snp1 && snp_seen_op == pb.snp1_op && snp_seen_tgt == pb.snp1_tgt;
      pe_match = why == "snoop" && pe.snp1 && snp_seen_op == pe.snp1_op && snp_seen_tgt == pe.snp1_tgt;
      if ((pb_match && !pe_match) ||
          (why == "response" && t.opcode == `CHX_OP_WRITE_BACK && !pe.memwr)) begin
        if (pb_match) quarantine_seen(key);
        entry_unsure.delete(t.line);
        count("passes that missed a quarantined set");
        return pb;
      end
      // only a flit that the broadcast cannot explain shows the entry intact
      if (listed && !quar_pending.exists(key) && ((pe_match && !pb_match) || pe.memrd))
        entry_unsure.delete(t.line);
      return pe;
    endfunction

    // Rebuild: the release of the rebuild tracker marks the pass that emptied the set
    function void rebuild_done(chx_ref_txn t, longint probe_cycle);
      int key = slice_set(t.line);
      int gap = int'(probe_cycle - t.answered_at);
      chx_line_t lines[$];
      if (gap < 5)
        fail("REBUILD", $sformatf(
             "rebuild of the set of %h released %0d cycles after the last answer", t.line, gap));
      if (gap > rebuild_gap_max) rebuild_gap_max = gap;
      rebuild_run.delete(key);

      // A general request of the set last accepted 5 or more cycles before the
      // release event was parked, and runs only after a new acceptance.
      foreach (unresolved[i]) begin
        chx_ref_txn u = unresolved[i];
        if (u.slice == t.slice && slice_set(
                u.line
            ) == key && u.issues.size() > 0 && u.issues[$] + 1 <= probe_cycle - 5 &&
                !(u.opcode inside {`CHX_OP_WRITE_BACK, `CHX_OP_EVICT}))
          u.parked = 1;
      end
      model.lines_of_set(key, lines);
      foreach (lines[i]) begin
        if (cache_st.exists(lines[i]) && cache_st[lines[i]].size() > 0)
          fail("REBUILD", $sformatf(
               "rebuild of the set of %h ends while a cluster holds %h", t.line, lines[i]));
        model.store(lines[i], '0);
      end
      foreach (cache_st[l])
      if (slice_set(l) == key && cache_st[l].size() > 0)
        fail("REBUILD", $sformatf(
             "rebuild of the set of %h ends while a cluster holds %h", t.line, l));
      foreach (entry_unsure[l]) if (slice_set(l) == key) entry_unsure.delete(l);
      quar_on.delete(key);
      count("rebuilds done");
    endfunction

    // Before SnpCleanInvSet every transaction holding a line of the set, other
    // than a copy-back or a parked request, has been released, and every
    // read-queue entry of the set has ended. A release whose probe event still
    // waits for its compare cycle counts as seen.
    function void rebuild_quiet_check(int k, chx_line_t line);
      bit soon[int];
      bit soon_rdq[int];
      foreach (probe_q[i])
      if (probe_q[i].slice == k && probe_q[i].rel) soon[probe_q[i].rel_trk] = 1;
      foreach (probe_q[i])
      if (probe_q[i].slice == k && probe_q[i].rdq_end) soon_rdq[probe_q[i].rdq_idx] = 1;
      if (rdq.exists(k))
        foreach (rdq[k][q])
        if (!soon_rdq.exists(q) && slice_set(rdq[k][q].line) == slice_set(line))
          fail("REBUILD", $sformatf(
               "SnpCleanInvSet to the set of %h while read-queue entry %0d holds %h",
               line,
               q,
               rdq[k][q].line
               ));
      foreach (trk_map[tk]) begin
        chx_ref_txn u = trk_map[tk];
        if (u.slice != k || u.released || soon.exists(u.trk) || !u.resolved || u.rebuild) continue;
        if (slice_set(u.line) != slice_set(line)) continue;
        if (!u.evict && u.opcode inside {`CHX_OP_WRITE_BACK, `CHX_OP_EVICT}) continue;
        fail("REBUILD", $sformatf(
             "SnpCleanInvSet to the set of %h while %s holds a line of it", line, u.name()));
      end
    endfunction

    // The home reported an exclusive failure the model could not predict
    function void exclusive_failed(chx_ref_txn t);
      if (t.plan.excl_known) return;
      model.fail_exclusive(t.plan);
      model.store(t.line, t.plan.old_dir);
      t.compack_optional = 1;
    endfunction

    function bit finished(chx_ref_txn t);
      bit data_ok;
      if (t.evict || t.rebuild) return t.wait1 == 0;
      if (!t.resolved) return 0;
      if (t.plan.fault) return t.comp_count > 0;
      if (t.malformed) return t.fault_seen;
      if (t.fault_seen) return 1;
      data_ok = t.cdat_mask == 2'b11 || t.fwded;
      case (t.eff_op)
        `CHX_OP_READ_SHARED, `CHX_OP_READ_UNIQUE:
        return t.snoops_done() && data_ok && t.compack_count > 0;
        `CHX_OP_CLEAN_UNIQUE:
        return t.snoops_done() && t.comp_count > 0 &&
                 (t.compack_count > 0 || !t.plan.compack || t.compack_optional);
        `CHX_OP_READ_ONCE: return t.snoops_done() && data_ok;
        `CHX_OP_WRITE_BACK: return t.comp_count > 0 && (t.data_mask | t.cancel_mask) == 2'b11;
        `CHX_OP_EVICT: return t.comp_count > 0;
        `CHX_OP_WRITE_UNIQUE:
        return t.dbid_count > 0 && (t.data_mask == 2'b11) && t.snoops_done() && t.comp_count > 0 &&
                 (!t.order || t.compack_count > 0);
        default: return t.comp_count > 0;
      endcase
    endfunction

    function void try_finish(chx_ref_txn t);
      if (t.done || !finished(t)) return;
      t.done = 1;
      live.delete(t.serial);
      count(t.evict ? "evictions done" : t.rebuild ? "rebuild answers complete" : "requests done");
      if (!t.evict && !t.rebuild) begin
        int key = txn_key(t.slice, t.agent, t.txnid);
        if (act.exists(key) && act[key] == t) begin
          act.delete(key);
          done_key[key] = 1;
        end
      end
    endfunction

    // Write data are due to memory once every input of the line is in
    function void try_push_write(chx_ref_txn t);
      chx_wr_expect_t w;
      if (t.wr_pushed || t.plan == null) return;
      if (!t.snoops_done()) return;
      w.serial = t.serial;
      if (!t.evict && !t.rebuild && t.plan.data_in) begin
        if ((t.data_mask | t.cancel_mask | t.bad_mask) != 2'b11) return;
        if (t.eff_op == `CHX_OP_WRITE_UNIQUE && t.excl && t.comp_count == 0 && !t.malformed) return;
        if (t.plan.memwr && t.cancel_mask == 0 && !t.malformed) begin
          w.data   = merge(t.snp_data, t.slot, t.req_mask);
          w.strobe = (t.snp_mask != 0) ? 64'hffff_ffff_ffff_ffff : t.req_mask;
        end else if (t.malformed && t.eff_op == `CHX_OP_WRITE_UNIQUE && t.plan.memwr && t.snp_mask != 0) begin
          // A failed WriteUnique over dirty snoop data writes the dirty line with the requester's
          // bytes of its well-formed beats on top, and nothing of a malformed beat. Without dirty
          // data nothing is written.
          w.data   = merge(t.snp_data, t.good_slot, t.good_mask);
          w.strobe = 64'hffff_ffff_ffff_ffff;
          w.settle = t.good_mask;
        end else if (t.snp_mask != 0) begin
          w.data   = t.snp_data;
          w.strobe = 64'hffff_ffff_ffff_ffff;
        end else begin
          t.wr_pushed = 1;
          return;
        end
      end else begin
        if (t.snp_mask == 0) begin
          t.wr_pushed = 1;
          return;
        end
        w.data   = t.snp_data;
        w.strobe = 64'hffff_ffff_ffff_ffff;
      end
      t.wr_pushed = 1;
      wr_expect[t.line].push_back(w);
      count("memory writes expected");
    endfunction

    // Allocating requests accepted but not yet seen to run
    function int pending_allocations(int set);
      int n = 0;
      foreach (unresolved[i])
      if (unresolved[i].issues.size() > 0 && slice_set(
              unresolved[i].line
          ) == set && !model.dir.exists(
              unresolved[i].line
          ) && unresolved[i].opcode inside {`CHX_OP_READ_SHARED, `CHX_OP_READ_UNIQUE,
                                            `CHX_OP_CLEAN_UNIQUE})
        n++;
      return n;
    endfunction

    // Lines of a set that left the snoop filter while their transaction lives
    function int busy_absent(int set);
      int n = 0;
      foreach (live[i])
      if (!live[i].evict && live[i].resolved && slice_set(
              live[i].line
          ) == set && !model.dir.exists(
              live[i].line
          ))
        n++;
      return n;
    endfunction

    // ------------------------------------------------------------------
    // first-output latency

    function void first_output(chx_ref_txn t, bit is_snoop);
      longint seen = cycle;
      int lat = int'(seen - t.run_issue);
      string what = is_snoop ? "snoop" : "AR";
      longint due;
      if (t.issues.size() == 0) return;
      due = is_snoop ? t.run_issue + FIRST_LATENCY : ar_due(t.slice, t);
      if (!lat_hist.exists(lat)) lat_hist[lat] = 0;
      lat_hist[lat]++;
      if (seen != due)
        fail("LATENCY", $sformatf(
             "%s: first %s %0d cycles after issue in %0d, due in %0d",
             t.name(),
             what,
             lat,
             t.run_issue,
             due
             ));
    endfunction

    // ------------------------------------------------------------------
    // monitor

    task monitor();
      forever begin
        @(posedge clk_vif.clk);
        cycle++;
        on_apb();
        foreach (ports[k]) sample (k);
      end
    endtask

    function void sample (int k);
      virtual chx_slice_if v = ports[k];
      if (v.rst_n !== 1'b1) seen_reset[k] = 1;
      if (!seen_reset[k]) return;
      if (v.rst_n !== 1'b1) begin
        if (!in_reset[k]) begin
          reset();
          reset_cycles[k] = 0;
        end
        in_reset[k] = 1;
        reset_slice(k);
        reset_cycles[k]++;
        // outputs clear at the first edge of reset
        if (reset_cycles[k] > 1 && (v.s_req_crd === 1'b1 || v.s_rsp_crd !== 2'b00 || v.s_dat_crd === 1'b1))
          fail("RESET", $sformatf("slice %0d returns a credit in reset", k));
        if (reset_cycles[k] > 1 && (v.m_snp_valid === 1'b1 || v.m_rsp_valid === 1'b1 || v.m_dat_valid === 1'b1 ||
                                    v.arvalid === 1'b1 || v.awvalid === 1'b1 || v.wvalid === 1'b1 ||
                                    v.rready === 1'b1 || v.bready === 1'b1 || v.fault === 1'b1))
          fail("RESET", $sformatf("slice %0d output active in reset", k));
        return;
      end
      if (in_reset[k]) begin
        since_reset[k] = 0;
        got_credit[k] = 0;
        fenced[k] = 0;
      end
      in_reset[k] = 0;
      since_reset[k]++;
      if (v.s_req_crd === 1'b1) got_credit[k] = 1;
      if (since_reset[k] == FIRST_CREDIT_LIMIT && !got_credit[k])
        fail("RESET", $sformatf(
             "slice %0d returns no request credit %0d cycles after reset", k, FIRST_CREDIT_LIMIT));

      // A fenced slice sends no snoop and answers only with error completions and owed
      // grants. Its AXI rules are checked by the memory model, but we still follow its writes,
      // because bursts released by the fault manager change memory for the rounds after reset.
      if (v.fault === 1'b1) fenced[k] = 1;
      if (strobe_drop_at.exists(k)) begin
        if (fenced[k]) strobe_drop_at.delete(k);
        else if (cycle > strobe_drop_at[k] + 2) begin
          fail("WRITE_DATA", $sformatf(
               "slice %0d dropped the strobes of a W beat in %0d and its fault line stayed low",
               k,
               strobe_drop_at[k]
               ));
          strobe_drop_at.delete(k);
        end
      end
      if (fenced[k]) begin
        if (v.m_snp_valid === 1'b1)
          fail("FENCE", $sformatf("slice %0d snoop after its fault line rose", k));
        if (v.m_rsp_valid === 1'b1 &&
            !((v.m_rsp_flit[`CHX_RSP_OPCODE] == `CHX_RSP_COMP &&
               v.m_rsp_flit[`CHX_RSP_ERR] == `CHX_ERR_FAULT) ||
              v.m_rsp_flit[`CHX_RSP_OPCODE] == `CHX_RSP_PCRD_GRANT))
          fail("FENCE", $sformatf(
               "slice %0d response other than Comp FAULT or PCrdGrant after its fault line rose", k
               ));
        if (v.m_dat_valid === 1'b1 && !(v.m_dat_flit[`CHX_DAT_OPCODE] == `CHX_DAT_COMP_DATA &&
                                        v.m_dat_flit[`CHX_DAT_ERR] == `CHX_ERR_FAULT))
          fail("FENCE", $sformatf(
               "slice %0d data other than CompData FAULT after its fault line rose", k));
        on_axi(k);
        return;
      end

      // An agent may send a CompAck and its next request to the line in one
      // cycle, so inbound responses and data are taken before requests.
      for (int lane = 0; lane < 2; lane++)
      if (v.s_rsp_valid[lane] === 1'b1) on_srsp(k, lane, v.s_rsp_flit[lane*`CHX_RSP_W+:`CHX_RSP_W]);
      if (v.s_dat_valid === 1'b1) on_sdat(k, v.s_dat_flit);
      if (v.s_req_valid === 1'b1) on_req(k, v.s_req_flit);
      if (probes.exists(k)) take_probes(k);
      if (v.m_snp_valid === 1'b1) on_snoop(k, v.m_snp_flit);
      if (v.m_rsp_valid === 1'b1) on_mrsp(k, v.m_rsp_flit);
      if (v.m_dat_valid === 1'b1) on_mdat(k, v.m_dat_flit);
      on_axi(k);
      on_credits(k);
    endfunction

    // A divergence drops every probe event whose compare cycle has not passed
    function void take_probes(int k);
      virtual chx_obs_if o = probes[k];
      chx_probe_t e;
      chx_probe_t keep[$];
      if (o.divergence === 1'b1 && !diverged.exists(k)) begin
        diverged[k] = 1;
        foreach (probe_q[i])
        if (probe_q[i].slice == k) count("probe events dropped at a divergence");
        else keep.push_back(probe_q[i]);
        probe_q = keep;
      end
      if (!diverged.exists(
              k
          ) && (o.acc_valid === 1'b1 || o.rel_valid === 1'b1 || o.move_valid === 1'b1 ||
                o.rdq_rel_valid === 1'b1)) begin
        e.cycle      = cycle;
        e.slice      = k;
        e.acc        = o.acc_valid === 1'b1;
        e.acc_trk    = int'(o.acc_trk);
        e.acc_agent  = int'(o.acc_agent);
        e.acc_txnid  = int'(o.acc_txnid);
        e.rel        = o.rel_valid === 1'b1;
        e.rel_trk    = int'(o.rel_trk);
        e.move       = o.move_valid === 1'b1;
        e.move_trk   = int'(o.move_trk);
        e.move_rdq   = int'(o.move_rdq);
        e.move_agent = int'(o.move_agent);
        e.move_txnid = int'(o.move_txnid);
        e.move_ack   = o.move_ack === 1'b1;
        e.rdq_end    = o.rdq_rel_valid === 1'b1;
        e.rdq_idx    = int'(o.rdq_rel_idx);
        // the agents' answers are judged at the probe cycle itself
        if (e.rel && trk_map.exists(trk_key(k, e.rel_trk))) begin
          chx_ref_txn u = trk_map[trk_key(k, e.rel_trk)];
          bit move_pending = 0;
          foreach (probe_q[i])
          if (probe_q[i].slice == k && probe_q[i].move && probe_q[i].move_trk == e.rel_trk)
            move_pending = 1;
          e.rel_early = u.resolved && !u.tracker_done(move_pending);
        end
        probe_q.push_back(e);
      end
      keep.delete();
      foreach (probe_q[i])
      if (probe_q[i].slice == k && probe_q[i].cycle + PROBE_COMPARE_DELAY <= cycle) begin
        e = probe_q[i];
        if (e.rdq_end) on_rdq_end(k, e.rdq_idx, e.cycle);
        if (e.move) on_move(k, e, e.cycle);
        if (e.rel) on_release(k, e.rel_trk, e.cycle, e.rel_early);
        if (e.acc) on_accept(k, e.acc_trk, e.acc_agent, e.acc_txnid, e.cycle);
      end else keep.push_back(probe_q[i]);
      probe_q = keep;
    endfunction

    // ------------------------------------------------------------------
    // credits: a credit returned in one cycle can be used from the next

    function void on_credits(int k);
      virtual chx_slice_if v = ports[k];
      if (v.s_req_crd === 1'b1) crd_req[k]++;
      if (v.s_dat_crd === 1'b1) crd_dat[k]++;
      for (int lane = 0; lane < 2; lane++) if (v.s_rsp_crd[lane] === 1'b1) crd_rsp[k][lane]++;
      if (v.m_snp_crd === 1'b1) crd_snp[k]++;
      if (v.m_rsp_crd === 1'b1) crd_mrsp[k]++;
      if (v.m_dat_crd === 1'b1) crd_mdat[k]++;
      if (crd_req[k] > `CHX_REQ_DEPTH)
        fail("CREDIT", $sformatf("slice %0d s_req credits above depth", k));
      if (crd_dat[k] > `CHX_DAT_DEPTH)
        fail("CREDIT", $sformatf("slice %0d s_dat credits above depth", k));
      for (int lane = 0; lane < 2; lane++)
      if (crd_rsp[k][lane] > `CHX_RSP_DEPTH)
        fail("CREDIT", $sformatf("slice %0d s_rsp lane %0d credits above depth", k, lane));
    endfunction

    function int take_credit(int credits, string what);
      if (credits <= 0) fail("CREDIT", $sformatf("%s sent without a credit", what));
      return credits - 1;
    endfunction

    // ------------------------------------------------------------------
    // requests and acceptance

    function void on_req(int k, bit [`CHX_REQ_W-1:0] f);
      int agent = int'(f[`CHX_REQ_SRCID]);
      int txnid = int'(f[`CHX_REQ_TXNID]);
      int key = txn_key(k, agent, txnid);
      chx_ref_txn t;
      crd_req[k] = take_credit(crd_req[k], $sformatf("slice %0d s_req", k));
      count("requests");

      if (f[`CHX_REQ_ALLOWRETRY] == 1'b0) begin
        int gkey = key & ~255 | int'(f[`CHX_REQ_PCRDTYPE]);
        if (!act.exists(key) || !act[key].retried) begin
          fail("RETRY", $sformatf(
               "slice %0d agent %0d txn %0d resent without a RetryAck", k, agent, txnid));
          return;
        end
        if (!grant_held.exists(gkey) || grant_held[gkey] == 0)
          fail("RETRY", $sformatf("slice %0d agent %0d resends without a PCrdGrant", k, agent));
        else grant_held[gkey]--;
        t = act[key];
        t.retried = 0;
        unresolved.push_back(t);
        trace(t.line, $sformatf("resend %s", t.name()));
        count("resends");
        return;
      end

      if (act.exists(key) && !agent_finished(act[key]))
        fail("AGENT_RULE", $sformatf("%s: TxnID reused while open", act[key].name()));
      t = new;
      t.serial = ++serial;
      t.slice = k;
      t.agent = agent;
      t.txnid = txnid;
      t.opcode = int'(f[`CHX_REQ_OPCODE]);
      t.excl = f[`CHX_REQ_EXCL];
      t.order = f[`CHX_REQ_ORDER];
      t.line = f[`CHX_REQ_ADDR];
      // The one exception: while the set is rebuilt, a CleanUnique and the copy-back that
      // SnpCleanInvSet asks for, in either order, because the copy-back can pass the CleanUnique
      // at the fabric
      foreach (act[other])
      if (act[other].agent == agent && act[other].line == t.line && !agent_finished(
              act[other]
          ) && !(rebuild_run.exists(
              slice_set(t.line)
          ) && ((act[other].opcode == `CHX_OP_CLEAN_UNIQUE &&
                 t.opcode inside {`CHX_OP_WRITE_BACK, `CHX_OP_EVICT}) ||
                (t.opcode == `CHX_OP_CLEAN_UNIQUE &&
                 act[other].opcode inside {`CHX_OP_WRITE_BACK, `CHX_OP_EVICT}))))
        fail("AGENT_RULE", $sformatf("%s while %s is open", t.name(), act[other].name()));
      act[key] = t;
      live[t.serial] = t;
      done_key.delete(key);
      unresolved.push_back(t);
      trace(t.line, $sformatf("request %s", t.name()));
    endfunction

    // A release before the agents have answered lets a later request overtake
    function void on_release(int k, int trk, longint probe_cycle, bit early);
      int tk = trk_key(k, trk);
      chx_ref_txn t;
      count("releases");
      if (!trk_map.exists(tk) || trk_map[tk].released) begin
        fail("RELEASE", $sformatf("slice %0d released idle tracker %0d", k, trk));
        return;
      end
      t = trk_map[tk];
      t.released = 1;
      t.released_at = probe_cycle;
      trace(t.line, $sformatf("release of %s seen in %0d", t.name(), probe_cycle));
      if (t.moved && t.move_at >= probe_cycle && t.trk == trk)
        fail("MOVE", $sformatf(
             "%s: tracker released in cycle %0d, its move was seen in %0d",
             t.name(),
             probe_cycle,
             t.move_at
             ));
      if (early || (t.resolved && !t.tracker_done()))
        fail("EARLY_RELEASE", $sformatf("%s released before its agents answered", t.name()));
      else if (t.rebuild) rebuild_done(t, probe_cycle);
    endfunction

    // A read moves from its tracker to the lowest free read-queue entry when its AR is sent. The
    // entry is named by no other move until it ends.
    function void on_move(int k, chx_probe_t e, longint probe_cycle);
      int key = txn_key(k, e.move_agent, e.move_txnid);
      chx_ref_txn t;
      count("moves to the read queue");
      if (e.move_rdq >= RDQ_DEPTH || e.move_trk >= num_trk) begin
        fail("FIELD", $sformatf(
             "slice %0d move of tracker %0d to entry %0d", k, e.move_trk, e.move_rdq));
        return;
      end
      if (rdq.exists(k) && rdq[k].exists(e.move_rdq))
        fail("RDQ", $sformatf(
             "slice %0d read-queue entry %0d given to agent %0d txn %0d while %s holds it",
             k,
             e.move_rdq,
             e.move_agent,
             e.move_txnid,
             rdq[k][e.move_rdq].name()
             ));
      for (int q = 0; q < e.move_rdq; q++)
      if (!(rdq.exists(
              k
          ) && rdq[k].exists(
              q
          )) && rdq_free_at.exists(
              k
          ) && rdq_free_at[k].exists(
              q
          ) && rdq_free_at[k][q] + 2 <= probe_cycle) begin
        fail("RDQ", $sformatf(
             "slice %0d move to entry %0d while entry %0d has been free since %0d",
             k,
             e.move_rdq,
             q,
             rdq_free_at[k][q]
             ));
        break;
      end
      if (!act.exists(key)) begin
        fail("MOVE", $sformatf(
             "slice %0d move of agent %0d txn %0d, which is not open", k, e.move_agent, e.move_txnid
             ));
        return;
      end
      t = act[key];
      trace(t.line, $sformatf(
            "move of %s to entry %0d seen in %0d", t.name(), e.move_rdq, probe_cycle));
      if (t.moved) fail("MOVE", $sformatf("%s: second move, to entry %0d", t.name(), e.move_rdq));
      if (t.trk != e.move_trk)
        fail("MOVE", $sformatf("%s: move names tracker %0d", t.name(), e.move_trk));
      if (!(t.opcode inside {`CHX_OP_READ_SHARED, `CHX_OP_READ_UNIQUE, `CHX_OP_CLEAN_UNIQUE, `CHX_OP_READ_ONCE}))
        fail("MOVE", $sformatf("%s: moved to the read queue", t.name()));
      if (e.move_ack != (t.opcode != `CHX_OP_READ_ONCE))
        fail("MOVE", $sformatf("%s: move with CompAck due %0d", t.name(), e.move_ack));
      t.moved = 1;
      t.rdq = e.move_rdq;
      t.move_at = probe_cycle;
      rdq[k][e.move_rdq] = t;
      move_q[k].push_back(t);
      move_seen[k].push_back(probe_cycle);
    endfunction

    // An entry ends at the CompAck, or for ReadOnce once its second CompData beat has left. The
    // end event comes one cycle after the CompAck reached the slice at the earliest.
    function void on_rdq_end(int k, int idx, longint probe_cycle);
      chx_ref_txn t;
      count("read-queue entries ended");
      if (!(rdq.exists(k) && rdq[k].exists(idx))) begin
        fail("RDQ", $sformatf("slice %0d end of idle read-queue entry %0d", k, idx));
        return;
      end
      t = rdq[k][idx];
      rdq[k].delete(idx);
      rdq_free_at[k][idx] = probe_cycle;
      t.rdq_ended = 1;
      trace(t.line, $sformatf("end of entry %0d of %s seen in %0d", idx, t.name(), probe_cycle));
      if (t.opcode == `CHX_OP_READ_ONCE) return;
      if (t.compack_count == 0 && !t.fault_seen)
        fail("EARLY_RELEASE", $sformatf(
             "%s: read-queue entry %0d ended before its CompAck", t.name(), idx));
      else if (t.compack_count > 0 && t.compack_at >= probe_cycle)
        fail("EARLY_RELEASE", $sformatf(
             "%s: read-queue entry %0d ended in %0d, CompAck in %0d",
             t.name(),
             idx,
             probe_cycle - 1,
             t.compack_at
             ));
    endfunction

    // The agent's own view: its final response is in and any CompAck sent.
    // Forwarded data can reach it before the home has the forwarder's answer.
    function bit agent_finished(chx_ref_txn t);
      if (t.done || t.compack_count > 0 || t.fault_seen) return 1;
      if (!t.resolved) return 0;
      case (t.eff_op)
        `CHX_OP_WRITE_BACK, `CHX_OP_EVICT: return t.comp_count > 0;
        `CHX_OP_READ_ONCE: return t.fwded || t.cdat_mask == 2'b11;
        `CHX_OP_WRITE_UNIQUE: return t.comp_count > 0 && !t.order;
        default: return 0;
      endcase
    endfunction

    function void on_accept(int k, int trk, int agent, int txnid, longint probe_cycle);
      int key = txn_key(k, agent, txnid);
      int tk = trk_key(k, trk);
      chx_ref_txn t;
      count("acceptances");
      if (!act.exists(key)) begin
        fail("ACCEPT", $sformatf(
             "slice %0d accepted agent %0d txn %0d that is not open", k, agent, txnid));
        return;
      end
      t = act[key];
      if (t.resolved)
        fail("ACCEPT", $sformatf("%s accepted again after its flow started", t.name()));
      if (t.trk >= 0 && t.trk != trk)
        fail("ACCEPT", $sformatf("%s replayed on tracker %0d, was %0d", t.name(), trk, t.trk));
      if (trk >= num_trk) fail("FIELD", $sformatf("slice %0d tracker %0d out of range", k, trk));
      if (trk_map.exists(tk) && trk_map[tk] != t && !trk_map[tk].released)
        fail("TRACKER", $sformatf(
             "tracker %0d given to %s while %s is open", trk, t.name(), trk_map[tk].name()));
      t.trk = trk;
      t.parked = 0;
      t.issues.push_back(probe_cycle - 1);
      trace(t.line, $sformatf(
            "acceptance of %s on tracker %0d seen in %0d", t.name(), trk, probe_cycle));
      trk_map[tk] = t;
    endfunction

    // ------------------------------------------------------------------
    // snoops

    function void on_snoop(int k, bit [`CHX_SNP_W-1:0] f);
      int op = int'(f[`CHX_SNP_OPCODE]);
      bit [`CHX_PRES_W-1:0] tgt = f[`CHX_SNP_TGTVEC];
      int trk = int'(f[`CHX_SNP_TXNID]);
      chx_line_t line = f[`CHX_SNP_ADDR];
      int tk = trk_key(k, trk);
      chx_ref_txn t;
      bit fwd_op = op == `CHX_SNP_SHARED_FWD || op == `CHX_SNP_UNIQUE_FWD || op == `CHX_SNP_ONCE_FWD;

      crd_snp[k] = take_credit(crd_snp[k], $sformatf("slice %0d m_snp", k));
      trace(line, $sformatf("snoop op %0d tgt %02h trk %0d", op, tgt, trk));
      count($sformatf("snoop op %0d", op));
      if (op > `CHX_SNP_CLEAN_INV_SET || tgt == 0 || int'(line[`CHX_LINE_SLICE]) != k || trk >= num_trk) begin
        fail("FIELD", $sformatf(
             "slice %0d bad snoop op %0d tgt %02h trk %0d line %h", k, op, tgt, trk, line));
        return;
      end

      // back-invalidation of a victim
      if (op == `CHX_SNP_CLEAN_INV) begin
        chx_dir_t e = model.lookup(line);
        if (line_owner.exists(line) && !line_owner[line].done && line_owner[line].resolved)
          fail("ORDER", $sformatf(
               "back-invalidation of %h while %s is open", line, line_owner[line].name()));
        if ((tgt & ~e.pres) != 0)
          fail("SNP_TARGET", $sformatf(
               "back-invalidation of %h targets %02h, holders %02h", line, tgt, e.pres));
        else if (tgt != e.pres)
          fail("INCLUSION", $sformatf(
               "back-invalidation of %h targets %02h, leaves %02h", line, tgt, e.pres & ~tgt));
        if (model.set_fill.exists(
                slice_set(line)
            ) && model.set_fill[slice_set(
                line
            )] + pending_allocations(
                slice_set(line)
            ) < model.num_ways)
          fail("EARLY_EVICTION", $sformatf(
               "back-invalidation of %h from a set with %0d lines, %0d gone lines busy",
               line,
               model.set_fill[slice_set(
                   line
               )],
               busy_absent(
                   slice_set(line)
               )
               ));
        t = new;
        t.serial = ++serial;
        t.slice = k;
        t.evict = 1;
        t.trk = trk;
        t.line = line;
        t.resolved = 1;
        t.plan = new;
        t.plan.snp1 = 1;
        t.plan.snp1_op = op;
        t.plan.snp1_tgt = tgt;
        t.snp1_seen = 1;
        t.wait1 = tgt;
        t.snp1_op_seen = op;
        trk_map[tk] = t;
        live[t.serial] = t;
        line_owner[line] = t;
        if (!line_stale.exists(line)) line_stale[line] = '0;
        line_stale[line] |= tgt;
        model.evict(line);
        return;
      end

      // rebuild of a quarantined set
      if (op == `CHX_SNP_CLEAN_INV_SET) begin
        if (!set_suspect(slice_set(line)))
          fail("SNP_TARGET", $sformatf("SnpCleanInvSet to set of %h, which is not quarantined", line
               ));
        if (tgt != '1)
          fail("SNP_TARGET", $sformatf("SnpCleanInvSet to the set of %h targets %02h", line, tgt));
        if (trk != num_trk - 1 || f[`CHX_SNP_FWDID] != 0 || f[`CHX_SNP_FWDTXNID] != 0 || line[`CHX_LINE_TAG] != 0)
          fail("FIELD", $sformatf(
               "SnpCleanInvSet trk %0d FWDID %0d FWDTXNID %0d line %h",
               trk,
               f[`CHX_SNP_FWDID],
               f[`CHX_SNP_FWDTXNID],
               line
               ));
        rebuild_quiet_check(k, line);
        rebuild_run[slice_set(line)] = 1;
        quarantine_seen(slice_set(line));
        t = new;
        t.serial = ++serial;
        t.slice = k;
        t.rebuild = 1;
        t.trk = trk;
        t.line = line;
        t.resolved = 1;
        t.plan = new;
        t.snp1_seen = 1;
        t.wait1 = tgt;
        t.snp1_op_seen = op;
        trk_map[tk] = t;
        live[t.serial] = t;
        return;
      end

      if (!trk_map.exists(tk) || trk_map[tk].evict || trk_map[tk].rebuild || trk_map[tk].done) begin
        fail("UNKNOWN_SNOOP", $sformatf(
             "slice %0d snoop op %0d from tracker %0d with no open request", k, op, trk));
        return;
      end
      t = trk_map[tk];
      snp_seen_valid = 1;
      snp_seen_op    = op;
      snp_seen_tgt   = tgt;
      if (!t.resolved) resolve(t, "snoop");
      snp_seen_valid = 0;
      if (line != t.line) fail("FIELD", $sformatf("%s: snoop for line %h", t.name(), line));
      if ((tgt & ~t.plan.old_dir.pres) != 0 && !t.plan.bcast)
        fail("SNP_TARGET", $sformatf(
             "%s: snoop op %0d to %02h, holders %02h", t.name(), op, tgt, t.plan.old_dir.pres));
      if (!fwd_op && (f[`CHX_SNP_FWDID] != 0 || f[`CHX_SNP_FWDTXNID] != 0))
        fail("FIELD", $sformatf(
             "%s: snoop op %0d carries FWDID %0d FWDTXNID %0d",
             t.name(),
             op,
             f[`CHX_SNP_FWDID],
             f[`CHX_SNP_FWDTXNID]
             ));
      if (fwd_op && $countones(tgt) != 1 && !t.plan.bcast)
        fail("FIELD", $sformatf("%s: forwarding snoop to %02h", t.name(), tgt));
      if (fwd_op && (int'(f[`CHX_SNP_FWDID]) != t.agent || int'(f[`CHX_SNP_FWDTXNID]) != t.txnid))
        fail(
            "FIELD", $sformatf(
            "%s: forward names agent %0d txn %0d", t.name(), f[`CHX_SNP_FWDID], f[`CHX_SNP_FWDTXNID]
            ));

      if (!t.snp1_seen) begin
        if (!t.plan.snp1)
          fail("UNEXPECTED_SNOOP", $sformatf(
               "%s: snoop op %0d, expected%s", t.name(), op, t.plan.show()));
        else if (op != t.plan.snp1_op || tgt != t.plan.snp1_tgt)
          fail("SNP_MISMATCH", $sformatf(
               "%s: snoop op %0d tgt %02h, expected op %0d tgt %02h",
               t.name(),
               op,
               tgt,
               t.plan.snp1_op,
               t.plan.snp1_tgt
               ));
        first_output(t, 1);
        t.snp1_seen = 1;
        t.wait1 = tgt;
        t.snp1_op_seen = op;
        t.snp1_bcast = $countones(tgt) > 1;
      end else if (t.plan.snp2 && !t.snp2_seen) begin
        if (t.wait1 != 0)
          fail("TWO_PHASE", $sformatf("%s: second snoop before %02h answered", t.name(), t.wait1));
        if (op != t.plan.snp2_op || tgt != t.plan.snp2_tgt)
          fail("SNP_MISMATCH", $sformatf(
               "%s: second snoop op %0d tgt %02h, expected op %0d tgt %02h",
               t.name(),
               op,
               tgt,
               t.plan.snp2_op,
               t.plan.snp2_tgt
               ));
        t.snp2_seen = 1;
        t.wait2 = tgt;
        t.snp2_op_seen = op;
      end else begin
        fail("UNEXPECTED_SNOOP", $sformatf("%s: extra snoop op %0d tgt %02h", t.name(), op, tgt));
        return;
      end

    endfunction

    // ------------------------------------------------------------------
    // home to requester

    function chx_ref_txn response_target(int k, int agent, int txnid, string what);
      int key = txn_key(k, agent, txnid);
      if (act.exists(key)) return act[key];
      if (done_key.exists(key))
        fail("DUP_COMPLETION", $sformatf(
             "slice %0d %s to agent %0d txn %0d after its completion", k, what, agent, txnid));
      else
        fail("UNKNOWN_TXN", $sformatf(
             "slice %0d %s to agent %0d txn %0d, no such request", k, what, agent, txnid));
      return null;
    endfunction

    function void on_mrsp(int k, bit [`CHX_RSP_W-1:0] f);
      int op    = int'(f[`CHX_RSP_OPCODE]);
      int agent = int'(f[`CHX_RSP_AGENT]);
      int txnid = int'(f[`CHX_RSP_TXNID]);
      int dbid  = int'(f[`CHX_RSP_DBID]);
      int err   = int'(f[`CHX_RSP_ERR]);
      int pcrd  = int'(f[`CHX_RSP_PCRDTYPE]);
      int gkey  = txn_key(k, agent, 0) | pcrd;
      chx_ref_txn t;

      crd_mrsp[k] = take_credit(crd_mrsp[k], $sformatf("slice %0d m_rsp", k));
      count($sformatf("m_rsp op %0d", op));
      if ((agent >= `CHX_NUM_AGENTS && !(op == `CHX_RSP_COMP && err == `CHX_ERR_FAULT)) ||
          op < `CHX_RSP_COMP) begin
        fail("FIELD", $sformatf("slice %0d m_rsp op %0d to agent %0d", k, op, agent));
        return;
      end

      if (op == `CHX_RSP_PCRD_GRANT) begin
        if (pcrd > 1) fail("FIELD", $sformatf("slice %0d PCrdGrant class %0d", k, pcrd));
        if (!retry_owed.exists(gkey) || retry_owed[gkey] == 0)
          fail("RETRY", $sformatf(
               "slice %0d PCrdGrant class %0d to agent %0d owes none", k, pcrd, agent));
        else retry_owed[gkey]--;
        if (!grant_held.exists(gkey)) grant_held[gkey] = 0;
        grant_held[gkey]++;
        return;
      end

      t = response_target(k, agent, txnid, $sformatf("m_rsp op %0d", op));
      if (t == null) return;
      trace(t.line, $sformatf("m_rsp op %0d err %0d to %s", op, err, t.name()));

      if (op == `CHX_RSP_RETRY_ACK) begin
        int cls = (t.opcode == `CHX_OP_WRITE_BACK || t.opcode == `CHX_OP_EVICT) ? 1 : 0;
        if (t.resolved || t.retried)
          fail("RETRY", $sformatf("%s: RetryAck after its flow started", t.name()));
        if (pcrd != cls) fail("FIELD", $sformatf("%s: RetryAck class %0d", t.name(), pcrd));
        t.retried = 1;
        t.issues.delete();
        foreach (unresolved[i])
        if (unresolved[i] == t) begin
          unresolved.delete(i);
          break;
        end
        gkey = txn_key(k, agent, 0) | pcrd;
        if (!retry_owed.exists(gkey)) retry_owed[gkey] = 0;
        retry_owed[gkey]++;
        count("retries");
        return;
      end

      if (!t.resolved) resolve(t, "response");
      if (t.issues.size() > 0 && cycle - t.run_issue < FIRST_LATENCY)
        fail("LATENCY", $sformatf(
             "%s: m_rsp op %0d %0d cycles after issue", t.name(), op, cycle - t.run_issue));
      if (dbid != t.trk)
        fail("FIELD", $sformatf("%s: m_rsp op %0d with DBID %0d", t.name(), op, dbid));

      if (err == `CHX_ERR_FAULT) begin
        if (op != `CHX_RSP_COMP)
          fail("FIELD", $sformatf("%s: FAULT status on m_rsp op %0d", t.name(), op));
        if (!t.plan.fault && !t.malformed && !faults_allowed)
          fail("UNEXPECTED_FAULT", $sformatf("%s: Comp FAULT, expected%s", t.name(), t.plan.show()
               ));
        if (t.fault_seen || (t.comp_count > 0 && !(t.malformed && t.eff_op == `CHX_OP_WRITE_BACK)))
          fail("DUP_COMPLETION", $sformatf("%s: second completion", t.name()));
        if (t.malformed && !(t.snoops_done() &&
                             (!t.plan.data_in || (t.data_mask | t.cancel_mask | t.bad_mask) == 2'b11)))
          fail("EARLY_COMP", $sformatf(
               "%s: Comp FAULT before every other expected response", t.name()));
        t.fault_seen = 1;
        t.comp_count++;
        try_finish(t);
        return;
      end
      if (t.plan.fault || t.malformed && op == `CHX_RSP_COMP) begin
        fail("MISSED_FAULT", $sformatf(
             "%s: m_rsp op %0d status %0d, expected Comp FAULT", t.name(), op, err));
        return;
      end

      case (op)
        `CHX_RSP_DBID_RESP: begin
          if (int'(f[`CHX_RSP_STATE]) != `CHX_ST_I)
            fail("STATE", $sformatf("%s: DBIDResp state %0d", t.name(), f[`CHX_RSP_STATE]));
          if (!(t.plan.rsp_now && t.plan.rsp_op == `CHX_RSP_DBID_RESP))
            fail("UNEXPECTED_RSP", $sformatf("%s: DBIDResp, expected%s", t.name(), t.plan.show()));
          if (t.dbid_count > 0) fail("DUP_COMPLETION", $sformatf("%s: second DBIDResp", t.name()));
          t.dbid_count++;
        end

        `CHX_RSP_COMP_DBID_RESP: begin
          if (int'(f[`CHX_RSP_STATE]) != `CHX_ST_I)
            fail("STATE", $sformatf("%s: CompDBIDResp state %0d", t.name(), f[`CHX_RSP_STATE]));
          if (!(t.plan.rsp_now && t.plan.rsp_op == `CHX_RSP_COMP_DBID_RESP))
            fail("UNEXPECTED_RSP", $sformatf("%s: CompDBIDResp, expected%s", t.name(), t.plan.show()
                 ));
          if (t.comp_count > 0)
            fail("DUP_COMPLETION", $sformatf("%s: second CompDBIDResp", t.name()));
          t.comp_count++;
        end

        `CHX_RSP_COMP: begin
          bit now_ok = t.plan.rsp_now && t.plan.rsp_op == `CHX_RSP_COMP;
          bit after_ok = t.plan.comp_after;
          if (t.comp_count > 0) fail("DUP_COMPLETION", $sformatf("%s: second Comp", t.name()));
          if (t.plan.excl && (t.opcode == `CHX_OP_CLEAN_UNIQUE || t.opcode == `CHX_OP_WRITE_UNIQUE)) begin
            if (err == `CHX_ERR_EXFAIL && !t.plan.excl_known) begin
              exclusive_failed(t);
              now_ok   = t.opcode == `CHX_OP_CLEAN_UNIQUE || t.dbid_count > 0;
              after_ok = t.opcode == `CHX_OP_WRITE_UNIQUE;
            end else if (err != (t.plan.excl_pass || !t.plan.excl_known ? `CHX_ERR_EXOK : `CHX_ERR_EXFAIL))
              fail("EXCLUSIVE", $sformatf(
                   "%s: Comp status %0d, monitor says %s",
                   t.name(),
                   err,
                   t.plan.excl_pass ? "pass" : "fail"
                   ));
            if (t.opcode == `CHX_OP_WRITE_UNIQUE && t.plan.excl_known && !t.plan.excl_pass)
              after_ok = 1;
          end else if (err != `CHX_ERR_OK)
            fail("STATUS", $sformatf("%s: Comp status %0d", t.name(), err));
          if (!now_ok && !after_ok)
            fail("UNEXPECTED_RSP", $sformatf("%s: Comp, expected%s", t.name(), t.plan.show()));
          if (after_ok && !t.snoops_done())
            fail("EARLY_COMP", $sformatf("%s: Comp before every snoop answer", t.name()));
          if (t.eff_op == `CHX_OP_WRITE_UNIQUE && t.data_mask != 2'b11)
            fail("EARLY_COMP", $sformatf("%s: Comp before both data beats", t.name()));
          if (t.eff_op == `CHX_OP_WRITE_UNIQUE && int'(f[`CHX_RSP_STATE]) != `CHX_ST_I)
            fail("STATE", $sformatf("%s: Comp state %0d", t.name(), f[`CHX_RSP_STATE]));
          if (t.eff_op == `CHX_OP_CLEAN_UNIQUE && !(t.plan.excl_known && !t.plan.excl_pass) &&
              int'(f[`CHX_RSP_STATE]) != t.plan.state)
            fail("STATE", $sformatf(
                 "%s: Comp state %0d, expected %0d", t.name(), f[`CHX_RSP_STATE], t.plan.state));
          t.comp_count++;
          if (t.eff_op == `CHX_OP_WRITE_UNIQUE && t.plan.memwr && t.data_mask == 2'b11) begin
            gold_write(t.line, t.slot, t.req_mask);
            try_push_write(t);
          end
        end

        default: fail("FIELD", $sformatf("%s: m_rsp op %0d", t.name(), op));
      endcase
      try_finish(t);
    endfunction

    function bit read_failed(chx_ref_txn t, int beat);
      return t.split ? t.r_err_beat[beat] : t.r_err;
    endfunction

    function void on_mdat(int k, bit [`CHX_DAT_W-1:0] f);
      int op    = int'(f[`CHX_DAT_OPCODE]);
      int agent = int'(f[`CHX_DAT_AGENT]);
      int txnid = int'(f[`CHX_DAT_TXNID]);
      int beat  = int'(f[`CHX_DAT_BEAT]);
      int err   = int'(f[`CHX_DAT_ERR]);
      bit [`CHX_DATA_W-1:0] data = f[`CHX_DAT_DATA];
      chx_ref_txn t;
      bit late;
      bit fifo_fault;

      crd_mdat[k] = take_credit(crd_mdat[k], $sformatf("slice %0d m_dat", k));
      count("m_dat beats");
      if (op != `CHX_DAT_COMP_DATA || agent >= `CHX_NUM_AGENTS) begin
        fail("FIELD", $sformatf("slice %0d m_dat op %0d to agent %0d", k, op, agent));
        return;
      end
      t = response_target(k, agent, txnid, "CompData");
      if (t == null) return;
      trace(t.line, $sformatf("CompData beat %0d err %0d to %s", beat, err, t.name()));
      if (!t.resolved) resolve(t, "CompData");
      if (!t.moved)
        fail("MOVE", $sformatf("%s: CompData from the home with no move to the read queue", t.name()
             ));
      else if (int'(f[`CHX_DAT_DBID]) != num_trk + t.rdq)
        fail("FIELD", $sformatf(
             "%s: CompData with DBID %0d, entry %0d", t.name(), f[`CHX_DAT_DBID], t.rdq));
      if (t.cdat_mask[beat]) begin
        fail("DUP_COMPLETION", $sformatf("%s: CompData beat %0d twice", t.name(), beat));
        return;
      end
      if (beat == 1 && !t.cdat_mask[0])
        fail("FIELD", $sformatf("%s: CompData beat 1 first", t.name()));
      // Beat 0 leaves ahead of R beat 1 only when the FIFO ring has come round to its slot, after
      // seven R beats of other reads. Each beat then carries the status of its own R beat.
      if (beat == 0 && t.r_beats == 1) begin
        t.split = 1;
        if (r_taken[k] - t.r0_taken < RDATA_FIFO_BEATS - 1)
          fail("DATA_PATH", $sformatf(
               "%s: CompData beat 0 before R beat 1 with %0d R beats of other reads after its first",
               t.name(),
               r_taken[k] - t.r0_taken
               ));
      end
      if (f[`CHX_DAT_BE] != '1)
        fail("FIELD", $sformatf("%s: CompData BE %h", t.name(), f[`CHX_DAT_BE]));
      if (err != `CHX_ERR_FAULT) t.cdat_ok_mask[beat] = 1'b1;
      // an uncorrectable FIFO word turns its own beat into FAULT, and its payload is not judged
      fifo_fault = err == `CHX_ERR_FAULT && t.r_beats > beat && !read_failed(t, beat) &&
          data_faults.exists(k) && data_faults[k] > 0;
      if (fifo_fault) begin
        data_faults[k]--;
        count("CompData FAULT beats from the read-data FIFO");
      end

      late = t.plan.memrd_nofwd && t.fwd_answered && t.snoops_done() && !t.fwded;
      if (!t.plan.memrd && !late)
        fail("UNEXPECTED_DATA", $sformatf(
             "%s: CompData from the home, expected%s", t.name(), t.plan.show()));
      else if (t.r_beats <= beat)
        fail("DATA_PATH", $sformatf("%s: CompData beat %0d before its memory beat", t.name(), beat
             ));
      else if (data != t.rdata[beat*256+:256] && !((read_failed(
              t, beat
          ) || fifo_fault) && err == `CHX_ERR_FAULT))
        fail("DATA_PATH", $sformatf("%s: CompData beat %0d differs from memory", t.name(), beat));

      if (read_failed(t, beat)) begin
        if (err != `CHX_ERR_FAULT)
          fail("STATUS", $sformatf("%s: CompData status %0d after a memory error", t.name(), err));
        t.cdat_fault = 1;
      end else if (err == `CHX_ERR_FAULT) begin
        if (!faults_allowed && !fifo_fault)
          fail("UNEXPECTED_FAULT", $sformatf("%s: CompData FAULT", t.name()));
        t.cdat_fault = 1;
      end else begin
        if (err != `CHX_ERR_OK) fail("STATUS", $sformatf("%s: CompData status %0d", t.name(), err));
        if (int'(f[`CHX_DAT_STATE]) != t.plan.state)
          fail("STATE", $sformatf(
               "%s: CompData state %0d, expected %0d", t.name(), f[`CHX_DAT_STATE], t.plan.state));
      end
      t.cdat_mask[beat] = 1'b1;

      if (t.cdat_mask == 2'b11) begin
        if (!t.cdat_fault && t.agent < `CHX_NUM_CLUSTERS && !gold_matches(t.line, t.rdata, '1))
          fail("STALE_DATA", $sformatf("%s: memory data is not the latest value", t.name()));
      end
      try_finish(t);
    endfunction

    // ------------------------------------------------------------------
    // agent to home

    function void on_srsp(int k, int lane, bit [`CHX_RSP_W-1:0] f);
      int op    = int'(f[`CHX_RSP_OPCODE]);
      int agent = int'(f[`CHX_RSP_AGENT]);
      int trk   = int'(f[`CHX_RSP_TXNID]);
      int tk    = trk_key(k, trk);
      chx_ref_txn t;

      crd_rsp[k][lane] =
          take_credit(crd_rsp[k][lane], $sformatf("slice %0d s_rsp lane %0d", k, lane));
      if (op > `CHX_RSP_COMP_ACK || agent >= `CHX_NUM_AGENTS) begin
        inbound_malformed($sformatf("slice %0d s_rsp op %0d from agent %0d", k, op, agent));
        return;
      end
      // a home ID of a read-queue entry takes only the requester's CompAck after both CompData beats
      if (trk >= num_trk && trk < num_trk + RDQ_DEPTH) begin
        int q = trk - num_trk;
        virtual chx_slice_if v = ports[k];
        bit last_beat_now = v.m_dat_valid === 1'b1 && int'(v.m_dat_flit[`CHX_DAT_DBID]) == trk &&
                            v.m_dat_flit[`CHX_DAT_BEAT] === 1'b1;
        if (!(rdq.exists(
                k
            ) && rdq[k].exists(
                q
            )) || agent != rdq[k][q].agent ||
                !(rdq[k][q].cdat_mask == 2'b11 ||
                  (rdq[k][q].cdat_mask == 2'b01 && last_beat_now))) begin
          inbound_unmatched($sformatf(
                            "slice %0d s_rsp op %0d from agent %0d for read-queue entry %0d, which owes it nothing",
                            k,
                            op,
                            agent,
                            q
                            ));
          return;
        end
        t = rdq[k][q];
        trace(t.line, $sformatf(
              "s_rsp op %0d from agent %0d for entry %0d of %s", op, agent, q, t.name()));
        if (op != `CHX_RSP_COMP_ACK || int'(f[`CHX_RSP_ERR]) != `CHX_ERR_OK)
          inbound_malformed(
              $sformatf(
              "%s: s_rsp op %0d status %0d taken as its CompAck", t.name(), op, f[`CHX_RSP_ERR]));
        take_compack(t, k, agent, trk, last_beat_now);
        return;
      end

      // a flit that matches no tracker is dropped by the slice
      if (!trk_map.exists(tk)) begin
        inbound_malformed($sformatf("slice %0d s_rsp op %0d for idle tracker %0d", k, op, trk));
        return;
      end
      t = trk_map[tk];
      trace(t.line, $sformatf("s_rsp op %0d from agent %0d for %s", op, agent, t.name()));

      if (op == `CHX_RSP_COMP_ACK) begin
        if (t.moved && t.cdat_mask != 0) begin
          fail("FIELD", $sformatf(
               "%s: CompAck names tracker %0d, not its read-queue entry", t.name(), trk));
          return;
        end
        take_compack(t, k, agent, trk);
        return;
      end

      count("snoop responses");
      // an answer that started as SnpRespData is complete with its first beat
      if (t.snp_beats.exists(agent) && t.snp_beats[agent] > 0) begin
        inbound_unmatched(
            $sformatf("%s: s_rsp op %0d from agent %0d after its SnpRespData", t.name(), op, agent
            ));
        return;
      end
      snoop_answer(t, agent, op == `CHX_RSP_SNP_RESP_FWDED, int'(f[`CHX_RSP_STATE]),
                   int'(f[`CHX_RSP_ERR]));
    endfunction

    // The read queue also takes a CompAck that reaches the slice with the second CompData beat
    function void take_compack(chx_ref_txn t, int k, int agent, int hid, bit data_now = 0);
      count("CompAck");
      if (t.evict || t.rebuild || agent != t.agent || !t.resolved) begin
        if (faults_allowed) inbound_unmatched("");
        else
          fail("UNKNOWN_TXN", $sformatf(
               "slice %0d CompAck from agent %0d for home ID %0d", k, agent, hid));
        return;
      end
      if (t.done && t.compack_count == 0 && t.compack_optional) begin
        t.compack_count++;
        t.compack_at = cycle;
        return;
      end
      if (t.done || t.compack_count > 0) begin
        fail("DUP_COMPLETION", $sformatf("%s: second CompAck", t.name()));
        return;
      end
      if (!t.plan.compack && !t.order && !t.compack_optional)
        fail("UNEXPECTED_RSP", $sformatf("%s: CompAck not expected", t.name()));
      if (t.comp_count == 0 && t.cdat_mask != 2'b11 && !data_now && !(t.plan.snp1_fwd || t.plan.snp2))
        fail("ORDER", $sformatf("%s: CompAck before any completion", t.name()));
      t.compack_count++;
      t.compack_at = cycle;
      try_finish(t);
    endfunction

    // States the cluster rules allow in an answer on s_rsp
    static function bit answer_state_ok(int snp_op, bit bcast, bit fwded, int state);
      case (snp_op)
        `CHX_SNP_SHARED_FWD:
        return fwded ? state inside {`CHX_ST_S, `CHX_ST_O} : state == `CHX_ST_I || (bcast && state == `CHX_ST_S);
        `CHX_SNP_UNIQUE_FWD: return state == `CHX_ST_I;
        `CHX_SNP_ONCE_FWD:
        return fwded ? state inside {`CHX_ST_S, `CHX_ST_E, `CHX_ST_O, `CHX_ST_M} :
                         state == `CHX_ST_I || (bcast && state == `CHX_ST_S);
        default: return !fwded && state == `CHX_ST_I;
      endcase
    endfunction



    // An answer from a cluster whose answer is not due matches nothing and is dropped. A SnpResp
    // that is due but carries a STATE the rules do not allow is consumed and ends the request with
    // Comp FAULT. A bad SnpRespFwded is only reported, and the forward counts as made. No answer
    // changes the entry that the decision wrote.
    function void snoop_answer(chx_ref_txn t, int agent, bit fwded, int state = -1, int err = 0);
      bit [`CHX_PRES_W-1:0] bit_a = `CHX_PRES_W'(1) << agent;
      bit phase2;
      if (t.done || agent >= `CHX_NUM_CLUSTERS || (t.wait1 & bit_a) == 0 && (t.wait2 & bit_a) == 0) begin
        if (faults_allowed) inbound_unmatched("");
        else
          fail("UNEXPECTED_RSP", $sformatf(
               "%s: snoop answer from agent %0d not due", t.name(), agent));
        return;
      end
      phase2 = (t.wait1 & bit_a) == 0;
      if (faults_allowed && state >= 0) begin
        int snp_op = t.rebuild ? `CHX_SNP_CLEAN_INV_SET : phase2 ? t.snp2_op_seen : t.snp1_op_seen;
        if (!answer_state_ok(
                snp_op, t.snp1_bcast && !phase2, fwded, state
            ) || err != `CHX_ERR_OK) begin
          count("snoop answers with a bad state or status");
          if (!fwded || !(snp_op inside {`CHX_SNP_SHARED_FWD, `CHX_SNP_UNIQUE_FWD, `CHX_SNP_ONCE_FWD})) begin
            t.bad_answer = 1;
            if (!t.evict && !t.rebuild) t.malformed = 1;
          end
        end
      end
      if (phase2) t.wait2 &= ~bit_a;
      else t.wait1 &= ~bit_a;
      if (line_stale.exists(t.line)) line_stale[t.line] &= ~bit_a;
      if (t.rebuild) begin
        foreach (cache_st[l])
        if (slice_set(l) == slice_set(t.line) && cache_st[l].exists(agent))
          fail("REBUILD", $sformatf("agent %0d answers SnpCleanInvSet while it holds %h", agent, l
               ));
        if (t.wait1 == 0) t.answered_at = cycle;
      end

      if (!t.evict && !t.rebuild) begin
        bit fwd_phase = t.plan.snp2 ? phase2 : t.plan.snp1_fwd;
        if (fwded && !fwd_phase && !t.bad_answer)
          fail("FIELD", $sformatf("%s: SnpRespFwded to a snoop that does not forward", t.name()));
        if (fwd_phase) begin
          if (fwded && t.fwded)
            fail("FIELD", $sformatf(
                 "%s: second SnpRespFwded from agent %0d on a broadcast", t.name(), agent));
          t.fwd_answered = 1;
          t.fwded |= fwded;
          if (!fwded && !t.plan.memrd_nofwd)
            fail("FIELD", $sformatf("%s: forward refused", t.name()));
        end
      end
      try_push_write(t);
      try_finish(t);
    endfunction

    // A malformed beat in the requester's data slot is consumed as the beat it
    // matched. None of the requester's bytes are written, and the transaction
    // must end with Comp FAULT.
    function bit requester_beat_malformed(chx_ref_txn t, int op, int agent, int beat,
                                          bit [`CHX_DAT_W-1:0] f);
      bit wb = t.opcode == `CHX_OP_WRITE_BACK;
      bit op_ok = wb ? op inside {`CHX_DAT_CB_WR_DATA, `CHX_DAT_CB_WR_CANCEL} : op == `CHX_DAT_NCB_WR_DATA;
      bit [1:0] got = t.data_mask | t.cancel_mask | t.bad_mask;
      bit repeated = got[beat];
      bit op_differs;
      if (t.evict || t.rebuild || t.done || !t.resolved || agent != t.agent || !t.plan.data_in)
        return 0;
      if (t.dbid_count + t.comp_count == 0 || got == 2'b11) return 0;
      if (got == 0) t.req_op0 = op;
      op_differs = got != 0 && op != t.req_op0;
      op_ok &= !op_differs;
      if (op_ok && int'(f[`CHX_DAT_ERR]) == `CHX_ERR_OK && !repeated &&
          !(op == `CHX_DAT_CB_WR_DATA && f[`CHX_DAT_BE] != '1))
        return 0;
      count("malformed requester beats");
      t.malformed = 1;
      t.bad_mask[repeated?1-beat : beat] = 1'b1;
      // a beat that is wrong only by its opcode still puts its bytes in the slot
      if (!op_ok && int'(f[`CHX_DAT_ERR]) == `CHX_ERR_OK && !repeated &&
          !(op inside {`CHX_DAT_CB_WR_DATA, `CHX_DAT_SNP_RESP_DATA} && f[`CHX_DAT_BE] != '1) &&
          op != `CHX_DAT_CB_WR_CANCEL) begin
        bit [63:0] be = expand_be(f[`CHX_DAT_BE], beat);
        t.slot = merge(t.slot, {f[`CHX_DAT_DATA], f[`CHX_DAT_DATA]}, be);
        t.req_mask |= be;
      end
      return 1;
    endfunction

    // A beat from a snooped cluster is its answer. A bad beat (ERR, BE, repeated BEAT, an opcode
    // other than SnpRespData or than the first beat's, SnpRespData to a forwarding snoop, or a
    // STATE other than I) keeps its bytes out, and the transfer still completes with two beats.
    function void snoop_data_beat(chx_ref_txn t, int agent, int op, int beat,
                                  bit [`CHX_DAT_W-1:0] f);
      bit [`CHX_PRES_W-1:0] bit_a = `CHX_PRES_W'(1) << agent;
      int n = t.snp_beats.exists(agent) ? t.snp_beats[agent] : 0;
      bit [1:0] got = t.snp_got.exists(agent) ? t.snp_got[agent] : 2'b00;
      bit phase2 = (t.wait1 & bit_a) == 0;
      int snp_op = t.rebuild ? `CHX_SNP_CLEAN_INV_SET : phase2 ? t.snp2_op_seen : t.snp1_op_seen;
      bit bad;
      if (n == 0) t.snp_op0[agent] = op;
      bad = int'(f[`CHX_DAT_ERR]) != `CHX_ERR_OK || f[`CHX_DAT_BE] != '1 || got[beat] || op != t.snp_op0[agent] ||
            op != `CHX_DAT_SNP_RESP_DATA || int'(f[`CHX_DAT_STATE]) != `CHX_ST_I ||
            snp_op inside {`CHX_SNP_SHARED_FWD, `CHX_SNP_UNIQUE_FWD, `CHX_SNP_ONCE_FWD};
      t.snp_beats[agent] = n + 1;
      t.snp_got[agent] = got | (got[beat] ? 2'b11 : (2'b01 << beat));
      if (bad) t.snp_bad[agent] = 1;
      else begin
        // only the first snoop data to reach a line beat is stored
        bit [63:0] bmask = beat_mask(beat) & ~t.snp_mask;
        t.snp_data = merge(t.snp_data, {f[`CHX_DAT_DATA], f[`CHX_DAT_DATA]}, bmask);
        t.snp_mask |= bmask;
      end
      if (n + 1 < 2) return;
      if (t.snp_bad.exists(agent)) begin
        count("malformed snoop data answers");
        t.bad_answer = 1;
        if (!t.evict && !t.rebuild) t.malformed = 1;
      end else if (!gold_matches(t.line, t.snp_data, '1))
        fail("STALE_DATA", $sformatf(
             "%s: dirty snoop data from agent %0d is not the latest", t.name(), agent));
      snoop_answer(t, agent, 0);
    endfunction

    // A data beat is due from a cluster whose snoop answer is due, or from a requester whose
    // write data was announced and is not yet complete
    function bit beat_matches(chx_ref_txn t, int agent);
      if (t.rebuild) return 0;
      if (agent < `CHX_NUM_CLUSTERS && ((t.wait1 | t.wait2) & (`CHX_PRES_W'(1) << agent)) != 0)
        return 1;
      return !t.evict && t.resolved && agent == t.agent && t.plan.data_in &&
             (t.data_mask | t.cancel_mask | t.bad_mask) != 2'b11;
    endfunction

    function void on_sdat(int k, bit [`CHX_DAT_W-1:0] f);
      int op    = int'(f[`CHX_DAT_OPCODE]);
      int agent = int'(f[`CHX_DAT_AGENT]);
      int trk   = int'(f[`CHX_DAT_TXNID]);
      int beat  = int'(f[`CHX_DAT_BEAT]);
      int tk    = trk_key(k, trk);
      bit [63:0] bmask = beat_mask(beat);
      bit [63:0] be = expand_be(f[`CHX_DAT_BE], beat);
      chx_data_t d = {f[`CHX_DAT_DATA], f[`CHX_DAT_DATA]};
      chx_ref_txn t;

      crd_dat[k] = take_credit(crd_dat[k], $sformatf("slice %0d s_dat", k));
      count("s_dat beats");
      if (trk >= num_trk) begin
        inbound_unmatched(
            $sformatf("slice %0d s_dat op %0d for home ID %0d, which takes no data", k, op, trk));
        return;
      end
      if (!trk_map.exists(tk) || trk_map[tk].done) begin
        inbound_malformed($sformatf("slice %0d s_dat op %0d for idle tracker %0d", k, op, trk));
        return;
      end
      t = trk_map[tk];
      trace(t.line, $sformatf(
            "s_dat op %0d beat %0d from agent %0d for %s", op, beat, agent, t.name()));
      if (!beat_matches(t, agent)) begin
        inbound_unmatched(
            $sformatf("%s: s_dat op %0d from agent %0d, which owes it no data", t.name(), op, agent
            ));
        return;
      end
      if (requester_beat_malformed(t, op, agent, beat, f)) begin
        try_push_write(t);
        try_finish(t);
        return;
      end
      if (faults_allowed && !(agent == t.agent && !t.evict)) begin
        snoop_data_beat(t, agent, op, beat, f);
        try_finish(t);
        return;
      end

      case (op)
        `CHX_DAT_SNP_RESP_DATA: begin
          if (!t.snp_beats.exists(agent)) t.snp_beats[agent] = 0;
          t.snp_beats[agent]++;
          t.snp_data = merge(t.snp_data, d, bmask & ~t.snp_mask);
          t.snp_mask |= bmask;
          if (t.snp_beats[agent] == 2) begin
            if (!gold_matches(t.line, t.snp_data, '1))
              fail("STALE_DATA", $sformatf(
                   "%s: dirty snoop data from agent %0d is not the latest", t.name(), agent));
            snoop_answer(t, agent, 0);
          end
        end

        `CHX_DAT_CB_WR_DATA, `CHX_DAT_CB_WR_CANCEL, `CHX_DAT_NCB_WR_DATA: begin
          bit cancel = op == `CHX_DAT_CB_WR_CANCEL;
          bit wb = op != `CHX_DAT_NCB_WR_DATA;
          if (t.evict || t.rebuild || agent != t.agent || !t.resolved || !t.plan.data_in ||
              wb != (t.opcode == `CHX_OP_WRITE_BACK)) begin
            fail("UNKNOWN_TXN", $sformatf(
                 "slice %0d write data op %0d from agent %0d for tracker %0d", k, op, agent, trk));
            return;
          end
          if (t.dbid_count + t.comp_count == 0)
            fail("ORDER", $sformatf("%s: write data before DBID", t.name()));
          if (((t.data_mask | t.cancel_mask) & (2'b01 << beat)) != 0)
            fail("DUP_COMPLETION", $sformatf("%s: write beat %0d twice", t.name(), beat));
          if (beat == 1 && (t.data_mask | t.cancel_mask | t.bad_mask) == 0)
            fail("FIELD", $sformatf("%s: write beat 1 first", t.name()));
          if (cancel) t.cancel_mask[beat] = 1'b1;
          else t.data_mask[beat] = 1'b1;
          if (!cancel) begin
            t.slot = merge(t.slot, d, be);
            t.req_mask |= be;
            t.good_slot = merge(t.good_slot, d, be);
            t.good_mask |= be;
          end
          if ((t.data_mask | t.cancel_mask) == 2'b11) begin
            if (t.data_mask != 0 && t.cancel_mask != 0)
              fail("FIELD", $sformatf("%s: one beat cancelled, one not", t.name()));
            if (wb && t.cancel_mask == 0 && !gold_matches(t.line, t.slot, t.req_mask))
              fail("STALE_DATA", $sformatf("%s: copy-back data is not the latest value", t.name()));
          end
          try_push_write(t);
        end

        default: inbound_malformed($sformatf("slice %0d s_dat op %0d", k, op));
      endcase
      try_finish(t);
    endfunction

    // ------------------------------------------------------------------
    // AXI

    // An AR held by ARREADY pushes the next one to the cycle after the handshake
    function longint ar_due(int k, chx_ref_txn t);
      longint due = t.issues[$] + FIRST_LATENCY;
      if (ar_taken.exists(k) && ar_taken[k] + 1 > due) due = ar_taken[k] + 1;
      return due;
    endfunction

    function void on_axi(int k);
      virtual chx_slice_if v = ports[k];

      // AR
      if (ar_wait[k] && ar_last[k] !== {v.arvalid, v.arid, v.araddr, v.arlen, v.arsize, v.arburst})
        fail("AXI", $sformatf("slice %0d AR changed before ready", k));
      if (v.arvalid === 1'b1 && !ar_wait[k]) on_ar(k);
      ar_wait[k] = v.arvalid === 1'b1 && v.arready !== 1'b1;
      if (v.arvalid === 1'b1 && v.arready === 1'b1) ar_taken[k] = cycle;
      ar_last[k] = {v.arvalid, v.arid, v.araddr, v.arlen, v.arsize, v.arburst};

      // R
      if (v.rvalid === 1'b1 && v.rready === 1'b1) on_r(k);

      // AW and W
      if (aw_wait[k] && aw_last[k] !== {v.awvalid, v.awid, v.awaddr, v.awlen, v.awsize, v.awburst})
        fail("AXI", $sformatf("slice %0d AW changed before ready", k));
      if (v.awvalid === 1'b1 && v.awready === 1'b1) on_aw(k);
      aw_wait[k] = v.awvalid === 1'b1 && v.awready !== 1'b1;
      aw_last[k] = {v.awvalid, v.awid, v.awaddr, v.awlen, v.awsize, v.awburst};

      // the one payload change: a presented W beat that fails its check drops its strobes
      if (w_wait[k] && w_last[k] !== {v.wvalid, v.wdata, v.wstrb} &&
          !(w_last[k] === {v.wvalid, v.wdata, w_last[k][`CHX_BE_W-1:0]} && v.wstrb === '0))
        fail("AXI", $sformatf("slice %0d W changed before ready", k));
      if (v.wvalid === 1'b1 && v.wready === 1'b1) on_w(k);
      w_wait[k] = v.wvalid === 1'b1 && v.wready !== 1'b1;
      w_last[k] = {v.wvalid, v.wdata, v.wstrb};
      pair_writes(k);

      // B
      if (v.bvalid === 1'b1 && v.bready === 1'b1) on_b(k);
    endfunction

    // The AR port buffer is a queue, so ARs follow their move events in order. An AR enters the
    // buffer 3 cycles after its move is seen and shows at once, unless the AR ahead of it still
    // waits for ARREADY, in which case it shows in the cycle after that handshake.
    function void on_ar(int k);
      virtual chx_slice_if v = ports[k];
      chx_line_t line = v.araddr[`CHX_PA_W-1:`CHX_OFFSET_W];
      int id = (k << 8) | int'(v.arid);
      bit queued = ar_taken.exists(k) && ar_taken[k] == cycle - 1;
      chx_ref_txn t;
      longint seen;
      count("AXI reads");
      if (v.arlen != `CHX_AXI_LEN || v.arsize != `CHX_AXI_SIZE || v.arburst != `CHX_AXI_BURST_INCR ||
          v.araddr[`CHX_OFFSET_W-1:0] != 0 || int'(line[`CHX_LINE_SLICE]) != k)
        fail("AXI", $sformatf("slice %0d AR fields for %h", k, v.araddr));
      if (rd_ids.exists(id))
        fail("AXI", $sformatf("slice %0d ARID %0d reused while open", k, v.arid));
      rd_ids[id] = 1;
      if (is_fenced(k)) return;
      if (wr_busy.exists(line) || writes_due(line) > 0)
        fail("READ_PASSES_WRITE", $sformatf(
             "slice %0d reads %h with a write to it in flight", k, line));

      if (!move_q.exists(k) || move_q[k].size() == 0) begin
        fail("MOVE", $sformatf("slice %0d AR for %h with no move event before it", k, line));
        return;
      end
      t = move_q[k].pop_front();
      seen = move_seen[k].pop_front();
      trace(line, $sformatf("AR id %0d of %s", v.arid, t.name()));
      if (t.line != line) begin
        fail("MOVE", $sformatf("slice %0d AR for %h, its move was %s", k, line, t.name()));
        return;
      end
      if (!(cycle == seen + MOVE_TO_AR || (queued && cycle > seen + MOVE_TO_AR)))
        fail("MOVE", $sformatf("%s: AR in cycle %0d, its move seen in %0d", t.name(), cycle, seen));
      if (!t.resolved) resolve(t, "AR");
      if (t.ar_seen) fail("UNEXPECTED_AR", $sformatf("%s: second memory read", t.name()));
      else if (t.plan.memrd) first_output(t, 0);
      else if (!(t.plan.memrd_nofwd && t.fwd_answered && t.snoops_done() && !t.fwded))
        fail("UNEXPECTED_AR", $sformatf("%s: memory read, expected%s", t.name(), t.plan.show()));
      t.ar_seen  = 1;
      ar_map[id] = t;
    endfunction

    function void on_r(int k);
      virtual chx_slice_if v = ports[k];
      int id = (k << 8) | int'(v.rid);
      chx_ref_txn t;
      chx_line_t line;
      if (!rd_ids.exists(id)) begin
        fail("AXI", $sformatf("slice %0d R for idle ARID %0d", k, v.rid));
        return;
      end
      if (!ar_map.exists(id)) begin
        if (v.rlast === 1'b1) rd_ids.delete(id);
        return;
      end
      t = ar_map[id];
      line = t.line;
      if (t.r_beats > 1) fail("AXI", $sformatf("%s: third R beat", t.name()));
      else begin
        t.rdata[t.r_beats*256+:256] = v.rdata;
        if (v.rresp != `CHX_AXI_OKAY) begin
          t.r_err = 1;
          t.r_err_beat[t.r_beats] = 1'b1;
          if (t.cdat_ok_mask != 0 && !t.split)
            fail("STATUS", $sformatf("%s: CompData sent OK before a memory error", t.name()));
        end
        t.r_beats++;
        if (!r_taken.exists(k)) r_taken[k] = 0;
        r_taken[k]++;
        if (t.r_beats == 1) t.r0_taken = r_taken[k];
      end
      if ((v.rlast === 1'b1) != (t.r_beats == 2))
        fail("AXI", $sformatf("%s: RLAST on beat %0d", t.name(), t.r_beats));
      if (v.rlast === 1'b1) begin
        rd_ids.delete(id);
        ar_map.delete(id);
        if (!t.r_err) begin
          if (mem_known.exists(line) && !same_bytes(mem_data[line], t.rdata, mem_known[line]))
            fail("MEMORY", $sformatf("%s: memory returned data other than its last write", t.name()
                 ));
          if (!mem_known.exists(line)) begin
            mem_known[line] = '0;
            mem_data[line]  = '0;
          end
          mem_data[line]  = merge(mem_data[line], t.rdata, ~mem_known[line]);
          mem_known[line] = '1;
          if (!line_unsure.exists(line)) gold_learn(line, t.rdata, '1);
        end
      end
    endfunction

    function void on_aw(int k);
      virtual chx_slice_if v = ports[k];
      chx_aw_t a;
      a.line = v.awaddr[`CHX_PA_W-1:`CHX_OFFSET_W];
      a.awid = int'(v.awid);
      count("AXI writes");
      if (v.awlen != `CHX_AXI_LEN || v.awsize != `CHX_AXI_SIZE || v.awburst != `CHX_AXI_BURST_INCR ||
          v.awaddr[`CHX_OFFSET_W-1:0] != 0 || int'(a.line[`CHX_LINE_SLICE]) != k)
        fail("AXI", $sformatf("slice %0d AW fields for %h", k, v.awaddr));
      aw_q[k].push_back(a);
    endfunction

    function void on_w(int k);
      virtual chx_slice_if v = ports[k];
      chx_write_t w;
      if (!w_beat.exists(k)) w_beat[k] = 0;
      if (w_beat[k] == 0) begin
        w_data[k]   = '0;
        w_strobe[k] = '0;
      end
      w_data[k][w_beat[k]*256+:256] = v.wdata;
      w_strobe[k] = w_strobe[k] | expand_be(v.wstrb, w_beat[k]);
      if ((v.wlast === 1'b1) != (w_beat[k] == 1))
        fail("AXI", $sformatf("slice %0d WLAST on beat %0d", k, w_beat[k]));
      if (v.wlast === 1'b1 || w_beat[k] == 1) begin
        w.data   = w_data[k];
        w.strobe = w_strobe[k];
        w_q[k].push_back(w);
        w_beat[k] = 0;
      end else w_beat[k]++;
    endfunction

    function bit write_fits(chx_wr_expect_t e, chx_write_t w);
      if (e.strobe != w.strobe) return 0;
      for (int i = 0; i < 64; i++)
      if (e.strobe[i] && w.data[i*8+:8] != e.data[i*8+:8] && !(e.either[i] && w.data[i*8+:8] == e.alt[i*8+:8]))
        return 0;
      return 1;
    endfunction

    // Every strobed byte of w is a byte the expected write may carry
    function bit bytes_fit(chx_wr_expect_t e, chx_write_t w);
      if ((w.strobe & ~e.strobe) != 0) return 0;
      for (int i = 0; i < 64; i++)
      if (w.strobe[i] && w.data[i*8+:8] != e.data[i*8+:8] && !(e.either[i] && w.data[i*8+:8] == e.alt[i*8+:8]))
        return 0;
      return 1;
    endfunction

    function bit beat_dropped(chx_wr_expect_t e, chx_write_t w);
      bit dropped = 0;
      if (!bytes_fit(e, w)) return 0;
      for (int b = 0; b < 2; b++)
      if (w.strobe[b*32+:32] != e.strobe[b*32+:32]) begin
        if (w.strobe[b*32+:32] != 0) return 0;
        dropped = 1;
      end
      return dropped;
    endfunction

    // Writes still owed to memory for a line, optional ones left out
    function int writes_due(chx_line_t line);
      int n = 0;
      if (wr_expect.exists(line))
        foreach (wr_expect[line][i]) if (!wr_expect[line][i].optional) n++;
      return n;
    endfunction

    function void pair_writes(int k);
      while (aw_q[k].size() > 0 && w_q[k].size() > 0) begin
        chx_aw_t a = aw_q[k].pop_front();
        chx_write_t w = w_q[k].pop_front();
        int id = (k << 8) | a.awid;
        w.line = a.line;
        trace(a.line, $sformatf("memory write id %0d strobes %h", a.awid, w.strobe));
        if (wr_out.exists(id))
          fail("AXI", $sformatf("slice %0d AWID %0d reused while open", k, a.awid));
        // Bursts completed by the fault manager carry zero strobes. A burst that the port buffer
        // still drains after the fence must carry its flow's bytes under every strobe it sets.
        if (is_fenced(k)) begin
          bit have = 0;
          chx_wr_expect_t e;
          while (wr_expect.exists(
              a.line
          ) && wr_expect[a.line].size() > 0 && wr_expect[a.line][0].optional && !write_fits(
              wr_expect[a.line][0], w
          ) && w.strobe != 0)
          void'(wr_expect[a.line].pop_front());
          if (wr_expect.exists(a.line) && wr_expect[a.line].size() > 0) begin
            e = wr_expect[a.line].pop_front();
            have = 1;
          end
          if (w.strobe != 0) begin
            if (!have) count("memory writes after the fence with no flow to judge them");
            else if (!bytes_fit(e, w))
              fail("STALE_WRITE", $sformatf(
                   "slice %0d write %h after the fence: strobes %h carry bytes other than the flow's (strobes %h)",
                   k,
                   a.line,
                   w.strobe,
                   e.strobe
                   ));
          end
          count("memory writes after the fence");
        end else begin
          if (wr_busy.exists(a.line) && wr_busy[a.line] > 0)
            fail("WRITE_ORDER", $sformatf(
                 "slice %0d second write to %h before the first B", k, a.line));
          while (wr_expect.exists(
              a.line
          ) && wr_expect[a.line].size() > 0 && wr_expect[a.line][0].optional && !write_fits(
              wr_expect[a.line][0], w
          ))
          void'(wr_expect[a.line].pop_front());
          if (!wr_expect.exists(a.line) || wr_expect[a.line].size() == 0)
            fail("UNEXPECTED_WRITE", $sformatf(
                 "slice %0d memory write to %h that no flow asked for", k, a.line));
          else begin
            chx_wr_expect_t e = wr_expect[a.line].pop_front();
            // A beat whose word fails its check at the port leaves with zero strobes, and the
            // fault line must follow within two cycles.
            if (e.strobe != w.strobe && beat_dropped(e, w)) begin
              if (!strobe_drop_at.exists(k)) strobe_drop_at[k] = cycle;
              count("memory writes with a beat's strobes dropped");
            end else if (e.strobe != w.strobe)
              fail("WRITE_DATA", $sformatf(
                   "slice %0d write %h strobes %h, expected %h", k, a.line, w.strobe, e.strobe));
            else if (!write_fits(e, w))
              fail("WRITE_DATA", $sformatf(
                   "slice %0d write %h data differs from the merged line", k, a.line));
            else if (first_diff(w.data, '0, ~w.strobe) >= 0)
              fail("WRITE_DATA", $sformatf(
                   "slice %0d write %h: WDATA byte %0d is not zero under a clear strobe",
                   k,
                   a.line,
                   first_diff(
                       w.data, '0, ~w.strobe
                   )
                   ));
            // the bytes a faulted write could leave old or new are now known
            if (e.optional) gold_write(a.line, w.data, w.strobe);
            else if (e.either != 0) gold_write(a.line, w.data, e.either);
            else if (e.settle != 0) gold_write(a.line, w.data, e.settle);
          end
        end
        wr_out[id] = w;
        if (!wr_busy.exists(a.line)) wr_busy[a.line] = 0;
        wr_busy[a.line]++;
      end
    endfunction

    function void on_b(int k);
      virtual chx_slice_if v = ports[k];
      int id = (k << 8) | int'(v.bid);
      chx_write_t w;
      if (!wr_out.exists(id)) begin
        fail("AXI", $sformatf("slice %0d B for idle AWID %0d", k, v.bid));
        return;
      end
      w = wr_out[id];
      wr_out.delete(id);
      trace(w.line, $sformatf("B id %0d resp %0d", v.bid, v.bresp));
      wr_busy[w.line]--;
      if (wr_busy[w.line] == 0) wr_busy.delete(w.line);
      if (v.bresp != `CHX_AXI_OKAY) begin
        mem_known.delete(w.line);
        line_unsure[w.line] = 1;
        count("AXI write errors");
        return;
      end
      if (!mem_known.exists(w.line)) begin
        mem_known[w.line] = '0;
        mem_data[w.line]  = '0;
      end
      mem_data[w.line]  = merge(mem_data[w.line], w.data, w.strobe);
      mem_known[w.line] = mem_known[w.line] | w.strobe;
    endfunction

    // ------------------------------------------------------------------
    // agent hooks

    virtual function void cache_state_changed(int agent, bit [33:0] line, int state);
      int old = (cache_st.exists(
          line
      ) && cache_st[line].exists(
          agent
      )) ? cache_st[line][agent] : `CHX_ST_I;
      int unique_holders = 0, owners = 0, holders = 0;
      chx_dir_t e;
      if (agent >= `CHX_NUM_CLUSTERS) return;
      if (state == `CHX_ST_I) begin
        if (cache_st.exists(line)) cache_st[line].delete(agent);
        if (agent_val.exists(agent)) agent_val[agent].delete(line);
        return;
      end
      cache_st[line][agent] = state;

      // inclusion: a holder is present, or its invalidation is still on the way
      e = model.lookup(line);
      if (!e.pres[agent] && !(line_stale.exists(
              line
          ) && line_stale[line][agent]) && !set_suspect(
              slice_set(line)
          ))
        fail("INCLUSION", $sformatf(
             "agent %0d holds %h in state %0d without a snoop-filter entry", agent, line, state));

      // one writer or many readers
      foreach (cache_st[line][a]) begin
        holders++;
        if (cache_st[line][a] == `CHX_ST_E || cache_st[line][a] == `CHX_ST_M) unique_holders++;
        if (cache_st[line][a] == `CHX_ST_O) owners++;
      end
      if ((unique_holders > 0 && holders > 1) || owners > 1)
        fail("SWMR", $sformatf(
             "line %h: agent %0d goes to state %0d with %0d holders, %0d unique, %0d owned",
             line,
             agent,
             state,
             holders,
             unique_holders,
             owners
             ));

      if (old == `CHX_ST_I && gold_known.exists(line)) agent_val[agent][line] = gold_data[line];
    endfunction

    virtual function void store_done(int agent, bit [33:0] line, longint unsigned value);
      chx_data_t d;
      count("stores");
      if (gold_known.exists(
              line
          ) && gold_known[line][7:0] == 8'hff && !line_unsure.exists(
              line
          ) && value != gold_data[line][63:0] + 1)
        fail("LOST_UPDATE", $sformatf(
             "agent %0d stores %0d to %h, the latest value is %0d",
             agent,
             value,
             line,
             gold_data[line][63:0]
             ));
      d[63:0] = value;
      gold_write(line, d, 64'hff);
      if (agent_val.exists(agent) && agent_val[agent].exists(line))
        agent_val[agent][line][63:0] = value;
      else agent_val[agent][line] = gold_data[line];
      agent_seen[agent][line] = cycle;
    endfunction

    // Loads by one reader never go back in the serial order of the line
    virtual function void load_done(int agent, bit [33:0] line, bit [511:0] data);
      longint since = 0;
      longint seen;
      count("loads");
      if (line_unsure.exists(line)) return;
      if (agent < `CHX_NUM_CLUSTERS) begin
        if (!gold_matches(line, data, '1))
          fail("STALE_LOAD", $sformatf(
               "agent %0d loads %h counter %0d, latest %0d",
               agent,
               line,
               data[63:0],
               gold_data[line][63:0]
               ));
        agent_val[agent][line] = data;
        since = cycle;
      end else if (ro_run.exists(agent) && ro_run[agent].exists(line)) since = ro_run[agent][line];
      seen = version_of(line, data, since);
      if (seen < 0) begin
        if (agent >= `CHX_NUM_CLUSTERS)
          fail("STALE_LOAD", $sformatf(
               "agent %0d reads %h counter %0d, not a value since its request",
               agent,
               line,
               data[63:0]
               ));
        return;
      end
      if (agent_seen.exists(
              agent
          ) && agent_seen[agent].exists(
              line
          ) && seen < agent_seen[agent][line])
        fail("STALE_LOAD", $sformatf(
             "agent %0d sees %h go back to counter %0d", agent, line, data[63:0]));
      agent_seen[agent][line] = seen;
    endfunction

    virtual function void write_done(int agent, bit [33:0] line, bit [511:0] data, bit [63:0] mask,
                                     bit ordered, int err);
      count("I/O writes done");
    endfunction

    virtual function void error_completion(int agent, bit [33:0] line, int opcode);
      count("error completions seen by agents");
    endfunction

    // ------------------------------------------------------------------
    // end of test

    // A wrong counter is a lost store, a wrong lane a lost I/O write
    function void final_compare(chx_line_t line, chx_data_t data, string where);
      int b = first_diff(data, gold_data[line], gold_known[line]);
      if (b < 0) return;
      fail(b < 8 ? "LOST_UPDATE" : "LOST_WRITE", $sformatf(
           "line %h: %s byte %0d is %02h, latest %02h (counter %0d, latest %0d)",
           line,
           where,
           b,
           data[b*8+:8],
           gold_data[line][b*8+:8],
           data[63:0],
           gold_data[line][63:0]
           ));
    endfunction

    function void final_values();
      foreach (gold_known[line]) begin
        int dirty = -1;
        if (line_unsure.exists(
                line
            ) || gold_known[line] == 0 || is_fenced(
                int'(line[`CHX_LINE_SLICE])
            ))
          continue;
        if (cache_st.exists(line))
          foreach (cache_st[line][a])
          if (cache_st[line][a] == `CHX_ST_M || cache_st[line][a] == `CHX_ST_O) dirty = a;
        if (dirty >= 0) begin
          if (!agent_val.exists(dirty) || !agent_val[dirty].exists(line))
            fail("FINAL", $sformatf("line %h: dirty in agent %0d with no known value", line, dirty
                 ));
          else final_compare(line, agent_val[dirty][line], $sformatf("agent %0d", dirty));
        end else if (!mem_known.exists(
                line
            ) || (mem_known[line] & gold_known[line]) != gold_known[line])
          fail("FINAL", $sformatf("line %h: memory content unknown at the end", line));
        else final_compare(line, mem_data[line], "memory");
      end
    endfunction

    // Work the node still owes: open transactions, rebuilds under way, memory
    // writes due or without their B
    virtual function int open_items();
      int n = live.size() + rebuild_run.size() + wr_out.size() + rd_ids.size();
      foreach (rdq[k]) n += rdq[k].size();
      foreach (wr_expect[line]) n += writes_due(line);
      return n;
    endfunction

    virtual function int final_check();
      foreach (ports[k])
      if (!probes.exists(k)) fail("SETUP", $sformatf("slice %0d has no acceptance probe", k));
      // Traffic has drained, so probe events still in their compare window are taken as they are
      foreach (probe_q[i]) begin
        chx_probe_t e = probe_q[i];
        if (e.rdq_end) on_rdq_end(e.slice, e.rdq_idx, e.cycle);
        if (e.move) on_move(e.slice, e, e.cycle);
        if (e.rel) on_release(e.slice, e.rel_trk, e.cycle, e.rel_early);
        if (e.acc) on_accept(e.slice, e.acc_trk, e.acc_agent, e.acc_txnid, e.cycle);
      end
      probe_q.delete();
      // The safe state does not yet answer what was in flight, so those are
      // counted, not failed.
      foreach (live[n])
      if (is_fenced(live[n].slice)) count("open when the slice was fenced");
      else fail("LOST", $sformatf("%s never completed", live[n].name()));
      foreach (rdq[k])
      foreach (rdq[k][q])
      if (!is_fenced(k))
        fail("LOST", $sformatf("%s: read-queue entry %0d never ended", rdq[k][q].name(), q));
      foreach (move_q[k])
      if (move_q[k].size() > 0 && !is_fenced(k))
        fail("MOVE", $sformatf("slice %0d: %0d moves with no AR", k, move_q[k].size()));
      foreach (wr_expect[line])
      if (writes_due(line) > 0 && !is_fenced(int'(line[`CHX_LINE_SLICE])))
        fail("LOST_WRITE", $sformatf(
             "line %h: %0d memory writes never issued", line, writes_due(line)));
      foreach (wr_out[id])
      if (!is_fenced(id >> 8)) fail("LOST", $sformatf("AXI write %0h has no B", id));
      foreach (rd_ids[id])
      if (!is_fenced(id >> 8)) fail("LOST", $sformatf("AXI read %0h has no last R", id));
      foreach (aw_q[k])
      if (aw_q[k].size() > 0 && !is_fenced(k)) fail("AXI", $sformatf("slice %0d AW without W", k));
      foreach (w_q[k])
      if (w_q[k].size() > 0 && !is_fenced(k)) fail("AXI", $sformatf("slice %0d W without AW", k));
      foreach (model.set_fill[set])
      if (model.set_fill[set] > model.num_ways)
        fail("OVERFLOW", $sformatf("set %0h lists %0d lines", set, model.set_fill[set]));
      final_values();
      report();
      return errors;
    endfunction

    function void report();
      $display("REF scoreboard report at cycle %0d", cycle);
      foreach (stat[name]) $display("  %-34s %0d", name, stat[name]);
      if (rebuild_gap_max > 0)
        $display("  %-34s %0d", "last rebuild answer to release, max", rebuild_gap_max);
      $display("  first snoop or AR latency:");
      foreach (lat_hist[l]) $display("    %3d cycles  %0d", l, lat_hist[l]);
      foreach (tag_count[tag]) $display("  violations %-24s %0d", tag, tag_count[tag]);
      $display("REF scoreboard: %0d violations", errors);
    endfunction

  endclass

endpackage
/* verilator lint_on WIDTH */
