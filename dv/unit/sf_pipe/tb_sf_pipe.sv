// Unit testbench of stage I and the snoop-filter pipeline against a reference directory model

`include "chx_defines.vh"
`include "chx_hsiao.vh"
`include "sf_model.svh"

module tb_sf_pipe #(
    parameter NUM_TRK  = 64,
    parameter TRK_W    = 6,
    parameter NUM_SETS = 1024,
    parameter SET_W    = 10
);

  localparam SLICE_ID = 1;
  localparam REQ_DEPTH = 16;
  // The reduced build makes a candidate due after 4 cycles instead of 32, so that urgent requests
  // and their holds are frequent.
  localparam DUE = NUM_TRK >= 32 ? 32 : 4;
  // the reset sweep lasts as long as the longer of the tag sweep and the line-data buffer's
  localparam DATA_ROWS = 1 << `CHX_DBL_W;
  localparam SWEEP_CYCLES = NUM_SETS > DATA_ROWS ? NUM_SETS : DATA_ROWS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // DUT signals
  logic                    s_req_valid;
  logic [  `CHX_REQ_W-1:0] s_req_flit;
  wire                     s_req_crd;
  wire                     iss_valid;
  wire  [ `CHX_PASS_W-1:0] iss_kind;
  wire  [       TRK_W-1:0] iss_trk;
  wire  [`CHX_CLASS_W-1:0] iss_class;
  wire  [  `CHX_REQ_W-1:0] iss_req;
  wire                     ram_rd_en;
  wire  [ `CHX_BANK_W-1:0] ram_rd_bank;
  wire  [`CHX_INDEX_W-1:0] ram_rd_index;
  logic [  `CHX_RAM_W-1:0] ram_rd_data;
  wire                     ram_wr_en;
  wire  [ `CHX_BANK_W-1:0] ram_wr_bank;
  wire  [`CHX_INDEX_W-1:0] ram_wr_index;
  wire  [  `CHX_RAM_W-1:0] ram_wr_data;
  logic [         TRK_W:0] trk_free_count;
  logic [       TRK_W-1:0] trk_alloc_idx;
  logic                    rpl_valid;
  logic [       TRK_W-1:0] rpl_trk;
  logic [  `CHX_REQ_W-1:0] rpl_req;
  wire                     rpl_take;
  wire                     ing_rsp_valid;
  wire  [  `CHX_RSP_W-1:0] ing_rsp_flit;
  logic                    ing_rsp_ready;
  logic                    snp_hold;
  logic                    ar_hold;
  // one unit left: another pass may not take what the urgent request needs
  logic                    snp_last;
  logic                    ar_last;
  wire                     iss_snp_rsv;
  wire                     ev_room;
  wire                     iss_rd_rsv;
  logic                    scrub_req;
  logic [       SET_W-1:0] scrub_set;
  wire                     scrub_take;
  wire                     acc_valid;
  wire  [       TRK_W-1:0] acc_trk;
  wire  [`CHX_AGENT_W-1:0] acc_agent;
  wire  [`CHX_TXNID_W-1:0] acc_txnid;
  wire                     sweep_done;

  wire                     d_look_valid;
  wire  [       TRK_W-1:0] d_look_trk;
  wire  [ `CHX_LINE_W-1:0] d_look_line;
  wire  [       SET_W-1:0] d_look_set;
  logic                    cam_chain;
  logic [       TRK_W-1:0] cam_tail;
  logic [            15:0] busy_ways;
  logic                    ev_avail;
  logic [       TRK_W-1:0] ev_idx;
  logic                    wbq_hit;
  logic [  `CHX_WBQ_W-1:0] wbq_idx;
  logic                    rdq_hit;
  logic [  `CHX_RDQ_W-1:0] rdq_idx;
  wire  [  `CHX_RDQ_W-1:0] d_rdq;
  wire                     d_valid;
  wire  [       TRK_W-1:0] d_trk;
  wire  [  `CHX_ACT_W-1:0] d_action;
  wire  [       TRK_W-1:0] d_tail;
  wire  [  `CHX_WBQ_W-1:0] d_wbq;
  wire  [       SET_W-1:0] d_set;
  wire  [             3:0] d_way;
  wire                     d_way_valid;
  wire  [ `CHX_PLAN_W-1:0] d_plan;
  wire                     d_ev_valid;
  wire  [       TRK_W-1:0] d_ev_trk;
  wire  [ `CHX_LINE_W-1:0] d_ev_line;
  wire  [ `CHX_PRES_W-1:0] d_ev_tgt;
  wire                     d_snp_valid;
  wire  [  `CHX_SNP_W-1:0] d_snp_flit;
  wire                     d_ar_valid;
  wire  [       TRK_W-1:0] d_ar_trk;
  wire  [   `CHX_MV_W-1:0] d_ar_rec;
  wire  [ `CHX_LINE_W-1:0] d_ar_line = d_ar_rec[`CHX_MV_LINE];
  wire                     ev_ecc_ce_valid;
  wire                     ev_ecc_ue_valid;
  wire  [       SET_W-1:0] ev_ecc_set;
  wire  [             3:0] ev_ecc_way;
  wire  [  `CHX_ECC_W-1:0] ev_ecc_syndrome;
  wire                     ev_ecc_index_err;
  wire  [             3:0] ev_ecc_ce_way;
  wire  [  `CHX_ECC_W-1:0] ev_ecc_ce_syndrome;
  wire  [             4:0] ev_ecc_ce_count;
  wire  [             4:0] ev_ecc_ue_count;

  // rebuild handshakes with the tracker stub
  logic                    reb_idle = 0;
  // no rebuild runs here, so the ingress sees the rebuild tracker free
  logic                    ingress_reb_idle = 1;
  logic                    reb_ready = 0;
  logic                    reb_end = 0;
  wire                     reb_start;
  wire  [ `CHX_LINE_W-1:0] reb_start_line;
  wire  [       SET_W-1:0] reb_set;
  wire                     reb_clear;
  wire                     d_park;
  `include "sf_scrub_tap.svh"

  chx_ingress #(
      .SLICE_ID (SLICE_ID),
      .NUM_TRK  (NUM_TRK),
      .TRK_W    (TRK_W),
      .NUM_SETS (NUM_SETS),
      .SET_W    (SET_W),
      .REQ_DEPTH(REQ_DEPTH),
      .DUE      (DUE)
  ) u_ingress (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_req_valid       (s_req_valid),
      .s_req_flit        (s_req_flit),
      .s_req_crd         (s_req_crd),
      .iss_valid         (ing_iss_valid),
      .iss_kind          (ing_iss_kind),
      .iss_trk           (ing_iss_trk),
      .iss_class         (iss_class),
      .iss_req           (ing_iss_req),
      .ram_rd_en         (ing_ram_rd_en),
      .ram_rd_bank       (ing_ram_rd_bank),
      .ram_rd_index      (ing_ram_rd_index),
      .trk_free_count    (trk_free_count),
      .trk_alloc_idx     (trk_alloc_idx),
      .rpl_valid         (rpl_valid),
      .rpl_trk           (rpl_trk),
      .rpl_req           (rpl_req),
      .rpl_take          (rpl_take),
      .ev_room           (ev_room),
      .reb_idle          (ingress_reb_idle),
      .ing_rsp_valid     (ing_rsp_valid),
      .ing_rsp_flit      (ing_rsp_flit),
      .ing_rsp_ready     (ing_rsp_ready),
      .snp_room          (!snp_hold),
      .snp_room_early    (!snp_hold),
      .snp_room_two      (!snp_hold && !snp_last),
      .snp_age_hold      (1'b0),
      .rd_room           (!ar_hold),
      .rd_room_early     (!ar_hold),
      .rd_room_two       (!ar_hold && !ar_last),
      .rd_age_hold       (1'b0),
      .iss_snp_rsv       (iss_snp_rsv),
      .iss_rd_rsv        (iss_rd_rsv),
      .scrub_req         (scrub_req),
      .scrub_set         (scrub_set),
      .scrub_take        (scrub_take),
      .acc_valid         (acc_valid),
      .acc_trk           (acc_trk),
      .acc_agent         (acc_agent),
      .acc_txnid         (acc_txnid),
      .sweep_done        (sweep_done)
  );

  chx_sf_pipe #(
      .SLICE_ID(SLICE_ID),
      .NUM_TRK (NUM_TRK),
      .TRK_W   (TRK_W),
      .NUM_SETS(NUM_SETS),
      .SET_W   (SET_W)
  ) u_pipe (
      .clk             (clk),
      .rst_n           (rst_n),
      .iss_valid       (iss_valid),
      .iss_kind        (iss_kind),
      .iss_trk         (iss_trk),
      .iss_req         (iss_req),
      .ram_rd_data     (ram_rd_data),
      .ram_wr_en       (ram_wr_en),
      .ram_wr_bank     (ram_wr_bank),
      .ram_wr_index    (ram_wr_index),
      .ram_wr_data     (ram_wr_data),
      .d_look_valid    (d_look_valid),
      .d_look_trk      (d_look_trk),
      .d_look_line     (d_look_line),
      .d_look_set      (d_look_set),
      .cam_chain       (cam_chain),
      .cam_tail        (cam_tail),
      .busy_ways       (busy_ways),
      .ev_avail        (ev_avail),
      .ev_idx          (ev_idx),
      .wbq_hit         (wbq_hit),
      .wbq_idx         (wbq_idx),
      .rdq_hit         (rdq_hit),
      .rdq_idx         (rdq_idx),
      .excl_hold       (excl_hold),
      .d_valid         (d_valid),
      .d_trk           (d_trk),
      .d_action        (d_action),
      .d_tail          (d_tail),
      .d_wbq           (d_wbq),
      .d_rdq           (d_rdq),
      .d_set           (d_set),
      .d_way           (d_way),
      .d_way_valid     (d_way_valid),
      .d_plan          (d_plan),
      .d_ev_valid      (d_ev_valid),
      .d_ev_trk        (d_ev_trk),
      .d_ev_line       (d_ev_line),
      .d_ev_tgt        (d_ev_tgt),
      .d_snp_valid     (d_snp_valid),
      .d_snp_flit      (d_snp_flit),
      .d_ar_valid      (d_ar_valid),
      .d_ar_trk        (d_ar_trk),
      .d_ar_rec        (d_ar_rec),
      .d_park          (d_park),
      .m_rd_unneeded   (),
      .reb_idle        (reb_idle),
      .reb_ready       (reb_ready),
      .reb_end         (reb_end),
      .reb_start       (reb_start),
      .reb_start_line  (reb_start_line),
      .reb_set         (reb_set),
      .reb_clear       (reb_clear),
      .ev_ecc_ce_valid (ev_ecc_ce_valid),
      .ev_ecc_ue_valid (ev_ecc_ue_valid),
      .ev_ecc_set      (ev_ecc_set),
      .ev_ecc_way      (ev_ecc_way),
      .ev_ecc_syndrome (ev_ecc_syndrome),
      .ev_ecc_index_err(ev_ecc_index_err),
      .ev_ecc_ce_way   (ev_ecc_ce_way),
      .ev_ecc_ce_syndrome(ev_ecc_ce_syndrome),
      .ev_ecc_ce_count (ev_ecc_ce_count),
      .ev_ecc_ue_count (ev_ecc_ue_count),
      .quar_valid      (quar_valid),
      .quar_set        (quar_set),
      .quar_rebuild    (quar_rebuild),
      .ev_quar_overflow(ev_quar_overflow)
  );

  // We sample every DUT output at the falling edge and change every DUT input at the rising
  // edge, so each sampled cycle sees the inputs that the flops will capture at its end.

  // results
  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $display("%0t FAIL %s", $time, what);
    end
  endfunction

  longint cycle = 0;
  sf_model model = new(NUM_SETS, SLICE_ID);

  // tag RAM with the shell's deferred writes
  logic [`CHX_RAM_W-1:0] ram[4][256];
  typedef struct {
    bit                  en;
    bit [1:0]            bank;
    bit [7:0]            index;
    bit [`CHX_RAM_W-1:0] data;
  } ram_write_t;
  ram_write_t write_delay[2];
  logic [`CHX_RAM_W-1:0] next_rd_data;

  // RAM bit of row bit b
  function automatic int ram_bit(int b);
    if (b < 246) return b;
    if (b < 492) return 256 + b - 246;
    return 512 + b - 492;
  endfunction

  // tracker stub
  bit                           trk_used     [NUM_TRK];
  bit                           trk_used_next[NUM_TRK];
  longint                       free_at      [NUM_TRK];
  sf_answers_t                  answers      [NUM_TRK];
  sf_answers_t                  answers_next [NUM_TRK];
  bit          [`CHX_REQ_W-1:0] trk_req      [NUM_TRK];
  typedef struct {
    int     trk;
    longint at;
  } replay_t;
  replay_t replays[$];

  int second_free;
  bit have_second;

  always_comb begin
    int count;
    count = 0;
    trk_alloc_idx = '0;
    for (int i = NUM_TRK - 1; i >= 0; i--) begin
      if (!trk_used[i]) begin
        count++;
        trk_alloc_idx = i[TRK_W-1:0];
      end
    end
    trk_free_count = count[TRK_W:0];
    have_second = count >= 2;
    // the lowest free entry is the allocation, so the eviction gets the next one
    second_free = 0;
    for (int i = 0; i < NUM_TRK; i++) begin
      if (!trk_used[i] && i != int'(trk_alloc_idx) && second_free == 0) second_free = i;
    end
  end

  always_comb begin
    sf_answers_t a;
    a = answers[d_look_trk];
    cam_chain = a.chain;
    cam_tail = a.tail;
    busy_ways = a.busy;
    wbq_hit = a.wbq;
    wbq_idx = a.wbq_idx;
    rdq_hit = a.rdq;
    rdq_idx = a.rdq_idx;
    excl_hold = a.excl_hold;
    ev_avail = a.ev_avail && have_second;
    ev_idx = second_free[TRK_W-1:0];
  end

  // stub knobs
  bit clean_answers = 1;
  int hold_min = 2;
  int hold_max = 30;
  int ready_percent = 100;
  int ready_period = 0;
  int hold_percent = 0;
  int scrub_percent = 0;
  int scrubs = 0;
  int snoop_period = 0;

  function automatic sf_answers_t draw_answers(bit first);
    sf_answers_t a;
    a = '{default: '0};
    a.ev_avail = 1;
    a.excl_hold = excl_hold_clean;
    if (clean_answers) return a;
    a.chain = first && ($urandom_range(99) < 8);
    a.tail  = $urandom_range(NUM_TRK - 1);
    a.wbq   = !a.chain && ($urandom_range(99) < (first ? 5 : 2));
    a.wbq_idx   = $urandom;
    a.rdq   = !a.chain && !a.wbq && ($urandom_range(99) < (first ? 5 : 2));
    a.rdq_idx = $urandom;
    if ($urandom_range(99) < 2) a.busy = 16'hffff;
    else for (int w = 0; w < 16; w++) a.busy[w] = $urandom_range(99) < 12;
    a.ev_avail = $urandom_range(99) >= 8;
    a.excl_hold = $urandom_range(1);
    return a;
  endfunction

  // agents and the fabric
  typedef struct {
    bit [`CHX_REQ_W-1:0] req;
    bit                  issued;
    bit                  retried;
  } request_t;
  request_t requests[bit [11:0]];
  bit [`CHX_REQ_W-1:0] send_queue[$];
  bit [`CHX_REQ_W-1:0] retried[16][2][$];
  int owed[16][2];
  int fabric_credits = 0;
  int credits_returned = 0;
  bit [7:0] next_txnid[16];
  int retries_seen = 0;
  int grants_seen = 0;
  int promised[2];
  int last_grant[2] = '{15, 15};

  function automatic int set_of(bit [`CHX_REQ_W-1:0] req);
    bit [`CHX_LINE_W-1:0] line;
    line = req[`CHX_REQ_ADDR];
    return int'(line[`CHX_LINE_SET]);
  endfunction

  function automatic bit [11:0] key_of(bit [`CHX_REQ_W-1:0] req);
    return {req[`CHX_REQ_SRCID], req[`CHX_REQ_TXNID]};
  endfunction

  function automatic void send(int agent, int opcode, bit [`CHX_LINE_W-1:0] line, bit excl,
                               bit order);
    bit [`CHX_REQ_W-1:0] req;
    req = '0;
    req[`CHX_REQ_OPCODE] = opcode;
    req[`CHX_REQ_SRCID] = agent;
    req[`CHX_REQ_TXNID] = next_txnid[agent];
    req[`CHX_REQ_ADDR] = line;
    req[`CHX_REQ_EXCL] = excl;
    req[`CHX_REQ_ORDER] = order;
    req[`CHX_REQ_ALLOWRETRY] = 1;
    next_txnid[agent]++;
    requests[key_of(req)] = '{req: req, issued: 0, retried: 0};
    send_queue.push_back(req);
  endfunction

  function automatic int credits_needed(bit [`CHX_REQ_W-1:0] req);
    if (!req[`CHX_REQ_ALLOWRETRY]) return 1;
    if (req[`CHX_REQ_OPCODE] inside {`CHX_OP_WRITE_BACK, `CHX_OP_EVICT}) return 2;
    if (req[`CHX_REQ_OPCODE] inside {`CHX_OP_READ_SHARED, `CHX_OP_READ_UNIQUE,
                                     `CHX_OP_CLEAN_UNIQUE, `CHX_OP_READ_ONCE,
                                     `CHX_OP_WRITE_UNIQUE}) begin
      return 3;
    end
    return 1;
  endfunction

  function automatic bit [`CHX_LINE_W-1:0] make_line(int set, int tag, int slice = SLICE_ID);
    return {22'(tag), 10'(set % NUM_SETS), 2'(slice)};
  endfunction

  // fault injection into idle sets
  typedef struct {
    int                 set;
    int                 way;
    bit [`CHX_CW_W-1:0] flips;
    bit                 index;
    bit                 plru;
  } fault_t;
  fault_t                      faults                   [       $];
  longint                      last_issue               [NUM_SETS];

  // pipeline bookkeeping
  sf_pass_t                    passes                   [       $];
  sf_result_t                  expected_write;
  bit                          expected_write_valid = 0;
  int                          expected_write_set;
  int                          distance_two = 0;
  int                          broadcasts = 0;
  int                          corrected = 0;
  int                          uncorrectable = 0;
  int                          evictions = 0;
  int                          actions                  [       8];
  sf_result_t                  log_by_key               [bit        [11:0]];
  bit         [`CHX_PLAN_W-1:0] dut_plan_by_key          [bit        [11:0]];
  longint                      issue_history            [       $];
  bit         [           1:0] bank_history             [       $];
  int                          set_history              [       $];

  // input registers, applied at the rising edge
  logic                        next_s_req_valid = 0;
  logic       [`CHX_REQ_W-1:0] next_s_req_flit = '0;
  logic                        next_rpl_valid = 0;
  logic       [     TRK_W-1:0] next_rpl_trk = '0;
  logic       [`CHX_REQ_W-1:0] next_rpl_req = '0;
  logic                        next_ready = 1;
  logic                        next_snp_hold = 0;
  logic                        next_ar_hold = 0;
  logic                        next_snp_last = 0;
  logic                        next_ar_last = 0;
  logic                        next_scrub_req = 0;
  logic       [     SET_W-1:0] next_scrub_set = '0;
  logic                        next_rst_n = 0;

  always @(posedge clk) begin
    rst_n <= next_rst_n;
    s_req_valid <= next_s_req_valid;
    s_req_flit <= next_s_req_flit;
    rpl_valid <= next_rpl_valid;
    rpl_trk <= next_rpl_trk;
    rpl_req <= next_rpl_req;
    ing_rsp_ready <= next_ready;
    snp_hold <= next_snp_hold;
    ar_hold <= next_ar_hold;
    snp_last <= next_snp_last;
    ar_last <= next_ar_last;
    scrub_req <= next_scrub_req;
    scrub_set <= next_scrub_set;
    ram_rd_data <= next_rd_data;
    trk_used <= trk_used_next;
    answers <= answers_next;
  end

  // D-stage comparison
  task automatic check_decision(sf_pass_t pass);
    sf_answers_t a;
    sf_result_t r;
    string tag;
    a = '{
        chain: cam_chain,
        tail: cam_tail,
        busy: busy_ways,
        ev_avail: ev_avail,
        ev_idx: ev_idx,
        wbq: wbq_hit,
        wbq_idx: wbq_idx,
        rdq: rdq_hit,
        rdq_idx: rdq_idx,
        excl_hold: excl_hold
    };
    r = model.decide(pass, a);
    check_quarantine();
    tag = $sformatf("cycle %0d kind %0d trk %0d req %h", cycle, pass.kind, pass.trk, pass.req);

    check(d_valid == r.d_valid, {"d_valid ", tag});
    if (r.d_valid) begin
      check(d_trk == pass.trk, {"d_trk ", tag});
      check(d_action == r.action, $sformatf("d_action %0d want %0d %s", d_action, r.action, tag));
      if (r.action == `CHX_ACT_CHAIN) check(d_tail == a.tail, {"d_tail ", tag});
      if (r.action == `CHX_ACT_WAIT_WR) check(d_wbq == a.wbq_idx, {"d_wbq ", tag});
      if (r.action == `CHX_ACT_WAIT_RD) check(d_rdq == a.rdq_idx, {"d_rdq ", tag});
      check(d_set == set_of(pass.req), {"d_set ", tag});
      check(d_way_valid == r.way_valid, {"d_way_valid ", tag});
      if (r.way_valid) check(d_way == r.way, $sformatf("d_way %0d want %0d %s", d_way, r.way, tag));
      if (r.action inside {`CHX_ACT_RUN, `CHX_ACT_ERROR}) begin
        check(d_plan == r.plan, $sformatf("d_plan %h want %h %s", d_plan, r.plan, tag));
      end
      check(d_ev_valid == r.ev_valid, {"d_ev_valid ", tag});
      if (r.ev_valid) begin
        check(d_ev_trk == a.ev_idx && d_ev_line == r.ev_line && d_ev_tgt == r.ev_tgt, {
              "eviction ", tag});
        evictions++;
      end
      check(d_snp_valid == r.snp_valid, {"d_snp_valid ", tag});
      if (r.snp_valid) check(d_snp_flit == r.snp_flit, {"d_snp_flit ", tag});
      check(d_ar_valid == r.ar_valid, {"d_ar_valid ", tag});
      if (r.ar_valid) begin
        check(d_ar_trk == pass.trk && d_ar_line == pass.req[`CHX_REQ_ADDR], {"d_ar ", tag});
        check(d_ar_rec[`CHX_MV_AGENT] == pass.req[`CHX_REQ_SRCID] &&
              d_ar_rec[`CHX_MV_TXNID] == pass.req[`CHX_REQ_TXNID] &&
              d_ar_rec[`CHX_MV_STATE] == r.plan[`CHX_PLAN_STATE] &&
              d_ar_rec[`CHX_MV_ACK] == r.plan[`CHX_PLAN_COMPACK] &&
              d_ar_rec[`CHX_MV_WAY_VALID] == r.way_valid &&
              (!r.way_valid || d_ar_rec[`CHX_MV_WAY] == r.way), {"d_ar record ", tag});
      end
      if (r.broadcast && r.action == `CHX_ACT_RUN) broadcasts++;
      actions[r.action]++;
      if (pass.kind == `CHX_PASS_NEW) begin
        log_by_key[key_of(pass.req)] = r;
        dut_plan_by_key[key_of(pass.req)] = d_plan;
      end
    end

    check(ev_ecc_ce_valid == r.ce && ev_ecc_ue_valid == r.ue && ev_ecc_index_err == r.index_err,
          $sformatf(
          "ecc events %b%b%b want %b%b%b %s",
          ev_ecc_ce_valid,
          ev_ecc_ue_valid,
          ev_ecc_index_err,
          r.ce,
          r.ue,
          r.index_err,
          tag
          ));
    if (r.ce || r.ue) begin
      check(ev_ecc_set == set_of(pass.req
            ) && ev_ecc_way == r.err_way && ev_ecc_syndrome == r.syndrome, {"ecc event fields ", tag
            });
    end
    if (r.ce || r.ue) begin
      check(int'(ev_ecc_ce_count) == r.ce_count && int'(ev_ecc_ue_count) == r.ue_count,
            $sformatf("ecc counts %0d/%0d want %0d/%0d %s", ev_ecc_ce_count, ev_ecc_ue_count,
                      r.ce_count, r.ue_count, tag));
    end
    if (r.ce) begin
      check(ev_ecc_ce_way == r.ce_way && ev_ecc_ce_syndrome == r.ce_syndrome, {
            "corrected way fields ", tag});
    end
    if (r.ce) corrected++;
    if (r.ue) uncorrectable++;

    expected_write = r;
    expected_write_valid = 1;
    expected_write_set = set_of(pass.req);
  endtask

  task automatic check_row_write();
    bit [`CHX_ROW_W-1:0] row;
    bit ok;
    row = {
      ram_wr_data[`CHX_RAM_M2_ROW], ram_wr_data[`CHX_RAM_M1_ROW], ram_wr_data[`CHX_RAM_M0_ROW]
    };
    check(ram_wr_en && {ram_wr_index, ram_wr_bank} == expected_write_set, $sformatf(
          "row write of set %0d missing at cycle %0d", expected_write_set, cycle));
    ok = 1;
    for (int w = 0; w < 16; w++) begin
      bit [`CHX_CW_W-1:0] word = row[w*`CHX_CW_W+:`CHX_CW_W];
      if (word[`CHX_CW_DATA] != expected_write.row[w]) ok = 0;
      if (word[`CHX_CW_CHECK] != sf_model::check_bits(word[`CHX_CW_DATA])) ok = 0;
    end
    if (row[`CHX_ROW_PLRU] != expected_write.plru) ok = 0;
    if (row[`CHX_ROW_PLRU_PAR] != ^expected_write.plru) ok = 0;
    check(ok, $sformatf("row content of set %0d at cycle %0d", expected_write_set, cycle));
  endtask

  // one cycle of the bench
  always @(negedge clk) begin
    cycle++;

    if (!rst_n) begin
      passes.delete();
      issue_history.delete();
      bank_history.delete();
      set_history.delete();
      expected_write_valid = 0;
      next_s_req_valid = 0;
      next_rpl_valid = 0;
    end else begin
      // row write from five cycles ago, then the delay line of the shell
      if (expected_write_valid) begin
        check_row_write();
        expected_write_valid = 0;
      end else begin
        check(!ram_wr_en, $sformatf("unexpected row write at cycle %0d", cycle));
      end
      if (write_delay[1].en) begin
        check(!(ram_rd_en && ram_rd_bank == write_delay[1].bank), $sformatf(
              "bank %0d read and written in cycle %0d", ram_rd_bank, cycle));
        ram[write_delay[1].bank][write_delay[1].index] = write_delay[1].data;
      end
      write_delay[1] = write_delay[0];
      write_delay[0] = '{en: ram_wr_en, bank: ram_wr_bank, index: ram_wr_index, data: ram_wr_data};

      // planted faults go into sets with nothing in flight
      if (faults.size() != 0 && cycle - last_issue[faults[0].set] >= 9
          && !(write_delay[0].en && {write_delay[0].index, write_delay[0].bank} == faults[0].set)
          && !(write_delay[1].en && {write_delay[1].index, write_delay[1].bank} == faults[0].set)) begin
        fault_t f;
        int bank, index;
        f = faults.pop_front();
        bank = f.set % 4;
        index = f.set / 4;
        // one planted fault per set until a pass has seen it
        if (!model.fault[f.set] && f.plru) begin
          int flip = ram_bit(`CHX_ROW_PLRU_PAR - $urandom_range(`CHX_PLRU_W));
          ram[bank][index][flip] ^= 1'b1;
          model.plant_plru(f.set);
        end else if (!model.fault[f.set] && f.index) begin
          ram[bank][index][246] ^= 1'b1;
          model.plant_index(f.set);
        end else if (!model.fault[f.set]) begin
          for (int b = 0; b < `CHX_CW_W; b++) begin
            if (f.flips[b]) ram[bank][index][ram_bit(f.way*`CHX_CW_W+b)] ^= 1'b1;
          end
          model.plant(f.set, f.way, f.flips);
        end
      end

      if (ram_rd_en) next_rd_data = ram[ram_rd_bank][ram_rd_index];
      else next_rd_data = {`CHX_RAM_W{1'bx}};

      // stage I and the issue rules, checked here against the bench's own history
      if (iss_valid) begin
        int set;
        set = set_of(iss_req);
        check({ram_rd_index, ram_rd_bank} == set && ram_rd_en, "read address");
        check((scrub_take || tap_scrub_take) == (iss_kind == `CHX_PASS_SCRUB), "scrub take");
        if (scrub_take) check(scrub_req && set == int'(scrub_set), "scrub set");
        check(iss_snp_rsv == (iss_kind inside {`CHX_PASS_NEW, `CHX_PASS_REPLAY} &&
                              well_formed(iss_req) &&
                              iss_req[`CHX_REQ_OPCODE] inside {`CHX_OP_READ_SHARED,
                              `CHX_OP_READ_UNIQUE, `CHX_OP_CLEAN_UNIQUE, `CHX_OP_READ_ONCE,
                              `CHX_OP_WRITE_UNIQUE}), "snoop reservation");
        check(iss_rd_rsv == (iss_kind inside {`CHX_PASS_NEW, `CHX_PASS_REPLAY} &&
                             well_formed(iss_req) &&
                             iss_req[`CHX_REQ_OPCODE] inside {`CHX_OP_READ_SHARED,
                             `CHX_OP_READ_UNIQUE, `CHX_OP_CLEAN_UNIQUE, `CHX_OP_READ_ONCE}),
              "read reservation");
        if (iss_snp_rsv) check(!snp_hold, "snoop reservation without room");
        if (iss_rd_rsv) check(!ar_hold, "read reservation without room");
        if (issue_history.size() >= 1 && issue_history[$] == cycle - 1) begin
          check(set_history[$] != set, $sformatf("set %0d issued twice in a row", set));
        end
        foreach (issue_history[i]) begin
          if (issue_history[i] == cycle - 7) begin
            check(bank_history[i] != set % 4, $sformatf("bank %0d reused after 7", set % 4));
          end
          if (issue_history[i] == cycle - 2 && set_history[i] == set) distance_two++;
        end
        issue_history.push_back(cycle);
        bank_history.push_back(set % 4);
        set_history.push_back(set);
        if (issue_history.size() > 8) begin
          void'(issue_history.pop_front());
          void'(bank_history.pop_front());
          void'(set_history.pop_front());
        end
        last_issue[set] = cycle;
        passes.push_back('{valid: 1, kind: iss_kind, trk: iss_trk, req: iss_req, cycle: cycle
                         });

        if (iss_kind == `CHX_PASS_NEW) begin
          bit [11:0] key;
          key = key_of(iss_req);
          check(!trk_used[iss_trk], $sformatf("tracker %0d allocated twice", iss_trk));
          check(requests.exists(key) && !requests[key].issued, $sformatf(
                "issue of unknown or repeated request %h", iss_req));
          if (requests.exists(key)) requests[key].issued = 1;
          // admission against the bench's own count of promised trackers, which lags the DUT's
          if (iss_req[`CHX_REQ_ALLOWRETRY]) begin
            int room, reserve;
            bit copyback;
            copyback = iss_req[`CHX_REQ_OPCODE] inside {`CHX_OP_WRITE_BACK, `CHX_OP_EVICT};
            reserve = copyback ? `CHX_RSV_EVICT +
            `CHX_RSV_SCRUB
            : `CHX_RSV_COPYBACK + `CHX_RSV_EVICT + `CHX_RSV_SCRUB;
            if (!well_formed(iss_req)) reserve = `CHX_RSV_SCRUB;
            // The urgent request issues on the tracker it was promised when chosen, above the
            // scrubber's, and its choice is checked by the ingress checker.
            if (u_ingress.urgent_entry[u_ingress.pick_entry]) reserve = `CHX_RSV_SCRUB;
            room = int'(trk_free_count) - promised[0] - promised[1];
            check(room > reserve, $sformatf("admitted with %0d trackers left", room));
          end else begin
            bit [`CHX_CLASS_W-1:0] granted;
            granted = iss_req[`CHX_REQ_PCRDTYPE];
            if (promised[granted[0]] > 0) promised[granted[0]]--;
          end
          trk_used_next[iss_trk] = 1;
          free_at[iss_trk] = 0;
          trk_req[iss_trk] = iss_req;
          answers_next[iss_trk] = draw_answers(1);
        end
        if (iss_kind == `CHX_PASS_REPLAY) begin
          check(replays.size() != 0 && replays[0].trk == iss_trk, "replay of the offered entry");
          if (replays.size() != 0) void'(replays.pop_front());
        end
      end else begin
        check(!ram_rd_en, "read without a pass");
      end

      // stage D of the pass issued four cycles ago
      if (passes.size() != 0 && passes[0].cycle == cycle - 4) begin
        sf_pass_t pass;
        pass = passes.pop_front();
        check_decision(pass);
        if (d_valid) begin
          case (d_action)
            `CHX_ACT_RUN, `CHX_ACT_ERROR:
            free_at[d_trk] = cycle + $urandom_range(hold_min, hold_max);
            default: begin
              replays.push_back('{trk: d_trk, at: cycle + $urandom_range(1, 12)});
              answers_next[d_trk] = draw_answers(0);
            end
          endcase
        end
        if (d_ev_valid) begin
          check(!trk_used[d_ev_trk] && d_ev_trk != trk_alloc_idx, "eviction entry free");
          trk_used_next[d_ev_trk] = 1;
          free_at[d_ev_trk] = cycle + $urandom_range(hold_min, hold_max);
        end
      end else begin
        check(!d_valid && !ev_ecc_ce_valid && !ev_ecc_ue_valid, "decision without a pass");
      end

      fault_comp_step();
      for (int i = 0; i < NUM_TRK; i++) begin
        if (trk_used[i] && free_at[i] != 0 && free_at[i] <= cycle) begin
          trk_used_next[i] = 0;
          free_at[i] = 0;
        end
      end

      // replay offer, oldest due entry
      next_rpl_valid = replays.size() != 0 && replays[0].at <= cycle;
      if (replays.size() != 0) begin
        next_rpl_trk = replays[0].trk;
        next_rpl_req = trk_req[replays[0].trk];
      end
      if (rpl_take) next_rpl_valid = replays.size() != 0 && replays[0].at <= cycle;

      // RetryAck and PCrdGrant
      if (ing_rsp_valid && ing_rsp_ready) begin
        bit [`CHX_RSP_W-1:0] rsp;
        int agent, klass;
        rsp   = ing_rsp_flit;
        agent = rsp[`CHX_RSP_AGENT];
        klass = rsp[`CHX_RSP_PCRDTYPE];
        check(klass < 2, "grant class");
        if (rsp[`CHX_RSP_OPCODE] == `CHX_RSP_RETRY_ACK) begin
          bit [11:0] key;
          key = {rsp[`CHX_RSP_AGENT], rsp[`CHX_RSP_TXNID]};
          retries_seen++;
          check(requests.exists(key) && !requests[key].issued && !requests[key].retried,
                "RetryAck for a waiting request");
          if (requests.exists(key)) begin
            check(requests[key].req[`CHX_REQ_ALLOWRETRY], "RetryAck of a resend");
            check(well_formed(requests[key].req), "RetryAck of a request that ends in Comp FAULT");
            check(
                klass == ((requests[key].req[`CHX_REQ_OPCODE] inside {`CHX_OP_WRITE_BACK,
                   `CHX_OP_EVICT}) ? 1 : 0),
                "RetryAck class");
            requests[key].retried = 1;
            retried[agent][klass&1].push_back(requests[key].req);
          end
          owed[agent][klass&1]++;
        end else begin
          check(rsp[`CHX_RSP_OPCODE] == `CHX_RSP_PCRD_GRANT, "response opcode");
          grants_seen++;
          promised[klass&1]++;
          check(owed[agent][klass&1] > 0, $sformatf("grant to agent %0d owing nothing", agent));
          // round-robin: no owed agent was skipped since the previous grant of the class
          for (int b = (last_grant[klass&1] + 1) % 16; b != agent; b = (b + 1) % 16) begin
            check(owed[b][klass&1] == 0, $sformatf("grant to %0d skipped agent %0d", agent, b));
          end
          last_grant[klass&1] = agent;
          if (retried[agent][klass&1].size() != 0) begin
            bit [`CHX_REQ_W-1:0] req;
            req = retried[agent][klass&1].pop_front();
            req[`CHX_REQ_ALLOWRETRY] = 0;
            req[`CHX_REQ_PCRDTYPE] = klass;
            send_queue.push_back(req);
          end
          owed[agent][klass&1]--;
        end
      end

      // fabric
      if (s_req_crd) begin
        fabric_credits++;
        credits_returned++;
      end
      check(!(s_req_crd && !sweep_done), "credit during the sweep");
      // Credit reserve: a general first send needs 3 credits in hand, a copy-back first send 2 and
      // a resend 1. A request that may go passes the ones that wait.
      next_s_req_valid = 0;
      if (sweep_done && fabric_credits > 0) begin
        int chosen;
        chosen = -1;
        foreach (send_queue[index]) begin
          if (chosen < 0 && fabric_credits >= credits_needed(send_queue[index])) chosen = index;
        end
        if (chosen >= 0) begin
          next_s_req_valid = 1;
          next_s_req_flit  = send_queue[chosen];
          send_queue.delete(chosen);
          fabric_credits--;
        end
      end

      next_ready = (ready_period != 0) ? (cycle % ready_period == 0)
                                       : ($urandom_range(99) < ready_percent);
      next_snp_hold = (snoop_period != 0) ? (cycle % snoop_period == 0)
                                           : ($urandom_range(99) < hold_percent);
      next_ar_hold = $urandom_range(99) < hold_percent;
      next_snp_last = $urandom_range(99) < 4 * hold_percent;
      next_ar_last = $urandom_range(99) < 4 * hold_percent;

      // scrub steps wait for a slot that no request or replay uses
      if (scrub_take || !next_scrub_req) begin
        next_scrub_req = $urandom_range(99) < scrub_percent;
        next_scrub_set = SET_W'($urandom_range(NUM_SETS - 1));
      end
      if (scrub_take) scrubs++;
    end
  end

  // a request that will not end in Comp FAULT at once
  function automatic bit well_formed(bit [`CHX_REQ_W-1:0] req);
    int agent = int'(req[`CHX_REQ_SRCID]);
    int opcode = int'(req[`CHX_REQ_OPCODE]);
    bit [`CHX_LINE_W-1:0] line = req[`CHX_REQ_ADDR];
    if (line[`CHX_LINE_SLICE] != 2'(SLICE_ID)) return 0;
    if (agent < 8) return opcode inside {`CHX_OP_READ_SHARED, `CHX_OP_READ_UNIQUE,
                                         `CHX_OP_CLEAN_UNIQUE, `CHX_OP_WRITE_BACK, `CHX_OP_EVICT};
    if (agent < 12) return opcode inside {`CHX_OP_READ_ONCE, `CHX_OP_WRITE_UNIQUE};
    return 0;
  endfunction

  // test sequence helpers
  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  function automatic int waiting_requests();
    int count = 0;
    foreach (requests[key]) if (!requests[key].issued) count++;
    return count;
  endfunction

  // Scrub steps stop while the bench drains, so that no pass is left in flight.
  task automatic drain(int limit = 20000);
    int spent = 0;
    int scrub_saved = scrub_percent;
    scrub_percent = 0;
    do begin
      while ((waiting_requests() != 0 || send_queue.size() != 0 || replays.size() != 0 ||
              passes.size() != 0) && spent < limit) begin
        @(negedge clk);
        spent++;
      end
      wait_cycles(12);
    end while (replays.size() != 0 && spent < limit);
    scrub_percent = scrub_saved;
    check(waiting_requests() == 0 && replays.size() == 0, $sformatf(
          "%0d requests never issued", waiting_requests()));
    // buffer state for a stuck drain
    if (waiting_requests() != 0) begin
      $display("stuck: avail %0d promised %0d %0d owed %0d %0d free %0d buf %b held %b send_q %0d credits %0d",
               u_ingress.u_grant.avail, u_ingress.u_grant.promised_reg[0],
               u_ingress.u_grant.promised_reg[1], u_ingress.u_grant.owed_total_reg[0],
               u_ingress.u_grant.owed_total_reg[1], u_ingress.trk_free_count,
               u_ingress.buf_valid_reg, u_ingress.held_reg, send_queue.size(), fabric_credits);
      for (int e = 0; e < 16; e++)
        $display("stuck: entry %0d agent %0d op %0d allow %0d pcrd %0d admit %b head %b held %b path %b",
                 e, u_ingress.buf_req_reg[e][`CHX_REQ_SRCID], u_ingress.buf_req_reg[e][`CHX_REQ_OPCODE],
                 u_ingress.buf_req_reg[e][`CHX_REQ_ALLOWRETRY], u_ingress.buf_req_reg[e][`CHX_REQ_PCRDTYPE],
                 u_ingress.admit[e], u_ingress.head[e], u_ingress.held_reg[e], u_ingress.path_ok[e]);
    end
  endtask

  task automatic fill_set(int set, int first_tag, int count);
    for (int i = 0; i < count; i++)
      send(i % 8, `CHX_OP_READ_SHARED, make_line(set, first_tag + i), 0, 0);
  endtask

  // The two sets may fill in different orders, so the victim's line is not compared here.
  function automatic bit same_decision(sf_result_t a, sf_result_t b);
    return a.action == b.action && a.way == b.way && a.way_valid == b.way_valid
        && a.plan == b.plan && a.ev_valid == b.ev_valid && a.snp_valid == b.snp_valid
        && a.ar_valid == b.ar_valid;
  endfunction

  // random traffic over a small pool of sets so that lines hit, share and get evicted
  int pool_sets[24];
  task automatic random_traffic(int count, int error_percent);
    for (int i = 0; i < count; i++) begin
      int agent, opcode, set, tag, slice;
      bit excl, order;
      agent = $urandom_range(11);
      if ($urandom_range(99) < 2) agent = 12 + $urandom_range(3);
      set   = pool_sets[$urandom_range(23)];
      tag   = $urandom_range(27);
      slice = ($urandom_range(99) < error_percent) ? (SLICE_ID + 1) % 4 : SLICE_ID;
      excl  = $urandom_range(99) < 10;
      order = $urandom_range(99) < 30;
      if (agent < 8) begin
        case ($urandom_range(
            99
        )) inside
          [0 : 39]:  opcode = `CHX_OP_READ_SHARED;
          [40 : 54]: opcode = `CHX_OP_READ_UNIQUE;
          [55 : 64]: opcode = `CHX_OP_CLEAN_UNIQUE;
          [65 : 79]: opcode = `CHX_OP_WRITE_BACK;
          [80 : 94]: opcode = `CHX_OP_EVICT;
          default:   opcode = ($urandom_range(1)) ? `CHX_OP_READ_ONCE : 7 + $urandom_range(8);
        endcase
      end else begin
        case ($urandom_range(
            99
        )) inside
          [0 : 59]:  opcode = `CHX_OP_READ_ONCE;
          [60 : 94]: opcode = `CHX_OP_WRITE_UNIQUE;
          default:   opcode = `CHX_OP_READ_SHARED;
        endcase
      end
      send(agent, opcode, make_line(set, tag, slice), excl, order);
      if ($urandom_range(99) < 3 && faults.size() < 4) begin
        fault_t f;
        f.set = pool_sets[$urandom_range(23)];
        f.way = $urandom_range(15);
        f.index = $urandom_range(99) < 10;
        f.plru = !f.index && $urandom_range(99) < 15;
        f.flips = '0;
        f.flips[$urandom_range(`CHX_CW_W-1)] = 1'b1;
        if ($urandom_range(99) < 40) f.flips[$urandom_range(`CHX_CW_W-1)] = 1'b1;
        faults.push_back(f);
      end
      if ($urandom_range(99) < 30) wait_cycles($urandom_range(3));
    end
  endtask

  task automatic reset_in_traffic();
    next_rst_n = 0;
    wait_cycles(3);
    requests.delete();
    send_queue.delete();
    replays.delete();
    faults.delete();
    model.clear_faults();
    foreach (retried[agent, klass]) retried[agent][klass].delete();
    foreach (owed[agent, klass]) owed[agent][klass] = 0;
    promised   = '{0, 0};
    last_grant = '{15, 15};
    foreach (trk_used_next[i]) trk_used_next[i] = 0;
    foreach (free_at[i]) free_at[i] = 0;
    write_delay[0] = '{default: '0};
    write_delay[1] = '{default: '0};
    fabric_credits = 0;
    credits_returned = 0;
    next_rst_n = 1;
    wait_cycles(SWEEP_CYCLES + 30);
    check(credits_returned == REQ_DEPTH, $sformatf("%0d credits after reset", credits_returned));
  endtask

  `include "sf_cases_ecc.svh"
  `include "sf_cases_stream.svh"
  `include "sf_cases_grant.svh"

  initial begin
    int seed;
    int set_a, set_b, set_c, set_d, set_e;
    int victim;
    bit [`CHX_DIR_W-1:0] victim_entry;
    int baseline;
    bit [11:0] clean_key, faulty_key;

    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    foreach (trk_used_next[i]) trk_used_next[i] = 0;
    foreach (answers_next[i]) answers_next[i] = '{default: '0, ev_avail: 1};
    foreach (last_issue[i]) last_issue[i] = -100;
    foreach (next_txnid[i]) next_txnid[i] = 0;
    write_delay[0] = '{default: '0};
    write_delay[1] = '{default: '0};
    next_rd_data   = '0;
    for (int i = 0; i < 24; i++) pool_sets[i] = (40 + 37 * i) % NUM_SETS;

    // reset, then the sweep writes every row
    next_rst_n = 0;
    wait_cycles(6);
    next_rst_n = 1;
    wait_cycles(SWEEP_CYCLES + 30);
    check(sweep_done, "sweep done");
    check(credits_returned == REQ_DEPTH, $sformatf("%0d credits after reset", credits_returned));

    // a row written by a pass and read by a pass two cycles later
    set_a = 100 % NUM_SETS;
    set_b = 201 % NUM_SETS;
    send(0, `CHX_OP_READ_SHARED, make_line(set_a, 5), 0, 0);
    send(1, `CHX_OP_READ_UNIQUE, make_line(set_a, 5), 0, 0);
    send(2, `CHX_OP_READ_SHARED, make_line(set_b, 5), 0, 0);
    drain();
    check(distance_two >= 1, "same set read two cycles after its write");

    // a corrected error on the chosen victim way decides exactly like the clean case
    set_c = 300 % NUM_SETS;
    set_d = 404 % NUM_SETS;
    fill_set(set_c, 100, 16);
    fill_set(set_d, 100, 16);
    drain();
    victim = sf_model::plru_victim(model.plru[set_d], 16'hffff);
    victim_entry = model.dir[set_d][victim];
    faults.push_back('{set: set_d, way: victim, flips: 42'(1) << $urandom_range(`CHX_CW_W - 1),
                     index: 0, plru: 0});
    wait_cycles(12);
    check(faults.size() == 0, "fault planted");
    baseline  = corrected;
    clean_key = {4'd3, next_txnid[3]};
    send(3, `CHX_OP_READ_SHARED, make_line(set_c, 900), 0, 0);
    drain();
    faulty_key = {4'd3, next_txnid[3]};
    send(3, `CHX_OP_READ_SHARED, make_line(set_d, 900), 0, 0);
    drain();
    check(corrected == baseline + 1, "corrected error reported once");
    check(log_by_key.exists(clean_key) && log_by_key.exists(faulty_key) && same_decision(
          log_by_key[clean_key], log_by_key[faulty_key]
          ) && log_by_key[faulty_key].ev_valid && log_by_key[faulty_key].way == victim
          && log_by_key[faulty_key].ev_line[`CHX_LINE_TAG] == victim_entry[`CHX_DIR_TAG]
          && log_by_key[faulty_key].ev_tgt == victim_entry[`CHX_DIR_PRES],
          "victim decision with a corrected error");

    // double errors: the bad way is dropped and a miss snoops every cluster
    set_e = 514 % NUM_SETS;
    fill_set(set_e, 200, 6);
    drain();
    faults.push_back('{set: set_e, way: 2, flips: 42'b11 << 7, index: 0, plru: 0});
    wait_cycles(12);
    baseline = broadcasts;
    send(4, `CHX_OP_READ_UNIQUE, make_line(set_e, 202), 0, 0);
    send(5, `CHX_OP_READ_SHARED, make_line(set_e, 203), 0, 0);
    drain();
    check(broadcasts == baseline + 1, "broadcast after a double error");
    faults.push_back('{set: set_e, way: 0, flips: 0, index: 1, plru: 0});
    wait_cycles(12);
    send(9, `CHX_OP_READ_ONCE, make_line(set_e, 203), 0, 0);
    drain();
    check(broadcasts == baseline + 2, "broadcast after a set-index error");
    ecc_cases();

    // random traffic with busy stubs, holds, backpressure and planted faults
    clean_answers = 0;
    hold_percent  = 3;
    scrub_percent = 20;
    ready_percent = 70;
    random_traffic(1500, 3);
    reset_in_traffic();
    random_traffic(1500, 3);
    drain();

    // tracker pressure: long holds drain the pool, so requests are retried and granted
    hold_min = 200;
    hold_max = 600;
    random_traffic(1500, 0);
    hold_min = 2;
    hold_max = 30;
    drain(40000);
    check(scrubs > 100, $sformatf("%0d scrub steps issued", scrubs));
    begin
      int still_owed = 0;
      foreach (owed[agent, klass]) still_owed += owed[agent][klass];
      check(retries_seen > 0 && still_owed == 0, $sformatf(
            "%0d retries, %0d grants, %0d still owed", retries_seen, grants_seen, still_owed));
    end

    // a ReadUnique beside a stream of snooping reads, at every bank and phase
    clean_answers = 1;
    hold_percent  = 0;
    scrub_percent = 0;
    ready_percent = 100;
    for (int bank = 0; bank < 4; bank++) begin
      for (int phase = 0; phase < 10; phase++) stream_case(bank, phase);
    end
    $display("stream: longest wait %0d cycles", stream_worst);

    // an owed general grant beside a stream of Evicts, and at 16 trackers of Comp FAULT requests
    for (int phase = 0; phase < 3; phase++) grant_case(0, phase);
    $display("grant beside Evicts: longest wait %0d cycles", grant_worst[0]);
    if (NUM_TRK < 32) begin
      for (int phase = 0; phase < 3; phase++) grant_case(1, phase);
      $display("grant beside Comp FAULT requests: longest wait %0d cycles", grant_worst[1]);
    end
    grant_throttle_case();

    // an owed copy-back grant beside Comp FAULT requests, with m_rsp ready one cycle in 2 and in 20
    for (int period = 0; period < 2; period++) begin
      for (int phase = 0; phase < 3; phase++) copyback_fault_case(period, phase);
      $display("copy-back grant beside Comp FAULT requests, m_rsp one cycle in %0d: longest wait %0d cycles, bound %0d, %0d of 3 without a grant",
               COPYBACK_PERIODS[period], copyback_worst[period],
               copyback_bound(COPYBACK_PERIODS[period]), copyback_missed[period]);
    end

    $display("actions: %0d run, %0d chain, %0d wait, %0d replay, %0d error", actions[`CHX_ACT_RUN],
             actions[`CHX_ACT_CHAIN], actions[`CHX_ACT_WAIT_WR], actions[`CHX_ACT_REPLAY],
             actions[`CHX_ACT_ERROR]);
    $display("%0d evictions, %0d corrected, %0d uncorrectable, %0d broadcasts, %0d retries",
             evictions, corrected, uncorrectable, broadcasts, retries_seen);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "sf_pipe unit test failed");
    $finish;
  end

endmodule
