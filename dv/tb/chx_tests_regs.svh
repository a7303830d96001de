// Register window tests against the register model

  task t_regs(string test);
    foreach (regm[k]) if (regm[k] == null) regm[k] = new(k);
    case (test)
      "regs_reset_values":        t_regs_reset_values();
      "regs_write_strobe":        t_regs_write_strobe();
      "regs_pslverr":             t_regs_pslverr();
      "regs_logs_counters":       t_regs_logs_counters();
      "regs_irq":                 t_regs_irq();
      "regs_counter_saturation":  t_no_force_point("counter preset to its saturation value");
      "regs_cfg_parity":          t_no_force_point("stored configuration register bit");
      "regs_first_cycle_after_reset": t_regs_first_cycle_after_reset();
      default: chx_log::error($sformatf("unknown register test %s", test));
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
      if (env.vif[k].irq || env.vif[k].fault) chx_log::error($sformatf("slice %0d irq or fault after reset", k));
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
          bit [3:0] strb = 4'($urandom);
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
      if (env.vif[k].fault || env.vif[k].irq) chx_log::error($sformatf("slice %0d fault or irq after register writes", k));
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
        if (!err) chx_log::error($sformatf("slice %0d write to unmapped offset %h without PSLVERR", k, gaps[i]));
        apb.transfer(0, chx_apb_driver::addr_of(k, gaps[i] | 2), 0, value, err);
        if (!err) chx_log::error($sformatf("slice %0d read of unmapped offset %h without PSLVERR", k, gaps[i]));
        if (value != 0) chx_log::error($sformatf("slice %0d unmapped offset %h reads %h", k, gaps[i], value));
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
        env.mem[k].slverr_line[mk(k, 70 + tag, tag)] = 1;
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
      if (!enabled && env.vif[k].irq) chx_log::error($sformatf("slice %0d irq with source %0d disabled", k, src));
    end
    reg_expect(k, chx_reg_model::IRQ_STATUS, 32'(1 << src));
    if (env.vif[k].irq != enabled) chx_log::error($sformatf("slice %0d irq %0d for source %0d, enable %0d", k,
                                                            env.vif[k].irq, src, enabled));
    reg_write(k, chx_reg_model::IRQ_STATUS, 32'h1f);
    cycles(2);
    if (env.vif[k].irq) chx_log::error($sformatf("slice %0d irq high after IRQ_STATUS was cleared", k));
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

  // A write whose setup phase is the first cycle after reset, in mid-traffic
  task t_regs_first_cycle_after_reset();
    bit [31:0] value;
    bit err, done;
    chx_txn t;
    int k = seed % 4;
    fault_reset();
    gen.make_pool(32, 2, 0);
    gen.issue_pct = 25;
    cycles(800);
    gen.stop = 1;
    done = 0;
    fork
      begin
        apb.transfer_after_reset(1, chx_apb_driver::addr_of(k, chx_reg_model::IRQ_ENABLE), 32'h15, value, err);
        done = 1;
      end
    join_none
    env.rst_count = 6;
    while (env.rst_count > 0 || !env.running) cycles(1);
    reset_at = chx_log::cycle;
    foreach (regm[j]) regm[j].reset();
    while (!done) cycles(1);
    if (err) chx_log::error("first write after reset answered with PSLVERR");
    if (apb.waited < 1024) chx_log::error($sformatf("first write after reset completed after %0d wait states", apb.waited));
    void'(regm[k].write(chx_reg_model::IRQ_ENABLE, 32'h15, 4'hf));
    foreach (regm[j]) regm[j].set_status(1, 0, 0);
    reg_expect(k, chx_reg_model::IRQ_ENABLE);
    wait_open();
    t = env.cl[2].load(mk(k, 11, 12));
    wait_txn(t);
    regs_check_all(k);
    gen.stop = 0;
    cycles(1000);
  endtask
