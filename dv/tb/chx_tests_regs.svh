// Register window tests against the register model

task t_regs(string test);
  foreach (regm[k]) if (regm[k] == null) regm[k] = new(k);
  case (test)
    "regs_reset_values":            t_regs_reset_values();
    "regs_write_strobe":            t_regs_write_strobe();
    "regs_pslverr":                 t_regs_pslverr();
    "regs_logs_counters":           t_regs_logs_counters();
    "regs_irq":                     t_regs_irq();
    "regs_counter_saturation":      t_regs_counter_saturation();
    "regs_cfg_parity":              t_regs_cfg_parity();
    "regs_first_cycle_after_reset": t_regs_first_cycle_after_reset();
    default:                        chx_log::error($sformatf("unknown register test %s", test));
  endcase
endtask

// Quarantine state is not modelled, so it is compared only right after reset
task regs_check_all(int k, bit with_quarantine = 0);
  foreach (chx_reg_model::desc[o])
    if (o == chx_reg_model::STATUS && !with_quarantine) reg_expect(k, o, 32'hffffff8f);
    else if (o < chx_reg_model::QUAR_ENTRY0 || with_quarantine) reg_expect(k, o);
endtask

task t_regs_reset_values();
  int gaps[$];
  fault_reset();
  for (int k = 0; k < 4; k++) begin
    regs_check_all(k, 1);
    if (env.vif[k].irq || env.vif[k].fault)
      chx_log::error($sformatf("slice %0d irq or fault after reset", k));
  end
endtask

// Random data with random strobes and address bits 1:0 on every stored register
task t_regs_write_strobe();
  fault_reset();
  for (int k = 0; k < 4; k++) begin
    foreach (chx_reg_model::desc[o]) begin
      reg_access_t acc = chx_reg_model::desc[o].access;
      if (o == chx_reg_model::INJ_ARM) continue;
      for (int n = 0; n < 4; n++) begin
        bit [31:0] data = $urandom;
        bit [ 3:0] strb = 4'($urandom);
        // W1C and WC registers are only cleared here, and no interrupt is enabled
        if (o == chx_reg_model::IRQ_ENABLE) data = 0;
        reg_write(k, o | $urandom_range(3), data, strb);
        reg_expect(k, o | $urandom_range(3));
      end
    end
    // an INJ_ARM write without PSTRB[0] arms nothing
    reg_write(k, chx_reg_model::INJ_ARM, 32'h7, 4'he);
    reg_expect(k, chx_reg_model::INJ_ARM);
    regs_check_all(k);
    cycles(20);
    if (env.vif[k].fault || env.vif[k].irq)
      chx_log::error($sformatf("slice %0d fault or irq after register writes", k));
  end
  // traffic with the written configuration
  gen.make_pool(32, 2, 0);
  gen.issue_pct = 20;
  cycles(1000);
endtask

task t_regs_pslverr();
  int gaps[$];
  chx_reg_model::unmapped_offsets(gaps);
  fault_reset();
  for (int k = 0; k < 4; k++) begin
    foreach (gaps[i]) begin
      bit [31:0] value;
      bit err;
      apb.transfer(1, chx_apb_driver::addr_of(k, gaps[i]), 32'hffffffff, value, err);
      if (!err)
        chx_log::error($sformatf("slice %0d write to unmapped offset %h without PSLVERR", k, gaps[i]
                       ));
      apb.transfer(0, chx_apb_driver::addr_of(k, gaps[i] | 2), 0, value, err);
      if (!err)
        chx_log::error($sformatf("slice %0d read of unmapped offset %h without PSLVERR", k, gaps[i]
                       ));
      if (value != 0)
        chx_log::error($sformatf("slice %0d unmapped offset %h reads %h", k, gaps[i], value));
    end
    regs_check_all(k);
  end
endtask

// Model the events that the memory model reported since the last call
function void axi_events(int k, ref int taken);
  while (taken < env.mem[k].err_sent.size()) begin
    axi_err_t e = env.mem[k].err_sent[taken];
    regm[k].axi_event(e.write, e.id, e.resp);
    taken++;
  end
endfunction

function void send_unmatched(int k, int agent, bit [7:0] txnid);
  rsp_flit_t r = '{opcode: `CHX_RSP_COMP_ACK, agent: 4'(agent), txnid: txnid, default: 0};
  env.fab.send_rsp(k, r);
endfunction

// AXI and protocol error logs with overflow and clear, counters, write-to-clear, RetryAck count
task t_regs_logs_counters();
  int k = seed % 4;
  int taken = 0;
  chx_txn t;
  bit [31:0] retries;
  // the scoreboard counts the unmatched flits sent here as mismatches
  data_check = 0;
  errors_allowed = 1;
  if (env.sb != null) env.sb.allow_fault_completions(1);
  fault_reset();

  // two failed reads: the second overwrites the log and sets OVERFLOW
  env.mem[k].slverr_line[mk(k, 21, 5)] = 1;
  env.mem[k].decerr_line[mk(k, 22, 5)] = 1;
  t = env.cl[1].load(mk(k, 21, 5));
  wait_txn(t);
  cycles(10);
  axi_events(k, taken);
  reg_expect(k, chx_reg_model::AXI_LOG);
  reg_expect(k, chx_reg_model::AXI_ERR_COUNT);
  t = env.cl[2].load(mk(k, 22, 5));
  wait_txn(t);
  cycles(10);
  axi_events(k, taken);
  reg_expect(k, chx_reg_model::AXI_LOG);
  reg_expect(k, chx_reg_model::AXI_ERR_COUNT);

  // clearing VALID takes OVERFLOW and keeps the fields
  reg_write(k, chx_reg_model::AXI_LOG, 32'h1);
  reg_expect(k, chx_reg_model::AXI_LOG);

  // a failed write is logged with its BID
  env.mem[k].bresp_line[mk(k, 23, 5)] = `CHX_AXI_SLVERR;
  t = env.io[0].write_unique(mk(k, 23, 5), 0, 0);
  wait_txn(t);
  cycles(200);
  axi_events(k, taken);
  reg_expect(k, chx_reg_model::AXI_LOG);
  reg_expect(k, chx_reg_model::AXI_ERR_COUNT);
  reg_write(k, chx_reg_model::AXI_ERR_COUNT, 32'h0, 4'h2);
  reg_expect(k, chx_reg_model::AXI_ERR_COUNT);

  // unmatched CompAcks on s_rsp lane 0
  send_unmatched(k, 3, 8'd200);
  cycles(20);
  regm[k].proto_event(3, `CHX_PCHAN_RSP0, `CHX_RSP_COMP_ACK, `CHX_PERR_UNMATCHED);
  reg_expect(k, chx_reg_model::PROTO_LOG);
  reg_expect(k, chx_reg_model::PROTO_ERR_COUNT);
  send_unmatched(k, 5, 8'd201);
  cycles(20);
  regm[k].proto_event(5, `CHX_PCHAN_RSP0, `CHX_RSP_COMP_ACK, `CHX_PERR_UNMATCHED);
  reg_expect(k, chx_reg_model::PROTO_LOG);
  reg_expect(k, chx_reg_model::PROTO_ERR_COUNT);
  reg_write(k, chx_reg_model::PROTO_LOG, 32'h1, 4'h1);
  reg_expect(k, chx_reg_model::PROTO_LOG);
  reg_write(k, chx_reg_model::PROTO_ERR_COUNT, 32'hffffffff, 4'h8);
  reg_expect(k, chx_reg_model::PROTO_ERR_COUNT);

  // RetryAcks counted on slice 0, against the port record
  if (k != 0) reg_expect(0, chx_reg_model::RETRY_COUNT);
  begin
    chx_txn held[$], probe;
    hold_general(160, 6, held);
    probe = env.cl[1].load(mk(0, 190, 6));
    cycles(100);
    env.cl[0].hold_snoops = 0;
    foreach (held[i]) wait_txn(held[i], 3000);
    wait_txn(probe, 3000);
    for (int n = 0; n < count_mrsp(`CHX_RSP_RETRY_ACK); n++) regm[0].retry_event();
    chx_log::info($sformatf("%0d RetryAcks at the port", count_mrsp(`CHX_RSP_RETRY_ACK)));
    if (count_mrsp(`CHX_RSP_RETRY_ACK) == 0) chx_log::error("no RetryAck in the retry part");
    reg_expect(0, chx_reg_model::RETRY_COUNT);
    reg_write(0, chx_reg_model::RETRY_COUNT, 32'h0, 4'h1);
    reg_expect(0, chx_reg_model::RETRY_COUNT);
  end
  regs_check_all(k);
endtask

// irq follows IRQ_STATUS and IRQ_ENABLE for every recoverable source
task irq_source(int k, int src, bit enabled);
  chx_txn t;
  int taken = env.mem[k].err_sent.size();
  int tag = 40 + src * 2 + enabled;
  reg_write(k, chx_reg_model::IRQ_ENABLE, enabled ? 32'(1 << src) : 32'h0);
  case (src)
    chx_reg_model::IRQ_CE: begin
      arm_array(k, 70 + tag, 3, 36, 0, 0, `CHX_INJ_ARRAY_READ);
      t = env.cl[1].load(mk(k, 70 + tag, tag));
      wait_txn(t);
      regm[k].inj_event(0);
      regm[k].ecc_event(0, 70 + tag, 3, 2, 0);
    end
    chx_reg_model::IRQ_UE: begin
      arm_array(k, 70 + tag, 3, 36, 37, 1, `CHX_INJ_ARRAY_READ);
      t = env.cl[1].load(mk(k, 70 + tag, tag));
      wait_txn(t);
      regm[k].inj_event(0);
      regm[k].ecc_event(1, 70 + tag, 3, 6, 0);
    end
    chx_reg_model::IRQ_AXI: begin
      env.mem[k].slverr_line[mk(k, 70+tag, tag)] = 1;
      t = env.cl[1].load(mk(k, 70 + tag, tag));
      wait_txn(t);
      cycles(5);
      axi_events(k, taken);
    end
    chx_reg_model::IRQ_PROTO: begin
      send_unmatched(k, 2, 8'd210);
      regm[k].proto_event(2, `CHX_PCHAN_RSP0, `CHX_RSP_COMP_ACK, `CHX_PERR_UNMATCHED);
    end
    default: begin
      arm_cmp(k, 9, 0);
      regm[k].inj_event(1);
      regm[k].inj_event(3);
    end
  endcase
  for (int i = 0; i < 60; i++) begin
    cycles(1);
    if (!enabled && env.vif[k].irq)
      chx_log::error($sformatf("slice %0d irq with source %0d disabled", k, src));
  end
  reg_expect(k, chx_reg_model::IRQ_STATUS, 32'(1 << src));
  if (env.vif[k].irq != enabled)
    chx_log::error(
        $sformatf("slice %0d irq %0d for source %0d, enable %0d", k, env.vif[k].irq, src, enabled));
  reg_write(k, chx_reg_model::IRQ_STATUS, 32'h1f);
  cycles(2);
  if (env.vif[k].irq)
    chx_log::error($sformatf("slice %0d irq high after IRQ_STATUS was cleared", k));
  reg_expect(k, chx_reg_model::IRQ_STATUS);
endtask

task t_regs_irq();
  int k = seed % 4;
  data_check = 0;
  errors_allowed = 1;
  if (env.sb != null) env.sb.allow_fault_completions(1);
  fault_reset();
  for (int src = 0; src < 5; src++) begin
    irq_source(k, src, 1);
    irq_source(k, src, 0);
  end
  // enabling a pending source raises irq
  send_unmatched(k, 4, 8'd220);
  regm[k].proto_event(4, `CHX_PCHAN_RSP0, `CHX_RSP_COMP_ACK, `CHX_PERR_UNMATCHED);
  cycles(30);
  if (env.vif[k].irq) chx_log::error("irq with every source disabled");
  reg_write(k, chx_reg_model::IRQ_ENABLE, 32'h8);
  cycles(2);
  if (!env.vif[k].irq) chx_log::error("no irq after enabling a pending source");
  reg_write(k, chx_reg_model::IRQ_STATUS, 32'h8);
  cycles(2);
  if (env.vif[k].irq) chx_log::error("irq after clearing the pending source");
  regs_check_all(k);
  if (env.vif[k].fault) chx_log::error("fault line after recoverable events");
endtask

// A write whose setup phase is the first cycle after a reset in mid-traffic, and a request in
// the cycle after the first s_req credit
task t_regs_first_cycle_after_reset();
  bit [31:0] value;
  chx_txn t;
  int k = seed % 4;
  fault_reset();
  gen.make_pool(32, 2, 0);
  gen.issue_pct = 25;
  cycles(800);
  reset_first_access(k, 1, chx_reg_model::IRQ_ENABLE, 32'h15, 2, mk(k, 11, 12), value, t);
  reg_expect(k, chx_reg_model::IRQ_ENABLE);
  regs_check_all(k);
  cycles(1000);
endtask

// Every configuration hook on a quiet slice: the stored bit flips, the slice is fenced with
// cause 2 in the cycle of the deposit, and a fresh write of the register does not clear it
typedef struct {
  string name;
  int    offset;
  int    lsb;
  int    width;    // 0 for a parity bit, which no read shows
} cfg_hook_t;

task t_regs_cfg_parity();
  cfg_hook_t hooks[$] = '{
      '{"scrub_en_reg", chx_reg_model::CTRL, 0, 1},
      '{"scrub_interval_reg", chx_reg_model::SCRUB_INTERVAL, 0, 16},
      '{"irq_enable_reg", chx_reg_model::IRQ_ENABLE, 0, 5},
      '{"inj_array_set_reg", chx_reg_model::INJ_ARRAY_SET, 0, 10},
      '{"inj_array_target_reg", chx_reg_model::INJ_ARRAY, 0, 2},
      '{"inj_array_double_reg", chx_reg_model::INJ_ARRAY, 2, 1},
      '{"inj_array_way_reg", chx_reg_model::INJ_ARRAY, 4, 4},
      '{"inj_array_bit0_reg", chx_reg_model::INJ_ARRAY, 8, 6},
      '{"inj_array_bit1_reg", chx_reg_model::INJ_ARRAY, 16, 6},
      '{"inj_cmp_group_reg", chx_reg_model::INJ_CMP, 0, 4},
      '{"inj_cmp_fence_reg", chx_reg_model::INJ_CMP, 4, 1},
      '{"inj_pipe_bit_reg", chx_reg_model::INJ_PIPE, 0, 10},
      '{"inj_pipe_trigger_reg", chx_reg_model::INJ_PIPE, 12, 2},
      '{"inj_pipe_shadow_reg", chx_reg_model::INJ_PIPE, 15, 1},
      '{"inj_pipe_count_reg", chx_reg_model::INJ_PIPE, 16, 16},
      '{"scrub_en_par_reg", chx_reg_model::CTRL, 0, 0},
      '{"scrub_interval_par_reg", chx_reg_model::SCRUB_INTERVAL, 0, 0},
      '{"irq_enable_par_reg", chx_reg_model::IRQ_ENABLE, 0, 0},
      '{"inj_array_set_par_reg", chx_reg_model::INJ_ARRAY_SET, 0, 0},
      '{"inj_array_par_reg", chx_reg_model::INJ_ARRAY, 0, 0},
      '{"inj_cmp_par_reg", chx_reg_model::INJ_CMP, 0, 0},
      '{"inj_pipe_par_reg", chx_reg_model::INJ_PIPE, 0, 0},
      '{"inj_arm_reg", chx_reg_model::INJ_ARM, 0, 0},
      '{"inj_arm_par_reg", chx_reg_model::INJ_ARM, 0, 0}
  };
  int k = seed % 4;
  allow_faults();
`ifndef CHX_NO_LINE_DATA
  hooks.push_back('{"inj_data_double_reg", chx_reg_model::INJ_DATA, 0, 1});
  hooks.push_back('{"inj_data_bit0_reg", chx_reg_model::INJ_DATA, 1, 9});
  hooks.push_back('{"inj_data_bit1_reg", chx_reg_model::INJ_DATA, 10, 9});
  hooks.push_back('{"inj_data_beat_reg", chx_reg_model::INJ_DATA, 20, 1});
  hooks.push_back('{"inj_data_par_reg", chx_reg_model::INJ_DATA, 0, 0});
`endif
  foreach (hooks[i]) begin
    cfg_hook_t h = hooks[i];
    longint unsigned c;
    bit [31:0] data = $urandom;
    int flip = h.width > 0 ? $urandom_range(h.width - 1) : 0;
    fault_reset();
    // a stored value first, so that the parity covers set bits; IRQ_ENABLE stays 0 to keep irq low
    if (h.offset != chx_reg_model::INJ_ARM)
      reg_write(k, h.offset, h.offset == chx_reg_model::IRQ_ENABLE ? 32'h0 : data);
    hook_at(k, h.name, h.name == "inj_arm_reg" ? 32'h1 << $urandom_range(2) : 32'h1 << flip, c);
    for (int n = 0; n < 3; n++) begin
      if (n == 0 && env.vif[k].fault)
        chx_log::error($sformatf("%s: fault high in cycle c", h.name));
      if (n == 1 && !env.vif[k].fault)
        chx_log::error($sformatf("%s: fault low in cycle c+1", h.name));
      cycles(1);
    end
    if (chx_hook::applied != c)
      chx_log::error($sformatf("hook %s applied in %0d, not %0d", h.name, chx_hook::applied, c));
    for (int j = 0; j < 4; j++)
    if (j != k && env.vif[j].fault)
      chx_log::error($sformatf("%s: slice %0d fault as well", h.name, j));
    if (h.width > 0) regm[k].value[h.offset] ^= 32'h1 << (h.lsb + flip);
    expect_fatal_cause(k, 4'b0100);
    reg_expect(k, chx_reg_model::STATUS, 32'h7);
    if (h.offset != chx_reg_model::INJ_ARM) reg_expect(k, h.offset);

    // a fresh write stores good parity, and the slice stays in the safe state
    if (h.offset != chx_reg_model::INJ_ARM)
      reg_write(k, h.offset, h.offset == chx_reg_model::IRQ_ENABLE ? 32'h0 : ~data);
    cycles(5);
    reg_expect(k, chx_reg_model::FAULT_CAUSE);
    reg_expect(k, chx_reg_model::STATUS, 32'h7);
    if (!env.vif[k].fault)
      chx_log::error($sformatf("%s: fault dropped after the register was written", h.name));
  end
  fault_reset();
endtask

// Deposit a count near the top of a counter and keep the model in step
task preset_counter(int k, string name, int offset, bit [31:0] value);
  longint unsigned c;
  hook_at(k, name, value, c);
  cycles(1);
  regm[k].value[offset] = value;
  reg_expect(k, offset);
endtask

// Single or double flip of way 3 in the next read of a set, found by the scrub walk
task scrub_array_event(int k, int set, bit two_bits);
  bit [31:0] status;
  int waited = 0;
  arm_array(k, set, 3, 36, 37, two_bits, `CHX_INJ_ARRAY_READ);
  do begin
    cycles(50);
    waited += 50;
    apb.read_reg(k, chx_reg_model::STATUS, status);
  end while (!status[chx_reg_model::ST_ARRAY_FIRED] && waited < 4000);
  if (!status[chx_reg_model::ST_ARRAY_FIRED])
    chx_log::error($sformatf("slice %0d: array injection on set %0d never fired", k, set));
  regm[k].inj_event(0);
  regm[k].ecc_event(two_bits, set, 3, two_bits ? 6 : 2, 0);
endtask

// Each counter preset to 0xFFFFFFFE counts to 0xFFFFFFFF and stays there, and clears to zero
task t_regs_counter_saturation();
  int k = 0;
  int taken = 0;
  chx_txn t;
  data_check = 0;
  errors_allowed = 1;
  if (env.sb != null) env.sb.allow_fault_completions(1);
  fault_reset();

  // tag errors from the scrub walk, so no request meets a quarantined set
  preset_counter(k, "ce_count_reg", chx_reg_model::CE_COUNT, 32'hfffffffe);
  preset_counter(k, "ue_count_reg", chx_reg_model::UE_COUNT, 32'hfffffffe);
  reg_write(k, chx_reg_model::SCRUB_INTERVAL, 32'h1);
  reg_write(k, chx_reg_model::CTRL, 32'h1);
  for (int n = 0; n < 3; n++) scrub_array_event(k, 200 + 16 * n, 0);
  for (int n = 0; n < 2; n++) scrub_array_event(k, 300 + 16 * n, 1);
  reg_write(k, chx_reg_model::CTRL, 32'h0);
  reg_expect(k, chx_reg_model::CE_COUNT);
  reg_expect(k, chx_reg_model::UE_COUNT);

  // two failed reads, two error beats each
  preset_counter(k, "axi_count_reg", chx_reg_model::AXI_ERR_COUNT, 32'hfffffffe);
  for (int n = 0; n < 2; n++) begin
    env.mem[k].slverr_line[mk(k, 30+n, 5)] = 1;
    t = env.cl[1].load(mk(k, 30 + n, 5));
    wait_txn(t);
  end
  cycles(20);
  axi_events(k, taken);
  reg_expect(k, chx_reg_model::AXI_ERR_COUNT);

  preset_counter(k, "proto_count_reg", chx_reg_model::PROTO_ERR_COUNT, 32'hfffffffe);
  for (int n = 0; n < 3; n++) begin
    send_unmatched(k, 3 + n, 8'(230 + n));
    cycles(20);
    regm[k].proto_event(3 + n, `CHX_PCHAN_RSP0, `CHX_RSP_COMP_ACK, `CHX_PERR_UNMATCHED);
  end
  reg_expect(k, chx_reg_model::PROTO_ERR_COUNT);

  // RetryAcks of two probes while 55 general trackers are held
  preset_counter(k, "retry_count_reg", chx_reg_model::RETRY_COUNT, 32'hfffffffe);
  begin
    chx_txn held[$], probe[2];
    int earlier = count_mrsp(`CHX_RSP_RETRY_ACK);
    hold_general(160, 6, held);
    probe[0] = env.cl[1].load(mk(0, 190, 6));
    probe[1] = env.cl[2].load(mk(0, 191, 6));
    cycles(100);
    for (int n = earlier; n < count_mrsp(`CHX_RSP_RETRY_ACK); n++) regm[0].retry_event();
    if (count_mrsp(`CHX_RSP_RETRY_ACK) - earlier < 2)
      chx_log::error("fewer than two RetryAcks in the retry part");
    reg_expect(0, chx_reg_model::RETRY_COUNT);
    env.cl[0].hold_snoops = 0;
    foreach (held[i]) wait_txn(held[i], 3000);
    foreach (probe[i]) wait_txn(probe[i], 3000);
  end

  // a saturated counter still clears on a write
  foreach (chx_reg_model::desc[o])
    if (chx_reg_model::desc[o].access == REG_WC) begin
      reg_write(k, o, 32'h0, 4'h4);
      reg_expect(k, o);
    end
  if (env.vif[k].fault) chx_log::error("fault line after counter presets");
endtask
