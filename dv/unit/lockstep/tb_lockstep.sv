// Lockstep shell unit test on chx_hn with stub cores

`include "chx_defines.vh"

module tb_lockstep;

  localparam S = `CHX_NUM_SLICES;
  localparam AR_W = `CHX_ARID_W + `CHX_LINE_W;
  localparam AW_W = `CHX_AWID_W + `CHX_LINE_W;
  localparam DAT_CMP_W = `CHX_DATH_W + `CHX_RDF_W + 2 + `CHX_LINE_W;
  localparam W_W = `CHX_DBL_W + 3 + `CHX_BE_W + 1 + `CHX_LINE_W;
  localparam W_PORT_W = `CHX_DATA_W + `CHX_BE_W + 1;
  localparam W_SIDE_W = `CHX_DBL_W + 3 + `CHX_BE_W + `CHX_DB_WORDS + 1 + `CHX_LINE_W;
  localparam DBW_W = `CHX_DBL_W + 3 + `CHX_BE_W + `CHX_DB_WORDS + `CHX_LINE_W;
  localparam GROUPS = `CHX_CMP_GROUPS;
  // compare cycle of a W command to its push into the W port buffer, and port cycle of an s_dat
  // beat to the compare cycle of its write command
  localparam WRD_LAT = 2;
  localparam PAYLOAD_DELAY = `CHX_DBW_LAT + 2;
  localparam RAM_RD_W = `CHX_BANK_W + `CHX_INDEX_W;
  localparam RAM_WR_W = `CHX_BANK_W + `CHX_INDEX_W + `CHX_RAM_W;
  localparam SEED_W = `CHX_TXNID_W + `CHX_LINE_W;
  localparam SPARE_W = `CHX_RAM_W - `CHX_ROW_W - 3 * `CHX_SET_W;
  localparam QUAR_ENTRY_W = 2 + `CHX_SET_W;
  localparam QUAR_VIEW_W = `CHX_QUAR_DEPTH * QUAR_ENTRY_W + 1;

  localparam [11:0] REG_ID = 12'h000;
  localparam [11:0] REG_CTRL = 12'h004;
  localparam [11:0] REG_SCRUB_INTERVAL = 12'h008;
  localparam [11:0] REG_STATUS = 12'h00C;
  localparam [11:0] REG_FAULT_CAUSE = 12'h010;
  localparam [11:0] REG_QUAR_ENTRY0 = 12'h100;
  localparam [31:0] ID_VALUE = 32'h4348_0100;

  // Clock, reset and ports
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  logic [S-1:0] s_req_valid;
  logic [S*`CHX_REQ_W-1:0] s_req_flit;
  wire [S-1:0] s_req_crd;
  logic [S*2-1:0] s_rsp_valid;
  logic [S*2*`CHX_RSP_W-1:0] s_rsp_flit;
  wire [S*2-1:0] s_rsp_crd;
  logic [S-1:0] s_dat_valid;
  logic [S*`CHX_DAT_W-1:0] s_dat_flit;
  wire [S-1:0] s_dat_crd;
  wire [S-1:0] m_snp_valid;
  wire [S*`CHX_SNP_W-1:0] m_snp_flit;
  logic [S-1:0] m_snp_crd;
  wire [S-1:0] m_rsp_valid;
  wire [S*`CHX_RSP_W-1:0] m_rsp_flit;
  logic [S-1:0] m_rsp_crd;
  wire [S-1:0] m_dat_valid;
  wire [S*`CHX_DAT_W-1:0] m_dat_flit;
  logic [S-1:0] m_dat_crd;
  wire [S-1:0] arvalid;
  logic [S-1:0] arready;
  wire [S*`CHX_ARID_W-1:0] arid;
  wire [S*`CHX_AXI_ADDR_W-1:0] araddr;
  wire [S*8-1:0] arlen;
  wire [S*3-1:0] arsize;
  wire [S*2-1:0] arburst;
  wire [S-1:0] awvalid;
  logic [S-1:0] awready;
  wire [S*`CHX_AWID_W-1:0] awid;
  wire [S*`CHX_AXI_ADDR_W-1:0] awaddr;
  wire [S*8-1:0] awlen;
  wire [S*3-1:0] awsize;
  wire [S*2-1:0] awburst;
  wire [S-1:0] wvalid;
  logic [S-1:0] wready;
  wire [S*`CHX_DATA_W-1:0] wdata;
  wire [S*`CHX_BE_W-1:0] wstrb;
  wire [S-1:0] wlast;
  logic [S-1:0] rvalid;
  wire [S-1:0] rready;
  logic [S*`CHX_ARID_W-1:0] rid;
  logic [S*`CHX_DATA_W-1:0] rdata;
  logic [S*2-1:0] rresp;
  logic [S-1:0] rlast;
  logic [S-1:0] bvalid;
  wire [S-1:0] bready;
  logic [S*`CHX_AWID_W-1:0] bid;
  logic [S*2-1:0] bresp;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [`CHX_APB_ADDR_W-1:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire [S-1:0] fault;
  wire [S-1:0] irq;

  chx_hn dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_req_valid  (s_req_valid),
      .s_req_flit   (s_req_flit),
      .s_req_crd    (s_req_crd),
      .s_rsp_valid  (s_rsp_valid),
      .s_rsp_flit   (s_rsp_flit),
      .s_rsp_crd    (s_rsp_crd),
      .s_dat_valid  (s_dat_valid),
      .s_dat_flit   (s_dat_flit),
      .s_dat_crd    (s_dat_crd),
      .m_snp_valid  (m_snp_valid),
      .m_snp_flit   (m_snp_flit),
      .m_snp_crd    (m_snp_crd),
      .m_rsp_valid  (m_rsp_valid),
      .m_rsp_flit   (m_rsp_flit),
      .m_rsp_crd    (m_rsp_crd),
      .m_dat_valid  (m_dat_valid),
      .m_dat_flit   (m_dat_flit),
      .m_dat_crd    (m_dat_crd),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_arid   (arid),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .m_axi_arsize (arsize),
      .m_axi_arburst(arburst),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_awid   (awid),
      .m_axi_awaddr (awaddr),
      .m_axi_awlen  (awlen),
      .m_axi_awsize (awsize),
      .m_axi_awburst(awburst),
      .m_axi_wvalid (wvalid),
      .m_axi_wready (wready),
      .m_axi_wdata  (wdata),
      .m_axi_wstrb  (wstrb),
      .m_axi_wlast  (wlast),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready),
      .m_axi_rid    (rid),
      .m_axi_rdata  (rdata),
      .m_axi_rresp  (rresp),
      .m_axi_rlast  (rlast),
      .m_axi_bvalid (bvalid),
      .m_axi_bready (bready),
      .m_axi_bid    (bid),
      .m_axi_bresp  (bresp),
      .s_apb_psel   (psel),
      .s_apb_penable(penable),
      .s_apb_pwrite (pwrite),
      .s_apb_paddr  (paddr),
      .s_apb_pwdata (pwdata),
      .s_apb_pstrb  (pstrb),
      .s_apb_prdata (prdata),
      .s_apb_pready (pready),
      .s_apb_pslverr(pslverr),
      .fault        (fault),
      .irq          (irq)
  );

  // Core outputs of slice 0, as the comparator sees them
  typedef struct packed {
    logic [7:0] status;
    logic snp_v;
    logic [`CHX_SNP_W-1:0] snp;
    logic rsp_v;
    logic [`CHX_RSP_W-1:0] rsp;
    logic dat_v;
    logic [DAT_CMP_W-1:0] dat;
    logic ar_v;
    logic [AR_W-1:0] ar;
    logic aw_v;
    logic [AW_W-1:0] aw;
    logic w_v;
    logic [W_W-1:0] w;
    logic dbw_v;
    logic [DBW_W-1:0] dbw;
    logic rd_v;
    logic [RAM_RD_W-1:0] rd;
    logic wr_v;
    logic [RAM_WR_W-1:0] wr;
    logic acc_v;
    logic [6+`CHX_AGENT_W+`CHX_TXNID_W-1:0] acc;
    logic rel_v;
    logic [5:0] rel;
    logic [1:0] ecc_v;
    logic [`CHX_SET_W+4+`CHX_ECC_W:0] ecc;
    logic axe_v;
    logic axe;
    logic mv_v;
    logic [6+6+`CHX_AGENT_W+`CHX_TXNID_W:0] mv;
    logic rq_v;
    logic [5:0] rq;
    logic [QUAR_VIEW_W-1:0] quar;
  } core_out_t;

  // Quarantine table as it is compared: per entry VALID, REBUILD and the SET masked by VALID,
  // then the overflow event
  function automatic logic [QUAR_VIEW_W-1:0] quar_view(
      logic [`CHX_QUAR_DEPTH-1:0] valid, logic [`CHX_QUAR_DEPTH-1:0] rebuild,
      logic [`CHX_QUAR_DEPTH*`CHX_SET_W-1:0] set, logic overflow);
    logic [QUAR_VIEW_W-1:0] view;
    view[QUAR_VIEW_W-1] = overflow;
    for (int q = 0; q < `CHX_QUAR_DEPTH; q++)
      view[q*QUAR_ENTRY_W+:QUAR_ENTRY_W] = {
        valid[q], rebuild[q], set[q*`CHX_SET_W+:`CHX_SET_W] & {`CHX_SET_W{valid[q]}}
      };
    return view;
  endfunction

  `define CORE_OUT(C) '{ \
    status: {C.s_req_crd, C.s_rsp_crd, C.s_dat_crd, C.rready, C.bready, C.ev_proto_err_valid, \
             C.core_ready}, \
    snp_v: C.m_snp_valid, snp: C.m_snp_flit, rsp_v: C.m_rsp_valid, rsp: C.m_rsp_flit, \
    dat_v: C.m_dat_valid, dat: {C.m_dat_flit, C.m_dat_slot, C.m_dat_addr}, \
    ar_v: C.ar_valid, \
    ar: {C.ar_id, C.ar_line}, aw_v: C.aw_valid, aw: {C.aw_id, C.aw_line}, w_v: C.w_valid, \
    w: {C.w_line, C.w_beat, C.w_gen, C.w_strb, C.w_last, C.w_addr}, dbw_v: C.dbw_valid, \
    dbw: {C.dbw_line, C.dbw_beat, C.dbw_gen, C.dbw_take, C.dbw_merge, C.dbw_addr}, \
    rd_v: C.ram_rd_en, rd: {C.ram_rd_bank, C.ram_rd_index}, wr_v: C.ram_wr_en, \
    wr: {C.ram_wr_bank, C.ram_wr_index, C.ram_wr_data}, acc_v: C.acc_valid, \
    acc: {C.acc_trk, C.acc_agent, C.acc_txnid}, rel_v: C.rel_valid, rel: C.rel_trk, \
    ecc_v: {C.ev_ecc_ce_valid, C.ev_ecc_ue_valid}, \
    ecc: {C.ev_ecc_set, C.ev_ecc_way, C.ev_ecc_syndrome, C.ev_ecc_index_err}, \
    axe_v: C.ev_axi_err_valid, axe: C.ev_axi_err_write, mv_v: C.ev_move_valid, \
    mv: {C.ev_move_trk, C.ev_move_rdq, C.ev_move_agent, C.ev_move_txnid, C.ev_move_ack}, \
    rq_v: C.rdq_rel_valid, rq: C.rdq_rel_idx, \
    quar: quar_view(C.quar_valid, C.quar_rebuild, C.quar_set, C.ev_quar_overflow)}

  `define CORE_IN(C) { \
    C.s_req_valid, C.s_req_flit, C.s_rsp_valid, C.s_rsp_flit, C.s_dat_valid, C.s_dat_flit, \
    C.m_snp_crd, C.m_rsp_crd, C.m_dat_crd, C.ar_crd, C.aw_crd, C.w_crd, C.r_event, C.r_id, \
    C.r_resp, C.r_last, C.b_event, C.b_id, C.b_resp, C.ram_rd_data, C.cfg_scrub_en, \
    C.cfg_scrub_interval}

  localparam IN_W = 1 + `CHX_REQ_W + 2 + 2 * `CHX_RSP_W + 1 + `CHX_DATH_W + 6 + 1 + `CHX_ARID_W +
      2 + 1 + 1 + `CHX_AWID_W + 2 + `CHX_RAM_W + 1 + 16;
  localparam RB_W = 1 + `CHX_ARID_W + 2 + 1 + 1 + `CHX_AWID_W + 2;

  // A payload counts only while its valid is set
  function automatic bit copies_differ(core_out_t a, core_out_t b);
    if (a.status != b.status) return 1;
    if (a.snp_v != b.snp_v || (a.snp_v && a.snp != b.snp)) return 1;
    if (a.rsp_v != b.rsp_v || (a.rsp_v && a.rsp != b.rsp)) return 1;
    if (a.dat_v != b.dat_v || (a.dat_v && a.dat != b.dat)) return 1;
    if (a.ar_v != b.ar_v || (a.ar_v && a.ar != b.ar)) return 1;
    if (a.aw_v != b.aw_v || (a.aw_v && a.aw != b.aw)) return 1;
    if (a.w_v != b.w_v || (a.w_v && a.w != b.w)) return 1;
    if (a.dbw_v != b.dbw_v || (a.dbw_v && a.dbw != b.dbw)) return 1;
    if (a.wr_v != b.wr_v || (a.wr_v && a.wr != b.wr)) return 1;
    if (a.acc_v != b.acc_v || (a.acc_v && a.acc != b.acc)) return 1;
    if (a.rel_v != b.rel_v || (a.rel_v && a.rel != b.rel)) return 1;
    if (a.ecc_v != b.ecc_v || ((|a.ecc_v) && a.ecc != b.ecc)) return 1;
    if (a.axe_v != b.axe_v || (a.axe_v && a.axe != b.axe)) return 1;
    if (a.mv_v != b.mv_v || (a.mv_v && a.mv != b.mv)) return 1;
    if (a.rq_v != b.rq_v || (a.rq_v && a.rq != b.rq)) return 1;
    if (a.quar != b.quar) return 1;
    return 0;
  endfunction

  // The tag-RAM read address is compared one cycle later than the other groups, from registered
  // copies of both sides
  function automatic bit read_differs(core_out_t a, core_out_t b);
    return a.rd_v != b.rd_v || (a.rd_v && a.rd != b.rd);
  endfunction

  // Names of the groups in which two output sets differ
  function automatic string differing_fields(core_out_t a, core_out_t b);
    string names = "";
    if (a.status != b.status) names = {names, $sformatf(" status(%b/%b)", a.status, b.status)};
    if (a.snp_v != b.snp_v || (a.snp_v && a.snp != b.snp)) names = {names, " snp"};
    if (a.rsp_v != b.rsp_v || (a.rsp_v && a.rsp != b.rsp)) names = {names, " rsp"};
    if (a.dat_v != b.dat_v || (a.dat_v && a.dat != b.dat)) names = {names, " dat"};
    if (a.ar_v != b.ar_v || (a.ar_v && a.ar != b.ar)) names = {names, " ar"};
    if (a.aw_v != b.aw_v || (a.aw_v && a.aw != b.aw)) names = {names, " aw"};
    if (a.w_v != b.w_v || (a.w_v && a.w != b.w)) names = {names, " w"};
    if (a.dbw_v != b.dbw_v || (a.dbw_v && a.dbw != b.dbw)) names = {names, " dbw"};
    if (a.wr_v != b.wr_v || (a.wr_v && a.wr != b.wr)) names = {names, " ram_wr"};
    if (a.acc_v != b.acc_v || (a.acc_v && a.acc != b.acc)) names = {names, " acc"};
    if (a.rel_v != b.rel_v || (a.rel_v && a.rel != b.rel)) names = {names, " rel"};
    if (a.ecc_v != b.ecc_v || ((|a.ecc_v) && a.ecc != b.ecc)) names = {names, " ecc"};
    if (a.axe_v != b.axe_v || (a.axe_v && a.axe != b.axe)) names = {names, " axi_err"};
    if (a.mv_v != b.mv_v || (a.mv_v && a.mv != b.mv)) names = {names, " move"};
    if (a.rq_v != b.rq_v || (a.rq_v && a.rq != b.rq)) names = {names, " rdq_rel"};
    if (a.quar != b.quar) names = {names, " quar"};
    return names;
  endfunction

  // Row the stub writes for a request
  function automatic logic [`CHX_RAM_W-1:0] stub_row(logic [`CHX_SET_W-1:0] set,
                                                     logic [SEED_W-1:0] seed);
    logic [`CHX_ROW_W-1:0] row;
    for (int i = 0; i < `CHX_ROW_W; i++) row[i] = seed[i%SEED_W];
    return {{SPARE_W{1'b0}}, set, row[`CHX_ROW_M2], set, row[`CHX_ROW_M1], set, row[`CHX_ROW_M0]};
  endfunction

  // Bookkeeping
  int cycle = 0;
  int passed = 0;
  int failed = 0;
  int errors = 0;
  string test_name = "startup";

  task automatic error(string what);
    errors++;
    if (errors <= 8) $display("[%0d] FAIL %s: %s", cycle, test_name, what);
  endtask

  task automatic begin_test(string name);
    test_name = name;
    errors = 0;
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

  // Stimulus knobs. With +real_core the tests that rely on the stub's behaviour are skipped.
  bit real_core = $test$plusargs("real_core");
  bit show_divergence = $test$plusargs("show_divergence");
  bit traffic = 1'b1;
  bit quiet_req0 = 1'b0;
  bit hold_ar0 = 1'b0;
  bit hold_w0 = 1'b0;
  bit hold_aw0 = 1'b0;
  bit aw_waits_w0 = 1'b0;
  int aw_accepted0 = 0;
  logic directed_req_valid = 1'b0;
  logic [`CHX_REQ_W-1:0] directed_req_flit = '0;

  function automatic logic [31:0] rand32();
    return $urandom;
  endfunction

  task automatic drive_inputs();
    for (int k = 0; k < S; k++) begin
      s_req_valid[k] = traffic && ($urandom_range(3) == 0);
      for (int i = 0; i < `CHX_REQ_W; i += 32) s_req_flit[k*`CHX_REQ_W+i+:32] = rand32();
      s_rsp_valid[k*2+:2] = traffic ? 2'($urandom_range(3)) : 2'b00;
      for (int i = 0; i < 2 * `CHX_RSP_W; i += 32) s_rsp_flit[k*2*`CHX_RSP_W+i+:32] = rand32();
      s_dat_valid[k] = traffic && ($urandom_range(1) != 0);
      for (int i = 0; i < `CHX_DAT_W; i += 32) s_dat_flit[k*`CHX_DAT_W+i+:32] = rand32();
      m_snp_crd[k] = traffic && ($urandom_range(1) != 0);
      m_rsp_crd[k] = traffic && ($urandom_range(1) != 0);
      m_dat_crd[k] = traffic && ($urandom_range(1) != 0);
      arready[k] = $urandom_range(2) != 0;
      awready[k] = $urandom_range(2) != 0;
      wready[k] = $urandom_range(2) != 0;
      rvalid[k] = traffic && ($urandom_range(1) != 0);
      rid[k*`CHX_ARID_W+:`CHX_ARID_W] = 5'($urandom);
      for (int i = 0; i < `CHX_DATA_W; i += 32) rdata[k*`CHX_DATA_W+i+:32] = rand32();
      rresp[k*2+:2] = 2'($urandom);
      rlast[k] = 1'($urandom);
      bvalid[k] = traffic && ($urandom_range(1) != 0);
      bid[k*`CHX_AWID_W+:`CHX_AWID_W] = 4'($urandom);
      bresp[k*2+:2] = 2'($urandom);
    end
    if (real_core) drive_protocol();
    if (quiet_req0) begin
      s_req_valid[0] = directed_req_valid;
      s_req_flit[0+:`CHX_REQ_W] = directed_req_flit;
    end
    if (hold_ar0) arready[0] = 1'b0;
    if (hold_w0) wready[0] = 1'b0;
    if (hold_aw0) awready[0] = 1'b0;
    // a memory that asserts AWREADY only once it has seen a W beat of the burst, as AXI allows
    if (aw_waits_w0) awready[0] = awready[0] && (wvalid[0] || w_owed < 0);
  endtask

  // With the real core, agents and memory keep to the protocol: requests only with a credit,
  // credits returned for every flit received, and R and B only for accepted AR and W bursts.
  // Agents send no responses or data, so transactions that need them stay open.
  int req_credit[S];
  int owed_credit[S][3];
  int r_beat[S];
  int w_done[S];
  logic [`CHX_ARID_W-1:0] ar_ids[S][$];
  logic [`CHX_AWID_W-1:0] aw_ids[S][$];
  logic [`CHX_AWID_W-1:0] b_ids[S][$];

  task automatic drive_protocol();
    logic [ `CHX_REQ_W-1:0] flit;
    logic [`CHX_LINE_W-1:0] line;
    for (int k = 0; k < S; k++) begin
      flit = s_req_flit[k*`CHX_REQ_W+:`CHX_REQ_W];
      line = flit[`CHX_REQ_ADDR];
      line[`CHX_LINE_SLICE] = 2'(k);
      flit[`CHX_REQ_ADDR] = line;
      flit[`CHX_REQ_OPCODE] = 4'($urandom_range(6));
      flit[`CHX_REQ_SRCID] = 4'($urandom_range(11));
      flit[`CHX_REQ_EXCL] = 1'b0;
      flit[`CHX_REQ_ORDER] = 1'b0;
      flit[`CHX_REQ_ALLOWRETRY] = 1'b1;
      s_req_flit[k*`CHX_REQ_W+:`CHX_REQ_W] = flit;
      s_req_valid[k] = traffic && (req_credit[k] > 0) && ($urandom_range(3) == 0);
      if (s_req_valid[k]) req_credit[k]--;
      s_rsp_valid[k*2+:2] = 2'b00;
      s_dat_valid[k] = 1'b0;
      m_snp_crd[k] = owed_credit[k][0] > 0;
      m_rsp_crd[k] = owed_credit[k][1] > 0;
      m_dat_crd[k] = owed_credit[k][2] > 0;
      for (int ch = 0; ch < 3; ch++) if (owed_credit[k][ch] > 0) owed_credit[k][ch]--;
      rvalid[k] = ar_ids[k].size() != 0;
      if (rvalid[k]) rid[k*`CHX_ARID_W+:`CHX_ARID_W] = ar_ids[k][0];
      rlast[k] = r_beat[k] == 1;
      rresp[k*2+:2] = `CHX_AXI_OKAY;
      rdata[k*`CHX_DATA_W+:`CHX_DATA_W] = {8{24'(k), rid[k*`CHX_ARID_W+:`CHX_ARID_W], 3'(r_beat[k])}};
      bvalid[k] = b_ids[k].size() != 0;
      if (bvalid[k]) bid[k*`CHX_AWID_W+:`CHX_AWID_W] = b_ids[k][0];
      bresp[k*2+:2] = `CHX_AXI_OKAY;
    end
  endtask

  task automatic observe_protocol();
    for (int k = 0; k < S; k++) begin
      if (!rst_n) begin
        req_credit[k] = 0;
        for (int ch = 0; ch < 3; ch++) owed_credit[k][ch] = 8;
        r_beat[k] = 0;
        w_done[k] = 0;
        ar_ids[k].delete();
        aw_ids[k].delete();
        b_ids[k].delete();
        continue;
      end
      if (s_req_crd[k]) req_credit[k]++;
      if (m_snp_valid[k]) owed_credit[k][0]++;
      if (m_rsp_valid[k]) owed_credit[k][1]++;
      if (m_dat_valid[k]) owed_credit[k][2]++;
      if (arvalid[k] && arready[k]) ar_ids[k].push_back(arid[k*`CHX_ARID_W+:`CHX_ARID_W]);
      if (rvalid[k] && rready[k]) begin
        if (r_beat[k] == 1) void'(ar_ids[k].pop_front());
        r_beat[k] = 1 - r_beat[k];
      end
      if (awvalid[k] && awready[k]) aw_ids[k].push_back(awid[k*`CHX_AWID_W+:`CHX_AWID_W]);
      if (wvalid[k] && wready[k] && wlast[k]) w_done[k]++;
      while (w_done[k] > 0 && aw_ids[k].size() != 0) begin
        b_ids[k].push_back(aw_ids[k].pop_front());
        w_done[k]--;
      end
      if (bvalid[k] && bready[k]) void'(b_ids[k].pop_front());
    end
  endtask

  // Reference model of slice 0's shell
  core_out_t main_hist[8];
  core_out_t shadow_last;
  bit rst_hist[4];
  bit model_fenced = 1'b0;
  int fence_age = 0;
  bit ar_kept = 1'b0;
  int w_owed = 0;
  int w_waited_for_aw = 0;
  int w_ahead_of_aw = 0;

  // W beats may go to every accepted AW and to the two beats of the AW at the port
  function automatic bit w_open(logic aw_at_port);
    return w_owed > 0 || (aw_at_port && w_owed > -2);
  endfunction
  bit model_started = 1'b0;
  bit expect_port_valid[4];
  bit expect_crd[4];
  bit expect_rready;
  bit expect_bready;
  logic [`CHX_SNP_W-1:0] expect_snp;
  logic [`CHX_RSP_W-1:0] expect_rsp;
  logic [`CHX_DAT_W-1:0] expect_dat;
  logic [`CHX_DATH_W-1:0] dat_head;
  logic [W_W-1:0] w_cmd;
  logic [`CHX_DATA_W-1:0] w_data;
  logic [DBW_W-1:0] dbw_cmd;
  bit inject_fatal = 1'b0;
  int divergent_cycle = -1;
  int blocked_in_divergent = 0;
  logic [AR_W-1:0] ar_queue[$];
  logic [AW_W-1:0] aw_queue[$];
  logic [W_PORT_W-1:0] w_queue[$];
  // W beats compared but not yet pushed into the port buffer, with their push cycle
  logic [W_PORT_W-1:0] w_pending[$];
  int w_pending_cycle[$];
  // line-data buffer and read-data FIFO as the compared commands leave them
  logic [`CHX_DATA_W-1:0] line_model[256];
  logic [`CHX_DATA_W-1:0] fifo_model[8];
  int fifo_pushes = 0;
  logic [`CHX_DATA_W-1:0] s_dat_hist[8];
  logic [RB_W-1:0] rb_last = '0;
  logic [`CHX_RAM_W-1:0] ram_model[`CHX_NUM_SETS];
  bit ram_known[`CHX_NUM_SETS];
  bit other_fault_seen = 1'b0;
  bit forcing_shadow = 1'b0;
  bit pipe_test = 1'b0;
  bit cmp_fence_test = 1'b0;
  int inj_wr_set = -1;
  int inj_rd_set = -1;
  int inj_wr_cycle = -1;
  int inj_rd_cycle = -1;
  logic [`CHX_RAM_W-1:0] inj_mask;
  logic [IN_W-1:0] in_hist[8];
  int reads_checked = 0;
  int w_beats_checked = 0;
  int dat_payloads_checked = 0;

  task automatic check_slice0();
    core_out_t main_now;
    core_out_t shadow_now;
    core_out_t main_old;
    logic [IN_W-1:0] main_in;
    logic [IN_W-1:0] shadow_in;
    logic [`CHX_RAM_W-1:0] rd_flip;
    bit enabled;
    bit late_enabled;
    bit diverged;
    bit fatal;
    bit block;
    logic [`CHX_SET_W-1:0] set;

    main_now = `CORE_OUT(dut.g_slice[0].u_slice.u_core_main);
    shadow_now = `CORE_OUT(dut.g_slice[0].u_slice.u_core_shadow);
    main_old = main_hist[(cycle+6)%8];

    // main inputs straight from the ports, the RAM and the registers, shadow inputs two cycles late
    main_in = `CORE_IN(dut.g_slice[0].u_slice.u_core_main);
    rd_flip = '0;
    if (main_hist[(cycle+7)%8].rd_v &&
        {main_hist[(cycle+7)%8].rd[`CHX_INDEX_W-1:0], main_hist[(cycle+7)%8].rd[RAM_RD_W-1-:2]} ==
        inj_rd_set)
      rd_flip = inj_mask;
    shadow_in = `CORE_IN(dut.g_slice[0].u_slice.u_core_shadow);
    // R and B reach the main core one cycle after their handshake
    if (!pipe_test && model_started && main_in !== {s_req_valid[0], s_req_flit[0+:`CHX_REQ_W],
                     s_rsp_valid[1:0], s_rsp_flit[0+:2*`CHX_RSP_W], s_dat_valid[0],
                     s_dat_flit[0+:`CHX_DATH_W], m_snp_crd[0], m_rsp_crd[0], m_dat_crd[0],
                     arvalid[0] && arready[0], awvalid[0] && awready[0], wvalid[0] && wready[0],
                     rb_last, dut.g_slice[0].u_slice.u_ram_block.tag_rd_data ^ rd_flip,
                     dut.g_slice[0].u_slice.u_regs.scrub_en_reg,
                     dut.g_slice[0].u_slice.u_regs.scrub_interval_reg})
      error("main core inputs");
    if (model_started && cycle >= 2 && !forcing_shadow && !pipe_test &&
        shadow_in !== in_hist[(cycle+6)%8])
      error("shadow inputs are not the main inputs of two cycles earlier");
    if (model_started && dut.g_slice[0].u_slice.u_core_shadow.rst_n !== rst_hist[(cycle+2)%4])
      error("shadow reset");
    in_hist[cycle%8] = main_in;
    rb_last = {rst_n && rvalid[0] && rready[0], rid[0+:`CHX_ARID_W], rresp[1:0], rlast[0],
               rst_n && bvalid[0] && bready[0], bid[0+:`CHX_AWID_W], bresp[1:0]};
    s_dat_hist[cycle%8] = s_dat_flit[`CHX_DAT_DATA];

    // port registers loaded in the previous cycle. From the second fenced cycle on the fault
    // manager drives them, and only the snoop channel must stay idle.
    if (model_started && fence_age == 0) begin
      if (m_snp_valid[0] !== expect_port_valid[0]) error("m_snp_valid");
      if (m_rsp_valid[0] !== expect_port_valid[1]) error("m_rsp_valid");
      if (m_dat_valid[0] !== expect_port_valid[2]) error("m_dat_valid");
      if (expect_port_valid[0] && m_snp_flit[0+:`CHX_SNP_W] !== expect_snp) error("m_snp_flit");
      if (expect_port_valid[1] && m_rsp_flit[0+:`CHX_RSP_W] !== expect_rsp) error("m_rsp_flit");
      if (expect_port_valid[2] && m_dat_flit[0+:`CHX_DAT_W] !== expect_dat) error("m_dat_flit");
      if (expect_port_valid[2]) dat_payloads_checked++;
      if (s_req_crd[0] !== expect_crd[0]) error("s_req_crd");
      if (s_rsp_crd[1:0] !== {expect_crd[1], expect_crd[2]}) error("s_rsp_crd");
      if (s_dat_crd[0] !== expect_crd[3]) error("s_dat_crd");
      if (rready[0] !== expect_rready) error("rready");
      if (bready[0] !== expect_bready) error("bready");
    end
    if (model_started && fence_age > 0 && m_snp_valid[0] !== 1'b0) error("snoop after the fence");
    if (model_started) begin
      if (fault[0] !== model_fenced) error($sformatf("fault line %0d", fault[0]));
      if (irq[0] !== 1'b0) error("irq with every interrupt disabled");
      if (!model_fenced) begin
        if (arvalid[0] !== (ar_queue.size() != 0)) error("arvalid");
        if (awvalid[0] !== (aw_queue.size() != 0)) error("awvalid");
        // a W beat waits until its AW is at the port or accepted
        if (wvalid[0] !== (w_queue.size() != 0 && w_open(awvalid[0]))) error("wvalid");
        if (w_queue.size() != 0 && !w_open(awvalid[0])) w_waited_for_aw++;
        if (wvalid[0] && w_owed <= 0) w_ahead_of_aw++;
      end else if (arvalid[0] !== (ar_kept && ar_queue.size() != 0)) begin
        error("arvalid after the fence");
      end
    end
    ar_kept = arvalid[0] && !arready[0];

    // AXI handshakes this cycle
    if (model_started && arvalid[0] && arready[0] && ar_queue.size() != 0) begin
      logic [AR_W-1:0] head = ar_queue.pop_front();
      // a kept entry can be the corrupt one of a port-buffer test
      if (!model_fenced && (arid[0+:`CHX_ARID_W] !== head[AR_W-1-:`CHX_ARID_W] ||
          araddr[0+:`CHX_AXI_ADDR_W] !== {head[`CHX_LINE_W-1:0], 6'd0} ||
          arlen[7:0] !== 8'd1 || arsize[2:0] !== 3'd5 || arburst[1:0] !== 2'b01))
        error("AR payload");
    end
    if (model_started && awvalid[0] && awready[0] && aw_queue.size() != 0) begin
      logic [AW_W-1:0] head = aw_queue.pop_front();
      if (!model_fenced && (awid[0+:`CHX_AWID_W] !== head[AW_W-1-:`CHX_AWID_W] ||
          awaddr[0+:`CHX_AXI_ADDR_W] !== {head[`CHX_LINE_W-1:0], 6'd0} ||
          awlen[7:0] !== 8'd1 || awsize[2:0] !== 3'd5 || awburst[1:0] !== 2'b01))
        error("AW payload");
    end
    if (model_started && wvalid[0] && wready[0] && !w_open(awvalid[0]))
      error("W beat ahead of its AW");
    if (awvalid[0] && awready[0]) begin
      w_owed += 2;
      aw_accepted0++;
    end
    if (wvalid[0] && wready[0]) w_owed--;
    // in the cycle of a forced port-buffer error the beat may already have lost its strobes
    if (model_started && wvalid[0] && wready[0] && w_queue.size() != 0 && !model_fenced) begin
      logic [W_PORT_W-1:0] head = w_queue.pop_front();
      if ({wdata[0+:`CHX_DATA_W], wstrb[0+:`CHX_BE_W], wlast[0]} !== head &&
          !(inject_fatal && wstrb[0+:`CHX_BE_W] == '0 &&
            {wdata[0+:`CHX_DATA_W], wlast[0]} === {head[W_PORT_W-1-:`CHX_DATA_W], head[0]}))
        error("W payload");
      w_beats_checked++;
    end

    // tag-RAM read data of a read issued in the previous cycle, unless the pipeline test flips
    // an input bit of the main copy in this cycle, which may be a bit of the read data
    if (model_started && main_hist[(cycle+7)%8].rd_v &&
        dut.g_slice[0].u_slice.pipe_flip_main !== 1'b1) begin
      set = {main_hist[(cycle+7)%8].rd[`CHX_INDEX_W-1:0], main_hist[(cycle+7)%8].rd[RAM_RD_W-1-:2]};
      if (ram_known[set]) begin
        logic [`CHX_RAM_W-1:0] expect_row = ram_model[set];
        if (set == inj_rd_set) begin
          expect_row = expect_row ^ inj_mask;
          inj_rd_set = -1;
          inj_rd_cycle = cycle;
        end
        reads_checked++;
        if (dut.g_slice[0].u_slice.u_core_main.ram_rd_data !== expect_row)
          error($sformatf("read data of set %0d", set));
      end
    end

    // comparator, fence and the loads at the end of this cycle
    enabled = rst_hist[(cycle+3)%4] && rst_hist[(cycle+2)%4];
    late_enabled = enabled && rst_hist[(cycle+1)%4];
    diverged = enabled && (copies_differ(main_old, shadow_now) ||
                           (late_enabled && read_differs(main_hist[(cycle+5)%8], shadow_last)));
    diverged = diverged || (cmp_fence_test && enabled && !model_fenced &&
                            (|dut.g_slice[0].u_slice.u_fault_inject.cmp_invert));
    fatal = diverged || inject_fatal;
    block = !rst_n || !enabled || model_fenced || fatal;
    if (diverged && divergent_cycle < 0 && show_divergence)
      $display("[%0d] divergence in slice 0:%s%s", cycle, differing_fields(main_old, shadow_now),
               read_differs(main_hist[(cycle+5)%8], shadow_last) ? " ram_rd" : "");
    if (diverged && divergent_cycle < 0) begin
      divergent_cycle = cycle;
      blocked_in_divergent = $countones(
          {
            main_old.snp_v,
            main_old.rsp_v,
            main_old.dat_v,
            main_old.wr_v,
            main_old.ar_v,
            main_old.aw_v,
            main_old.w_v,
            main_old.dbw_v,
            main_old.status[7:4]
          }
      );
    end

    if (dut.g_slice[0].u_slice.u_ram_block.tag_wr_en !== (main_old.wr_v && !block))
      error("row write enable");

    // compared quarantine table at the registers, while nothing is fenced
    if (model_started && !block) begin
      logic [QUAR_VIEW_W-1:0] quar_seen = quar_view(
          dut.g_slice[0].u_slice.u_regs.quar_valid,
          dut.g_slice[0].u_slice.u_regs.quar_rebuild,
          dut.g_slice[0].u_slice.u_regs.quar_set,
          main_old.quar[QUAR_VIEW_W-1]
      );
      if (quar_seen !== main_old.quar) error("quarantine table at the registers");
    end

    // compared events at the fault manager's ledger and at the registers, none from cycle c on
    if (model_started) begin
      `define FM dut.g_slice[0].u_slice.u_fault_mgr
      `define REGS dut.g_slice[0].u_slice.u_regs
      if (`FM.cmp_acc_valid !== (main_old.acc_v && !block) ||
          (`FM.cmp_acc_valid && {`FM.cmp_acc_trk, `FM.cmp_acc_agent, `FM.cmp_acc_txnid} !==
           main_old.acc))
        error("acceptance event at the fault manager");
      if (`FM.cmp_rel_valid !== (main_old.rel_v && !block) ||
          (`FM.cmp_rel_valid && `FM.cmp_rel_trk !== main_old.rel))
        error("release event at the fault manager");
      if (`FM.cmp_move_valid !== (main_old.mv_v && !block) ||
          (`FM.cmp_move_valid && {`FM.cmp_move_trk, `FM.cmp_move_rdq, `FM.cmp_move_agent,
                                  `FM.cmp_move_txnid, `FM.cmp_move_ack} !== main_old.mv))
        error("move event at the fault manager");
      if (`FM.cmp_rdq_rel_valid !== (main_old.rq_v && !block) ||
          (`FM.cmp_rdq_rel_valid && `FM.cmp_rdq_rel_idx !== main_old.rq))
        error("read-queue release at the fault manager");
      if ({`REGS.ev_ecc_ce_valid, `REGS.ev_ecc_ue_valid} !== (main_old.ecc_v & {2{!block}}) ||
          ((`REGS.ev_ecc_ce_valid || `REGS.ev_ecc_ue_valid) &&
           {`REGS.ev_ecc_set, `REGS.ev_ecc_way, `REGS.ev_ecc_syndrome, `REGS.ev_ecc_index_err} !==
           main_old.ecc))
        error("tag error event at the registers");
      if (`REGS.ev_axi_err_valid !== (main_old.axe_v && !block) ||
          (`REGS.ev_axi_err_valid && `REGS.ev_axi_err_write !== main_old.axe))
        error("AXI error event at the registers");
      if (`REGS.ev_proto_err_valid !== (main_old.status[1] && !block))
        error("protocol error event at the registers");
      `undef FM
      `undef REGS
    end
    if (main_old.wr_v && !block) begin
      logic [RAM_WR_W-1:0] expect_wr = main_old.wr;
      set = {main_old.wr[RAM_WR_W-3-:`CHX_INDEX_W], main_old.wr[RAM_WR_W-1-:2]};
      if (set == inj_wr_set) begin
        expect_wr[`CHX_RAM_W-1:0] = expect_wr[`CHX_RAM_W-1:0] ^ inj_mask;
        inj_wr_set = -1;
        inj_wr_cycle = cycle;
      end
      if ({dut.g_slice[0].u_slice.u_ram_block.tag_wr_bank,
           dut.g_slice[0].u_slice.u_ram_block.tag_wr_index,
           dut.g_slice[0].u_slice.u_ram_block.tag_wr_data} !== expect_wr)
        error("row write");
      ram_model[set] = expect_wr[`CHX_RAM_W-1:0];
      ram_known[set] = 1'b1;
    end

    // R payload pushed into the read-data FIFO at its handshake, unless fenced
    if (rst_n && rvalid[0] && rready[0] && enabled && !model_fenced && !diverged)
    begin
      fifo_model[fifo_pushes%8] = rdata[0+:`CHX_DATA_W];
      fifo_pushes++;
    end

    // compared line-data commands
    if (main_old.dbw_v && !block) begin
      dbw_cmd = main_old.dbw;
      line_model[{dbw_cmd[DBW_W-1-:`CHX_DBL_W], dbw_cmd[DBW_W-1-`CHX_DBL_W]}] =
          s_dat_hist[(cycle+8-PAYLOAD_DELAY)%8];
    end
    if (main_old.w_v && !block) begin
      // bytes without a strobe leave as zero
      w_cmd = main_old.w;
      w_data = line_model[{w_cmd[W_W-1-:`CHX_DBL_W], w_cmd[W_W-1-`CHX_DBL_W]}];
      for (int b = 0; b < `CHX_BE_W; b++) if (!w_cmd[`CHX_LINE_W+1+b]) w_data[b*8+:8] = 8'h00;
      w_pending.push_back({w_data, w_cmd[`CHX_BE_W+`CHX_LINE_W:`CHX_LINE_W]});
      w_pending_cycle.push_back(cycle + WRD_LAT);
    end

    expect_port_valid[0] = rst_n && main_old.snp_v && !block;
    expect_port_valid[1] = rst_n && main_old.rsp_v && !block;
    expect_port_valid[2] = rst_n && main_old.dat_v && !block;
    if (expect_port_valid[0]) expect_snp = main_old.snp;
    if (expect_port_valid[1]) expect_rsp = main_old.rsp;
    if (expect_port_valid[2]) begin
      dat_head = main_old.dat[DAT_CMP_W-1-:`CHX_DATH_W];
      if (dat_head[`CHX_DAT_OPCODE] == `CHX_DAT_COMP_DATA)
        expect_dat = {fifo_model[main_old.dat[`CHX_LINE_W+:`CHX_RDF_W]], dat_head};
      else expect_dat = {{`CHX_DATA_W{1'b0}}, dat_head};
    end
    expect_crd[0] = rst_n && main_old.status[7] && !block;
    expect_crd[1] = rst_n && main_old.status[6] && !block;
    expect_crd[2] = rst_n && main_old.status[5] && !block;
    expect_crd[3] = rst_n && main_old.status[4] && !block;
    expect_rready = rst_n && main_old.status[3] && main_old.status[0] && !block;
    expect_bready = rst_n && main_old.status[2] && main_old.status[0] && !block;

    if (!rst_n) begin
      ar_queue.delete();
      aw_queue.delete();
      w_queue.delete();
      w_pending.delete();
      w_pending_cycle.delete();
      fifo_pushes = 0;
      w_owed = 0;
      model_fenced = 1'b0;
      fence_age = 0;
    end else begin
      if (model_fenced) fence_age++;
      if (main_old.ar_v && !block) ar_queue.push_back(main_old.ar);
      if (main_old.aw_v && !block) aw_queue.push_back(main_old.aw);
      while (w_pending.size() != 0 && w_pending_cycle[0] <= cycle) begin
        w_queue.push_back(w_pending.pop_front());
        void'(w_pending_cycle.pop_front());
      end
      model_fenced = model_fenced || fatal;
    end

    for (int k = 1; k < S; k++) if (fault[k] !== 1'b0) other_fault_seen = 1'b1;

    main_hist[cycle%8] = main_now;
    shadow_last = shadow_now;
    rst_hist[cycle%4]  = rst_n;
    if (!rst_n) model_started = 1'b1;
  endtask

  // Drive after the clock edge, check once everything has settled
  always @(posedge clk) begin
    #2;
    drive_inputs();
    #2;
    check_slice0();
    if (real_core) observe_protocol();
    cycle++;
  end

  // APB master
  task automatic apb_access(bit write, logic [13:0] addr, logic [31:0] data, logic [3:0] strb,
                            output logic [31:0] read_data);
    @(posedge clk);
    #1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strb : 4'b0000;
    @(posedge clk);
    #1;
    penable = 1'b1;
    forever begin
      #3;
      if (pready) break;
      @(posedge clk);
      #1;
    end
    read_data = prdata;
    // offsets from 0x110 up are unmapped and answer PSLVERR
    if (pslverr !== (addr[11:0] >= 12'h110)) error("PSLVERR");
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_read(int slice, logic [11:0] offset, output logic [31:0] data);
    apb_access(1'b0, {slice[1:0], offset}, 32'd0, 4'b0000, data);
  endtask

  task automatic apb_write(int slice, logic [11:0] offset, logic [31:0] data, logic [3:0] strb);
    logic [31:0] unused;
    apb_access(1'b1, {slice[1:0], offset}, data, strb, unused);
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic reset_slices(int length);
    @(posedge clk);
    #1;
    rst_n = 1'b0;
    repeat (length) @(posedge clk);
    #1;
    rst_n = 1'b1;
  endtask

  // Every slice finishes its sweep and holds PREADY low until then
  task automatic wait_ready();
    int waited = 0;
    while (!(dut.g_slice[0].u_slice.u_regs.status_ready && dut.g_slice[1].u_slice.u_regs.status_ready &&
             dut.g_slice[2].u_slice.u_regs.status_ready && dut.g_slice[3].u_slice.u_regs.status_ready)) begin
      @(posedge clk);
      #4;
      if (dut.g_slice[0].u_slice.u_regs.s_apb_pready && !dut.g_slice[0].u_slice.u_regs.status_ready &&
          !dut.g_slice[0].u_slice.u_regs.status_fence)
        error("PREADY before the sweep is done");
      if (++waited > 4000) begin
        error("sweep never finished");
        break;
      end
    end
  endtask

  task automatic check_quiet_faults();
    if (other_fault_seen) error("fault line of another slice");
    other_fault_seen = 1'b0;
  endtask

  // Directed request on slice 0
  task automatic send_request(logic [`CHX_SET_W-1:0] set, logic [`CHX_TXNID_W-1:0] txnid,
                              output logic [SEED_W-1:0] seed);
    logic [ `CHX_REQ_W-1:0] flit;
    logic [`CHX_LINE_W-1:0] line;
    for (int i = 0; i < `CHX_REQ_W; i += 32) flit[i+:32] = rand32();
    line = flit[`CHX_REQ_ADDR];
    line[`CHX_LINE_SET] = set;
    flit[`CHX_REQ_ADDR] = line;
    flit[`CHX_REQ_TXNID] = txnid;
    seed = {txnid, line};
    directed_req_flit = flit;
    directed_req_valid = 1'b1;
  endtask

  // One-cycle force of a shadow input
  task automatic flip_shadow_input(output int flip_cycle);
    logic value;
    @(posedge clk);
    #1;
    value = dut.g_slice[0].u_slice.u_core_shadow.s_req_valid;
    force dut.g_slice[0].u_slice.u_core_shadow.s_req_valid = ~value;
    forcing_shadow = 1'b1;
    flip_cycle = cycle;
    @(posedge clk);
    #2;
    release dut.g_slice[0].u_slice.u_core_shadow.s_req_valid;
    forcing_shadow = 1'b0;
  endtask


  // Injection controls of slice 0, forced while chx_regs does not drive them
  int fired_cycle[3] = '{-1, -1, -1};
  int fired_count[3] = '{0, 0, 0};
  int test_seen_count = 0;
  int divergence_count = 0;
  int grant_cycle = -1;
  int grant_from = 0;

  always @(posedge clk) begin
    #3;
    for (int k = 0; k < 3; k++)
      if (dut.g_slice[0].u_slice.inj_fired[k] === 1'b1) begin
        fired_count[k]++;
        fired_cycle[k] = cycle;
      end
    if (dut.g_slice[0].u_slice.cmp_test_seen === 1'b1) test_seen_count++;
    if (dut.g_slice[0].u_slice.u_lockstep.divergence === 1'b1) begin
      divergence_count++;
      if (show_divergence)
        $display("[%0d] shell divergence, groups %b, invert %b", cycle,
                 dut.g_slice[0].u_slice.u_lockstep.group_mismatch,
                 dut.g_slice[0].u_slice.cmp_invert);
    end
  end

  // RAM bit of codeword bit b of way w: each macro word holds 246 row bits and its set index
  function automatic logic [`CHX_RAM_W-1:0] codeword_mask(int way, int b);
    int row_bit = way * `CHX_CW_W + b;
    int ram_bit = row_bit < 246 ? row_bit : (row_bit < 492 ? row_bit + 10 : row_bit + 20);
    logic [`CHX_RAM_W-1:0] m = '0;
    if (b < `CHX_CW_W) m[ram_bit] = 1'b1;
    return m;
  endfunction

  task automatic arm_array(int target, int set, int way, int bit0, int bit1, bit double);
    @(posedge clk);
    #1;
    force dut.g_slice[0].u_slice.inj_array_target = 2'(target);
    force dut.g_slice[0].u_slice.inj_array_set = 10'(set);
    force dut.g_slice[0].u_slice.inj_array_way = 4'(way);
    force dut.g_slice[0].u_slice.inj_array_bit0 = 6'(bit0);
    force dut.g_slice[0].u_slice.inj_array_bit1 = 6'(bit1);
    force dut.g_slice[0].u_slice.inj_array_double = double;
    force dut.g_slice[0].u_slice.inj_array_arm = 1'b1;
    @(posedge clk);
    #1;
    force dut.g_slice[0].u_slice.inj_array_arm = 1'b0;
  endtask

  task automatic arm_cmp(int group, bit fence);
    @(posedge clk);
    #1;
    force dut.g_slice[0].u_slice.inj_cmp_group = 4'(group);
    force dut.g_slice[0].u_slice.inj_cmp_fence = fence;
    force dut.g_slice[0].u_slice.inj_cmp_arm = 1'b1;
    @(posedge clk);
    #1;
    force dut.g_slice[0].u_slice.inj_cmp_arm = 1'b0;
  endtask

  // The arm pulse is in the cycle this task returns from
  task automatic arm_pipe(bit shadow, int bit_index, int trigger, int count, output int arm_cycle);
    @(posedge clk);
    #1;
    force dut.g_slice[0].u_slice.inj_pipe_shadow = shadow;
    force dut.g_slice[0].u_slice.inj_pipe_bit = 10'(bit_index);
    force dut.g_slice[0].u_slice.inj_pipe_trigger = 2'(trigger);
    force dut.g_slice[0].u_slice.inj_pipe_count = 16'(count);
    force dut.g_slice[0].u_slice.inj_pipe_arm = 1'b1;
    arm_cycle = cycle;
    @(posedge clk);
    #1;
    force dut.g_slice[0].u_slice.inj_pipe_arm = 1'b0;
  endtask

  // the first cycle after the arm in which the main copy's m_rsp output carries a PCrdGrant
  always @(posedge clk) begin
    #3;
    if (grant_cycle == -2 && cycle >= grant_from &&
        dut.g_slice[0].u_slice.u_core_main.m_rsp_valid === 1'b1 &&
        dut.g_slice[0].u_slice.u_core_main.m_rsp_flit[`CHX_RSP_OPCODE] === `CHX_RSP_PCRD_GRANT)
      grant_cycle = cycle;
  end


  // Parity of a port-buffer entry inverted while its valid waits for the handshake (0 AR, 1 AW,
  // 2 W). The valid stays until its handshake with the same payload, except that a W beat loses
  // its strobes from the failing cycle on. Nothing new is presented, and every W beat sent after
  // the fence carries no strobes.
  task automatic presented_parity(int which);
    logic [`CHX_DATA_W+`CHX_BE_W+`CHX_AXI_ADDR_W+`CHX_ARID_W:0] held;
    logic [`CHX_DATA_W+`CHX_BE_W+`CHX_AXI_ADDR_W+`CHX_ARID_W:0] now_payload;
    logic [31:0] data;
    int fail_cycle;
    int waited;
    bit kept_w_done;
    reset_slices(1);
    wait_ready();
    wait_cycles(20);
    hold_ar0  = which == 0;
    hold_aw0  = which == 1;
    hold_w0   = which == 2;
    waited = 0;
    forever begin
      @(posedge clk);
      #4;
      if (which == 0 && arvalid[0]) break;
      if (which == 1 && awvalid[0]) break;
      if (which == 2 && wvalid[0]) break;
      if (++waited > 2000) begin
        error("no valid to corrupt");
        return;
      end
    end
    @(posedge clk);
    #1;
    case (which)
      0: begin
        held = {arid[0+:`CHX_ARID_W], araddr[0+:`CHX_AXI_ADDR_W]};
        force dut.g_slice[0].u_slice.u_lockstep.u_ar_buf.parity_reg =
            ~dut.g_slice[0].u_slice.u_lockstep.u_ar_buf.parity_reg;
      end
      1: begin
        held = {awid[0+:`CHX_AWID_W], awaddr[0+:`CHX_AXI_ADDR_W]};
        force dut.g_slice[0].u_slice.u_lockstep.u_aw_buf.parity_reg =
            ~dut.g_slice[0].u_slice.u_lockstep.u_aw_buf.parity_reg;
      end
      default: begin
        held = {wdata[0+:`CHX_DATA_W], wlast[0]};
        force dut.g_slice[0].u_slice.u_lockstep.u_w_buf.parity_reg =
            ~dut.g_slice[0].u_slice.u_lockstep.u_w_buf.parity_reg;
      end
    endcase
    inject_fatal = 1'b1;
    fail_cycle = cycle;
    #3;
    if (dut.g_slice[0].u_slice.u_fault_mgr.fatal !== 1'b1) error("no fatal event in the forced cycle");
    if (which == 2 && wstrb[0+:`CHX_BE_W] !== '0) error("WSTRB of the failing W beat");
    @(posedge clk);
    #2;
    inject_fatal = 1'b0;
    release dut.g_slice[0].u_slice.u_lockstep.u_ar_buf.parity_reg;
    release dut.g_slice[0].u_slice.u_lockstep.u_aw_buf.parity_reg;
    release dut.g_slice[0].u_slice.u_lockstep.u_w_buf.parity_reg;

    // the valid and its payload stay while the ready is held low
    repeat (10) begin
      #2;
      case (which)
        0: now_payload = {arid[0+:`CHX_ARID_W], araddr[0+:`CHX_AXI_ADDR_W]};
        1: now_payload = {awid[0+:`CHX_AWID_W], awaddr[0+:`CHX_AXI_ADDR_W]};
        default: now_payload = {wdata[0+:`CHX_DATA_W], wlast[0]};
      endcase
      if (which == 0 && arvalid[0] !== 1'b1) error("ARVALID dropped");
      if (which == 1 && awvalid[0] !== 1'b1) error("AWVALID dropped");
      if (which == 2 && wvalid[0] !== 1'b1) error("WVALID dropped");
      if (which == 2 && wstrb[0+:`CHX_BE_W] !== '0) error("WSTRB of the kept W beat");
      if (now_payload !== held) error("payload changed under its valid");
      @(posedge clk);
    end

    // after the handshake only zero-strobe beats, and every accepted AW gets both beats
    hold_ar0 = 1'b0;
    hold_aw0 = 1'b0;
    hold_w0 = 1'b0;
    kept_w_done = which != 2 && !(wvalid[0] && !wready[0]);
    waited = 0;
    repeat (200) begin
      #2;
      if (wvalid[0] && wready[0]) begin
        if (kept_w_done && (wstrb[0+:`CHX_BE_W] !== '0 || wdata[0+:`CHX_DATA_W] !== '0))
          error("W beat with data after the fence");
        if (!kept_w_done && wstrb[0+:`CHX_BE_W] !== '0 && which == 2)
          error("WSTRB of the kept W beat at its handshake");
        kept_w_done = 1'b1;
      end
      if (which == 0 && arvalid[0] && arready[0]) waited = 1;
      else if (which == 0 && waited != 0 && arvalid[0]) error("AR after the kept one");
      if (which == 1 && awvalid[0] && awready[0]) waited = 1;
      else if (which == 1 && waited != 0 && awvalid[0]) error("AW after the kept one");
      @(posedge clk);
    end
    if (dut.g_slice[0].u_slice.u_fault_mgr.balance_reg !== 0)
      error($sformatf("%0d W beats still owed", dut.g_slice[0].u_slice.u_fault_mgr.balance_reg));
    if (fault[0] !== 1'b1) error("fault line low");
    apb_read(0, REG_FAULT_CAUSE, data);
    if ((data & 32'hF0F) !== 32'h202) error($sformatf("FAULT_CAUSE %h", data));
    check_quiet_faults();
  endtask

  logic [`CHX_AR_BUF_DEPTH*AR_W-1:0] ar_corrupt;
  logic [`CHX_W_BUF_DEPTH*W_SIDE_W-1:0] w_corrupt;
  logic [`CHX_AR_BUF_DEPTH-1:0] ar_parity_corrupt;
  logic [$clog2(`CHX_AR_BUF_DEPTH):0] pointer_corrupt;
  logic parity_corrupt;
  logic [`CHX_SET_W-1:0] quar_sets[`CHX_QUAR_DEPTH];
  bit quar_rebuilds[`CHX_QUAR_DEPTH];
  logic [`CHX_QUAR_DEPTH-1:0] quar_flip;

  initial begin
    logic [31:0] data;
    logic [SEED_W-1:0] seed_a;
    logic [SEED_W-1:0] seed_b;
    logic [SEED_W-1:0] seed_c;
    logic [`CHX_SET_W-1:0] set;
    logic [`CHX_RAM_W-1:0] old_row;
    int flip_cycle;
    int blocked_trials;
    int slot;

    for (int i = 0; i < `CHX_NUM_SETS; i++) ram_known[i] = 1'b0;
    drive_inputs();

    // One-cycle reset from random state, then traffic
    begin_test("reset_from_random_state");
    reset_slices(1);
    wait_ready();
    wait_cycles(3000);
    check_quiet_faults();
    if (fault !== '0) error("fault line");
    if (reads_checked == 0) error("no tag-RAM read was checked");
    if (w_beats_checked < 100 || dat_payloads_checked < 100)
      error($sformatf("only %0d W beats and %0d m_dat payloads checked", w_beats_checked,
                      dat_payloads_checked));
    end_test();

    // Register map of every slice
    begin_test("apb_registers");
    for (int k = 0; k < S; k++) begin
      apb_read(k, REG_ID, data);
      if (data !== ID_VALUE) error($sformatf("ID of slice %0d is %h", k, data));
      apb_read(k, REG_CTRL, data);
      if (data !== 32'd0) error("CTRL reset value");
      apb_read(k, REG_SCRUB_INTERVAL, data);
      if (data !== 32'h100) error("SCRUB_INTERVAL reset value");
      apb_read(k, REG_STATUS, data);
      if (data !== 32'h1) error($sformatf("STATUS of slice %0d is %h", k, data));
      apb_read(k, REG_FAULT_CAUSE, data);
      if (data !== 32'd0) error("FAULT_CAUSE");
      apb_read(k, 12'h014, data);
      if (data !== 32'd0) error("unmapped address 0x014");
      apb_read(k, 12'hFFC, data);
      if (data !== 32'd0) error("unmapped address 0xFFC");
      apb_write(k, REG_CTRL, 32'hFFFF_FFFF, 4'b1111);
      apb_write(k, REG_SCRUB_INTERVAL, 32'h1234_ABCD, 4'b0001);
      apb_write(k, REG_ID, 32'h0, 4'b1111);
      apb_read(k, REG_CTRL, data);
      if (data !== 32'd1) error("CTRL write");
      apb_read(k, REG_SCRUB_INTERVAL, data);
      if (data !== 32'h01CD) error($sformatf("SCRUB_INTERVAL byte write gives %h", data));
      apb_read(k, REG_ID, data);
      if (data !== ID_VALUE) error("ID after a write");
    end
    // the shadow sees a configuration change two cycles after the main core
    apb_write(0, REG_SCRUB_INTERVAL, 32'h0000_5A5A, 4'b0011);
    #3;
    if (dut.g_slice[0].u_slice.u_core_main.cfg_scrub_interval !== 16'h5A5A)
      error("configuration at the main core");
    if (dut.g_slice[0].u_slice.u_core_shadow.cfg_scrub_interval === 16'h5A5A)
      error("configuration at the shadow too early");
    wait_cycles(2);
    #4;
    if (dut.g_slice[0].u_slice.u_core_shadow.cfg_scrub_interval !== 16'h5A5A)
      error("configuration at the shadow");
    check_quiet_faults();
    if (fault !== '0) error("fault line");
    end_test();

    if (!real_core) begin
      // A row written in the compare cycle is returned to a read issued one cycle later, while a
      // read of the same set two cycles after the first pass still sees the old row
      begin_test("deferred_row_write");
      for (int trial = 0; trial < 16; trial++) begin
        quiet_req0 = 1'b1;
        directed_req_valid = 1'b0;
        wait_cycles(10);
        set = 10'($urandom);
        @(posedge clk);
        #1;
        old_row = ram_model[set];
        send_request(set, 8'(2 * trial), seed_a);
        @(posedge clk);
        #1;
        directed_req_valid = 1'b0;
        @(posedge clk);
        #1;
        send_request(set, 8'(2 * trial + 1), seed_b);
        #3;
        if (dut.g_slice[0].u_slice.u_core_main.ram_rd_en !== 1'b1) error("second pass not issued");
        @(posedge clk);
        #1;
        directed_req_valid = 1'b0;
        #3;
        if (dut.g_slice[0].u_slice.u_core_main.ram_rd_data !== old_row)
          error("read two cycles later does not see the old row");
        // cycles 4 to 7 after the first pass, the row reaches the RAM in cycle 7
        repeat (4) @(posedge clk);
        #4;
        if (dut.g_slice[0].u_slice.u_ram_block.tag_wr_en !== 1'b1 ||
            dut.g_slice[0].u_slice.u_ram_block.tag_wr_data !== stub_row(
                set, seed_a
            ) || {dut.g_slice[0].u_slice.u_ram_block.tag_wr_index,
                  dut.g_slice[0].u_slice.u_ram_block.tag_wr_bank} !== set)
          error("row write not in cycle 7");
        @(posedge clk);
        #1;
        send_request(set, 8'hFF, seed_c);
        @(posedge clk);
        #1;
        directed_req_valid = 1'b0;
        #3;
        if (dut.g_slice[0].u_slice.u_core_main.ram_rd_data !== stub_row(set, seed_a))
          error("read after the row write does not see the new row");
      end
      quiet_req0 = 1'b0;
      check_quiet_faults();
      if (fault !== '0) error("fault line");
      end_test();
    end

    // Resets of one to three cycles in mid-traffic
    begin_test("reset_mid_traffic");
    for (int trial = 0; trial < 6; trial++) begin
      wait_cycles($urandom_range(50, 400));
      reset_slices(1 + trial % 3);
      wait_ready();
      wait_cycles(200);
    end
    check_quiet_faults();
    if (fault !== '0) error("fault line");
    end_test();

    if (!real_core) begin
      // A flipped shadow input fences in the divergent cycle and raises fault in the next
      begin_test("divergence_fence");
      blocked_trials = 0;
      for (int trial = 0; trial < 8; trial++) begin
        reset_slices(1);
        wait_ready();
        wait_cycles($urandom_range(20, 200));
        divergent_cycle = -1;
        flip_shadow_input(flip_cycle);
        wait_cycles(4);
        if (divergent_cycle < flip_cycle || divergent_cycle > flip_cycle + 1)
          error($sformatf(
                "divergence in cycle %0d after a flip in cycle %0d", divergent_cycle, flip_cycle));
        if (blocked_in_divergent != 0) blocked_trials++;
        wait_cycles(100);
        if (fault[0] !== 1'b1) error("fault line low");
        apb_read(0, REG_FAULT_CAUSE, data);
        if ((data & 32'hF) !== 32'h1) error($sformatf("FAULT_CAUSE %h", data));
        apb_read(0, REG_STATUS, data);
        if (data[2:1] !== 2'b11) error($sformatf("STATUS %h", data));
        check_quiet_faults();
      end
      if (blocked_trials == 0) error("no trial had an output to block in the divergent cycle");
      end_test();
    end

    if (!real_core) begin
      // Parity error in an AR and a W port-buffer entry
      begin_test("port_buffer_parity");
      for (int trial = 0; trial < 2; trial++) begin
        reset_slices(1);
        wait_ready();
        hold_ar0 = 1'b1;
        hold_w0  = 1'b1;
        wait_cycles(60);
        // the corrupted slot must hold an entry, because only occupied entries are checked
        for (int wait_count = 0; wait_count < 400; wait_count++) begin
          if (trial == 0 && dut.g_slice[0].u_slice.u_lockstep.u_ar_buf.rd_ptr_reg !=
              dut.g_slice[0].u_slice.u_lockstep.u_ar_buf.wr_ptr_reg) break;
          if (trial == 1 && dut.g_slice[0].u_slice.u_lockstep.u_w_buf.rd_ptr_reg !=
              dut.g_slice[0].u_slice.u_lockstep.u_w_buf.wr_ptr_reg) break;
          @(posedge clk);
        end
        if (trial == 0 && dut.g_slice[0].u_slice.u_lockstep.u_ar_buf.empty)
          error("AR buffer still empty, nothing to corrupt");
        if (trial == 1 && dut.g_slice[0].u_slice.u_lockstep.u_w_buf.empty)
          error("W buffer still empty, nothing to corrupt");
        @(posedge clk);
        #1;
        if (trial == 0) begin
          slot = int'(dut.g_slice[0].u_slice.u_lockstep.u_ar_buf.rd_ptr_reg) % `CHX_AR_BUF_DEPTH;
          ar_corrupt = dut.g_slice[0].u_slice.u_lockstep.u_ar_buf.store_reg;
          ar_corrupt[slot*AR_W+3] ^= 1'b1;
          force dut.g_slice[0].u_slice.u_lockstep.u_ar_buf.store_reg = ar_corrupt;
        end else begin
          slot = int'(dut.g_slice[0].u_slice.u_lockstep.u_w_buf.rd_ptr_reg) %
              `CHX_W_BUF_DEPTH;
          w_corrupt = dut.g_slice[0].u_slice.u_lockstep.u_w_buf.store_reg;
          w_corrupt[slot*W_SIDE_W+50] ^= 1'b1;
          force dut.g_slice[0].u_slice.u_lockstep.u_w_buf.store_reg = w_corrupt;
        end
        inject_fatal = 1'b1;
        @(posedge clk);
        #2;
        inject_fatal = 1'b0;
        release dut.g_slice[0].u_slice.u_lockstep.u_ar_buf.store_reg;
        release dut.g_slice[0].u_slice.u_lockstep.u_w_buf.store_reg;
        hold_ar0 = 1'b0;
        hold_w0  = 1'b0;
        wait_cycles(20);
        if (fault[0] !== 1'b1) error("fault line low");
        apb_read(0, REG_FAULT_CAUSE, data);
        if ((data & 32'hF) !== 32'h2) error($sformatf("FAULT_CAUSE %h", data));
        check_quiet_faults();
      end
      end_test();
    end

    if (!real_core) begin
      // An AR entry that fails its check before it is presented never raises ARVALID. The head
      // is held at the port, and the entry behind it is corrupted with it.
      begin_test("port_buffer_unpresented");
      reset_slices(1);
      wait_ready();
      hold_ar0 = 1'b1;
      for (int wait_count = 0; wait_count < 2000; wait_count++) begin
        @(posedge clk);
        #1;
        if (dut.g_slice[0].u_slice.u_lockstep.u_ar_buf.count >= 2 &&
            dut.g_slice[0].u_slice.u_lockstep.u_ar_buf.keep_reg)
          break;
      end
      if (dut.g_slice[0].u_slice.u_lockstep.u_ar_buf.count < 2)
        error("AR buffer holds no entry behind its head");
      ar_parity_corrupt = ~dut.g_slice[0].u_slice.u_lockstep.u_ar_buf.parity_reg;
      force dut.g_slice[0].u_slice.u_lockstep.u_ar_buf.parity_reg = ar_parity_corrupt;
      inject_fatal = 1'b1;
      @(posedge clk);
      #2;
      inject_fatal = 1'b0;
      release dut.g_slice[0].u_slice.u_lockstep.u_ar_buf.parity_reg;
      wait_cycles(10);
      hold_ar0 = 1'b0;
      wait_cycles(20);
      if (fault[0] !== 1'b1) error("fault line low");
      apb_read(0, REG_FAULT_CAUSE, data);
      if ((data & 32'hF0F) !== 32'h202) error($sformatf("FAULT_CAUSE %h", data));
      check_quiet_faults();
      end_test();
    end

    if (!real_core) begin
      // W beats go once their AW is at the port. With AWREADY held low the two beats of the
      // presented AW may go and the rest wait, and a memory that raises AWREADY only while it
      // sees WVALID still takes every write.
      begin_test("port_buffer_w_with_aw");
      reset_slices(1);
      wait_ready();
      w_waited_for_aw = 0;
      w_ahead_of_aw = 0;
      hold_aw0 = 1'b1;
      wait_cycles(300);
      if (awvalid[0] !== 1'b1) error("no AW held at the port");
      if (w_ahead_of_aw == 0) error("no W beat presented with its AW still at the port");
      if (w_waited_for_aw < 100)
        error($sformatf("W beats waited for an AW in only %0d cycles", w_waited_for_aw));
      hold_aw0 = 1'b0;
      aw_waits_w0 = 1'b1;
      wait_cycles(20);
      aw_accepted0 = 0;
      wait_cycles(1000);
      aw_waits_w0 = 1'b0;
      if (aw_accepted0 < 50)
        error($sformatf("only %0d AWs accepted by a memory that waits for WVALID", aw_accepted0));
      $display("W ahead of AW in %0d cycles, %0d AWs accepted by a memory that waits for WVALID",
               w_ahead_of_aw, aw_accepted0);
      if (fault !== '0) error("fault line");
      check_quiet_faults();
      end_test();

      // Parity of a presented AR, AW and W entry
      begin_test("port_buffer_presented");
      for (int which = 0; which < 3; which++) presented_parity(which);
      end_test();
    end

    if (!real_core) begin
      // Stored W-buffer code: one flipped bit leaves corrected and is logged on port 0, two in
      // one word take the beat's strobes and are fatal (cause 4)
      begin_test("w_buffer_code");
      for (int trial = 0; trial < 2; trial++) begin
        automatic int head;
        automatic logic [`CHX_DCODE_W-1:0] code;
        automatic int word;
        reset_slices(1);
        wait_ready();
        hold_w0 = 1'b1;
        for (int wait_count = 0; wait_count < 2000 && wvalid[0] !== 1'b1; wait_count++)
          @(posedge clk);
        if (wvalid[0] !== 1'b1) error("no W beat presented");
        @(posedge clk);
        #1;
        head = int'(dut.g_slice[0].u_slice.u_lockstep.u_w_buf.rd_ptr_reg) %
            `CHX_W_BUF_DEPTH;
        // only words with a strobe are checked
        word = 0;
        while (word < 3 && wstrb[word*8+:8] == 8'h00) word++;
        if (wstrb[word*8+:8] == 8'h00) error("W beat without strobes");
        code = dut.g_slice[0].u_slice.u_lockstep.u_w_buf.code_reg[head];
        code[72*word+70] ^= 1'b1;
        if (trial == 1) code[72*word+5] ^= 1'b1;
        dut.g_slice[0].u_slice.u_lockstep.u_w_buf.code_reg[head] = code;
        inject_fatal = trial == 1;
        #3;
        if (dut.g_slice[0].u_slice.u_fault_mgr.fatal !== 1'(trial))
          error($sformatf("fatal %b with %0d flipped bits",
                          dut.g_slice[0].u_slice.u_fault_mgr.fatal, trial + 1));
        if (trial == 1 && wstrb[0+:`CHX_BE_W] !== '0) error("WSTRB of the uncorrectable beat");
        @(posedge clk);
        #2;
        inject_fatal = 1'b0;
        hold_w0 = 1'b0;
        wait_cycles(40);
        if (fault[0] !== 1'(trial)) error("fault line");
        apb_read(0, REG_FAULT_CAUSE, data);
        if (trial == 1 && (data & 32'h3F3F) !== 32'h1010) error($sformatf("FAULT_CAUSE %h", data));
        if (trial == 0) begin
          apb_read(0, 12'h090, data);
          if (data[0] !== 1'b1 || data[3:2] !== 2'd0 || data[6:5] !== 2'(word))
            error($sformatf("DCE_LOG %h", data));
        end
        check_quiet_faults();
      end
      end_test();
    end

    // Pointer copy disagrees with its pointer
    begin_test("port_buffer_pointer");
    reset_slices(1);
    wait_ready();
    wait_cycles(50);
    @(posedge clk);
    #1;
    pointer_corrupt = dut.g_slice[0].u_slice.u_lockstep.u_aw_buf.wr_ptr_copy_reg ^ 3'b001;
    force dut.g_slice[0].u_slice.u_lockstep.u_aw_buf.wr_ptr_copy_reg = pointer_corrupt;
    inject_fatal = 1'b1;
    @(posedge clk);
    #2;
    inject_fatal = 1'b0;
    release dut.g_slice[0].u_slice.u_lockstep.u_aw_buf.wr_ptr_copy_reg;
    wait_cycles(20);
    if (fault[0] !== 1'b1) error("fault line low");
    apb_read(0, REG_FAULT_CAUSE, data);
    if ((data & 32'hF) !== 32'h2) error($sformatf("FAULT_CAUSE %h", data));
    check_quiet_faults();
    end_test();

    // Parity error in the configuration registers
    begin_test("config_parity");
    reset_slices(1);
    wait_ready();
    wait_cycles(50);
    @(posedge clk);
    #1;
    parity_corrupt = ~dut.g_slice[0].u_slice.u_regs.scrub_interval_par_reg;
    force dut.g_slice[0].u_slice.u_regs.scrub_interval_par_reg = parity_corrupt;
    inject_fatal = 1'b1;
    @(posedge clk);
    #2;
    inject_fatal = 1'b0;
    release dut.g_slice[0].u_slice.u_regs.scrub_interval_par_reg;
    wait_cycles(20);
    if (fault[0] !== 1'b1) error("fault line low");
    apb_read(0, REG_FAULT_CAUSE, data);
    if ((data & 32'hF) !== 32'h4) error($sformatf("FAULT_CAUSE %h", data));
    check_quiet_faults();
    end_test();

    if (!real_core) begin
      // Array test: flipped codeword bits in the next row write, then in the next read of a set
      begin_test("inject_array");
      reset_slices(1);
      wait_ready();
      for (int trial = 0; trial < 8; trial++) begin
        automatic int way = $urandom_range(15);
        automatic int bit0 = $urandom_range(41);
        automatic int bit1 = (bit0 + 1 + $urandom_range(40)) % 42;
        automatic bit double = trial % 2;
        automatic int fired_before = fired_count[0];
        quiet_req0 = 1'b1;
        directed_req_valid = 1'b0;
        wait_cycles(10);
        set = 10'($urandom);
        inj_mask = codeword_mask(way, bit0) | (double ? codeword_mask(way, bit1) : '0);
        if (trial < 4) begin
          arm_array(`CHX_INJ_ARRAY_WRITE, set, way, bit0, bit1, double);
          inj_wr_set = set;
        end else begin
          // the set is written once so that its read data is known
          send_request(set, 8'(trial), seed_a);
          @(posedge clk);
          #1;
          directed_req_valid = 1'b0;
          wait_cycles(12);
          arm_array(`CHX_INJ_ARRAY_READ, set, way, bit0, bit1, double);
          inj_rd_set = set;
        end
        wait_cycles(3);
        send_request(set, 8'(100 + trial), seed_b);
        @(posedge clk);
        #1;
        directed_req_valid = 1'b0;
        wait_cycles(12);
        if (inj_wr_set >= 0 || inj_rd_set >= 0) error("no flipped row write or read data seen");
        if (fired_count[0] != fired_before + 1)
          error($sformatf("inj_fired[0] count %0d, was %0d", fired_count[0], fired_before));
        if (trial < 4 && fired_cycle[0] != inj_wr_cycle + 1) error("inj_fired[0] cycle after a write");
        if (trial >= 4 && fired_cycle[0] != inj_rd_cycle + 1) error("inj_fired[0] cycle after a read");
        inj_wr_set = -1;
        inj_rd_set = -1;
      end
      quiet_req0 = 1'b0;
      if (fault !== '0) error("fault line");
      check_quiet_faults();
      end_test();

      // Comparator test without fence: recorded, nothing fenced
      begin_test("inject_cmp_record");
      for (int trial = 0; trial < GROUPS; trial++) begin
        automatic int seen_before = test_seen_count;
        automatic int fired_before = fired_count[1];
        automatic int div_before = divergence_count;
        arm_cmp(trial, 1'b0);
        wait_cycles(40);
        if (fired_count[1] != fired_before + 1) error($sformatf("group %0d did not fire", trial));
        if (test_seen_count != seen_before + 1) error($sformatf("group %0d not seen", trial));
        if (divergence_count != div_before) error($sformatf("group %0d raised divergence", trial));
      end
      arm_cmp(GROUPS, 1'b0);
      wait_cycles(40);
      if (fired_count[1] != GROUPS) error($sformatf("group %0d fired", GROUPS));
      if (fault !== '0) error("fault line");
      check_quiet_faults();
      end_test();

      // Comparator test with fence: a divergence, the safe state and its cause
      begin_test("inject_cmp_fence");
      for (int trial = 0; trial < 3; trial++) begin
        automatic int fired_before = fired_count[1];
        reset_slices(1);
        wait_ready();
        wait_cycles(20);
        cmp_fence_test = 1'b1;
        divergent_cycle = -1;
        arm_cmp($urandom_range(GROUPS - 1), 1'b1);
        wait_cycles(40);
        cmp_fence_test = 1'b0;
        if (fired_count[1] != fired_before + 1) error("did not fire");
        if (fault[0] !== 1'b1) error("fault line low");
        apb_read(0, REG_FAULT_CAUSE, data);
        if ((data & 32'hF) !== 32'h1) error($sformatf("FAULT_CAUSE %h", data));
        check_quiet_faults();
      end
      end_test();

      // Pipeline test: one flipped input bit of one copy, at a count or after a trigger
      begin_test("inject_pipe");
      for (int trial = 0; trial < 8; trial++) begin
        automatic int arm_cycle;
        automatic int count = $urandom_range(0, 30);
        automatic bit shadow = trial % 2 == 0;
        automatic int expect_div;
        reset_slices(1);
        wait_ready();
        wait_cycles(20);
        divergent_cycle = -1;
        pipe_test = 1'b1;
        if (trial < 6) begin
          arm_pipe(shadow, $urandom_range(IN_W - 1), `CHX_PIPE_TRIG_CYCLE, count, arm_cycle);
          // flipped in arm+1+count, a changed output one cycle later, compared at once for the
          // shadow and two cycles later for the main copy
          expect_div = arm_cycle + 2 + count + (shadow ? 0 : 2);
        end else begin
          grant_from = 1 << 30;
          grant_cycle = -2;
          arm_pipe(1'b1, 1, `CHX_PIPE_TRIG_GRANT, 1, arm_cycle);
          // the trigger counts from the cycle after the arm pulse
          grant_from = arm_cycle + 1;
          // the stub's grants are random, so wait for one before the divergence window
          for (int wait_count = 0; wait_count < 2000 && grant_cycle < 0; wait_count++) wait_cycles(1);
        end
        wait_cycles(60);
        pipe_test = 1'b0;
        if (trial >= 6) begin
          // the divergence lands in the compare cycle of the grant
          if (grant_cycle < 0) error("no grant after the arm");
          expect_div = grant_cycle + 2;
        end
        if (divergent_cycle != expect_div)
          error($sformatf("trial %0d: divergence in %0d, expected %0d", trial, divergent_cycle,
                          expect_div));
        if (fired_cycle[2] != expect_div - (shadow || trial >= 6 ? 0 : 2))
          error($sformatf("trial %0d: inj_fired[2] in %0d", trial, fired_cycle[2]));
        if (fault[0] !== 1'b1) error("fault line low");
        apb_read(0, REG_FAULT_CAUSE, data);
        if ((data & 32'hF) !== 32'h1) error($sformatf("FAULT_CAUSE %h", data));
        check_quiet_faults();
      end
      end_test();
    end

    if (!real_core) begin
      // Quarantine entries that agree in both copies reach QUAR_ENTRY and STATUS, and one that
      // differs in the shadow for a cycle fences the slice like any divergence
      begin_test("quarantine_compare");
      reset_slices(1);
      wait_ready();
      apb_write(0, REG_CTRL, 32'h1, 4'b0001);
      quiet_req0 = 1'b1;
      directed_req_valid = 1'b0;
      for (int entry = 0; entry < `CHX_QUAR_DEPTH; entry++) begin
        // the set is never all ones, so a set forced to ones by its valid is seen
        quar_sets[entry] = 10'($urandom_range(1022));
        quar_rebuilds[entry] = entry % 2 == 1;
        wait_cycles(10);
        send_request(quar_sets[entry], {4'hA, 1'b0, quar_rebuilds[entry], 2'(entry)}, seed_a);
        @(posedge clk);
        #1;
        directed_req_valid = 1'b0;
      end
      wait_cycles(10);
      apb_read(0, REG_STATUS, data);
      if (data[6:4] !== 3'd4) error($sformatf("QUAR_COUNT %0d with four entries", data[6:4]));
      for (int entry = 0; entry < `CHX_QUAR_DEPTH; entry++) begin
        apb_read(0, REG_QUAR_ENTRY0 + 12'(4 * entry), data);
        if (data !== {6'd0, quar_sets[entry], 14'd0, quar_rebuilds[entry], 1'b1})
          error($sformatf("QUAR_ENTRY%0d %h, set %0d", entry, data, quar_sets[entry]));
      end

      // entry 1 cleared
      wait_cycles(10);
      send_request(quar_sets[1], {4'hA, 4'b1001}, seed_a);
      @(posedge clk);
      #1;
      directed_req_valid = 1'b0;
      wait_cycles(10);
      apb_read(0, REG_STATUS, data);
      if (data[6:4] !== 3'd3) error($sformatf("QUAR_COUNT %0d with three entries", data[6:4]));
      apb_read(0, REG_QUAR_ENTRY0 + 12'h4, data);
      if (data[1:0] !== 2'b00) error($sformatf("QUAR_ENTRY1 %h after its clear", data));
      if (fault !== '0) error("fault line");

      // the shadow's REBUILD of entry 0 inverted for one cycle
      divergent_cycle = -1;
      @(posedge clk);
      #1;
      quar_flip = dut.g_slice[0].u_slice.u_core_shadow.quar_rebuild ^ `CHX_QUAR_DEPTH'(1);
      force dut.g_slice[0].u_slice.u_core_shadow.quar_rebuild = quar_flip;
      flip_cycle = cycle;
      @(posedge clk);
      #2;
      release dut.g_slice[0].u_slice.u_core_shadow.quar_rebuild;
      wait_cycles(20);
      if (divergent_cycle != flip_cycle)
        error($sformatf("divergence in cycle %0d after a flip in cycle %0d", divergent_cycle,
                        flip_cycle));
      if (fault[0] !== 1'b1) error("fault line low");
      apb_read(0, REG_FAULT_CAUSE, data);
      if ((data & 32'hF) !== 32'h1) error($sformatf("FAULT_CAUSE %h", data));
      quiet_req0 = 1'b0;
      check_quiet_faults();
      end_test();
    end

    // A reset clears the fence
    begin_test("reset_after_fault");
    reset_slices(1);
    wait_ready();
    wait_cycles(500);
    if (fault !== '0) error("fault line after reset");
    apb_read(0, REG_FAULT_CAUSE, data);
    if (data !== 32'd0) error("FAULT_CAUSE after reset");
    check_quiet_faults();
    end_test();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "lockstep test failed");
    $finish;
  end

endmodule
