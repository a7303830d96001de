// Line data: merges, streaming, ECC of the buffer, read-data FIFO and W port, fatal data faults

task run_data(output bit found);
  found = 1;
  case (name)
    "data_merge_orders":       t_data_merge_orders();
    "data_sdat_stream":        t_data_sdat_stream();
    "data_rmw_w_wait":         t_data_rmw_w_wait();
    "data_ce_w":               t_data_ce_w();
    "data_ce_mdat":            t_data_ce_mdat();
    "data_ue_w":               t_data_ue_w();
    "data_ue_merge":           t_data_ue_merge();
    "data_ue_mdat":            t_data_ue_mdat();
    "data_addr_row":           t_data_addr_row();
    "data_gen_stale":          t_data_gen_stale();
    "data_fifo_ptr":           t_data_fifo_ptr();
    "data_wu_fail_dirty":      t_data_wu_fail_dirty();
    "data_rdq_ack_held":       t_data_rdq_ack_held();
    "data_cut_compdata":       t_data_cut_compdata();
    "data_array_test":         t_data_array_test();
    "data_divergence_buffers": t_data_divergence_buffers();
    "reset_x_macros":          t_reset_x_macros();
    default:                   found = 0;
  endcase
endtask

// compare group of m_snp, quiet whenever no snoop is sent
localparam int CMP_GROUP_SNP = 1;

// helpers

function void data_regs();
  foreach (regm[k]) if (regm[k] == null) regm[k] = new(k);
  start_row_watch();
endfunction

// Run a line-data hook and wait until it has been applied
task run_hook(int k, string hook_name, int index = 0, bit [31:0] value = 0);
  chx_hook::request(hook_name, k, index, value);
  do cycles(1); while (chx_hook::applied == 0 && !env.hung);
endtask

// Column of the Hsiao (72,64) H-matrix for bit b of a word, from the specification's code rules:
// the 56 weight-3 columns in lexicographic order of their row triples for data bits 0 to 55, the
// published weight-5 columns for data bits 56 to 63, unit columns for the check bits
localparam bit [7:0] WEIGHT5_COLUMN[8] = '{8'h1f, 8'h3e, 8'h7c, 8'hf8, 8'hf1, 8'he3, 8'hc7, 8'h8f};
localparam bit [7:0] FOLD_GEN0_COLUMN = 8'h7f;

function bit [7:0] hsiao_column(int b);
  int n = 0;
  if (b >= 64) return 8'(1 << (b - 64));
  if (b >= 56) return WEIGHT5_COLUMN[b-56];
  for (int r0 = 0; r0 < 8; r0++)
  for (int r1 = r0 + 1; r1 < 8; r1++)
  for (int r2 = r1 + 1; r2 < 8; r2++) begin
    if (n == b) return 8'((1 << r0) | (1 << r1) | (1 << r2));
    n++;
  end
  return 0;
endfunction

// A code bit of one word of a beat
function int pick_bit(int word, int avoid = -1);
  int b;
  do b = 72 * word + $urandom_range(71); while (b == avoid);
  return b;
endfunction

function bit [63:0] word_of(line_data_t d, int word);
  return d[word*64+:64];
endfunction

function bit [7:0] syndrome_of(int bit0, int bit1 = -1);
  bit [7:0] s = hsiao_column(bit0 % 72);
  if (bit1 >= 0) s ^= hsiao_column(bit1 % 72);
  return s;
endfunction

// One buffer row whose word holds the pattern under the byte mask
task find_row(int k, int bank, int word, bit [63:0] pattern, output int row,
              input bit [7:0] bytes = '1);
  chx_hook::look_for(bank, word, pattern, bytes);
  run_hook(k, "data_db_find");
  row = chx_hook::result;
  if (chx_hook::hits != 1)
    chx_log::error($sformatf(
                   "slice %0d bank %0d: %0d buffer rows hold word %0d %h",
                   k,
                   bank,
                   chx_hook::hits,
                   word,
                   pattern
                   ));
endtask

task find_in(int k, string hook_name, int word, bit [63:0] pattern, output int index);
  chx_hook::look_for(0, word, pattern);
  run_hook(k, hook_name);
  index = chx_hook::result;
  if (chx_hook::hits != 1)
    chx_log::error(
        $sformatf(
        "slice %0d %s: %0d places hold word %0d %h", k, hook_name, chx_hook::hits, word, pattern));
endtask

task flip_bits(int k, string hook_name, int index, int bank, int bit0, int bit1 = -1);
  chx_hook::code_bits(bank, bit0, bit1);
  run_hook(k, hook_name, index);
  chx_hook::code_bits(0, -1, -1);
endtask

function longint unsigned first_dat_since(int agent, int op, longint unsigned since);
  foreach (env.fab.port_log[i]) begin
    port_event_t e = env.fab.port_log[i];
    dat_flit_t   d;
    if (e.chan != CH_DAT || e.cycle < since) continue;
    d = dat_unpack(e.bits);
    if (d.opcode == 3'(op) && d.agent == 4'(agent)) return e.cycle;
  end
  return 0;
endfunction

task wait_beats(int agent, int op, int want, int limit = 600);
  for (int i = 0; i < limit && count_dat_in(op, agent) < want; i++) cycles(1);
  if (count_dat_in(op, agent) < want)
    chx_log::error($sformatf("agent %0d sent no data opcode %0d within %0d cycles", agent, op, limit
                   ));
endtask

// Cycle c of the safe state is the cycle in which the fault manager's fatal rises. The watch
// keeps the latest rise, so a rise in the cycles before the call counts as well.
task wait_fault(int k, int limit, output longint unsigned c, input int back = 2);
  longint unsigned since = chx_log::cycle - back;
  c = 0;
  for (int i = 0; i < limit && c == 0; i++) begin
    if (fatal_rise[k] >= since) c = fatal_rise[k];
    else cycles(1);
  end
  if (c != 0) env.mem[k].fence_at = c;
  else chx_log::error($sformatf("slice %0d: no fatal fault within %0d cycles", k, limit));
endtask

// The last buffer line each address was written to, from the main core's write commands, and the
// latest rises of the fault manager's fatal and of the fault line
int line_row[4][line_t];
longint unsigned fatal_rise[4];
bit fatal_was[4];
longint unsigned fault_rise[4];
bit fault_was[4];
bit rows_watched;

task watch_rows();
  forever begin
    @(posedge env.vif[0].clk);
    for (int k = 0; k < 4; k++) begin
      if (env.obs[k].dbw_valid === 1'b1)
        line_row[k][env.obs[k].dbw_addr] = int'(env.obs[k].dbw_line);
      if (env.obs[k].fatal === 1'b1 && !fatal_was[k]) fatal_rise[k] = chx_log::cycle;
      fatal_was[k] = env.obs[k].fatal === 1'b1;
      if (env.vif[k].fault === 1'b1 && !fault_was[k]) fault_rise[k] = chx_log::cycle;
      fault_was[k] = env.vif[k].fault === 1'b1;
    end
  end
endtask

function void start_row_watch();
  if (rows_watched) return;
  rows_watched = 1;
  fork
    watch_rows();
  join_none
endfunction

function int row_of(int k, line_t x);
  if (line_row[k].exists(x)) return line_row[k][x];
  chx_log::error($sformatf("no buffer write command seen for line %h", x));
  return 0;
endfunction

task expect_data_log(int k, bit due, bit [31:0] mask = 32'hffffffff);
  reg_expect(k, due ? chx_reg_model::DUE_LOG : chx_reg_model::DCE_LOG, mask);
  reg_expect(k, due ? chx_reg_model::DUE_ADDR : chx_reg_model::DCE_ADDR);
  reg_expect(k, due ? chx_reg_model::DUE_COUNT : chx_reg_model::DCE_COUNT);
  reg_expect(k, chx_reg_model::IRQ_STATUS, 32'h60);
  if (env.vif[k].irq != regm[k].irq())
    chx_log::error($sformatf("slice %0d irq %0d, expected %0d", k, env.vif[k].irq, regm[k].irq()));
endtask

// Memory after a fatal data fault: every byte of the line is its old value or the one the flow
// wrote, never a third value
function void expect_no_foreign(int k, line_t x, line_data_t old, line_data_t new_data);
  line_data_t got = env.mem[k].peek(x);
  for (int b = 0; b < 64; b++)
  if (got[b*8+:8] != old[b*8+:8] && got[b*8+:8] != new_data[b*8+:8]) begin
    chx_log::error($sformatf(
                   "line %h byte %0d is %02h in memory, neither old %02h nor written %02h",
                   x,
                   b,
                   got[b*8+:8],
                   old[b*8+:8],
                   new_data[b*8+:8]
                   ));
    return;
  end
endfunction

// A dirty line of the holder written back while every AWID is held, so that its data waits in
// the buffer. Returns the line data and the cycle its first beat reached s_dat.
task victim_writeback(int k, int holder, line_t x, output line_data_t data,
                      output longint unsigned first_beat);
  int sent;
  chx_txn t;
  wait_txn(env.cl[holder].store(x));
  data = env.cl[holder].cache[x].data;
  sent = count_dat_in(`CHX_DAT_CB_WR_DATA, holder);
  t    = env.cl[holder].evict(x);
  wait_beats(holder, `CHX_DAT_CB_WR_DATA, sent + 1);
  first_beat = chx_log::cycle;
  wait_txn(t);
endtask

// merges

// A partial WriteUnique of I/O agent io over the holder's dirty line, in the chosen arrival
// order. A bad beat (ERR FAULT) keeps its bytes out, and memory must hold the dirty line with
// the requester's bytes of its good beats on top.
task dirty_write_round(int k, line_t x, int holder, int io, bit [63:0] extra, bit requester_first,
                       int bad_beat);
  chx_txn wu;
  line_data_t dirty, want, got;
  bit [63:0] written;
  int snp_beats, writes;
  longint unsigned since, req_at, snp_at;

  wait_txn(env.cl[holder].store(x));
  expect_state(holder, x, `CHX_ST_M);
  dirty = env.cl[holder].cache[x].data;
  writes = writes_of(x);
  since = chx_log::cycle;
  snp_beats = count_dat_in(`CHX_DAT_SNP_RESP_DATA, holder);
  if (requester_first) begin
    cfg.slow_snp_agent  = holder;
    cfg.slow_snp_cycles = 60;
  end else env.io[io].hold_data = 1;

  wu = env.io[io].write_unique(x, 0, 0);
  for (int b = 0; b < 64; b++) if (extra[b]) wu.wdata[b*8+:8] = 8'($urandom_range(255, 1));
  wu.wmask |= extra;
  if (bad_beat >= 0) env.io[io].err_beat = bad_beat;
  if (!requester_first) begin
    wait_beats(holder, `CHX_DAT_SNP_RESP_DATA, snp_beats + 2, 300);
    cycles(2);
    env.io[io].hold_data = 0;
  end
  wait_txn(wu);
  cfg.slow_snp_agent = -1;

  req_at = first_dat_since(8 + io, `CHX_DAT_NCB_WR_DATA, since);
  snp_at = first_dat_since(holder, `CHX_DAT_SNP_RESP_DATA, since);
  if (req_at == 0 || snp_at == 0 || (req_at < snp_at) != requester_first)
    chx_log::error($sformatf(
                   "line %h: requester data in %0d, snoop data in %0d, not in the planned order",
                   x,
                   req_at,
                   snp_at
                   ));
  expect_eq("WriteUnique status", wu.err, bad_beat >= 0 ? `CHX_ERR_FAULT : `CHX_ERR_OK);
  expect_state(holder, x, `CHX_ST_I);

  cycles(300);
  written = wu.wmask;
  if (bad_beat == 0) written &= 64'hffff_ffff_0000_0000;
  if (bad_beat == 1) written &= 64'h0000_0000_ffff_ffff;
  want = dirty;
  for (int b = 0; b < 64; b++) if (written[b]) want[b*8+:8] = wu.wdata[b*8+:8];
  got = env.mem[k].peek(x);
  expect_eq($sformatf("memory writes of %h", x), writes_of(x) - writes, 1);
  for (int b = 0; b < 64; b++)
    if (got[b*8+:8] != want[b*8+:8]) begin
      chx_log::error($sformatf(
                     "line %h byte %0d is %02h in memory, expected %02h (dirty %02h, %s first, bad beat %0d)",
                     x,
                     b,
                     got[b*8+:8],
                     want[b*8+:8],
                     dirty[b*8+:8],
                     requester_first ? "requester" : "snoop",
                     bad_beat
                     ));
      break;
    end
  if (bad_beat == 1) env.chk.lane_written(x, io, wu.lane_seq);
endtask

// Partial requester words at several byte patterns, in both arrival orders. The requester's own
// lane (bytes 8 to 15) is whole, and the patterns stay clear of the counter and the lanes that
// loads would check.
task t_data_merge_orders();
  int k = seed % 4;
  bit [63:0] patterns[6] = '{
      64'h0000_2000_0002_0000,  // one byte in each of two words
      64'h0055_0000_5500_0000,  // every other byte
      64'h0f00_00f0_0000_0000,  // half words
      64'h000f_f000_0000_0000,  // across a word boundary
      64'h0000_0000_01ff_0000,  // a whole word and one byte
      64'h7fff_ff00_0000_0000  // all but the last byte of three words
  };
  reset_dut();
  foreach (patterns[p])
    for (int order = 0; order < 2; order++)
      dirty_write_round(k, mk(k, 40 + 2 * p + order, 11), 1 + (p + order) % 7, 0, patterns[p],
                        order == 0, -1);
endtask

// Design review row 23: a partial WriteUnique over dirty data whose other beat arrives in
// error, in both arrival orders and with either beat bad
task t_data_wu_fail_dirty();
  int k = seed % 4;
  bit [63:0] extra = 64'h000f_f000_0000_0000;
  errors_allowed = 1;
  data_regs();
  reset_dut();
  for (int bad = 0; bad < 2; bad++)
    for (int order = 0; order < 2; order++) begin
      dirty_write_round(k, mk(k, 60 + 2 * bad + order, 13), 2 + order, 1 + bad, extra, order == 0,
                        bad);
      regm[k].proto_event(9 + bad, `CHX_PCHAN_DAT, `CHX_DAT_NCB_WR_DATA, `CHX_PERR_ERR);
    end
  reg_expect(k, chx_reg_model::PROTO_ERR_COUNT);
  expect_errors(9, 2);
  expect_errors(10, 2);
endtask

// streaming

// Full-line WriteUniques of the I/O agents, whose data the agents keep back, take the general
// trackers, and write-backs then fill the write-back queue and the copy-back trackers while B is
// held. Both are let go at once, so the WriteUnique data streams in on s_dat while W drains the
// queue. The link is one cycle, so that the s_dat credit loop is shorter than the 8 credits.
task t_data_sdat_stream();
  int k = seed % 4;
  chx_txn t[$];
  line_t x;
  int run = 0, best = 0, w_in_best = 0, w_run = 0, wbq_peak = 0, trk_peak = 0;
  cfg.link_lat = 1;
  cfg.snp_delay_max = 0;
  cfg.ack_delay_max = 0;
  cfg.wr_lat = 4;
  reset_dut();
  for (int a = 0; a < 8; a++)
    for (int i = 0; i < 8; i++) t.push_back(env.cl[a].store(mk(k, 200 + a * 8 + i, 17)));
  foreach (t[i]) wait_txn(t[i]);
  t.delete();

  env.mem[k].hold_b = 1;
  foreach (env.io[a]) begin
    env.io[a].hold_data = 1;
    for (int i = 0; i < 13; i++) begin
      x = mk(k, 400 + a * 16 + i, 17);
      env.chk.full_line[x] = 1;
      t.push_back(env.io[a].write_unique(x, 1, 0));
    end
  end
  cycles(100);
  for (int a = 0; a < 8; a++)
    for (int i = 0; i < 8; i++) t.push_back(env.cl[a].evict(mk(k, 200 + a * 8 + i, 17)));
  for (int c = 0; c < 400 && !env.hung; c++) begin
    cycles(1);
    if (int'(env.obs[k].wbq_count) > wbq_peak) wbq_peak = int'(env.obs[k].wbq_count);
    if (env.mon.trk_count[k] > trk_peak) trk_peak = env.mon.trk_count[k];
  end

  env.mem[k].hold_b = 0;
  foreach (env.io[a]) env.io[a].hold_data = 0;
  for (int c = 0; c < 1000 && !env.hung; c++) begin
    cycles(1);
    if (env.vif[k].s_dat_valid) begin
      run++;
      if (env.vif[k].wvalid && env.vif[k].wready) w_run++;
      if (run > best) begin
        best = run;
        w_in_best = w_run;
      end
    end else begin
      run   = 0;
      w_run = 0;
    end
  end
  foreach (t[i]) wait_txn(t[i]);
  chx_log::info($sformatf(
                "slice %0d: write-back queue peak %0d, trackers peak %0d, longest s_dat run %0d cycles with %0d W beats",
                k,
                wbq_peak,
                trk_peak,
                best,
                w_in_best
                ));
  expect_eq("write-back queue entries in use at most", wbq_peak, `CHX_WBQ_DEPTH);
  if (trk_peak < `CHX_NUM_TRK - 8)
    chx_log::error($sformatf("only %0d trackers in use at the peak", trk_peak));
  if (best < 64)
    chx_log::error($sformatf("longest run of s_dat beats %0d cycles, expected 64", best));
  if (w_in_best < best / 2)
    chx_log::error($sformatf("%0d W beats during the %0d-cycle s_dat run", w_in_best, best));
  drain();
  expect_eq("s_dat credits at the fabric", env.fab.crd_dat[k], `CHX_DAT_DEPTH);
  expect_eq("s_req credits at the fabric", env.fab.crd_req[k], `CHX_REQ_DEPTH);
  expect_eq("s_rsp lane 0 credits at the fabric", env.fab.crd_rsp[k][0], `CHX_RSP_DEPTH);
  expect_eq("s_rsp lane 1 credits at the fabric", env.fab.crd_rsp[k][1], `CHX_RSP_DEPTH);
endtask

// A read-modify-write merge while a burst of write-backs keeps the buffer's read port busy with
// W reads, so the merge takes the read port ahead of them
task t_data_rmw_w_wait();
  int k = seed % 4;
  chx_txn t[$];
  int w_near, snp_beats;
  longint unsigned snp_at;
  line_t x;
  chx_txn wu;
  line_data_t dirty, want;
  cfg.cache_lines = 16;
  cfg.wr_lat = 6;
  reset_dut();
  for (int round = 0; round < 6; round++) begin
    x = mk(k, 80 + round, 19);
    snp_beats = count_dat_in(`CHX_DAT_SNP_RESP_DATA, 0);
    for (int a = 1; a < 8; a++)
    for (int i = 0; i < 8; i++)
    t.push_back(env.cl[a].store(mk(k, 300 + round * 64 + a * 8 + i, 19)));
    foreach (t[i]) wait_txn(t[i]);
    t.delete();
    wait_txn(env.cl[0].store(x));
    dirty = env.cl[0].cache[x].data;

    // requester data first, then the snoop data in the middle of the W burst
    cfg.slow_snp_agent = 0;
    cfg.slow_snp_cycles = 30 + 10 * round;
    wu = env.io[2].write_unique(x, 0, 0);
    wu.wdata[42*8+:8] = 8'($urandom_range(255, 1));
    wu.wdata[49*8+:8] = 8'($urandom_range(255, 1));
    wu.wmask |= 64'h0002_0400_0000_0000;
    for (int a = 1; a < 8; a++)
    for (int i = 0; i < 8; i++)
    t.push_back(env.cl[a].evict(mk(k, 300 + round * 64 + a * 8 + i, 19)));
    wait_beats(0, `CHX_DAT_SNP_RESP_DATA, snp_beats + 1, 600);
    snp_at = chx_log::cycle;
    w_near = 0;
    for (int i = 0; i < 16; i++) begin
      if (env.vif[k].wvalid && env.vif[k].wready) w_near++;
      cycles(1);
    end
    wait_txn(wu);
    cfg.slow_snp_agent = -1;
    foreach (t[i]) wait_txn(t[i]);
    t.delete();
    if (w_near < 8)
      chx_log::error($sformatf(
                     "round %0d: only %0d W beats in the 16 cycles after the snoop data (cycle %0d)",
                     round,
                     w_near,
                     snp_at
                     ));
    cycles(200);
    want = dirty;
    for (int b = 0; b < 64; b++) if (wu.wmask[b]) want[b*8+:8] = wu.wdata[b*8+:8];
    if (env.mem[k].peek(x) != want)
      chx_log::error($sformatf("line %h in memory is not the merged line", x));
  end
endtask

// correctable errors

// A single-bit deposit in the buffer line of a WriteBack waiting for an AWID, in a data bit and
// in a check bit, and one in the W port buffer entry of a beat held behind a low WREADY. Each is
// corrected at the port and logged.
task t_data_ce_w();
  int k = seed % 4;
  line_t busy[$];
  line_data_t data;
  longint unsigned first_beat;
  int row, entry, bit0, beat, word;
  line_t x;
  data_regs();
  reset_dut();
  reg_write(k, chx_reg_model::IRQ_ENABLE, 32'h60);

  for (int round = 0; round < 2; round++) begin
    x = mk(k, 50 + round, 9);
    beat = round;
    word = round == 0 ? 0 : 3;
    busy.delete();
    fill_awids(k, 600 + 20 * round, busy);
    victim_writeback(k, 3 + round, x, data, first_beat);
    cycles(20);
    find_row(k, 1, 1, data[5*64+:64], row);
    bit0 = round == 0 ? 72 * word + $urandom_range(63) : 72 * word + 64 + $urandom_range(7);
    flip_bits(k, "data_db_flip", row, beat, bit0);
    env.mem[k].hold_b = 0;
    cycles(300);
    regm[k].data_event(0, 0, chx_reg_model::DPORT_W, x, beat, word, syndrome_of(bit0));
    expect_data_log(k, 0);
    reg_write(k, chx_reg_model::DCE_LOG, 32'h1);
  end

  // W port buffer: the beat 1 entry waits behind beat 0
  begin
    x = mk(k, 52, 9);
    env.mem[k].hold_w = 1;
    wait_txn(env.cl[5].store(x));
    data = env.cl[5].cache[x].data;
    wait_txn(env.cl[5].evict(x));
    for (int i = 0; i < 300 && !(env.vif[k].wvalid && !env.vif[k].wready); i++) cycles(1);
    cycles(4);
    find_in(k, "data_w_find", 1, data[5*64+:64], entry);
    bit0 = pick_bit(2);
    flip_bits(k, "data_w_flip", entry, 0, bit0);
    env.mem[k].hold_w = 0;
    cycles(200);
    regm[k].data_event(0, 0, chx_reg_model::DPORT_W, x, 1, 2, syndrome_of(bit0));
    expect_data_log(k, 0);
  end
endtask

// Reads whose R beats wait in the read-data FIFO: eight CompData beats take every m_dat credit
// the agents hold, and the agents keep the credits until released. Returns the read of x.
task fifo_victim(int k, line_t x, output chx_txn t, output int slot);
  chx_txn fill[$];
  env.fab.mdat_hold = 1;
  for (int i = 0; i < 4; i++) fill.push_back(env.cl[4+i].load(mk(k, 700 + i, 3)));
  cycles(cfg.rd_lat + 60);
  t = env.cl[1].load(x);
  cycles(cfg.rd_lat + 60);
  if (t.beats != 0) chx_log::error("CompData of the victim read left while m_dat had no credit");
  find_in(k, "data_fifo_find", 1, word_of(env.mem[k].peek(x), 5), slot);
endtask

// A single-bit deposit in a read-data FIFO slot, corrected on m_dat and logged
task t_data_ce_mdat();
  int k = seed % 4;
  line_t x = mk(k, 720, 5);
  chx_txn t;
  int slot, bit0;
  data_regs();
  reset_dut();
  reg_write(k, chx_reg_model::IRQ_ENABLE, 32'h60);
  fifo_victim(k, x, t, slot);
  bit0 = pick_bit(1);
  flip_bits(k, "data_fifo_flip", slot, 0, bit0);
  env.fab.mdat_hold = 0;
  wait_txn(t);
  expect_eq("read status after a corrected FIFO word", t.err, `CHX_ERR_OK);
  expect_eq("CompData beat 1 word 1", t.data[5*64+:64], word_of(env.mem[k].peek(x), 5));
  regm[k].data_event(0, 0, chx_reg_model::DPORT_MDAT, x, 1, 1, syndrome_of(bit0));
  expect_data_log(k, 0);
endtask

// A double-bit deposit in a FIFO slot turns only that CompData beat into FAULT. The read fails,
// the line stays I at the requester, the CompAck is still sent, and the slice carries on.
task t_data_ue_mdat();
  int k = seed % 4;
  line_t x = mk(k, 724, 5);
  chx_txn t, again;
  int slot, bit0, bit1;
  errors_allowed = 1;
  data_regs();
  reset_dut();
  reg_write(k, chx_reg_model::IRQ_ENABLE, 32'h60);
  fifo_victim(k, x, t, slot);
  bit0 = pick_bit(3);
  bit1 = pick_bit(3, bit0);
  if (env.sb != null) env.sb.expect_data_faults(k, 1);
  flip_bits(k, "data_fifo_flip", slot, 0, bit0, bit1);
  env.fab.mdat_hold = 0;
  wait_txn(t);
  expect_eq("read status after an uncorrectable FIFO word", t.err, `CHX_ERR_FAULT);
  expect_state(1, x, `CHX_ST_I);
  regm[k].data_event(1, 0, chx_reg_model::DPORT_MDAT, x, 1, 3, syndrome_of(bit0, bit1));
  expect_data_log(k, 1);
  if (env.vif[k].fault) chx_log::error("fault line raised by an uncorrectable FIFO word");

  // the slice carries on, and memory still has the line
  again = env.cl[2].load(x);
  wait_txn(again);
  expect_eq("read of the line after the failed read", again.err, `CHX_ERR_OK);
  expect_eq("counter read after the failed read", counter_of(again.data), counter_of(
            env.mem[k].peek(x)));
  expect_errors(1, 1);
endtask

// fatal data faults

// A double-bit deposit on a WriteBack's dirty line in the buffer: the W beat leaves with WSTRB
// zero and the slice enters the safe state
task t_data_ue_w();
  int k = seed % 4;
  line_t busy[$];
  line_t x = mk(k, 54, 9);
  line_data_t data, old;
  longint unsigned first_beat, c;
  int row, bit0, bit1;
  allow_faults();
  data_regs();
  fault_reset();
  fill_awids(k, 600, busy);
  old = env.mem[k].peek(x);
  victim_writeback(k, 3, x, data, first_beat);
  cycles(20);
  find_row(k, 1, 1, data[5*64+:64], row);
  bit0 = pick_bit(2);
  bit1 = pick_bit(2, bit0);
  flip_bits(k, "data_db_flip", row, 0, bit0, bit1);
  env.mem[k].hold_b = 0;
  wait_fault(k, 800, c);
  if (c == 0) return;
  safe_state_watch(k, c);
  expect_fatal_cause(k, 6'b010000);
  regm[k].data_event(1, 0, chx_reg_model::DPORT_W, x, 0, 2, syndrome_of(bit0, bit1));
  expect_data_log(k, 1);
  expect_no_foreign(k, x, old, data);
endtask

// A double-bit deposit met by a merge, in both arrival orders: the merge never writes the word,
// and the slice enters the safe state
task t_data_ue_merge();
  int k = seed % 4;
  line_t x;
  chx_txn wu;
  line_data_t dirty, old;
  longint unsigned c;
  int row, bit0, bit1, sent;
  allow_faults();
  data_regs();
  for (int order = 0; order < 2; order++) begin
    x = mk(k, 90 + order, 21);
    fault_reset();
    wait_txn(env.cl[2].store(x));
    dirty = env.cl[2].cache[x].data;
    old   = env.mem[k].peek(x);
    if (order == 0) begin
      cfg.slow_snp_agent  = 2;
      cfg.slow_snp_cycles = 80;
    end else env.io[0].hold_data = 1;
    sent = order == 0 ? count_dat_in(`CHX_DAT_NCB_WR_DATA, 8) :
        count_dat_in(`CHX_DAT_SNP_RESP_DATA, 2);
    wu = env.io[0].write_unique(x, 0, 0);
    wu.wdata[40*8+:32] = $urandom() | 32'h0101_0101;
    wu.wmask |= 64'h0000_0f00_0000_0000;
    if (order == 0) wait_beats(8, `CHX_DAT_NCB_WR_DATA, sent + 2);
    else wait_beats(2, `CHX_DAT_SNP_RESP_DATA, sent + 2);
    cycles(20);
    // the stored word that the second arrival merges into
    if (order == 0) find_row(k, 1, 1, wu.wdata[5*64+:64], row, 8'h0f);
    else find_row(k, 1, 1, dirty[5*64+:64], row);
    bit0 = pick_bit(1);
    bit1 = pick_bit(1, bit0);
    flip_bits(k, "data_db_flip", row, 1, bit0, bit1);
    if (order == 1) env.io[0].hold_data = 0;
    wait_fault(k, 400, c);
    cfg.slow_snp_agent = -1;
    if (c == 0) continue;
    safe_state_watch(k, c);
    expect_fatal_cause(k, 6'b010000);
    regm[k].data_event(1, 0, chx_reg_model::DPORT_MERGE, x, 1, 1, syndrome_of(bit0, bit1));
    expect_data_log(k, 1);
    expect_no_foreign(k, x, old, dirty);
  end
endtask

// Row-address faults of the buffer, each from reset with a WriteBack waiting for an AWID. Round 0
// forces a row mask on every macro of both banks while the line is read, round 1 on one macro of
// bank 0 only. Either way the stored row index names the other row, so the read is a mismatch.
// Round 2 forces the write row address for one cycle on a quiet slice.
task t_data_addr_row();
  int k = seed % 4;
  line_t busy[$];
  line_t x;
  line_data_t data, old;
  longint unsigned first_beat, c, applied;
  int row, column, word;
  // lowest word with a bit in each macro column
  int first_word[6] = '{0, 0, 1, 2, 2, 3};
  allow_faults();
  data_regs();
  for (int round = 0; round < 3; round++) begin
    x = mk(k, 56 + round, 9);
    busy.delete();
    fault_reset();
    line_row[k].delete();

    if (round == 2) begin
      cycles(100);
      run_hook(k, "data_wr_line", 0, 32'h1);
      applied = chx_hook::applied;
      wait_fault(k, 10, c);
      if (c == 0) continue;
      if (c != applied && c != applied + 1)
        chx_log::error($sformatf("write row address forced in %0d, fatal in %0d", applied, c));
      safe_state_watch(k, c);
      expect_fatal_cause(k, 6'b100000);
      reg_expect(k, chx_reg_model::DUE_LOG);
      continue;
    end

    fill_awids(k, 600 + 20 * round, busy);
    old = env.mem[k].peek(x);
    victim_writeback(k, 3, x, data, first_beat);
    cycles(20);
    row = row_of(k, x);
    column = round == 0 ? -1 : $urandom_range(5);
    word = round == 0 ? 0 : first_word[column];
    chx_hook::bank = round == 0 ? -1 : 0;
    chx_hook::column = column;
    run_hook(k, "data_db_row_force", 0, 32'(1 << $urandom_range(`CHX_DBL_W - 1)));
    env.mem[k].hold_b = 0;
    wait_fault(k, 800, c);
    run_hook(k, "data_db_row_release");
    chx_hook::column = -1;
    chx_hook::bank   = 0;
    if (c == 0) continue;
    safe_state_watch(k, c);
    expect_fatal_cause(k, 6'b100000);
    // the syndrome depends on what the other row holds
    regm[k].data_event(1, 1, chx_reg_model::DPORT_W, x, 0, word, 0);
    expect_data_log(k, 1, 32'h00ff);
    expect_no_foreign(k, x, old, data);
  end
endtask

// The generation of the write pipeline's fold forced one step away while a WriteBack's beats are
// written, so the line looks like its previous use. The syndrome is the column of F[8].
task t_data_gen_stale();
  int k = seed % 4;
  line_t busy[$];
  line_t x = mk(k, 58, 9);
  line_data_t data, old;
  longint unsigned c;
  bit [1:0] gen;
  chx_txn t;
  allow_faults();
  data_regs();
  fault_reset();
  fill_awids(k, 600, busy);
  old = env.mem[k].peek(x);
  wait_txn(env.cl[3].store(x));
  data = env.cl[3].cache[x].data;
  t = env.cl[3].evict(x);
  for (int i = 0; i < 600 && !(env.obs[k].dbw_valid && env.obs[k].dbw_addr == x); i++) cycles(1);
  if (!env.obs[k].dbw_valid) chx_log::error($sformatf("no buffer write command for line %h", x));
  gen = env.obs[k].dbw_gen;
  run_hook(k, "data_wr_gen", 10, 32'(gen ^ 2'b01));
  wait_txn(t);
  cycles(10);
  env.mem[k].hold_b = 0;
  wait_fault(k, 800, c);
  if (c == 0) return;
  safe_state_watch(k, c);
  expect_fatal_cause(k, 6'b100000);
  // every word of beat 0 fails, and the lowest is reported
  regm[k].data_event(1, 1, chx_reg_model::DPORT_W, x, 0, 0, FOLD_GEN0_COLUMN);
  expect_data_log(k, 1);
  expect_no_foreign(k, x, old, data);
endtask

// The copy of the FIFO push pointer forced for one cycle under read-heavy traffic
task t_data_fifo_ptr();
  int k = seed % 4;
  longint unsigned c, applied;
  allow_faults();
  data_regs();
  fault_reset();
  safe_traffic();
  gen.load_w = 80;
  gen.store_w = 10;
  gen.evict_w = 10;
  gen.stop = 0;
  cycles(400 + $urandom_range(400));
  run_hook(k, "data_fifo_ptr");
  applied = chx_hook::applied;
  wait_fault(k, 4, c);
  if (c == 0) return;
  if (c != applied)
    chx_log::error($sformatf("FIFO pointer copy forced in %0d, fatal in %0d", applied, c));
  safe_state_watch(k, c);
  expect_fatal_cause(k, 6'b100000);
  reg_expect(k, chx_reg_model::DUE_LOG);
  gen.stop = 1;
endtask

// read queue and safe state

// Design review row 24: every cluster holds its CompAcks until the read queue is full, while
// hits and misses keep arriving. The scoreboard judges every first snoop and AR against the
// fixed latency.
task t_data_rdq_ack_held();
  int k = seed % 4;
  chx_txn reads[$];
  int peak = 0;
  cfg.cache_lines = 16;
  reset_dut();
  for (int i = 0; i < 16; i++) wait_txn(env.cl[i%8].store(mk(k, 500 + i, 4)));
  hold_cluster_acks(1);
  for (int i = 0; i < 72; i++) begin
    reads.push_back(env.cl[(i+3)%8].load(mk(k, 520 + i, 4)));
    if (i % 4 == 0) reads.push_back(env.cl[(i+1)%8].load(mk(k, 500 + (i / 4) % 16, 4)));
    cycles(3);
    if (int'(env.obs[k].rdq_count) > peak) peak = int'(env.obs[k].rdq_count);
  end
  for (int c = 0; c < 800 && !env.hung; c++) begin
    if (int'(env.obs[k].rdq_count) > peak) peak = int'(env.obs[k].rdq_count);
    cycles(1);
  end
  expect_eq("read-queue entries in use at most", peak, `CHX_RDQ_DEPTH);
  hold_cluster_acks(0);
  foreach (reads[i]) wait_txn(reads[i]);
  if (env.mon.measured == 0 || env.mon.on_time != env.mon.measured)
    chx_log::error(
        $sformatf(
        "%0d of %0d passes with a first snoop or AR on time", env.mon.on_time, env.mon.measured));
endtask

// Design review row 25: a divergence placed in the compare cycle of each beat of a CompData
// from the read queue. The comparator test on the quiet m_snp group places it. One round
// measures how long the arm takes to fence, another where CompData lands after the AR.
task t_data_cut_compdata();
  int k = seed % 4;
  int arm_lead = -1, ar_to_beat[2] = '{-1, -1}, beats_before;
  longint unsigned c, a, s, target;
  chx_txn t;
  allow_faults();
  data_regs();
  cfg.lat_jitter = 0;
  cfg.rd_lat = 120;

  // AR to CompData beat 0, from a plain miss
  fault_reset();
  t = env.cl[0].load(mk(k, 400, 8));
  a = 0;
  while (!t.done && !env.hung) begin
    if (a == 0 && env.vif[k].arvalid && env.vif[k].arready) a = chx_log::cycle;
    if (env.vif[k].m_dat_valid && ar_to_beat[env.vif[k].m_dat_flit[`CHX_DAT_BEAT]] < 0)
      ar_to_beat[env.vif[k].m_dat_flit[`CHX_DAT_BEAT]] = int'(chx_log::cycle - a);
    cycles(1);
  end

  // arm to divergence
  reg_write(k, chx_reg_model::INJ_CMP, {27'h0, 1'b1, 4'(CMP_GROUP_SNP)});
  cycles(1);
  s = chx_log::cycle;
  reg_write(k, chx_reg_model::INJ_ARM, 32'h2);
  wait_divergence(k, 100, c);
  if (c == 0 || a == 0 || ar_to_beat[0] < 0 || ar_to_beat[1] < 0) begin
    chx_log::error("calibration of the divergence placement failed");
    return;
  end
  arm_lead = int'(c - s);
  chx_log::info($sformatf(
                "slice %0d: arm to divergence %0d cycles, AR to CompData beats %0d and %0d cycles",
                k,
                arm_lead,
                ar_to_beat[0],
                ar_to_beat[1]
                ));
  regm[k].inj_event(1);
  safe_state_watch(k, c);
  expect_fatal_cause(k, 6'b000001);

  for (int beat = 0; beat < 2; beat++) begin
    beats_before = 0;
    fault_reset();
    reg_write(k, chx_reg_model::INJ_CMP, {27'h0, 1'b1, 4'(CMP_GROUP_SNP)});
    t = env.cl[1].load(mk(k, 402 + beat, 8));
    a = 0;
    while (a == 0 && !env.hung) begin
      if (env.vif[k].arvalid && env.vif[k].arready) a = chx_log::cycle;
      cycles(1);
    end
    // a port flit was compared in the cycle before
    target = a + ar_to_beat[beat] - 1;
    while (chx_log::cycle + arm_lead < target) cycles(1);
    reg_write(k, chx_reg_model::INJ_ARM, 32'h2);
    wait_divergence(k, 100, c);
    if (c != target)
      chx_log::error($sformatf("divergence in %0d, CompData beat %0d due in %0d", c, beat, target));
    foreach (env.fab.port_log[i])
    if (env.fab.port_log[i].chan == CH_MDAT && env.fab.port_log[i].slice == k &&
        env.fab.port_log[i].cycle >= reset_at && env.fab.port_log[i].cycle <= c)
      beats_before++;
    expect_eq($sformatf("CompData beats before a divergence at beat %0d", beat), beats_before,
              beat);
    regm[k].inj_event(1);
    cut_finished = 0;
    safe_state_watch(k, c);
    expect_fatal_cause(k, 6'b000001);
    expect_eq("cut CompData finished by the fault manager", cut_finished, beat);
    if (!t.done || t.err != `CHX_ERR_FAULT)
      chx_log::error(
          $sformatf(
          "read cut at CompData beat %0d ended %s", beat, t.done ? "without FAULT" : "never"));
    expect_state(1, t.line, `CHX_ST_I);
  end
endtask

// A divergence while write-backs wait in the buffer for AWIDs and R beats wait in the read-data
// FIFO for m_dat credits
task t_data_divergence_buffers();
  int k = seed % 4;
  line_t busy[$];
  chx_txn t[$];
  longint unsigned c;
  allow_faults();
  data_regs();
  fault_reset();
  fill_awids(k, 600, busy);
  for (int a = 0; a < 8; a++) wait_txn(env.cl[a].store(mk(k, 100 + a, 23)));
  for (int a = 0; a < 8; a++) t.push_back(env.cl[a].evict(mk(k, 100 + a, 23)));
  env.fab.mdat_hold = 1;
  for (int i = 0; i < 10; i++) t.push_back(env.cl[i%8].load(mk(k, 120 + i, 23)));
  cycles(cfg.rd_lat + 100);
  if (int'(env.obs[k].wbq_count) < 8)
    chx_log::error($sformatf("only %0d writes wait in the write-back queue", env.obs[k].wbq_count));
  if (env.vif[k].rready) chx_log::error("RREADY high with the read-data FIFO expected full");

  arm_cmp(k, CMP_GROUP_SNP, 1);
  wait_divergence(k, 100, c);
  if (c == 0) return;
  regm[k].inj_event(1);
  fork
    begin
      repeat (4) @(posedge env.vif[k].clk);
      env.fab.mdat_hold = 0;
      env.mem[k].hold_b = 0;
    end
  join_none
  safe_state_watch(k, c);
  expect_fatal_cause(k, 6'b000001);
  foreach (t[i])
    if (!t[i].done)
      chx_log::error($sformatf("agent %0d %s never ended", t[i].agent, req_name(t[i].op)));
endtask

// APB array test of the spare line, one and two bits, with traffic around it. Nothing reaches
// a port and no fatal cause is raised.
task t_data_array_test();
  int k = seed % 4;
  bit [31:0] status;
  bit two;
  int beat, word, bit0, bit1;
  data_regs();
  reset_dut();
  reg_write(k, chx_reg_model::IRQ_ENABLE, 32'h60);
  gen.make_pool(32, 4, 0);
  gen.issue_pct = 10;
  for (int round = 0; round < 6; round++) begin
    two  = round >= 3;
    beat = round % 2;
    word = $urandom_range(3);
    bit0 = round == 1 ? 72 * word + 64 + $urandom_range(7) : pick_bit(word);
    bit1 = two ? pick_bit(word, bit0) : 0;
    cycles(50 + $urandom_range(100));
    reg_write(k, chx_reg_model::INJ_DATA, {11'h0, 1'(beat), 1'b0, 9'(bit1), 9'(bit0), two});
    reg_write(k, chx_reg_model::INJ_ARM, 32'h8);
    status = 0;
    for (int i = 0; i < 50 && !status[chx_reg_model::ST_DATA_FIRED]; i++)
    apb.read_reg(k, chx_reg_model::STATUS, status);
    if (!status[chx_reg_model::ST_DATA_FIRED])
      chx_log::error($sformatf("round %0d: DATA_FIRED never set", round));
    regm[k].data_test_done();
    regm[k].data_event(two, 0, chx_reg_model::DPORT_ARRAY, '0, beat, word, syndrome_of(
                       bit0, two ? bit1 : -1));
    reg_expect(k, chx_reg_model::STATUS, 32'h1000);
    expect_data_log(k, two);
    reg_write(k, two ? chx_reg_model::DUE_LOG : chx_reg_model::DCE_LOG, 32'h1);
  end
  reg_expect(k, chx_reg_model::FAULT_CAUSE);
  gen.stop = 1;
endtask

// Reset with every buffer row, FIFO slot and W port buffer entry holding random bits, then
// traffic: no false divergence, no fault and no unknown output
task t_reset_x_macros();
  int waited = 0;
  cycles(4);
  env.rst_count = 40;
  cycles(2);
  for (int k = 0; k < 4; k++) begin
    run_hook(k, "data_db_fill");
    run_hook(k, "data_fifo_fill");
    run_hook(k, "data_w_fill");
  end
  while (env.rst_count > 0 || !env.running) cycles(1);
  while (!ports_open() && waited < 8000) begin
    cycles(1);
    waited++;
  end
  gen.make_pool(48, 4, 4);
  gen.issue_pct = 25;
  for (int c = 0; c < 4000 && !env.hung; c++) begin
    cycles(1);
    for (int k = 0; k < 4; k++) begin
      if (env.obs[k].divergence)
        once($sformatf("slice %0d divergence after reset from random macros", k));
      if ($isunknown(
              {
                env.vif[k].m_snp_valid,
                env.vif[k].m_rsp_valid,
                env.vif[k].m_dat_valid,
                env.vif[k].arvalid,
                env.vif[k].awvalid,
                env.vif[k].wvalid,
                env.vif[k].rready,
                env.vif[k].bready,
                env.vif[k].s_req_crd,
                env.vif[k].s_rsp_crd,
                env.vif[k].s_dat_crd,
                env.vif[k].fault,
                env.vif[k].irq,
                env.vif[k].m_dat_flit,
                env.vif[k].wdata,
                env.vif[k].wstrb
              }
          ))
        once($sformatf("slice %0d unknown output in cycle %0d", k, chx_log::cycle));
    end
  end
endtask
