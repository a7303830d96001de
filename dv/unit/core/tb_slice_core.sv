// Start-up of one slice core: reset sweep, core_ready and the first credits

`include "chx_defines.vh"

module tb_slice_core;

  localparam TRK_W = 6;
  localparam WAY_W = 4;
  localparam ROWS = `CHX_NUM_SETS;
  // The first credit must reach the port within this many cycles of reset release, so it leaves
  // the core no later.
  localparam FIRST_CREDIT_LIMIT = 1100;
  localparam RUN_CYCLES = 1300;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic s_req_valid;
  logic [`CHX_REQ_W-1:0] s_req_flit;
  wire s_req_crd;
  logic [1:0] s_rsp_valid;
  logic [2*`CHX_RSP_W-1:0] s_rsp_flit;
  wire [1:0] s_rsp_crd;
  logic s_dat_valid;
  logic [`CHX_DATH_W-1:0] s_dat_flit;
  wire s_dat_crd;
  wire m_snp_valid;
  wire [`CHX_SNP_W-1:0] m_snp_flit;
  logic m_snp_crd;
  wire m_rsp_valid;
  wire [`CHX_RSP_W-1:0] m_rsp_flit;
  logic m_rsp_crd;
  wire m_dat_valid;
  wire [`CHX_DATH_W-1:0] m_dat_flit;
  wire [`CHX_RDF_W:0] m_dat_slot;
  wire [`CHX_LINE_W-1:0] m_dat_addr;
  logic m_dat_crd;
  wire ar_valid;
  wire [`CHX_ARID_W-1:0] ar_id;
  wire [`CHX_LINE_W-1:0] ar_line;
  logic ar_crd;
  wire aw_valid;
  wire [`CHX_AWID_W-1:0] aw_id;
  wire [`CHX_LINE_W-1:0] aw_line;
  logic aw_crd;
  wire w_valid;
  wire [`CHX_DBL_W-1:0] w_line;
  wire w_beat;
  wire w_gen;
  wire [`CHX_BE_W-1:0] w_strb;
  wire w_last;
  wire [`CHX_LINE_W-1:0] w_addr;
  wire dbw_valid;
  wire [`CHX_DBL_W-1:0] dbw_line;
  wire dbw_beat;
  wire dbw_gen;
  wire [`CHX_BE_W-1:0] dbw_take;
  wire [`CHX_DB_WORDS-1:0] dbw_merge;
  wire [`CHX_LINE_W-1:0] dbw_addr;
  logic w_crd;
  wire rready;
  logic r_event;
  logic [`CHX_ARID_W-1:0] r_id;
  logic [1:0] r_resp;
  logic r_last;
  wire bready;
  logic b_event;
  logic [`CHX_AWID_W-1:0] b_id;
  logic [1:0] b_resp;
  wire ram_rd_en;
  wire [`CHX_BANK_W-1:0] ram_rd_bank;
  wire [`CHX_INDEX_W-1:0] ram_rd_index;
  logic [`CHX_RAM_W-1:0] ram_rd_data;
  wire ram_wr_en;
  wire [`CHX_BANK_W-1:0] ram_wr_bank;
  wire [`CHX_INDEX_W-1:0] ram_wr_index;
  wire [`CHX_RAM_W-1:0] ram_wr_data;
  logic cfg_scrub_en;
  logic [15:0] cfg_scrub_interval;
  wire acc_valid;
  wire [TRK_W-1:0] acc_trk;
  wire [`CHX_AGENT_W-1:0] acc_agent;
  wire [`CHX_TXNID_W-1:0] acc_txnid;
  wire rel_valid;
  wire [TRK_W-1:0] rel_trk;
  wire ev_move_valid;
  wire [TRK_W-1:0] ev_move_trk;
  wire [`CHX_RDQ_W-1:0] ev_move_rdq;
  wire [`CHX_AGENT_W-1:0] ev_move_agent;
  wire [`CHX_TXNID_W-1:0] ev_move_txnid;
  wire ev_move_ack;
  wire rdq_rel_valid;
  wire [`CHX_RDQ_W-1:0] rdq_rel_idx;
  wire ev_ecc_ce_valid;
  wire ev_ecc_ue_valid;
  wire [`CHX_SET_W-1:0] ev_ecc_set;
  wire [WAY_W-1:0] ev_ecc_way;
  wire [`CHX_ECC_W-1:0] ev_ecc_syndrome;
  wire ev_ecc_index_err;
  wire [WAY_W-1:0] ev_ecc_ce_way;
  wire [`CHX_ECC_W-1:0] ev_ecc_ce_syndrome;
  wire [WAY_W:0] ev_ecc_ce_count;
  wire [WAY_W:0] ev_ecc_ue_count;
  wire ev_axi_err_valid;
  wire ev_axi_err_write;
  wire [`CHX_ARID_W-1:0] ev_axi_err_id;
  wire [1:0] ev_axi_err_resp;
  wire ev_proto_err_valid;
  wire ev_quar_overflow;
  wire [`CHX_QUAR_DEPTH-1:0] quar_valid;
  wire [`CHX_QUAR_DEPTH*`CHX_SET_W-1:0] quar_set;
  wire [`CHX_QUAR_DEPTH-1:0] quar_rebuild;
  wire ev_proto_err_more;
  wire [`CHX_AGENT_W-1:0] ev_proto_err_agent;
  wire [`CHX_PCHAN_W-1:0] ev_proto_err_chan;
  wire [`CHX_DAT_OP_W-1:0] ev_proto_err_opcode;
  wire [`CHX_PERR_W-1:0] ev_proto_err_reason;
  wire core_ready;

  chx_slice_core u_core (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_req_valid        (s_req_valid),
      .s_req_flit         (s_req_flit),
      .s_req_crd          (s_req_crd),
      .s_rsp_valid        (s_rsp_valid),
      .s_rsp_flit         (s_rsp_flit),
      .s_rsp_crd          (s_rsp_crd),
      .s_dat_valid        (s_dat_valid),
      .s_dat_flit         (s_dat_flit),
      .s_dat_crd          (s_dat_crd),
      .m_snp_valid        (m_snp_valid),
      .m_snp_flit         (m_snp_flit),
      .m_snp_crd          (m_snp_crd),
      .m_rsp_valid        (m_rsp_valid),
      .m_rsp_flit         (m_rsp_flit),
      .m_rsp_crd          (m_rsp_crd),
      .m_dat_valid        (m_dat_valid),
      .m_dat_flit         (m_dat_flit),
      .m_dat_slot         (m_dat_slot),
      .m_dat_addr         (m_dat_addr),
      .m_dat_crd          (m_dat_crd),
      .ar_valid           (ar_valid),
      .ar_id              (ar_id),
      .ar_line            (ar_line),
      .ar_crd             (ar_crd),
      .aw_valid           (aw_valid),
      .aw_id              (aw_id),
      .aw_line            (aw_line),
      .aw_crd             (aw_crd),
      .w_valid            (w_valid),
      .w_line             (w_line),
      .w_beat             (w_beat),
      .w_gen              (w_gen),
      .w_strb             (w_strb),
      .w_last             (w_last),
      .w_addr             (w_addr),
      .w_crd              (w_crd),
      .dbw_valid          (dbw_valid),
      .dbw_line           (dbw_line),
      .dbw_beat           (dbw_beat),
      .dbw_gen            (dbw_gen),
      .dbw_take           (dbw_take),
      .dbw_merge          (dbw_merge),
      .dbw_addr           (dbw_addr),
      .rready             (rready),
      .r_event            (r_event),
      .r_id               (r_id),
      .r_resp             (r_resp),
      .r_last             (r_last),
      .bready             (bready),
      .b_event            (b_event),
      .b_id               (b_id),
      .b_resp             (b_resp),
      .ram_rd_en          (ram_rd_en),
      .ram_rd_bank        (ram_rd_bank),
      .ram_rd_index       (ram_rd_index),
      .ram_rd_data        (ram_rd_data),
      .ram_wr_en          (ram_wr_en),
      .ram_wr_bank        (ram_wr_bank),
      .ram_wr_index       (ram_wr_index),
      .ram_wr_data        (ram_wr_data),
      .cfg_scrub_en       (cfg_scrub_en),
      .cfg_scrub_interval (cfg_scrub_interval),
      .acc_valid          (acc_valid),
      .acc_trk            (acc_trk),
      .acc_agent          (acc_agent),
      .acc_txnid          (acc_txnid),
      .rel_valid          (rel_valid),
      .rel_trk            (rel_trk),
      .ev_move_valid      (ev_move_valid),
      .ev_move_trk        (ev_move_trk),
      .ev_move_rdq        (ev_move_rdq),
      .ev_move_agent      (ev_move_agent),
      .ev_move_txnid      (ev_move_txnid),
      .ev_move_ack        (ev_move_ack),
      .rdq_rel_valid      (rdq_rel_valid),
      .rdq_rel_idx        (rdq_rel_idx),
      .ev_ecc_ce_valid    (ev_ecc_ce_valid),
      .ev_ecc_ue_valid    (ev_ecc_ue_valid),
      .ev_ecc_set         (ev_ecc_set),
      .ev_ecc_way         (ev_ecc_way),
      .ev_ecc_syndrome    (ev_ecc_syndrome),
      .ev_ecc_index_err   (ev_ecc_index_err),
      .ev_ecc_ce_way      (ev_ecc_ce_way),
      .ev_ecc_ce_syndrome (ev_ecc_ce_syndrome),
      .ev_ecc_ce_count    (ev_ecc_ce_count),
      .ev_ecc_ue_count    (ev_ecc_ue_count),
      .ev_axi_err_valid   (ev_axi_err_valid),
      .ev_axi_err_write   (ev_axi_err_write),
      .ev_axi_err_id      (ev_axi_err_id),
      .ev_axi_err_resp    (ev_axi_err_resp),
      .ev_proto_err_valid (ev_proto_err_valid),
      .ev_quar_overflow   (ev_quar_overflow),
      .quar_valid         (quar_valid),
      .quar_set           (quar_set),
      .quar_rebuild       (quar_rebuild),
      .ev_proto_err_more  (ev_proto_err_more),
      .ev_proto_err_agent (ev_proto_err_agent),
      .ev_proto_err_chan  (ev_proto_err_chan),
      .ev_proto_err_opcode(ev_proto_err_opcode),
      .ev_proto_err_reason(ev_proto_err_reason),
      .core_ready         (core_ready)
  );

  // Tag RAM, read-first, with the read data in the next cycle
  logic [`CHX_RAM_W-1:0] ram[ROWS];

  always @(posedge clk) begin
    if (ram_rd_en) ram_rd_data <= ram[{ram_rd_index, ram_rd_bank}];
    if (ram_wr_en) ram[{ram_wr_index, ram_wr_bank}] <= ram_wr_data;
  end

  // Bookkeeping
  int passed = 0;
  int failed = 0;
  int errors = 0;
  string test_name = "startup";

  task automatic error(string what);
    errors++;
    if (errors <= 8) $display("FAIL %s: %s", test_name, what);
  endtask

  task automatic end_test();
    if (errors == 0) begin
      passed++;
      $display("PASS %s", test_name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", test_name, errors);
    end
    errors = 0;
  endtask

  // Every agent stays idle, and the memory and the agents return no credits
  initial begin
    s_req_valid = '0;
    s_req_flit = '0;
    s_rsp_valid = '0;
    s_rsp_flit = '0;
    s_dat_valid = '0;
    s_dat_flit = '0;
    m_snp_crd = '0;
    m_rsp_crd = '0;
    m_dat_crd = '0;
    ar_crd = '0;
    aw_crd = '0;
    w_crd = '0;
    r_event = '0;
    r_id = '0;
    r_resp = '0;
    r_last = '0;
    b_event = '0;
    b_id = '0;
    b_resp = '0;
    cfg_scrub_en = '0;
    cfg_scrub_interval = '0;
  end

  // Reset of the given length, then the sweep and the credits of an idle slice. Each set must be
  // written exactly once, core_ready must rise no earlier than one cycle per set and stay high,
  // and no credit, RREADY or BREADY may come before it.
  task automatic start(int length);
    int writes[ROWS];
    int ready_cycle = -1;
    int first_credit = -1;
    int req_credits = 0;
    int rsp_credits[2] = '{0, 0};
    int dat_credits = 0;
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    repeat (length) begin
      @(posedge clk);
      #2;
      if (core_ready !== 1'b0) error("core_ready in reset");
    end
    #1;
    rst_n = 1'b1;
    foreach (writes[row]) writes[row] = 0;
    // cycle counts the clock edges since the release, so the first sampled edge is cycle 1
    for (int cycle = 1; cycle <= RUN_CYCLES; cycle++) begin
      @(posedge clk);
      #2;
      if (ram_wr_en === 1'b1) writes[{ram_wr_index, ram_wr_bank}]++;
      if (ready_cycle < 0 && core_ready === 1'b1) ready_cycle = cycle;
      if (ready_cycle >= 0 && core_ready !== 1'b1)
        error($sformatf("core_ready fell in cycle %0d", cycle));
      if (ready_cycle < 0 && (s_req_crd || (|s_rsp_crd) || s_dat_crd || rready || bready))
        error($sformatf("credit or ready in cycle %0d before core_ready", cycle));
      if (dbw_valid !== 1'b0 || w_valid !== 1'b0 || m_dat_valid !== 1'b0)
        error($sformatf("line-data command in cycle %0d of an idle slice", cycle));
      if (first_credit < 0 && s_req_crd) first_credit = cycle;
      req_credits += int'(s_req_crd);
      rsp_credits[0] += int'(s_rsp_crd[0]);
      rsp_credits[1] += int'(s_rsp_crd[1]);
      dat_credits += int'(s_dat_crd);
    end
    if (ready_cycle < 0) error("core_ready never rose");
    else if (ready_cycle < ROWS) error($sformatf("core_ready after %0d cycles", ready_cycle));
    if (first_credit < 0 || first_credit > FIRST_CREDIT_LIMIT)
      error($sformatf("first request credit in cycle %0d", first_credit));
    foreach (writes[row])
      if (writes[row] != 1) error($sformatf("set %0d written %0d times", row, writes[row]));
    if (req_credits != `CHX_REQ_DEPTH || rsp_credits[0] != `CHX_RSP_DEPTH ||
        rsp_credits[1] != `CHX_RSP_DEPTH || dat_credits != `CHX_DAT_DEPTH)
      error(
          $sformatf(
          "credits %0d, %0d and %0d, %0d", req_credits, rsp_credits[0], rsp_credits[1], dat_credits
          ));
  endtask

  initial begin
    test_name = "reset_from_random_state";
    start(1);
    end_test();

    // a second reset in mid-sweep starts the sweep again
    test_name = "reset_mid_sweep";
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    repeat (500) @(posedge clk);
    start(3);
    end_test();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "slice core test failed");
    $finish;
  end

endmodule
