// Scripted flows on slice 0 that the reference scoreboard must pass or catch

// Flit fields are narrower than the int arguments used to build and check them
/* verilator lint_off WIDTH */

`include "chx_defines.vh"

module chx_ref_selftest;
  import chx_ref_pkg::*;

  logic clk;
  logic rst_n;

  chx_slice_if sif (
      .clk  (clk),
      .rst_n(rst_n)
  );
  chx_obs_if obs (.clk(clk));

  chx_scoreboard sb;
  int passed;
  int failed;

  // credits owed back by the scripted slice and agents
  int owe_req, owe_rsp0, owe_rsp1, owe_dat, owe_snp, owe_mrsp, owe_mdat;
  bit auto_snp_credit;

  // read-queue entries of the scripted slice, and the entry of the latest move
  bit rdq_busy[48];
  int last_rdq;

  initial begin
    clk = 0;
    forever #1 clk = ~clk;
  end

  // ------------------------------------------------------------------
  // flit builders

  function automatic bit [`CHX_REQ_W-1:0] req_flit(int op, int agent, int txnid, chx_line_t line,
                                                   bit excl = 0, bit order = 0);
    bit [`CHX_REQ_W-1:0] f = '0;
    f[`CHX_REQ_OPCODE]     = op;
    f[`CHX_REQ_SRCID]      = agent;
    f[`CHX_REQ_TXNID]      = txnid;
    f[`CHX_REQ_ADDR]       = line;
    f[`CHX_REQ_EXCL]       = excl;
    f[`CHX_REQ_ORDER]      = order;
    f[`CHX_REQ_ALLOWRETRY] = 1'b1;
    return f;
  endfunction

  function automatic bit [`CHX_SNP_W-1:0] snp_flit(int op, bit [7:0] tgt, int trk, int fwdid, int fwdtxn,
                                                   chx_line_t line);
    bit [`CHX_SNP_W-1:0] f = '0;
    f[`CHX_SNP_OPCODE]   = op;
    f[`CHX_SNP_TGTVEC]   = tgt;
    f[`CHX_SNP_TXNID]    = trk;
    f[`CHX_SNP_FWDID]    = fwdid;
    f[`CHX_SNP_FWDTXNID] = fwdtxn;
    f[`CHX_SNP_ADDR]     = line;
    return f;
  endfunction

  function automatic bit [`CHX_RSP_W-1:0] rsp_flit(int op, int agent, int txnid, int dbid, int state = 0,
                                                   int err = 0);
    bit [`CHX_RSP_W-1:0] f = '0;
    f[`CHX_RSP_OPCODE] = op;
    f[`CHX_RSP_AGENT]  = agent;
    f[`CHX_RSP_TXNID]  = txnid;
    f[`CHX_RSP_DBID]   = dbid;
    f[`CHX_RSP_STATE]  = state;
    f[`CHX_RSP_ERR]    = err;
    return f;
  endfunction

  function automatic bit [`CHX_DAT_W-1:0] dat_flit(int op, int agent, int txnid, int dbid, int state,
                                                   int beat, bit [31:0] be, chx_data_t data);
    bit [`CHX_DAT_W-1:0] f = '0;
    f[`CHX_DAT_OPCODE] = op;
    f[`CHX_DAT_AGENT]  = agent;
    f[`CHX_DAT_TXNID]  = txnid;
    f[`CHX_DAT_DBID]   = dbid;
    f[`CHX_DAT_STATE]  = state;
    f[`CHX_DAT_BEAT]   = beat[0];
    f[`CHX_DAT_BE]     = be;
    f[`CHX_DAT_DATA]   = data[beat*256+:256];
    return f;
  endfunction

  function automatic chx_data_t line_value(longint unsigned counter, int salt);
    chx_data_t d;
    for (int w = 1; w < 8; w++) d[w*64+:64] = 64'h1000 * salt + w;
    d[63:0] = counter;
    return d;
  endfunction

  // ------------------------------------------------------------------
  // cycle driver: the script sets flits after a falling edge, as the
  // testbench does, and the scoreboard samples them at the rising edge

  task automatic idle_inputs();
    sif.s_req_valid = 0;
    sif.s_rsp_valid = 0;
    sif.s_dat_valid = 0;
    sif.m_snp_valid = 0;
    sif.m_rsp_valid = 0;
    sif.m_dat_valid = 0;
    sif.s_req_crd   = 0;
    sif.s_rsp_crd   = 0;
    sif.s_dat_crd   = 0;
    sif.m_snp_crd   = 0;
    sif.m_rsp_crd   = 0;
    sif.m_dat_crd   = 0;
    sif.arvalid     = 0;
    sif.awvalid     = 0;
    sif.wvalid      = 0;
    sif.rvalid      = 0;
    sif.bvalid      = 0;
    sif.rready      = 0;
    sif.arready     = 1;
    sif.awready     = 1;
    sif.wready      = 1;
    sif.bready      = 0;
    sif.fault       = 0;
    sif.irq         = 0;
    obs.acc_valid   = 0;
    obs.rel_valid   = 0;
    obs.move_valid  = 0;
    obs.rdq_rel_valid = 0;
    obs.divergence  = 0;
  endtask

  task automatic tick(int n = 1);
    repeat (n) begin
      @(negedge clk);
      idle_inputs();
      if (owe_req > 0) begin
        sif.s_req_crd = 1;
        owe_req--;
      end
      if (owe_rsp0 > 0) begin
        sif.s_rsp_crd[0] = 1;
        owe_rsp0--;
      end
      if (owe_rsp1 > 0) begin
        sif.s_rsp_crd[1] = 1;
        owe_rsp1--;
      end
      if (owe_dat > 0) begin
        sif.s_dat_crd = 1;
        owe_dat--;
      end
      if (owe_snp > 0 && auto_snp_credit) begin
        sif.m_snp_crd = 1;
        owe_snp--;
      end
      if (owe_mrsp > 0) begin
        sif.m_rsp_crd = 1;
        owe_mrsp--;
      end
      if (owe_mdat > 0) begin
        sif.m_dat_crd = 1;
        owe_mdat--;
      end
    end
  endtask

  task automatic req(int op, int agent, int txnid, chx_line_t line, bit excl = 0, bit order = 0);
    sif.s_req_valid = 1;
    sif.s_req_flit  = req_flit(op, agent, txnid, line, excl, order);
    owe_req++;
  endtask

  task automatic accept(int trk, int agent, int txnid);
    obs.acc_valid = 1;
    obs.acc_trk   = trk;
    obs.acc_agent = agent;
    obs.acc_txnid = txnid;
  endtask

  // A read moves to the lowest free read-queue entry, 3 cycles before its AR
  task automatic move(int trk, int agent, int txnid, bit ack, int entry = -1);
    if (entry < 0) begin
      entry = 0;
      while (rdq_busy[entry]) entry++;
    end
    rdq_busy[entry] = 1;
    last_rdq = entry;
    obs.move_valid = 1;
    obs.move_trk   = trk;
    obs.move_rdq   = entry;
    obs.move_agent = agent;
    obs.move_txnid = txnid;
    obs.move_ack   = ack;
  endtask

  task automatic rdq_end(int entry);
    rdq_busy[entry] = 0;
    obs.rdq_rel_valid = 1;
    obs.rdq_rel_idx   = entry;
  endtask

  // The requester's CompAck to the entry of its read, which ends the entry a cycle later
  task automatic read_ack(int lane, int agent, int entry);
    agent_rsp(lane, `CHX_RSP_COMP_ACK, agent, 64 + entry);
    tick();
    rdq_end(entry);
  endtask

  task automatic snoop(int op, bit [7:0] tgt, int trk, int fwdid, int fwdtxn, chx_line_t line);
    sif.m_snp_valid = 1;
    sif.m_snp_flit  = snp_flit(op, tgt, trk, fwdid, fwdtxn, line);
    owe_snp++;
  endtask

  task automatic home_rsp(int op, int agent, int txnid, int dbid, int state = 0, int err = 0);
    sif.m_rsp_valid = 1;
    sif.m_rsp_flit  = rsp_flit(op, agent, txnid, dbid, state, err);
    owe_mrsp++;
  endtask

  task automatic home_data(int agent, int txnid, int dbid, int state, int beat, chx_data_t data);
    sif.m_dat_valid = 1;
    sif.m_dat_flit  = dat_flit(`CHX_DAT_COMP_DATA, agent, txnid, dbid, state, beat, '1, data);
    owe_mdat++;
  endtask

  task automatic agent_rsp(int lane, int op, int agent, int trk, int state = 0);
    sif.s_rsp_valid[lane] = 1;
    sif.s_rsp_flit[lane*`CHX_RSP_W+:`CHX_RSP_W] = rsp_flit(op, agent, trk, 0, state);
    if (lane == 0) owe_rsp0++;
    else owe_rsp1++;
  endtask

  task automatic agent_data(int op, int agent, int trk, int beat, bit [31:0] be, chx_data_t data);
    sif.s_dat_valid = 1;
    sif.s_dat_flit  = dat_flit(op, agent, trk, 0, 0, beat, be, data);
    owe_dat++;
  endtask

  task automatic ar(int id, chx_line_t line);
    sif.arvalid = 1;
    sif.arready = 1;
    sif.arid    = id;
    sif.araddr  = {line, 6'h0};
    sif.arlen   = `CHX_AXI_LEN;
    sif.arsize  = `CHX_AXI_SIZE;
    sif.arburst = `CHX_AXI_BURST_INCR;
  endtask

  task automatic r(int id, int beat, chx_data_t data);
    sif.rvalid = 1;
    sif.rready = 1;
    sif.rid    = id;
    sif.rdata  = data[beat*256+:256];
    sif.rresp  = `CHX_AXI_OKAY;
    sif.rlast  = beat == 1;
  endtask

  // AW with the first W beat, second W beat and B in the next cycles
  task automatic mem_write(int id, chx_line_t line, chx_data_t data, bit [63:0] strobe);
    sif.awvalid = 1;
    sif.awready = 1;
    sif.awid    = id;
    sif.awaddr  = {line, 6'h0};
    sif.awlen   = `CHX_AXI_LEN;
    sif.awsize  = `CHX_AXI_SIZE;
    sif.awburst = `CHX_AXI_BURST_INCR;
    sif.wvalid  = 1;
    sif.wready  = 1;
    sif.wdata   = data[255:0];
    sif.wstrb   = strobe[31:0];
    sif.wlast   = 0;
    tick();
    sif.wvalid = 1;
    sif.wready = 1;
    sif.wdata  = data[511:256];
    sif.wstrb  = strobe[63:32];
    sif.wlast  = 1;
    tick(3);
    sif.bvalid = 1;
    sif.bready = 1;
    sif.bid    = id;
    sif.bresp  = `CHX_AXI_OKAY;
    tick();
  endtask

  // ------------------------------------------------------------------
  // reset and credit bring-up

  task automatic restart(bit snp_credits = 1);
    owe_req = 0;
    owe_rsp0 = 0;
    owe_rsp1 = 0;
    owe_dat = 0;
    owe_snp = 0;
    owe_mrsp = 0;
    owe_mdat = 0;
    auto_snp_credit = snp_credits;
    @(negedge clk);
    rst_n = 0;
    idle_inputs();
    tick(4);
    rst_n = 1;
    foreach (rdq_busy[q]) rdq_busy[q] = 0;
    owe_req  = `CHX_REQ_DEPTH;
    owe_rsp0 = `CHX_RSP_DEPTH;
    owe_rsp1 = `CHX_RSP_DEPTH;
    owe_dat  = `CHX_DAT_DEPTH;
    owe_snp  = 8;
    owe_mrsp = 8;
    owe_mdat = 8;
    tick(`CHX_REQ_DEPTH + 2);
  endtask

  // Memory read served by the home: request, acceptance, move to the read
  // queue and AR 8 cycles after issue, tracker release, two R beats and two
  // CompData beats from the entry.
  task automatic read_miss(int op, int agent, int txnid, int trk, chx_line_t line, int arid, int state,
                           chx_data_t data, int ar_delay = 8);
    int entry;
    req(op, agent, txnid, line);
    tick(2);
    accept(trk, agent, txnid);
    tick(4);
    move(trk, agent, txnid, op != `CHX_OP_READ_ONCE);
    entry = last_rdq;
    tick();
    obs.rel_valid = 1;
    obs.rel_trk   = trk;
    tick(ar_delay - 6);
    ar(arid, line);
    tick(6);
    r(arid, 0, data);
    tick();
    r(arid, 1, data);
    tick(2);
    home_data(agent, txnid, 64 + entry, state, 0, data);
    tick();
    home_data(agent, txnid, 64 + entry, state, 1, data);
    tick(2);
  endtask

  function automatic void check(string name, bit ok);
    if (ok) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endfunction

  // ------------------------------------------------------------------
  // legal flows: miss, owned forward, copy-back, I/O write and read

  task automatic legal_flows();
    chx_line_t a = 34'h0000_0100;
    chx_line_t b = 34'h0000_0204;
    chx_data_t va = line_value(100, 1);
    chx_data_t vb;
    bit [31:0] lane_be = 32'h0000_ff00;

    restart();

    // agent 0 reads A from memory and stores
    read_miss(`CHX_OP_READ_SHARED, 0, 1, 5, a, 3, `CHX_ST_E, va);
    sb.cache_state_changed(0, a, `CHX_ST_E);
    sb.load_done(0, a, va);
    read_ack(0, 0, last_rdq);
    tick(2);
    sb.cache_state_changed(0, a, `CHX_ST_M);
    va[63:0] = 101;
    sb.store_done(0, a, 101);
    tick();

    // agent 1 reads A, agent 0 forwards and keeps it dirty in O
    req(`CHX_OP_READ_SHARED, 1, 2, a);
    tick(2);
    accept(7, 1, 2);
    tick(7);
    snoop(`CHX_SNP_SHARED_FWD, 8'h01, 7, 1, 2, a);
    tick(2);
    sb.cache_state_changed(0, a, `CHX_ST_O);
    tick(2);
    sb.cache_state_changed(1, a, `CHX_ST_S);
    sb.load_done(1, a, va);
    agent_rsp(0, `CHX_RSP_SNP_RESP_FWDED, 0, 7, `CHX_ST_O);
    agent_rsp(1, `CHX_RSP_COMP_ACK, 1, 7);
    tick(3);

    // agent 0 writes A back
    sb.cache_state_changed(0, a, `CHX_ST_I);
    req(`CHX_OP_WRITE_BACK, 0, 3, a);
    tick(2);
    accept(9, 0, 3);
    tick(7);
    home_rsp(`CHX_RSP_COMP_DBID_RESP, 0, 3, 9);
    tick(3);
    agent_data(`CHX_DAT_CB_WR_DATA, 0, 9, 0, '1, va);
    tick();
    agent_data(`CHX_DAT_CB_WR_DATA, 0, 9, 1, '1, va);
    tick(4);
    mem_write(2, a, va, '1);

    // I/O agent 8 writes its lane of B, which no cache holds
    vb = '0;
    vb[127:64] = 64'd1;
    req(`CHX_OP_WRITE_UNIQUE, 8, 4, b);
    tick(2);
    accept(11, 8, 4);
    tick(7);
    home_rsp(`CHX_RSP_DBID_RESP, 8, 4, 11);
    tick(3);
    agent_data(`CHX_DAT_NCB_WR_DATA, 8, 11, 0, lane_be, vb);
    tick();
    agent_data(`CHX_DAT_NCB_WR_DATA, 8, 11, 1, 32'h0, vb);
    tick(3);
    home_rsp(`CHX_RSP_COMP, 8, 4, 11);
    tick(2);
    sb.write_done(8, b, vb, {32'h0, lane_be}, 0, 0);
    mem_write(4, b, vb, {32'h0, lane_be});

    // I/O agent 9 reads A, forwarded by the sharer
    req(`CHX_OP_READ_ONCE, 9, 5, a);
    tick(2);
    accept(12, 9, 5);
    tick(7);
    snoop(`CHX_SNP_ONCE_FWD, 8'h02, 12, 9, 5, a);
    tick(3);
    sb.load_done(9, a, va);
    agent_rsp(1, `CHX_RSP_SNP_RESP_FWDED, 1, 12, `CHX_ST_S);
    tick(4);

    check("legal flows pass", sb.final_check() == 0);
  endtask

  // ------------------------------------------------------------------
  // legal flows with dirty snoop data and a back-invalidation

  task automatic dirty_flows();
    chx_line_t j = 34'h0000_0a00;
    chx_line_t k = 34'h0000_0b00;
    chx_line_t p = 34'h0000_0c00;
    chx_line_t q = 34'h0001_0c00;
    chx_data_t vj = line_value(20, 10);
    chx_data_t vk = line_value(30, 11);
    chx_data_t vw = '0;
    chx_data_t merged;
    bit [31:0] lane_be = 32'hff00_0000;
    int earlier = sb.errors;

    restart();

    // agent 0 owns J dirty, agent 1 shares it
    read_miss(`CHX_OP_READ_SHARED, 0, 1, 3, j, 1, `CHX_ST_E, vj);
    sb.cache_state_changed(0, j, `CHX_ST_E);
    read_ack(0, 0, last_rdq);
    tick(2);
    sb.cache_state_changed(0, j, `CHX_ST_M);
    vj[63:0] = 21;
    sb.store_done(0, j, 21);
    req(`CHX_OP_READ_SHARED, 1, 2, j);
    tick(2);
    accept(4, 1, 2);
    tick(7);
    snoop(`CHX_SNP_SHARED_FWD, 8'h01, 4, 1, 2, j);
    tick(2);
    sb.cache_state_changed(0, j, `CHX_ST_O);
    sb.cache_state_changed(1, j, `CHX_ST_S);
    agent_rsp(0, `CHX_RSP_SNP_RESP_FWDED, 0, 4, `CHX_ST_O);
    agent_rsp(1, `CHX_RSP_COMP_ACK, 1, 4);
    tick(2);

    // agent 1 upgrades with CleanUnique, the owner returns its dirty line
    req(`CHX_OP_CLEAN_UNIQUE, 1, 3, j);
    tick(2);
    accept(5, 1, 3);
    tick(7);
    snoop(`CHX_SNP_INVALID, 8'h01, 5, 0, 0, j);
    tick(2);
    sb.cache_state_changed(0, j, `CHX_ST_I);
    agent_data(`CHX_DAT_SNP_RESP_DATA, 0, 5, 0, '1, vj);
    tick();
    agent_data(`CHX_DAT_SNP_RESP_DATA, 0, 5, 1, '1, vj);
    tick(3);
    home_rsp(`CHX_RSP_COMP, 1, 3, 5, `CHX_ST_E);
    tick(2);
    sb.cache_state_changed(1, j, `CHX_ST_E);
    sb.load_done(1, j, vj);
    agent_rsp(0, `CHX_RSP_COMP_ACK, 1, 5);
    tick(2);
    mem_write(1, j, vj, '1);

    // I/O agent 10 writes its lane of K while agent 2 holds K dirty
    read_miss(`CHX_OP_READ_UNIQUE, 2, 1, 6, k, 2, `CHX_ST_E, vk);
    sb.cache_state_changed(2, k, `CHX_ST_E);
    read_ack(1, 2, last_rdq);
    tick(2);
    sb.cache_state_changed(2, k, `CHX_ST_M);
    vk[63:0] = 31;
    sb.store_done(2, k, 31);
    vw[255:192] = 64'd1;
    req(`CHX_OP_WRITE_UNIQUE, 10, 7, k);
    tick(2);
    accept(7, 10, 7);
    tick(7);
    snoop(`CHX_SNP_INVALID, 8'h04, 7, 0, 0, k);
    home_rsp(`CHX_RSP_DBID_RESP, 10, 7, 7);
    tick(2);
    sb.cache_state_changed(2, k, `CHX_ST_I);
    agent_data(`CHX_DAT_SNP_RESP_DATA, 2, 7, 0, '1, vk);
    tick();
    agent_data(`CHX_DAT_SNP_RESP_DATA, 2, 7, 1, '1, vk);
    tick();
    agent_data(`CHX_DAT_NCB_WR_DATA, 10, 7, 0, lane_be, vw);
    tick();
    agent_data(`CHX_DAT_NCB_WR_DATA, 10, 7, 1, 32'h0, vw);
    tick(3);
    home_rsp(`CHX_RSP_COMP, 10, 7, 7);
    tick(2);
    merged = vk;
    merged[255:192] = 64'd1;
    mem_write(3, k, merged, '1);

    // with one way per set, Q's allocation evicts P from agent 3
    sb.model.num_ways = 1;
    read_miss(`CHX_OP_READ_SHARED, 3, 1, 8, p, 4, `CHX_ST_E, line_value(40, 12));
    sb.cache_state_changed(3, p, `CHX_ST_E);
    read_ack(0, 3, last_rdq);
    tick(2);
    req(`CHX_OP_READ_SHARED, 4, 2, q);
    tick(2);
    accept(9, 4, 2);
    tick(4);
    move(9, 4, 2, 1);
    tick(3);
    ar(5, q);
    tick();
    snoop(`CHX_SNP_CLEAN_INV, 8'h08, 20, 0, 0, p);
    tick(2);
    sb.cache_state_changed(3, p, `CHX_ST_I);
    agent_rsp(1, `CHX_RSP_SNP_RESP, 3, 20);
    tick(3);
    r(5, 0, line_value(50, 13));
    tick();
    r(5, 1, line_value(50, 13));
    tick(2);
    home_data(4, 2, 64 + last_rdq, `CHX_ST_E, 0, line_value(50, 13));
    tick();
    home_data(4, 2, 64 + last_rdq, `CHX_ST_E, 1, line_value(50, 13));
    tick(2);
    sb.cache_state_changed(4, q, `CHX_ST_E);
    read_ack(0, 4, last_rdq);
    tick(3);

    void'(sb.final_check());
    sb.model.num_ways = `CHX_NUM_WAYS;
    check("dirty data and back-invalidation flows pass", sb.errors == earlier);
  endtask

  // ------------------------------------------------------------------
  // illegal flows

  task automatic lost_update();
    chx_line_t c = 34'h0000_0310;
    chx_data_t vc = line_value(50, 3);
    int earlier = sb.tag_errors("LOST_UPDATE");
    restart();
    read_miss(`CHX_OP_READ_SHARED, 2, 1, 4, c, 1, `CHX_ST_E, vc);
    sb.cache_state_changed(2, c, `CHX_ST_E);
    read_ack(0, 2, last_rdq);
    tick();
    sb.cache_state_changed(2, c, `CHX_ST_M);
    sb.store_done(2, c, 51);
    tick();

    // agent 3 takes the line but stores on top of the old value
    req(`CHX_OP_READ_UNIQUE, 3, 2, c);
    tick(2);
    accept(6, 3, 2);
    tick(7);
    snoop(`CHX_SNP_UNIQUE_FWD, 8'h04, 6, 3, 2, c);
    tick(2);
    sb.cache_state_changed(2, c, `CHX_ST_I);
    tick(2);
    sb.cache_state_changed(3, c, `CHX_ST_M);
    sb.store_done(3, c, 51);
    agent_rsp(0, `CHX_RSP_SNP_RESP_FWDED, 2, 6, `CHX_ST_I);
    agent_rsp(1, `CHX_RSP_COMP_ACK, 3, 6);
    tick(3);
    check("lost update caught", sb.tag_errors("LOST_UPDATE") > earlier);
  endtask

  task automatic double_completion();
    chx_line_t d = 34'h0000_0420;
    int earlier = sb.tag_errors("DUP_COMPLETION");
    restart();
    req(`CHX_OP_EVICT, 4, 9, d);
    tick(2);
    accept(2, 4, 9);
    tick(7);
    home_rsp(`CHX_RSP_COMP, 4, 9, 2);
    tick(3);
    home_rsp(`CHX_RSP_COMP, 4, 9, 2);
    tick(3);
    check("double completion caught", sb.tag_errors("DUP_COMPLETION") > earlier);
  endtask

  task automatic stale_snoop_target();
    chx_line_t e = 34'h0000_0530;
    chx_data_t ve = line_value(7, 5);
    int earlier = sb.tag_errors("SNP_TARGET");
    restart();
    read_miss(`CHX_OP_READ_SHARED, 5, 1, 8, e, 2, `CHX_ST_E, ve);
    sb.cache_state_changed(5, e, `CHX_ST_E);
    read_ack(0, 5, last_rdq);
    tick(2);

    // the forward goes to agent 7, which never had the line
    req(`CHX_OP_READ_SHARED, 6, 2, e);
    tick(2);
    accept(10, 6, 2);
    tick(7);
    snoop(`CHX_SNP_SHARED_FWD, 8'h80, 10, 6, 2, e);
    tick(3);
    check("stale snoop target caught", sb.tag_errors("SNP_TARGET") > earlier);
  endtask

  task automatic late_first_read();
    chx_line_t f = 34'h0000_0640;
    int earlier = sb.tag_errors("LATENCY");
    restart();
    read_miss(`CHX_OP_READ_UNIQUE, 1, 3, 13, f, 4, `CHX_ST_E, line_value(9, 6), 9);
    check("late first AR caught", sb.tag_errors("LATENCY") > earlier);
  endtask

  // Agent 3's AR waits behind an AR that memory holds, so it shows in the cycle after that
  // handshake, later than 8 cycles after its pass. Agent 5's pass of the same line waits behind
  // agent 3 and replays after agent 3's entry has ended.
  task automatic queued_read();
    chx_line_t z = 34'h0000_0c40;
    chx_line_t x = 34'h0000_0d40;
    chx_data_t vz = line_value(20, 7);
    chx_data_t vx = line_value(30, 8);
    int earlier, entry_z, entry_x;
    restart();
    earlier = sb.errors;

    req(`CHX_OP_READ_SHARED, 4, 5, z);
    tick(2);
    accept(20, 4, 5);
    tick();
    req(`CHX_OP_READ_SHARED, 3, 96, x);
    tick();
    req(`CHX_OP_READ_SHARED, 5, 51, x);
    tick();
    accept(8, 3, 96);
    tick();
    move(20, 4, 5, 1);
    entry_z = last_rdq;
    tick();
    accept(10, 5, 51);
    tick(2);
    move(8, 3, 96, 1);
    entry_x = last_rdq;
    // z's AR is held by ARREADY for four cycles, x's follows the handshake
    repeat (4) begin
      ar(2, z);
      sif.arready = 0;
      tick();
    end
    ar(2, z);
    tick();
    ar(3, x);
    tick(2);
    r(2, 0, vz);
    tick();
    r(2, 1, vz);
    tick(2);
    home_data(4, 5, 64 + entry_z, `CHX_ST_E, 0, vz);
    tick();
    home_data(4, 5, 64 + entry_z, `CHX_ST_E, 1, vz);
    tick();
    sb.cache_state_changed(4, z, `CHX_ST_E);
    sb.load_done(4, z, vz);
    read_ack(0, 4, entry_z);
    tick(2);
    r(3, 0, vx);
    tick();
    r(3, 1, vx);
    tick(2);
    home_data(3, 96, 64 + entry_x, `CHX_ST_E, 0, vx);
    tick();
    home_data(3, 96, 64 + entry_x, `CHX_ST_E, 1, vx);
    tick();
    sb.cache_state_changed(3, x, `CHX_ST_E);
    sb.load_done(3, x, vx);
    read_ack(0, 3, entry_x);
    tick(2);

    // agent 5 replays after the end of agent 3's entry and is served by a forward
    accept(10, 5, 51);
    tick(7);
    snoop(`CHX_SNP_SHARED_FWD, 8'h08, 10, 5, 51, x);
    tick(2);
    sb.cache_state_changed(3, x, `CHX_ST_S);
    tick(2);
    sb.cache_state_changed(5, x, `CHX_ST_S);
    sb.load_done(5, x, vx);
    agent_rsp(0, `CHX_RSP_SNP_RESP_FWDED, 3, 10, `CHX_ST_S);
    agent_rsp(1, `CHX_RSP_COMP_ACK, 5, 10);
    tick(3);
    void'(sb.final_check());
    check("AR queued behind a held AR follows its move", sb.errors == earlier);
  endtask

  // A CompAck that names the tracker instead of the read-queue entry, a move into an entry that
  // has not ended, and an entry that ends before its CompAck
  task automatic read_queue_errors();
    chx_line_t u = 34'h0000_0e50;
    chx_line_t w = 34'h0000_0f50;
    chx_data_t vu = line_value(11, 3);
    int field_before, rdq_before, early_before;
    restart();
    field_before = sb.tag_errors("FIELD");
    read_miss(`CHX_OP_READ_SHARED, 1, 4, 12, u, 7, `CHX_ST_E, vu);
    sb.cache_state_changed(1, u, `CHX_ST_E);
    agent_rsp(0, `CHX_RSP_COMP_ACK, 1, 12);
    tick(3);
    check("CompAck to the tracker of a moved read caught", sb.tag_errors("FIELD") > field_before);

    restart();
    rdq_before = sb.tag_errors("RDQ");
    early_before = sb.tag_errors("EARLY_RELEASE");
    req(`CHX_OP_READ_SHARED, 2, 5, u);
    tick();
    req(`CHX_OP_READ_SHARED, 3, 6, w);
    tick();
    accept(12, 2, 5);
    tick();
    accept(13, 3, 6);
    tick(3);
    move(12, 2, 5, 1, 0);
    tick();
    move(13, 3, 6, 1, 0);
    tick();
    rdq_end(0);
    tick(3);
    check("move into a busy read-queue entry caught", sb.tag_errors("RDQ") > rdq_before);
    check("read-queue entry ended before its CompAck caught", sb.tag_errors("EARLY_RELEASE") > early_before);
  endtask

  task automatic snoop_without_credit();
    chx_line_t g = 34'h0000_0750;
    int earlier = sb.tag_errors("CREDIT");
    restart(0);
    owe_snp = 0;
    snoop(`CHX_SNP_CLEAN_INV, 8'h01, 20, 0, 0, g);
    tick(2);
    check("snoop without credit caught", sb.tag_errors("CREDIT") > earlier);
  endtask

  task automatic early_second_phase();
    chx_line_t h = 34'h0000_0860;
    chx_data_t vh = line_value(3, 8);
    int earlier = sb.tag_errors("TWO_PHASE");
    restart();

    // agents 0 and 1 share H
    read_miss(`CHX_OP_READ_SHARED, 0, 1, 3, h, 1, `CHX_ST_E, vh);
    sb.cache_state_changed(0, h, `CHX_ST_E);
    read_ack(0, 0, last_rdq);
    tick(2);
    req(`CHX_OP_READ_SHARED, 1, 2, h);
    tick(2);
    accept(4, 1, 2);
    tick(7);
    snoop(`CHX_SNP_SHARED_FWD, 8'h01, 4, 1, 2, h);
    tick(2);
    sb.cache_state_changed(0, h, `CHX_ST_S);
    sb.cache_state_changed(1, h, `CHX_ST_S);
    agent_rsp(0, `CHX_RSP_SNP_RESP_FWDED, 0, 4, `CHX_ST_S);
    agent_rsp(1, `CHX_RSP_COMP_ACK, 1, 4);
    tick(2);

    // agent 2 reads H unique: the forward leaves before the invalidation is answered
    req(`CHX_OP_READ_UNIQUE, 2, 3, h);
    tick(2);
    accept(5, 2, 3);
    tick(7);
    snoop(`CHX_SNP_INVALID, 8'h02, 5, 0, 0, h);
    tick();
    snoop(`CHX_SNP_UNIQUE_FWD, 8'h01, 5, 2, 3, h);
    tick(3);
    check("second phase before invalidation answers caught", sb.tag_errors("TWO_PHASE") > earlier);
  endtask

  // A WriteUnique whose second beat has the wrong opcode: the beat is consumed, the tracker may be
  // released before the Comp FAULT leaves, and only a Comp FAULT ends the write
  task automatic malformed_write_beat();
    chx_line_t m = 34'h0000_0970;
    chx_line_t n = 34'h0000_0a80;
    chx_data_t vm = '0;
    int        errors_before;
    int        missed_before = sb.tag_errors("MISSED_FAULT");
    restart();
    vm[127:64] = 64'd1;
    errors_before = sb.errors;
    req(`CHX_OP_WRITE_UNIQUE, 8, 6, m);
    tick(2);
    accept(14, 8, 6);
    tick(7);
    home_rsp(`CHX_RSP_DBID_RESP, 8, 6, 14);
    tick(3);
    agent_data(`CHX_DAT_NCB_WR_DATA, 8, 14, 0, 32'hffff_ff00, vm);
    tick();
    agent_data(`CHX_DAT_COMP_DATA, 8, 14, 1, 32'h0, vm);
    tick(2);
    obs.rel_valid = 1;
    obs.rel_trk   = 14;
    tick(2);
    home_rsp(`CHX_RSP_COMP, 8, 6, 14, 0, `CHX_ERR_FAULT);
    tick(3);
    check("malformed beat consumed and ended by Comp FAULT", sb.errors == errors_before);

    // the same write ended by an ordinary Comp
    req(`CHX_OP_WRITE_UNIQUE, 9, 7, n);
    tick(2);
    accept(15, 9, 7);
    tick(7);
    home_rsp(`CHX_RSP_DBID_RESP, 9, 7, 15);
    tick(3);
    agent_data(`CHX_DAT_NCB_WR_DATA, 9, 15, 0, 32'hffff_ff00, vm);
    tick();
    agent_data(`CHX_DAT_COMP_DATA, 9, 15, 1, 32'h0, vm);
    tick(3);
    home_rsp(`CHX_RSP_COMP, 9, 7, 15);
    tick(3);
    check("Comp without FAULT after a malformed beat caught", sb.tag_errors("MISSED_FAULT") > missed_before);
  endtask

  // ------------------------------------------------------------------
  // quarantined sets

  // ReadShared of agent 2 that misses a quarantined set: SnpSharedFwd to every
  // other cluster, answered by the holders given in fwd_from (SnpRespFwded) and
  // SnpResp from the rest, then memory if nobody forwarded
  task automatic broadcast_read(chx_line_t q, int trk, bit [7:0] fwd_from, chx_data_t vq);
    int lane = 0;
    req(`CHX_OP_READ_SHARED, 2, 3, q);
    tick(2);
    accept(trk, 2, 3);
    tick(7);
    snoop(`CHX_SNP_SHARED_FWD, 8'hfb, trk, 2, 3, q);
    tick(3);
    for (int a = 0; a < 8; a++) begin
      if (a == 2) continue;
      agent_rsp(lane, fwd_from[a] ? `CHX_RSP_SNP_RESP_FWDED : `CHX_RSP_SNP_RESP, a, trk,
                fwd_from[a] ? `CHX_ST_S : `CHX_ST_I);
      lane++;
      if (lane == 2) begin
        lane = 0;
        tick();
      end
    end
    tick(2);
    if (fwd_from == 0) begin
      move(trk, 2, 3, 1);
      tick(3);
      ar(6, q);
      tick(6);
      r(6, 0, vq);
      tick();
      r(6, 1, vq);
      tick(2);
      home_data(2, 3, 64 + last_rdq, `CHX_ST_S, 0, vq);
      tick();
      home_data(2, 3, 64 + last_rdq, `CHX_ST_S, 1, vq);
      tick(2);
    end
    sb.cache_state_changed(2, q, `CHX_ST_S);
    sb.load_done(2, q, vq);
    if (fwd_from == 0) read_ack(0, 2, last_rdq);
    else agent_rsp(0, `CHX_RSP_COMP_ACK, 2, trk);
    tick(3);
  endtask

  task automatic quarantined_sets();
    chx_line_t q = 34'h0000_0b40;
    chx_data_t vq = line_value(9, 2);
    int errors_before, target_before, field_before;

    restart();
    sb.quarantine(0, int'(q[11:2]), 1);
    errors_before = sb.errors;
    broadcast_read(q, 20, 8'h00, vq);
    check("quarantined miss broadcast and read from memory passes", sb.errors == errors_before);

    restart();
    target_before = sb.tag_errors("SNP_TARGET");
    broadcast_read(q, 21, 8'h00, vq);
    check("broadcast with no injection caught", sb.tag_errors("SNP_TARGET") > target_before);

    restart();
    sb.quarantine(0, int'(q[11:2]), 1);
    field_before = sb.tag_errors("FIELD");
    broadcast_read(q, 22, 8'h22, vq);
    check("two forwards on one broadcast caught", sb.tag_errors("FIELD") > field_before);
  endtask

  // Reads whose first R beats all arrive before any second beat. With eight waiting, the oldest
  // read's CompData beat 0 leaves alone with OK and its beat 1 with FAULT after an SLVERR on R
  // beat 1, which passes. With two waiting the same early beat 0 is caught.
  task automatic split_beats();
    chx_line_t base = 34'h0000_0d00;
    chx_data_t v[8];
    int entry[8];
    for (int round = 0; round < 2; round++) begin
      int n, errors_before, path_before;
      n = round == 0 ? 8 : 2;
      restart();
      errors_before = sb.errors;
      path_before = sb.tag_errors("DATA_PATH");
      for (int i = 0; i < n; i++) begin
        v[i] = line_value(i + 1, 7);
        req(`CHX_OP_READ_SHARED, i, 1, base + 34'(i * 4));
        tick(2);
        accept(i, i, 1);
        tick(4);
        move(i, i, 1, 1);
        entry[i] = last_rdq;
        tick();
        obs.rel_valid = 1;
        obs.rel_trk   = i;
        tick(2);
        ar(i, base + 34'(i * 4));
        tick();
      end
      tick(4);
      for (int i = 0; i < n; i++) begin
        r(i, 0, v[i]);
        tick();
      end

      // the oldest first beat leaves alone, then its second R beat fails
      home_data(0, 1, 64 + entry[0], `CHX_ST_E, 0, v[0]);
      tick();
      r(0, 1, v[0]);
      sif.rresp = `CHX_AXI_SLVERR;
      tick(2);
      home_data(0, 1, 64 + entry[0], `CHX_ST_E, 1, v[0]);
      sif.m_dat_flit[`CHX_DAT_ERR] = `CHX_ERR_FAULT;
      tick();
      for (int i = 1; i < n; i++) begin
        r(i, 1, v[i]);
        tick(2);
        home_data(i, 1, 64 + entry[i], `CHX_ST_E, 0, v[i]);
        tick();
        home_data(i, 1, 64 + entry[i], `CHX_ST_E, 1, v[i]);
        tick();
        sb.cache_state_changed(i, base + 34'(i * 4), `CHX_ST_E);
      end
      for (int i = 0; i < n; i++) read_ack(0, i, entry[i]);
      tick(3);
      if (round == 0)
        check("CompData beats split by a full read-data FIFO pass", sb.errors == errors_before);
      else
        check("CompData beat 0 ahead of R beat 1 with two reads waiting caught",
              sb.tag_errors("DATA_PATH") > path_before);
    end
  endtask

  initial begin
    rst_n = 0;
    idle_inputs();
    sb = new();
    sb.connect(0, sif);
    sb.connect_obs(0, obs);

    legal_flows();
    dirty_flows();
    lost_update();
    double_completion();
    stale_snoop_target();
    late_first_read();
    queued_read();
    read_queue_errors();
    snoop_without_credit();
    early_second_phase();
    malformed_write_beat();
    quarantined_sets();
    split_beats();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "reference scoreboard self-test failed");
    $finish;
  end

endmodule
/* verilator lint_on WIDTH */
