// Unit testbench of chx_tracker

`timescale 1ns / 1ps

`include "chx_defines.vh"
`include "tracker_model.svh"

module tb_tracker #(
    parameter NUM_TRK = 64,
    parameter TRK_W   = 6
);

  localparam SET_W = `CHX_SET_W;
  localparam NUM_WAYS = `CHX_NUM_WAYS;
  localparam WAY_W = 4;

  // plan shapes that stage D writes
  localparam K_READ_FWD = 0;
  localparam K_READ_UNIQUE = 1;
  localparam K_READ_MISS = 2;
  localparam K_CLEAN_UNIQUE = 3;
  localparam K_WRITE_BACK = 4;
  localparam K_EVICT = 5;
  localparam K_WRITE_UNIQUE = 6;
  localparam K_ACK_ONLY = 7;
  localparam K_RANDOM = 8;
  localparam K_EMPTY = 9;
  localparam K_READ_ONCE = 10;
  localparam K_COUNT = 11;

  // data pair defects, as the slots report them
  localparam D_NONE = 0;
  localparam D_ERR_FIRST = 1;
  localparam D_ERR_SECOND = 2;
  localparam D_BE_FIRST = 3;
  localparam D_BE_SECOND = 4;
  localparam D_REPEAT = 5;
  localparam D_MISMATCH = 6;
  localparam D_STATE = 7;

  // scheduled event kinds
  localparam EV_RSP = 0;
  localparam EV_DAT = 1;
  localparam EV_CDAT = 2;
  localparam EV_WRQ = 3;
  localparam EV_B = 4;
  localparam EV_RDQ_END = 5;
  localparam RDQ_DEPTH = `CHX_RDQ_DEPTH;
  localparam RDQ_W = `CHX_RDQ_W;

  // stage D outcome that the testbench adds to the tracker actions
  localparam A_PARK = 8;

  typedef struct {
    int       d_cycle;
    int       trk;
    int       cls;
    int       kind;
    trk_req_t req;
    int       hit_way;
  } pass_t;

  typedef struct {
    int        at;
    int        kind;
    int        trk;
    int        op;
    int        err;
    int        wid;
    trk_line_t line;
    int        agent;
    int        defect;
    int        stage;
    int        state;
  } event_t;

  // inbound flit seen by the tracker one cycle after the port
  typedef struct {
    bit valid;
    bit miss;
    int trk;
    int op;
    int err;
    int agent;
    bit second;
    bit err_bad;
    bit be_bad;
    bit state_bad;
    int state;
    int beat;
  } flit_t;

  // protocol error report
  typedef struct {
    bit valid;
    bit more;
    int agent;
    int chan;
    int op;
    int reason;
  } perr_t;

  logic                       clk = 1'b0;
  logic                       rst_n;

  // DUT ports
  logic                       iss_valid;
  logic [    `CHX_PASS_W-1:0] iss_kind;
  logic [          TRK_W-1:0] iss_trk;
  logic [   `CHX_CLASS_W-1:0] iss_class;
  logic [     `CHX_REQ_W-1:0] iss_req;
  logic [            TRK_W:0] trk_free_count;
  logic [          TRK_W-1:0] trk_alloc_idx;
  logic                       rpl_valid;
  logic [          TRK_W-1:0] rpl_trk;
  logic [     `CHX_REQ_W-1:0] rpl_req;
  logic                       rpl_take;
  logic                       d_look_valid;
  logic [          TRK_W-1:0] d_look_trk;
  logic [    `CHX_LINE_W-1:0] d_look_line;
  logic [          SET_W-1:0] d_look_set;
  logic                       cam_chain;
  logic [          TRK_W-1:0] cam_tail;
  logic [       NUM_WAYS-1:0] busy_ways;
  logic                       ev_avail;
  logic [          TRK_W-1:0] ev_idx;
  logic                       d_valid;
  logic [          TRK_W-1:0] d_trk;
  logic [     `CHX_ACT_W-1:0] d_action;
  logic [          TRK_W-1:0] d_tail;
  logic [     `CHX_WBQ_W-1:0] d_wbq;
  logic [          SET_W-1:0] d_set;
  logic [          WAY_W-1:0] d_way;
  logic                       d_way_valid;
  logic [    `CHX_PLAN_W-1:0] d_plan;
  logic [  `CHX_SNP_OP_W-1:0] d_snp_op;
  logic                       d_ev_valid;
  logic [          TRK_W-1:0] d_ev_trk;
  logic [    `CHX_LINE_W-1:0] d_ev_line;
  logic [    `CHX_PRES_W-1:0] d_ev_tgt;
  logic                       d_park;
  logic                       reb_start;
  logic [    `CHX_LINE_W-1:0] reb_start_line;
  logic                       reb_clear;
  logic                       reb_idle;
  logic                       reb_ready;
  logic                       reb_end;
  logic                       trk_snp_valid;
  logic [     `CHX_SNP_W-1:0] trk_snp_flit;
  logic                       trk_snp_ready;
  logic                       trk_rsp_valid;
  logic [     `CHX_RSP_W-1:0] trk_rsp_flit;
  logic                       trk_rsp_ready;
  logic                       trk_rd_valid;
  logic [          TRK_W-1:0] trk_rd_trk;
  logic [      `CHX_MV_W-1:0] trk_rd_rec;
  wire  [    `CHX_LINE_W-1:0] trk_rd_line = trk_rd_rec[`CHX_MV_LINE];
  logic                       trk_rd_ready;
  logic                       trk_wr_valid;
  logic [          TRK_W-1:0] trk_wr_trk;
  logic [    `CHX_LINE_W-1:0] trk_wr_line;
  logic                       trk_wr_ready;
  logic                       slot_wr_valid;
  logic                       slot_wr_snoop;
  logic [    `CHX_LINE_W-1:0] slot_wr_addr;
  logic [        NUM_TRK-1:0] trk_alloc;
  logic                       slot_clr_valid;
  logic [          TRK_W-1:0] slot_clr_trk;
  logic                       rd_move_valid;
  logic [          TRK_W-1:0] rd_move_trk;
  logic [          RDQ_W-1:0] rd_move_idx;
  logic                       rd_move_ack;
  logic                       rdq_end_valid;
  logic [          RDQ_W-1:0] rdq_end_idx;
  logic [          RDQ_W-1:0] d_rdq;
  logic [       NUM_WAYS-1:0] rdq_ways;
  logic [       NUM_WAYS-1:0] wbq_ways;
  logic                       rdq_reb_busy;
  logic [          SET_W-1:0] rebuild_set;
  logic [ 2*`CHX_AGENT_W-1:0] rsp_agent;
  logic [                1:0] ev_rsp_valid;
  logic [ 2*`CHX_TXNID_W-1:0] ev_rsp_hid;
  logic [2*`CHX_RSP_OP_W-1:0] ev_rsp_op;
  logic [    2*`CHX_ST_W-1:0] ev_rsp_state;
  logic [   2*`CHX_ERR_W-1:0] ev_rsp_err;
  logic                       ev_wrq_valid;
  logic [          TRK_W-1:0] ev_wrq_trk;
  logic                       wbq_rel_valid;
  logic [     `CHX_WBQ_W-1:0] wbq_rel_idx;
  logic                       rel_valid;
  logic [          TRK_W-1:0] rel_trk;
  logic                       ev_proto_err_valid;
  logic                       ev_proto_err_more;
  logic [   `CHX_AGENT_W-1:0] ev_proto_err_agent;
  logic [   `CHX_PCHAN_W-1:0] ev_proto_err_chan;
  logic [  `CHX_DAT_OP_W-1:0] ev_proto_err_opcode;
  logic [    `CHX_PERR_W-1:0] ev_proto_err_reason;
  logic                       excl_hold;
  logic [                1:0] s_rsp_valid;
  logic [   2*`CHX_RSP_W-1:0] s_rsp_flit;
  logic                       s_dat_valid;
  logic [    `CHX_DATH_W-1:0] s_dat_flit;

  chx_tracker #(
      .NUM_TRK (NUM_TRK),
      .TRK_W   (TRK_W),
      .NUM_SETS(`CHX_NUM_SETS),
      .SET_W   (SET_W),
      .NUM_WAYS(NUM_WAYS),
      .WAY_W   (WAY_W)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .iss_valid          (iss_valid),
      .iss_kind           (iss_kind),
      .iss_trk            (iss_trk),
      .iss_class          (iss_class),
      .iss_req            (iss_req),
      .trk_free_count     (trk_free_count),
      .trk_alloc_idx      (trk_alloc_idx),
      .rpl_valid          (rpl_valid),
      .rpl_trk            (rpl_trk),
      .rpl_req            (rpl_req),
      .rpl_take           (rpl_take),
      .d_look_valid       (d_look_valid),
      .d_look_trk         (d_look_trk),
      .d_look_line        (d_look_line),
      .d_look_set         (d_look_set),
      .rdq_ways           (rdq_ways),
      .wbq_ways           (wbq_ways),
      .cam_chain          (cam_chain),
      .cam_tail           (cam_tail),
      .busy_ways          (busy_ways),
      .ev_avail           (ev_avail),
      .ev_idx             (ev_idx),
      .excl_hold          (excl_hold),
      .d_valid            (d_valid),
      .d_trk              (d_trk),
      .d_action           (d_action),
      .d_tail             (d_tail),
      .d_wbq              (d_wbq),
      .d_rdq              (d_rdq),
      .d_set              (d_set),
      .d_way              (d_way),
      .d_way_valid        (d_way_valid),
      .d_plan             (d_plan),
      .d_snp_op           (d_snp_op),
      .d_ev_valid         (d_ev_valid),
      .d_ev_trk           (d_ev_trk),
      .d_ev_line          (d_ev_line),
      .d_ev_tgt           (d_ev_tgt),
      .d_park             (d_park),
      .reb_start          (reb_start),
      .reb_start_line     (reb_start_line),
      .reb_clear          (reb_clear),
      .reb_idle           (reb_idle),
      .reb_ready          (reb_ready),
      .reb_end            (reb_end),
      .rebuild_set        (rebuild_set),
      .rdq_reb_busy       (rdq_reb_busy),
      .wbq_reb_busy       (1'b0),
      .trk_snp_valid      (trk_snp_valid),
      .trk_snp_flit       (trk_snp_flit),
      .trk_snp_ready      (trk_snp_ready),
      .trk_rsp_valid      (trk_rsp_valid),
      .trk_rsp_flit       (trk_rsp_flit),
      .trk_rsp_ready      (trk_rsp_ready),
      .trk_rd_valid       (trk_rd_valid),
      .trk_rd_trk         (trk_rd_trk),
      .trk_rd_rec         (trk_rd_rec),
      .trk_rd_ready       (trk_rd_ready),
      .trk_wr_valid       (trk_wr_valid),
      .trk_wr_trk         (trk_wr_trk),
      .trk_wr_line        (trk_wr_line),
      .trk_wr_way         (),
      .trk_wr_way_valid   (),
      .trk_wr_ready       (trk_wr_ready),
      .slot_wr_valid      (slot_wr_valid),
      .slot_wr_snoop      (slot_wr_snoop),
      .slot_wr_addr       (slot_wr_addr),
      .trk_alloc          (trk_alloc),
      .slot_clr_valid     (slot_clr_valid),
      .slot_clr_trk       (slot_clr_trk),
      .rd_move_valid      (rd_move_valid),
      .rd_move_trk        (rd_move_trk),
      .rd_move_idx        (rd_move_idx),
      .rd_move_ack        (rd_move_ack),
      .rdq_end_valid      (rdq_end_valid),
      .rdq_end_idx        (rdq_end_idx),
      .ev_rsp_valid       (ev_rsp_valid),
      .ev_rsp_hid         (ev_rsp_hid),
      .ev_rsp_op          (ev_rsp_op),
      .ev_rsp_state       (ev_rsp_state),
      .ev_rsp_err         (ev_rsp_err),
      .ev_wrq_valid       (ev_wrq_valid),
      .ev_wrq_trk         (ev_wrq_trk),
      .wbq_rel_valid      (wbq_rel_valid),
      .wbq_rel_idx        (wbq_rel_idx),
      .rsp_agent          (rsp_agent),
      .rdq_rsp_taken      (2'b00),
      .rdq_rsp_misfit     (2'b00),
      .s_rsp_valid        (s_rsp_valid),
      .s_rsp_flit         (s_rsp_flit),
      .s_dat_valid        (s_dat_valid),
      .s_dat_flit         (s_dat_flit),
      .rel_valid          (rel_valid),
      .rel_trk            (rel_trk),
      .ev_proto_err_valid (ev_proto_err_valid),
      .ev_proto_err_more  (ev_proto_err_more),
      .ev_proto_err_agent (ev_proto_err_agent),
      .ev_proto_err_chan  (ev_proto_err_chan),
      .ev_proto_err_opcode(ev_proto_err_opcode),
      .ev_proto_err_reason(ev_proto_err_reason)
  );

  always #5 clk = ~clk;

  tracker_model model;

  // testbench state
  int           now;
  pass_t        pipe              [         $];
  int           entry_kind        [   NUM_TRK];
  event_t       events            [         $];
  int           owt_wid           [trk_line_t];
  trk_line_t    rdq_line          [int];
  int           rdq_hold_max = 40;
  int           cov_wait_rd = 0;
  bit           expect_move_ack;
  int           cov_handover = 0;

  // the queued read that holds a line, or -1
  function automatic int rdq_holds(trk_line_t l);
    foreach (rdq_line[q]) if (rdq_line[q] == l) return q;
    return -1;
  endfunction
  bit                          wid_busy            [`CHX_AXI_WR_IDS];
  perr_t                       expect_perr;
  flit_t                       rsp_stash           [              2];
  flit_t                       dat_stash;
  bit                          dat_open            [int];
  bit                          expect_wr_valid;
  bit                          expect_wr_snoop;
  logic      [`CHX_LINE_W-1:0] expect_wr_addr;
  int                          made_snp_op;
  int                          last_issued;
  int                          chain_tail_last;
  int                          rel_order           [              $];
  int                          rsp_order           [              $];
  bit                          start_evict_avail;
  int                          start_highest;
  int                          passed;
  int                          failed;
  int                          test_errors;
  int                          cycle_limit;
  int                          trace_trk = -1;
  int                          last_progress;

  // knobs
  int                          auto_issue;
  int                          requests_left;
  int                          new_pct;
  int                          take_pct;
  int                          ready_pct           [              4];
  int                          kind_weight         [        K_COUNT];
  int                          evict_pct;
  int                          cancel_pct;
  int                          replay_pct;
  int                          error_pct;
  int                          fault_pct;
  int                          inject_pct;
  int                          burst;
  int                          auto_ack;
  int                          manual_b;
  int                          delay_max;
  int                          b_delay_min;
  int                          b_delay_max;
  // way that passes issued from now on report in stage D (-1 any, -2 none)
  int                          hit_way;
  int                          foreign_pct;
  int                          force_target;
  int                          state_bad_pct;
  int                          force_answer_op;
  int                          cov_faulted;
  int                          cov_unmatched_live;
  int                          cov_bad_state;
  int                          cov_bcast_s;
  int                          force_agent;
  int                          force_excl;
  int                          excl_results        [              $];
  trk_line_t                   lines               [              $];

  // coverage of the corner cases
  int                          cov_link_end;
  int                          cov_chain;
  int                          cov_wait_wr;
  int                          cov_wake_same_cycle;
  int                          cov_evict;
  int                          cov_evict_write;
  int                          cov_multi_event;
  int                          cov_proto_err;
  int                          cov_late_read;
  int                          cov_min_free;
  int                          cov_no_evict_avail;
  int                          cov_replay;
  int                          cov_fault_comp;
  int                          cov_perr_reason     [              8];
  int                          cov_excl_pass;
  int                          cov_excl_fail;
  int                          cov_excl_hold;
  int                          cov_park;
  int                          cov_park_successor;
  int                          cov_park_at_end;
  int                          cov_misfit;
  int                          cov_rebuild_data;
  int                          rebuild_data_pct;
  int                          cov_rebuild;

  // set rebuild knobs
  int                          rebuild_pct;
  int                          clear_pct;
  int                          rebuild_sets        [              $];

  function automatic int rand_range(int lo, int hi);
    return int'($urandom_range(hi, lo));
  endfunction

  function automatic bit chance(int pct);
    return rand_range(0, 99) < pct;
  endfunction

  function automatic void error(string msg);
    $display("ERROR cycle %0d: %s", now, msg);
    test_errors++;
  endfunction

  function automatic void trace(int trk, string msg);
    if (trk == trace_trk) $display("trace %0d entry %0d: %s", now, trk, msg);
  endfunction

  function automatic trk_line_t line_of(trk_req_t r);
    return r[`CHX_REQ_ADDR];
  endfunction

  function automatic int set_of(trk_line_t l);
    return int'(l[`CHX_LINE_SET]);
  endfunction

  // requests and plans
  function automatic trk_req_t make_req(int kind, trk_line_t l);
    trk_req_t r = '0;
    case (kind)
      K_READ_FWD, K_READ_MISS, K_ACK_ONLY: r[`CHX_REQ_OPCODE] = `CHX_OP_READ_SHARED;
      K_READ_UNIQUE: r[`CHX_REQ_OPCODE] = `CHX_OP_READ_UNIQUE;
      K_CLEAN_UNIQUE: r[`CHX_REQ_OPCODE] = `CHX_OP_CLEAN_UNIQUE;
      K_WRITE_BACK: r[`CHX_REQ_OPCODE] = `CHX_OP_WRITE_BACK;
      K_EVICT: r[`CHX_REQ_OPCODE] = `CHX_OP_EVICT;
      K_WRITE_UNIQUE: r[`CHX_REQ_OPCODE] = `CHX_OP_WRITE_UNIQUE;
      K_READ_ONCE: r[`CHX_REQ_OPCODE] = `CHX_OP_READ_ONCE;
      default: r[`CHX_REQ_OPCODE] = 4'(rand_range(0, 15));
    endcase
    r[`CHX_REQ_SRCID] =
        4'(kind == K_WRITE_UNIQUE || kind == K_READ_ONCE ? rand_range(8, 11) : rand_range(0, 11));
    r[`CHX_REQ_TXNID] = 8'(rand_range(0, 255));
    r[`CHX_REQ_ADDR] = l;
    r[`CHX_REQ_EXCL] = 1'(rand_range(0, 1));
    r[`CHX_REQ_ORDER] = 1'(rand_range(0, 1));
    r[`CHX_REQ_ALLOWRETRY] = 1'(rand_range(0, 1));
    r[`CHX_REQ_PCRDTYPE] = 2'(rand_range(0, 3));
    return r;
  endfunction

  function automatic logic [`CHX_PRES_W-1:0] rand_targets(int lo, int hi);
    logic [`CHX_PRES_W-1:0] t = '0;
    int want = rand_range(lo, hi);
    while (tracker_model::count_ones(t) < want) t[rand_range(0, `CHX_PRES_W-1)] = 1'b1;
    return t;
  endfunction

  // The first snoop's opcode goes to the tracker beside the plan, in made_snp_op. A forwarding
  // read now and then broadcasts, as in a quarantined set.
  function automatic trk_plan_t make_plan(int kind);
    trk_plan_t p = '0;
    p[`CHX_PLAN_ERR] = `CHX_ERR_OK;
    made_snp_op = `CHX_SNP_INVALID;
    case (kind)
      K_READ_FWD: begin
        p[`CHX_PLAN_SNP1] = 1'b1;
        p[`CHX_PLAN_SNP1_TGT] = chance(20) ? rand_targets(7, 8) : rand_targets(1, 1);
        if (force_target >= 0) p[`CHX_PLAN_SNP1_TGT] = `CHX_PRES_W'(1) << force_target;
        made_snp_op = rand_range(`CHX_SNP_SHARED_FWD, `CHX_SNP_ONCE_FWD);
        p[`CHX_PLAN_SNP1_FWD] = 1'b1;
        p[`CHX_PLAN_MEMRD_NOFWD] = 1'b1;
        p[`CHX_PLAN_COMPACK] = 1'b1;
        p[`CHX_PLAN_STATE] = `CHX_ST_S;
      end
      K_READ_UNIQUE: begin
        p[`CHX_PLAN_SNP1] = 1'b1;
        p[`CHX_PLAN_SNP1_TGT] = rand_targets(1, 6);
        p[`CHX_PLAN_SNP2] = 1'b1;
        p[`CHX_PLAN_SNP2_OP] = `CHX_SNP_UNIQUE_FWD;
        p[`CHX_PLAN_SNP2_TGT] = rand_targets(1, 1);
        p[`CHX_PLAN_MEMRD_NOFWD] = 1'b1;
        p[`CHX_PLAN_COMPACK] = 1'b1;
        p[`CHX_PLAN_STATE] = `CHX_ST_E;
      end
      K_READ_MISS: begin
        p[`CHX_PLAN_MEMRD]   = 1'b1;
        p[`CHX_PLAN_COMPACK] = 1'(chance(70));
        p[`CHX_PLAN_STATE]   = `CHX_ST_E;
      end
      K_CLEAN_UNIQUE: begin
        p[`CHX_PLAN_SNP1] = 1'b1;
        p[`CHX_PLAN_SNP1_TGT] = rand_targets(1, 7);
        p[`CHX_PLAN_COMP_AFTER] = 1'b1;
        p[`CHX_PLAN_COMPACK] = 1'b1;
        p[`CHX_PLAN_STATE] = `CHX_ST_E;
        p[`CHX_PLAN_ERR] = chance(20) ? `CHX_ERR_EXOK : `CHX_ERR_OK;
      end
      K_WRITE_BACK: begin
        p[`CHX_PLAN_RSP_NOW] = 1'b1;
        p[`CHX_PLAN_RSP_OP]  = `CHX_RSP_COMP_DBID_RESP;
        p[`CHX_PLAN_DATA_IN] = 1'b1;
        p[`CHX_PLAN_MEMWR]   = 1'b1;
      end
      K_EVICT: begin
        p[`CHX_PLAN_RSP_NOW] = 1'b1;
        p[`CHX_PLAN_RSP_OP]  = `CHX_RSP_COMP;
      end
      K_WRITE_UNIQUE: begin
        p[`CHX_PLAN_RSP_NOW] = 1'b1;
        p[`CHX_PLAN_RSP_OP] = `CHX_RSP_DBID_RESP;
        p[`CHX_PLAN_SNP1] = 1'(chance(60));
        p[`CHX_PLAN_SNP1_TGT] = rand_targets(1, 8);
        if (force_target >= 0) p[`CHX_PLAN_SNP1_TGT] = `CHX_PRES_W'(1) << force_target;
        p[`CHX_PLAN_DATA_IN] = 1'b1;
        p[`CHX_PLAN_COMP_AFTER] = 1'b1;
        p[`CHX_PLAN_MEMWR] = 1'b1;
        p[`CHX_PLAN_COMPACK] = 1'(chance(30));
      end
      K_ACK_ONLY: begin
        p[`CHX_PLAN_COMPACK] = 1'b1;
        p[`CHX_PLAN_STATE]   = `CHX_ST_S;
      end
      K_READ_ONCE: begin
        p[`CHX_PLAN_MEMRD] = 1'b1;
        p[`CHX_PLAN_STATE] = `CHX_ST_I;
      end
      K_RANDOM: begin
        p = trk_plan_t'({$urandom(), $urandom()});
        p[`CHX_PLAN_SNP2_OP] = 3'(rand_range(0, 4));
        made_snp_op = rand_range(0, 4);
        if (p[`CHX_PLAN_DATA_IN]) p[`CHX_PLAN_RSP_NOW] = 1'b1;
        if (p[`CHX_PLAN_MEMRD]) p[`CHX_PLAN_MEMRD_NOFWD] = 1'b0;
      end
      default: ;
    endcase
    return p;
  endfunction

  // The pass of an exclusive store decides on the requester's monitor. A failed one changes no
  // state: CleanUnique gets Comp EXFAIL at once and still sends CompAck, WriteUnique gets
  // DBIDResp, its data and Comp EXFAIL (and CompAck if ordered), and nothing is written.
  function automatic trk_plan_t exclusive_store_plan(int kind, trk_plan_t p, bit hold);
    bit compack = p[`CHX_PLAN_COMPACK];
    excl_results.push_back(hold);
    if (hold) begin
      cov_excl_pass++;
      p[`CHX_PLAN_ERR] = `CHX_ERR_EXOK;
      return p;
    end
    cov_excl_fail++;
    p = '0;
    p[`CHX_PLAN_RSP_NOW] = 1'b1;
    p[`CHX_PLAN_STATE] = `CHX_ST_I;
    p[`CHX_PLAN_ERR] = `CHX_ERR_EXFAIL;
    p[`CHX_PLAN_COMPACK] = compack;
    if (kind == K_CLEAN_UNIQUE) begin
      p[`CHX_PLAN_RSP_OP] = `CHX_RSP_COMP;
    end else begin
      p[`CHX_PLAN_RSP_OP] = `CHX_RSP_DBID_RESP;
      p[`CHX_PLAN_DATA_IN] = 1'b1;
      p[`CHX_PLAN_COMP_AFTER] = 1'b1;
    end
    return p;
  endfunction

  function automatic int pick_kind();
    int total = 0;
    int r;
    foreach (kind_weight[k]) total += kind_weight[k];
    r = rand_range(0, total - 1);
    foreach (kind_weight[k]) begin
      if (r < kind_weight[k]) return k;
      r -= kind_weight[k];
    end
    return K_READ_MISS;
  endfunction

  // event scheduling
  function automatic void schedule(int at, int kind, int trk, int op, int err, int wid = 0,
                                   trk_line_t l = '0, int agent = 0, int defect = D_NONE,
                                   int state = -1);
    event_t ev;
    ev.at     = at;
    ev.kind   = kind;
    ev.trk    = trk;
    ev.op     = op;
    ev.err    = err;
    ev.wid    = wid;
    ev.line   = l;
    ev.agent  = agent;
    ev.defect = defect;
    ev.stage  = 0;
    ev.state  = state;
    events.push_back(ev);
  endfunction

  function automatic int requester_of(int trk);
    return int'(model.e[trk].req[`CHX_REQ_SRCID]);
  endfunction

  // a defect of a data pair, or none
  // Data pairs are fewer than responses, so their defects come twice as often.
  function automatic int pick_defect(int op);
    int d;
    if (!chance(2 * fault_pct)) return D_NONE;
    do
    d = rand_range(D_ERR_FIRST, D_STATE);
    while ((d == D_BE_FIRST || d == D_BE_SECOND) &&
           !(op == `CHX_DAT_SNP_RESP_DATA || op == `CHX_DAT_CB_WR_DATA));
    return d;
  endfunction

  // STATE of a snoop answer sent now: one the rules allow for the entry's snoop (-1), one they
  // forbid (-2), or the given one
  function automatic int answer_state(int trk, int op, int want);
    int st;
    bit fwded = op == `CHX_RSP_SNP_RESP_FWDED;
    if (want >= 0) return want;
    if (!(op == `CHX_RSP_SNP_RESP || (fwded && tracker_model::forwarding(model.e[trk].kind))))
      return rand_range(0, 7);
    do st = rand_range(0, 7); while (model.state_ok(trk, fwded, st) != (want == -1));
    if (!fwded && st == `CHX_ST_S && want == -1) cov_bcast_s++;
    return st;
  endfunction

  function automatic int later();
    return now + rand_range(1, delay_max);
  endfunction

  function automatic int fault_or_ok();
    return chance(fault_pct) ? rand_range(1, 3) : `CHX_ERR_OK;
  endfunction

  // One answer per snoop target, on a lane or as snoop data. Only an invalidating snoop is
  // answered with data, unless the answer is to be malformed.
  function automatic void snoop_responses(int trk, logic [`CHX_PRES_W-1:0] tgt);
    bit fwd = tracker_model::forwarding(model.e[trk].kind);
    int at = later() + 1;
    for (int k = 0; k < `CHX_PRES_W; k++) begin
      int r = rand_range(0, 99);
      int st = chance(state_bad_pct) ? -2 : -1;
      if (!tgt[k]) continue;
      if (!burst) at = later() + 1;
      if (force_answer_op >= 0)
        schedule(at, EV_RSP, trk, force_answer_op, `CHX_ERR_OK, 0, '0, k, D_NONE, st);
      else if (fwd ? chance(fault_pct) : r < 25)
        schedule(at, EV_DAT, trk, `CHX_DAT_SNP_RESP_DATA, 0, 0, '0, k,
                 st == -2 ? D_STATE : pick_defect(`CHX_DAT_SNP_RESP_DATA));
      else if (fwd && r < 70)
        schedule(at, EV_RSP, trk, `CHX_RSP_SNP_RESP_FWDED, fault_or_ok(), 0, '0, k, D_NONE, st);
      else schedule(at, EV_RSP, trk, `CHX_RSP_SNP_RESP, fault_or_ok(), 0, '0, k, D_NONE, st);
    end
  endfunction

  // Every cluster answers SnpCleanInvSet once. Now and then one also sends snoop data, which
  // names nothing the rebuild waits for. It goes ahead of the answers, so that it reaches the
  // rebuild tracker that the snoop came from.
  function automatic void rebuild_answers(int trk);
    bit stray = chance(rebuild_data_pct);
    cov_rebuild++;
    if (stray) begin
      schedule(now + 1, EV_DAT, trk, `CHX_DAT_SNP_RESP_DATA, 0, 0, '0, rand_range(0, 7));
      cov_rebuild_data++;
    end
    for (int k = 0; k < `CHX_PRES_W; k++) begin
      int op = chance(80) ? `CHX_RSP_SNP_RESP : `CHX_RSP_SNP_RESP_FWDED;
      schedule(later() + (stray ? 8 : 1), EV_RSP, trk, op, fault_or_ok(), 0, '0, k, D_NONE, chance(
               state_bad_pct) ? -2 : -1);
    end
  endfunction

  // The request's own write opcode, or now and then one that it must not carry.
  function automatic void write_data(int trk);
    int op;
    if (model.e[trk].req[`CHX_REQ_OPCODE] == `CHX_OP_WRITE_BACK)
      op = chance(cancel_pct) ? `CHX_DAT_CB_WR_CANCEL : `CHX_DAT_CB_WR_DATA;
    else op = `CHX_DAT_NCB_WR_DATA;
    if (chance(foreign_pct))
      do op = rand_range(`CHX_DAT_CB_WR_DATA, 7); while (model.write_op_ok(trk, op));
    schedule(later(), EV_DAT, trk, op, 0, 0, '0, requester_of(trk), pick_defect(op));
  endfunction

  function automatic void on_run(int trk, trk_plan_t p);
    if (p[`CHX_PLAN_SNP1]) snoop_responses(trk, p[`CHX_PLAN_SNP1_TGT]);
    if (p[`CHX_PLAN_MEMRD]) schedule(later() + 2, EV_CDAT, trk, 0, 0);
    if (p[`CHX_PLAN_DATA_IN] && !p[`CHX_PLAN_RSP_NOW]) write_data(trk);
    if (p[`CHX_PLAN_COMPACK] && !p[`CHX_PLAN_COMP_AFTER] && auto_ack)
      schedule(later(), EV_RSP, trk, `CHX_RSP_COMP_ACK, fault_or_ok(), 0, '0, requester_of(trk));
  endfunction

  // stage I
  task automatic issue_stage(input int force_kind, input trk_line_t force_line);
    pass_t p;
    iss_valid = 1'b0;
    rpl_take  = 1'b0;
    iss_kind  = `CHX_PASS_NEW;
    iss_trk   = TRK_W'(rand_range(0, NUM_TRK - 1));
    iss_class = `CHX_CLASS_GENERAL;
    iss_req   = '0;

    if (force_kind < 0 && !auto_issue) return;

    if (force_kind < 0 && rpl_valid && chance(take_pct)) begin
      p.trk = int'(rpl_trk);
      p.cls = model.e[p.trk].cls;
      p.req = model.e[p.trk].req;
      p.kind = entry_kind[p.trk];
      p.d_cycle = now + 4;
      p.hit_way = hit_way;
      model.take_replay(p.trk);
      pipe.push_back(p);
      iss_valid = 1'b1;
      iss_kind  = `CHX_PASS_REPLAY;
      iss_trk   = rpl_trk;
      iss_req   = rpl_req;
      rpl_take  = 1'b1;
      cov_replay++;
      return;
    end

    if (force_kind < 0 && chance(1)) begin
      iss_valid = 1'b1;
      iss_kind  = `CHX_PASS_SWEEP;
      return;
    end

    if (model.lowest_free() < 0) return;
    if (force_kind < 0 && !(requests_left > 0 && chance(new_pct))) return;
    // The rebuild tracker counts as free, so the scrubber's reserve is one entry more.
    if (force_kind < 0 && model.free_count() <= `CHX_RSV_SCRUB + 1 && !chance(5)) return;

    p.kind = force_kind >= 0 ? force_kind : pick_kind();
    p.cls  = `CHX_CLASS_GENERAL;
    if (p.kind == K_WRITE_BACK || p.kind == K_EVICT) p.cls = `CHX_CLASS_COPYBACK;
    // An empty pass of the scrubber's class is neither parked nor a copy-back, so one that joined
    // the set after the rebuild's snoop was loaded would look like a late arrival.
    if (force_kind < 0 && chance(2) && !model.rebuild_active()) begin
      p.kind = K_EMPTY;
      p.cls  = `CHX_CLASS_SCRUB;
    end
    p.req = make_req(p.kind, force_kind >= 0 ? force_line : lines[rand_range(0, lines.size()-1)]);
    if (force_kind >= 0 && force_agent >= 0) p.req[`CHX_REQ_SRCID] = 4'(force_agent);
    if (force_kind >= 0 && force_excl >= 0) p.req[`CHX_REQ_EXCL] = 1'(force_excl);
    p.trk = model.lowest_free();
    p.d_cycle = now + 4;
    p.hit_way = hit_way;
    entry_kind[p.trk] = p.kind;
    last_issued = p.trk;
    model.allocate(p.trk, p.req, p.cls);
    pipe.push_back(p);
    if (force_kind < 0) requests_left--;
    iss_valid = 1'b1;
    iss_kind  = `CHX_PASS_NEW;
    iss_trk   = TRK_W'(p.trk);
    iss_class = `CHX_CLASS_W'(p.cls);
    iss_req   = p.req;
  endtask

  // The quarantine table starts a rebuild when the tracker is idle, and the scrub pass that ends
  // it reaches stage D some cycles after the answers are in.
  task automatic rebuild_stage();
    reb_start = 1'b0;
    reb_clear = 1'b0;
    if (!model.rebuild_active() && rebuild_sets.size() > 0 && chance(rebuild_pct)) begin
      trk_line_t l = '0;
      l[`CHX_LINE_SET] = SET_W'(rebuild_sets[rand_range(0, rebuild_sets.size()-1)]);
      reb_start = 1'b1;
      reb_start_line = l;
      model.rebuild_start(l);
    end else if (model.rebuild_ready() && chance(clear_pct)) begin
      reb_clear = 1'b1;
      model.rebuild_clear();
    end
  endtask

  // stage D
  function automatic trk_line_t fresh_line();
    trk_line_t l;
    do begin
      l = trk_line_t'({$urandom(), $urandom()});
      l[`CHX_LINE_SLICE] = 2'b00;
    end while (model.line_held(
        l
    ));
    return l;
  endfunction

  // A waiting pass that hits reports the line's way, or any way for a line nobody records.
  task automatic waiter_way(input trk_line_t l, input int pass_way, output bit way_ok,
                            output int way);
    way_ok = 0;
    way = 0;
    if (pass_way >= 0) begin
      way_ok = 1;
      way = pass_way;
    end else if (pass_way == -1) begin
      way_ok = model.line_way(l, way);
      if (!way_ok && chance(50)) begin
        way_ok = 1;
        way = rand_range(0, NUM_WAYS - 1);
      end
    end
  endtask

  task automatic decision_stage();
    pass_t p;
    bit want_chain;
    int want_tail;
    logic [NUM_WAYS-1:0] want_busy;
    int action;
    int way;
    bit way_ok;
    trk_plan_t plan;
    trk_line_t l;
    int wid;
    bit evict_now;
    trk_line_t evict_line;
    logic [`CHX_PRES_W-1:0] evict_tgt;
    int evict_trk;
    bit want_hold;

    d_look_valid = 1'b0;
    d_valid = 1'b0;
    d_ev_valid = 1'b0;
    d_action = `CHX_ACT_NONE;
    d_plan = '0;
    d_way_valid = 1'b0;
    d_park = 1'b0;
    if (pipe.size() == 0 || pipe[0].d_cycle != now) return;
    p = pipe.pop_front();
    l = line_of(p.req);

    d_look_valid = 1'b1;
    d_look_trk = TRK_W'(p.trk);
    d_look_line = l;
    d_look_set = SET_W'(set_of(l));
    rdq_ways = chance(20) ? NUM_WAYS'($urandom) & NUM_WAYS'($urandom) : '0;
    wbq_ways = chance(20) ? NUM_WAYS'($urandom) & NUM_WAYS'($urandom) : '0;
    #1;
    model.lookup(p.trk, l, set_of(l), want_chain, want_tail, want_busy);
    want_busy |= rdq_ways | wbq_ways;
    if (cam_chain !== want_chain || (want_chain && cam_tail !== TRK_W'(want_tail)))
      error($sformatf(
            "entry %0d line %h: cam_chain %b tail %0d, model %b tail %0d",
            p.trk,
            l,
            cam_chain,
            cam_tail,
            want_chain,
            want_tail
            ));
    if (busy_ways !== want_busy) error($sformatf("busy_ways %h, model %h", busy_ways, want_busy));
    want_hold = model.excl_hold(int'(p.req[`CHX_REQ_SRCID]), l);
    if (excl_hold !== want_hold)
      error($sformatf("entry %0d line %h: excl_hold %b, model %b", p.trk, l, excl_hold, want_hold));
    if (want_hold) cov_excl_hold++;

    // choose the outcome as the pipe would
    way = 0;
    way_ok = 0;
    wid = 0;
    plan = '0;
    made_snp_op = rand_range(0, 7);
    if (p.cls == `CHX_CLASS_SCRUB) begin
      action = `CHX_ACT_RUN;
    end else if (p.cls == `CHX_CLASS_GENERAL && model.rebuild_active() && !reb_start && set_of(
            l
        ) == model.rebuild_set()) begin
      action = A_PARK;
      cov_park++;
      if (reb_end) cov_park_at_end++;
      if (model.e[p.trk].has_next) cov_park_successor++;
    end else if (want_chain) begin
      action = `CHX_ACT_CHAIN;
      cov_chain++;
      waiter_way(l, p.hit_way, way_ok, way);
    end else if (owt_wid.exists(l)) begin
      action = `CHX_ACT_WAIT_WR;
      wid = owt_wid[l];
      cov_wait_wr++;
      waiter_way(l, p.hit_way, way_ok, way);
      foreach (events[k])
      if (events[k].kind == EV_B && events[k].at == now && events[k].wid == wid)
        cov_wake_same_cycle++;
    end else if (rdq_holds(l) >= 0) begin
      action = `CHX_ACT_WAIT_RD;
      wid = rdq_holds(l);
      cov_wait_rd++;
      waiter_way(l, p.hit_way, way_ok, way);
      foreach (events[k])
      if (events[k].kind == EV_RDQ_END && events[k].at == now && events[k].wid == wid)
        cov_wake_same_cycle++;
    end else if (chance(replay_pct)) begin
      action = `CHX_ACT_REPLAY;
    end else if (chance(error_pct)) begin
      action = `CHX_ACT_ERROR;
    end else begin
      action = `CHX_ACT_RUN;
      plan   = make_plan(p.kind);
      // The pipe never snoops the requester, whose beats would then be taken as its write.
      if (p.kind == K_RANDOM && p.req[`CHX_REQ_SRCID] < `CHX_PRES_W) begin
        plan[`CHX_PLAN_SNP1_TGT] = plan[`CHX_PLAN_SNP1_TGT] &
            ~(`CHX_PRES_W'(1) << p.req[`CHX_REQ_SRCID]);
        plan[`CHX_PLAN_SNP2_TGT] = plan[`CHX_PLAN_SNP2_TGT] &
            ~(`CHX_PRES_W'(1) << p.req[`CHX_REQ_SRCID]);
      end
      if ((p.kind == K_CLEAN_UNIQUE || p.kind == K_WRITE_UNIQUE) && p.req[`CHX_REQ_EXCL])
        plan = exclusive_store_plan(p.kind, plan, want_hold);
      if (p.hit_way >= 0) begin
        way = p.hit_way;
        way_ok = 1;
      end else if (p.hit_way < -1) begin
        way_ok = 0;
      end else if (p.kind != K_WRITE_BACK && p.kind != K_EVICT && p.kind != K_ACK_ONLY && chance(
              80
          )) begin
        if (&want_busy) action = `CHX_ACT_REPLAY;
        else begin
          do way = rand_range(0, NUM_WAYS - 1); while (want_busy[way]);
          way_ok = 1;
        end
      end
    end

    evict_now = 0;
    if (action == `CHX_ACT_RUN && way_ok && start_evict_avail && chance(evict_pct)) begin
      evict_now  = 1;
      evict_trk  = start_highest;
      evict_line = fresh_line();
      while (evict_line == l) evict_line = fresh_line();
      evict_tgt = chance(5) ? '0 : rand_targets(1, 8);
    end

    d_valid = 1'b1;
    d_trk = TRK_W'(p.trk);
    d_action = action == A_PARK ? `CHX_ACT_REPLAY : `CHX_ACT_W'(action);
    d_park = action == A_PARK;
    d_tail = TRK_W'(want_tail);
    d_wbq = `CHX_WBQ_W'(wid);
    d_rdq = RDQ_W'(wid);
    d_set = SET_W'(set_of(l));
    d_way = WAY_W'(way);
    d_way_valid = way_ok;
    d_plan = plan;
    d_snp_op = `CHX_SNP_OP_W'(made_snp_op);
    if (!way_ok) d_way = WAY_W'(rand_range(0, NUM_WAYS - 1));
    if (evict_now) begin
      d_ev_valid = 1'b1;
      d_ev_trk   = TRK_W'(evict_trk);
      d_ev_line  = evict_line;
      d_ev_tgt   = evict_tgt;
    end

    if (action == A_PARK) model.park(p.trk);
    else model.decide(p.trk, action, want_tail, wid, set_of(l), way, way_ok, plan, made_snp_op);
    trace(p.trk, $sformatf("D action %0d tail %0d plan %h", action, want_tail, plan));
    if (action == `CHX_ACT_CHAIN) chain_tail_last = want_tail;
    if (action == `CHX_ACT_RUN) on_run(p.trk, plan);
    if (evict_now) begin
      model.evict(evict_trk, evict_line, evict_tgt);
      cov_evict++;
    end
  endtask

  // expected report of one inbound flit
  function automatic void expect_report(int chan, bit hit, int reason, int agent, int op);
    if (!hit) return;
    cov_perr_reason[reason]++;
    // lane 0 is reported first, then lane 1, then s_dat
    if (expect_perr.valid) begin
      expect_perr.more = 1;
      if (chan >= expect_perr.chan) return;
    end
    expect_perr.valid  = 1;
    expect_perr.chan   = chan;
    expect_perr.reason = reason;
    expect_perr.agent  = agent;
    expect_perr.op     = op;
  endfunction

  // raw flits at the port
  function automatic logic [`CHX_RSP_W-1:0] rsp_flit_of(int trk, int op, int err, int agent,
                                                        int state);
    logic [`CHX_RSP_W-1:0] f = '0;
    f[`CHX_RSP_OPCODE] = `CHX_RSP_OP_W'(op);
    f[`CHX_RSP_AGENT] = `CHX_AGENT_W'(agent);
    f[`CHX_RSP_TXNID] = `CHX_TXNID_W'(trk);
    f[`CHX_RSP_STATE] = `CHX_ST_W'(state);
    f[`CHX_RSP_ERR] = `CHX_ERR_W'(err);
    return f;
  endfunction

  // STATE is I on snoop data unless it is to be malformed, and anything on write data, which
  // has no state to check.
  function automatic logic [`CHX_DATH_W-1:0] dat_flit_of(int trk, int op, bit err_bad, bit be_bad,
                                                         int beat, int agent, bit state_bad = 0);
    logic [`CHX_DATH_W-1:0] f = '0;
    f[`CHX_DAT_OPCODE] = `CHX_DAT_OP_W'(op);
    f[`CHX_DAT_AGENT] = `CHX_AGENT_W'(agent);
    f[`CHX_DAT_TXNID] = `CHX_TXNID_W'(trk);
    f[`CHX_DAT_STATE] = state_bad ? `CHX_ST_W'(rand_range(1, 7)) :
        op == `CHX_DAT_SNP_RESP_DATA ? `CHX_ST_I : `CHX_ST_W'(rand_range(0, 7));
    f[`CHX_DAT_ERR] = err_bad ? `CHX_ERR_W'(rand_range(1, 3)) : `CHX_ERR_OK;
    f[`CHX_DAT_BEAT] = 1'(beat);
    f[`CHX_DAT_BE] = (op == `CHX_DAT_SNP_RESP_DATA || op == `CHX_DAT_CB_WR_DATA) ? '1 :
        `CHX_BE_W'($urandom());
    if (be_bad) f[`CHX_DAT_BE] = f[`CHX_DAT_BE] & ~(`CHX_BE_W'(1) << rand_range(0, 31));
    return f;
  endfunction

  function automatic int out_of_range_txnid();
    return rand_range(NUM_TRK, (1 << `CHX_TXNID_W) - 1);
  endfunction

  // A flit taken as a malformed answer stands for the answer its agent owed, so the well-formed
  // one still scheduled for that entry and agent is not sent.
  function automatic void drop_answer(int trk, bit ack, int agent);
    foreach (events[k]) begin
      bit answer = events[k].kind == EV_RSP && (ack ? events[k].op == `CHX_RSP_COMP_ACK :
          events[k].op == `CHX_RSP_SNP_RESP || events[k].op == `CHX_RSP_SNP_RESP_FWDED);
      bit snoop_data = !ack && events[k].kind == EV_DAT && events[k].stage == 0 &&
          events[k].op == `CHX_DAT_SNP_RESP_DATA;
      if (events[k].trk == trk && events[k].agent == agent && (answer || snoop_data)) begin
        events.delete(k);
        return;
      end
    end
  endfunction

  // A stray beat goes to a settled entry from an agent that it expects nothing from.
  function automatic int stray_agent(int t);
    int agent;
    logic [`CHX_PRES_W-1:0] busy;
    if (!model.e[t].used || model.e[t].in_pipe || model.e[t].snp2) return -1;
    busy = model.e[t].pend | model.e[t].open;
    repeat (8) begin
      agent = rand_range(0, 11);
      if (agent != requester_of(t) && !(agent < `CHX_PRES_W && busy[agent])) return agent;
    end
    return -1;
  endfunction

  // events into the tracker
  task automatic event_stage();
    bit lane_used[2];
    bit dat_used, cdat_used, wrq_used, b_used, rdq_end_used;
    int per_entry[int];
    event_t keep[$];
    bit err_now;
    flit_t rsp_in[2];
    flit_t dat_in;

    rsp_in = rsp_stash;
    dat_in = dat_stash;
    dat_stash = '{default: 0};
    ev_rsp_valid = '0;
    rd_move_valid = 1'b0;
    rdq_end_valid = 1'b0;
    rdq_end_used = 0;
    ev_wrq_valid = 1'b0;
    wbq_rel_valid = 1'b0;
    s_rsp_valid = '0;
    s_dat_valid = 1'b0;
    ev_rsp_state = 6'(rand_range(0, 63));
    lane_used = '{0, 0};
    dat_used = 0;
    cdat_used = 0;
    wrq_used = 0;
    b_used = 0;
    err_now = 0;
    expect_perr = '{default: 0};
    expect_wr_valid = 0;
    expect_wr_snoop = 0;

    // flits that reached the port last cycle become events now
    for (int lane = 0; lane < 2; lane++) begin
      if (rsp_in[lane].valid && !rsp_in[lane].miss) begin
        ev_rsp_valid[lane] = 1'b1;
        ev_rsp_hid[lane*`CHX_TXNID_W+:`CHX_TXNID_W] = `CHX_TXNID_W'(rsp_in[lane].trk);
        ev_rsp_op[lane*`CHX_RSP_OP_W+:`CHX_RSP_OP_W] = `CHX_RSP_OP_W'(rsp_in[lane].op);
        ev_rsp_state[lane*`CHX_ST_W+:`CHX_ST_W] = `CHX_ST_W'(rsp_in[lane].state);
        ev_rsp_err[lane*`CHX_ERR_W+:`CHX_ERR_W] = `CHX_ERR_W'(rsp_in[lane].err);
        if (rsp_in[lane].trk < NUM_TRK)
          per_entry[rsp_in[lane].trk] = per_entry.exists(
              rsp_in[lane].trk
          ) ? per_entry[rsp_in[lane].trk] + 1 : 1;
      end
    end
    if (dat_in.valid && !dat_in.miss)
      per_entry[dat_in.trk] = per_entry.exists(dat_in.trk) ? per_entry[dat_in.trk] + 1 : 1;

    foreach (events[k]) begin
      event_t ev = events[k];
      bit sent = 0;
      if (ev.at > now + ((ev.kind == EV_RSP || ev.kind == EV_DAT) ? 1 : 0)) begin
        keep.push_back(ev);
        continue;
      end
      case (ev.kind)
        EV_RSP: begin
          int lane = rand_range(0, 1);
          if (lane_used[lane]) lane = 1 - lane;
          if (!lane_used[lane]) begin
            lane_used[lane] = 1;
            s_rsp_valid[lane] = 1'b1;
            s_rsp_flit[lane*`CHX_RSP_W+:`CHX_RSP_W] =
                rsp_flit_of(ev.trk, ev.op, ev.err, ev.agent, answer_state(ev.trk, ev.op, ev.state));
            sent = 1;
          end
        end
        // A transfer starts only when the previous one from that agent to that entry is
        // complete, so that the beats the tracker pairs are the ones sent together.
        EV_DAT:
        if (!dat_used && (ev.stage == 1 || !dat_open.exists(16 * ev.trk + ev.agent))) begin
          // the first beat leaves now, the second one to three cycles later
          int first = rand_range(0, 1);
          int op = ev.op;
          bit second = ev.stage == 1;
          int beat = second ? (ev.defect == D_REPEAT ? ev.wid : 1 - ev.wid) : first;
          bit err_bad = ev.defect == (second ? D_ERR_SECOND : D_ERR_FIRST);
          bit be_bad = ev.defect == (second ? D_BE_SECOND : D_BE_FIRST);
          bit state_bad = !second && ev.defect == D_STATE;
          if (!second && ev.defect == D_MISMATCH)
            do op = rand_range(`CHX_DAT_SNP_RESP_DATA, 7); while (op == ev.op);
          dat_used = 1;
          s_dat_valid = 1'b1;
          s_dat_flit = dat_flit_of(ev.trk, op, err_bad, be_bad, beat, ev.agent, state_bad);
          if (!second) dat_open[16*ev.trk+ev.agent] = 1;
          else dat_open.delete(16 * ev.trk + ev.agent);
          if (!second) begin
            ev.stage = 1;
            ev.wid = first;
            ev.at = now + rand_range(1, 3);
            keep.push_back(ev);
          end else begin
            sent = 1;
          end
          if (!second) continue;
        end
        // The read moves to the queue, which ends it some cycles later.
        EV_CDAT:
        if (!cdat_used) begin
          int q = -1;
          for (int k = RDQ_DEPTH - 1; k >= 0; k--) if (!rdq_line.exists(k)) q = k;
          if (q >= 0) begin
            cdat_used = 1;
            rd_move_valid = 1'b1;
            rd_move_trk = TRK_W'(ev.trk);
            rd_move_idx = RDQ_W'(q);
            rdq_line[q] = model.e[ev.trk].line();
            schedule(now + rand_range(1, rdq_hold_max), EV_RDQ_END, 0, 0, 0, q);
            sent = 1;
          end
        end
        EV_RDQ_END:
        if (!rdq_end_used) begin
          rdq_end_used = 1;
          rdq_end_valid = 1'b1;
          rdq_end_idx = RDQ_W'(ev.wid);
          sent = 1;
        end
        EV_WRQ: begin
          int free_wid = -1;
          foreach (wid_busy[w]) if (!wid_busy[w] && free_wid < 0) free_wid = w;
          if (!wrq_used && free_wid >= 0 && !owt_wid.exists(ev.line)) begin
            wrq_used = 1;
            ev_wrq_valid = 1'b1;
            ev_wrq_trk = TRK_W'(ev.trk);
            wid_busy[free_wid] = 1;
            owt_wid[ev.line] = free_wid;
            if (!manual_b)
              schedule(now + rand_range(b_delay_min, b_delay_max), EV_B, 0, 0, 0, free_wid,
                       ev.line);
            sent = 1;
          end
        end
        EV_B:
        if (!b_used) begin
          b_used = 1;
          wbq_rel_valid = 1'b1;
          wbq_rel_idx = `CHX_WBQ_W'(ev.wid);
          sent = 1;
        end
        default: ;
      endcase
      if (!sent) keep.push_back(ev);
      else if (ev.kind == EV_CDAT || ev.kind == EV_WRQ)
        per_entry[ev.trk] = per_entry.exists(ev.trk) ? per_entry[ev.trk] + 1 : 1;
    end
    events = keep;

    // a response that nothing waits for, by state or by a TxnID beyond the pool
    for (int lane = 0; lane < 2; lane++) begin
      if (chance(inject_pct) && !lane_used[lane]) begin
        int t = rand_range(0, NUM_TRK - 1);
        int op = -1;
        if (chance(30)) begin
          t  = out_of_range_txnid();
          op = rand_range(0, 7);
        end else if (!model.e[t].used && !model.e[t].clear) op = rand_range(0, 7);
        // An entry deciding or loading a second snoop changes what it takes in a cycle that
        // the model sees one step apart, so flits that it may take go only to settled entries.
        else if (model.e[t].in_pipe || model.e[t].snp2) op = -1;
        else if (model.e[t].run && !model.e[t].ack) op = `CHX_RSP_COMP_ACK;
        else if (model.e[t].used && !model.e[t].clear) op = `CHX_RSP_COMP;
        if (op >= 0) begin
          s_rsp_valid[lane] = 1'b1;
          s_rsp_flit[lane*`CHX_RSP_W+:`CHX_RSP_W] =
              rsp_flit_of(t, op, `CHX_ERR_OK, rand_range(0, 11), rand_range(0, 7));
          lane_used[lane] = 1;
        end
      end
    end

    // a data beat beyond the pool, or into a live entry from an agent it expects nothing from
    if (chance(inject_pct) && !dat_used) begin
      int t = out_of_range_txnid();
      int op = rand_range(0, 7);
      int agent = rand_range(0, 11);
      if (chance(60)) begin
        t = rand_range(0, NUM_TRK - 1);
        agent = stray_agent(t);
      end
      if (agent >= 0) begin
        dat_used = 1;
        s_dat_valid = 1'b1;
        s_dat_flit = dat_flit_of(t, op, 0, 0, rand_range(0, 1), agent);
      end
    end

    foreach (per_entry[t]) if (per_entry[t] >= 3) cov_multi_event++;

    // model, in the order the tracker sees them
    for (int lane = 0; lane < 2; lane++) begin
      int taken;
      bit bad_state;
      int reason;
      int t = int'(ev_rsp_hid[lane*`CHX_TXNID_W+:`CHX_TXNID_W]);
      if (rsp_in[lane].valid && rsp_in[lane].miss) begin
        expect_report(lane == 0 ? `CHX_PCHAN_RSP0 : `CHX_PCHAN_RSP1, 1, `CHX_PERR_UNMATCHED,
                      rsp_in[lane].agent, rsp_in[lane].op);
        err_now = 1;
        continue;
      end
      if (!ev_rsp_valid[lane]) continue;
      // A read-queue ID reaches the tracker's check, and no queue takes it here.
      if (t >= NUM_TRK) begin
        expect_report(lane == 0 ? `CHX_PCHAN_RSP0 : `CHX_PCHAN_RSP1, 1, `CHX_PERR_UNMATCHED,
                      rsp_in[lane].agent, rsp_in[lane].op);
        err_now = 1;
        continue;
      end
      trace(t, $sformatf(
            "rsp op %0d err %0d agent %0d state %0d",
            rsp_in[lane].op,
            rsp_in[lane].err,
            rsp_in[lane].agent,
            rsp_in[lane].state
            ));
      taken = model.rsp_event(t, rsp_in[lane].op, rsp_in[lane].err, rsp_in[lane].agent,
                              rsp_in[lane].state, bad_state);
      if (taken == tracker_model::RSP_MISFIT_ACK || taken == tracker_model::RSP_MISFIT_SNOOP) begin
        cov_misfit++;
        drop_answer(t, taken == tracker_model::RSP_MISFIT_ACK, rsp_in[lane].agent);
      end
      if (bad_state) cov_bad_state++;
      if (taken == tracker_model::RSP_UNMATCHED) reason = `CHX_PERR_UNMATCHED;
      else if (rsp_in[lane].err != `CHX_ERR_OK) reason = `CHX_PERR_ERR;
      else if (taken != tracker_model::RSP_TAKEN) reason = `CHX_PERR_OPCODE;
      else if (bad_state) reason = `CHX_PERR_STATE;
      else reason = -1;
      err_now |= taken != tracker_model::RSP_TAKEN;
      expect_report(lane == 0 ? `CHX_PCHAN_RSP0 : `CHX_PCHAN_RSP1, reason >= 0, reason,
                    rsp_in[lane].agent, rsp_in[lane].op);
    end
    if (dat_in.valid && dat_in.miss) begin
      expect_report(`CHX_PCHAN_DAT, 1, `CHX_PERR_UNMATCHED, dat_in.agent, dat_in.op);
      err_now = 1;
    end else if (dat_in.valid) begin
      int reason;
      bit keep_bytes;
      bit snoop;
      trace(dat_in.trk, $sformatf(
            "dat op %0d agent %0d beat %0d", dat_in.op, dat_in.agent, dat_in.beat));
      reason = model.dat_beat(
          dat_in.trk,
          dat_in.agent,
          dat_in.op,
          dat_in.beat,
          dat_in.err_bad,
          dat_in.be_bad,
          dat_in.state_bad,
          keep_bytes,
          snoop
      );
      if (reason == `CHX_PERR_UNMATCHED && model.e[dat_in.trk].run) cov_unmatched_live++;
      if (reason == `CHX_PERR_STATE) cov_bad_state++;
      if (snoop && dat_in.op == `CHX_DAT_SNP_RESP_DATA && model.e[dat_in.trk].evict &&
          !model.e[dat_in.trk].open[dat_in.agent])
        cov_evict_write++;
      expect_wr_valid = keep_bytes;
      expect_wr_snoop = snoop;
      expect_wr_addr  = model.e[dat_in.trk].req[`CHX_REQ_ADDR];
      expect_report(`CHX_PCHAN_DAT, reason >= 0, reason, dat_in.agent, dat_in.op);
      err_now |= reason == `CHX_PERR_UNMATCHED;
    end
    if (rd_move_valid) begin
      int mt = int'(rd_move_trk);
      expect_move_ack = model.e[mt].ack;
      model.move_event(mt, int'(rd_move_idx));
      // The requester now acknowledges the queue entry, so a CompAck still scheduled for the
      // tracker is not sent.
      for (int k = events.size() - 1; k >= 0; k--)
      if (events[k].trk == mt && events[k].kind == EV_RSP && events[k].op == `CHX_RSP_COMP_ACK)
        events.delete(k);
    end
    if (ev_wrq_valid) model.wrq_event(int'(ev_wrq_trk));
    if (err_now) cov_proto_err++;

    // this cycle's port flits, for the next cycle
    for (int lane = 0; lane < 2; lane++) begin
      logic [`CHX_RSP_W-1:0] f = s_rsp_flit[lane*`CHX_RSP_W+:`CHX_RSP_W];
      rsp_stash[lane] = '{default: 0};
      if (!s_rsp_valid[lane]) continue;
      rsp_stash[lane].valid = 1;
      rsp_stash[lane].trk = int'(f[`CHX_RSP_TXNID]);
      rsp_stash[lane].miss = rsp_stash[lane].trk >= NUM_TRK + RDQ_DEPTH;
      rsp_stash[lane].op = int'(f[`CHX_RSP_OPCODE]);
      rsp_stash[lane].err = int'(f[`CHX_RSP_ERR]);
      rsp_stash[lane].agent = int'(f[`CHX_RSP_AGENT]);
      rsp_stash[lane].state = int'(f[`CHX_RSP_STATE]);
    end
    if (s_dat_valid) begin
      dat_stash = '{default: 0};
      dat_stash.valid = 1;
      dat_stash.trk = int'(s_dat_flit[`CHX_DAT_TXNID]);
      dat_stash.miss = dat_stash.trk >= NUM_TRK;
      dat_stash.op = int'(s_dat_flit[`CHX_DAT_OPCODE]);
      dat_stash.agent = int'(s_dat_flit[`CHX_DAT_AGENT]);
      dat_stash.err_bad = s_dat_flit[`CHX_DAT_ERR] != `CHX_ERR_OK;
      dat_stash.be_bad = (dat_stash.op == `CHX_DAT_SNP_RESP_DATA ||
                          dat_stash.op == `CHX_DAT_CB_WR_DATA) && !(&s_dat_flit[`CHX_DAT_BE]);
      dat_stash.state_bad = s_dat_flit[`CHX_DAT_STATE] != `CHX_ST_I;
      dat_stash.beat = int'(s_dat_flit[`CHX_DAT_BEAT]);
    end
  endtask

  // the tracker's verdict on the beat it judges, after this cycle's responses
  task automatic slot_check();
    if (rd_move_valid && rd_move_ack !== expect_move_ack)
      error($sformatf(
            "move of entry %0d: CompAck due %b, model %b", rd_move_trk, rd_move_ack, expect_move_ack
            ));
    if (slot_wr_valid !== expect_wr_valid || (expect_wr_valid && slot_wr_snoop !== expect_wr_snoop))
      error($sformatf(
            "slot write %b snoop %b, model %b snoop %b",
            slot_wr_valid,
            slot_wr_snoop,
            expect_wr_valid,
            expect_wr_snoop
            ));
    begin
      logic [NUM_TRK-1:0] expect_alloc = '0;
      if (iss_valid && iss_kind == `CHX_PASS_NEW) expect_alloc[iss_trk] = 1'b1;
      if (d_ev_valid) expect_alloc[d_ev_trk] = 1'b1;
      if (reb_start) expect_alloc[NUM_TRK-1] = 1'b1;
      if (trk_alloc !== expect_alloc)
        error($sformatf("allocated entries %h, expected %h", trk_alloc, expect_alloc));
    end
    if (expect_wr_valid && slot_wr_addr !== expect_wr_addr)
      error($sformatf("slot write address %h, model %h", slot_wr_addr, expect_wr_addr));
  endtask

  // registered outputs, seen at the start of a cycle
  task automatic registered_checks();
    if (ev_proto_err_valid !== expect_perr.valid)
      error($sformatf("ev_proto_err_valid %b, model %b", ev_proto_err_valid, expect_perr.valid));
    else if (expect_perr.valid && (ev_proto_err_more !== expect_perr.more ||
             ev_proto_err_agent !== `CHX_AGENT_W'(expect_perr.agent) ||
             ev_proto_err_chan !== `CHX_PCHAN_W'(expect_perr.chan) ||
             ev_proto_err_opcode !== `CHX_DAT_OP_W'(expect_perr.op) ||
             ev_proto_err_reason !== `CHX_PERR_W'(expect_perr.reason)))
      error($sformatf(
            "protocol error more %b agent %0d chan %0d opcode %0d reason %0d, model %p",
            ev_proto_err_more,
            ev_proto_err_agent,
            ev_proto_err_chan,
            ev_proto_err_opcode,
            ev_proto_err_reason,
            expect_perr
            ));
    if (slot_clr_valid) model.slot_clear(int'(slot_clr_trk));
    if (rel_valid) begin
      int r = int'(rel_trk);
      if (chain_tail_last == r) cov_link_end++;
      if (model.e[r].in_pipe || model.e[r].replay || model.e[r].chain_wait ||
          model.e[r].write_wait || model.e[r].read_wait)
        error($sformatf("release of entry %0d that is not executing", r));
      trace(r, "released");
      if (model.e[r].fault) cov_faulted++;
      model.release_entry(r);
      // A CompAck still on its way after a faulted end would meet the entry's next user in a
      // cycle the model sees one step apart, so it is not sent.
      for (int k = events.size() - 1; k >= 0; k--)
      if (events[k].trk == r && events[k].kind == EV_RSP && events[k].op == `CHX_RSP_COMP_ACK)
        events.delete(k);
      rel_order.push_back(r);
    end
    chain_tail_last = -1;
  endtask

  // combinational outputs from registered state
  task automatic pool_checks();
    int lowest = model.lowest_free();
    if (trk_free_count !== (TRK_W + 1)'(model.free_count()))
      error($sformatf("trk_free_count %0d, model %0d", trk_free_count, model.free_count()));
    if (lowest >= 0 && trk_alloc_idx !== TRK_W'(lowest))
      error($sformatf("trk_alloc_idx %0d, model %0d", trk_alloc_idx, lowest));
    if (model.free_count() < cov_min_free) cov_min_free = model.free_count();
    start_evict_avail = model.evict_avail();
    start_highest = model.highest_free();
    if (ev_avail !== start_evict_avail)
      error($sformatf("ev_avail %b, model %b", ev_avail, start_evict_avail));
    if (start_highest >= 0 && ev_idx !== TRK_W'(start_highest))
      error($sformatf("ev_idx %0d, model %0d", ev_idx, start_highest));
    if (!start_evict_avail) cov_no_evict_avail++;
    if (reb_idle !== !model.rebuild_active())
      error($sformatf("reb_idle %b, model rebuild active %b", reb_idle, model.rebuild_active()));
    if (reb_ready !== model.rebuild_ready())
      error($sformatf("reb_ready %b, model %b", reb_ready, model.rebuild_ready()));
    if (rpl_valid !== (model.replay_count() > 0))
      error($sformatf(
            "rpl_valid %b with %0d in the model's replay vector", rpl_valid, model.replay_count()));
    if (rpl_valid === 1'b1) begin
      if (!model.e[rpl_trk].replay)
        error($sformatf("rpl_trk %0d is not waiting to replay", rpl_trk));
      else if (rpl_req !== model.e[rpl_trk].req) error($sformatf("rpl_req of entry %0d", rpl_trk));
    end
  endtask

  // the fields a late read carries into the read queue
  task automatic read_record_check();
    int t = int'(trk_rd_trk);
    if (trk_rd_valid && model.e[t].used) begin
      if (trk_rd_rec[`CHX_MV_AGENT] !== model.e[t].req[`CHX_REQ_SRCID] ||
          trk_rd_rec[`CHX_MV_TXNID] !== model.e[t].req[`CHX_REQ_TXNID] ||
          trk_rd_rec[`CHX_MV_STATE] !== model.e[t].plan[`CHX_PLAN_STATE])
        error($sformatf("read record of entry %0d", t));
    end
  endtask

  // action port handshakes at the end of the cycle
  task automatic port_stage();
    if (trk_snp_valid && trk_snp_ready) begin
      int t = int'(trk_snp_flit[`CHX_SNP_TXNID]);
      trace(t, $sformatf("snoop flit %h", trk_snp_flit));
      model.snoop_flit(trk_snp_flit);
      if (t == NUM_TRK - 1) rebuild_answers(t);
      else if (t < NUM_TRK) snoop_responses(t, trk_snp_flit[`CHX_SNP_TGTVEC]);
    end
    if (trk_rsp_valid && trk_rsp_ready) begin
      int t = int'(trk_rsp_flit[`CHX_RSP_DBID]);
      bit first = t < NUM_TRK && model.e[t].rsp_now;
      trace(t, $sformatf("rsp flit %h", trk_rsp_flit));
      model.rsp_flit(trk_rsp_flit);
      if (trk_rsp_flit[`CHX_RSP_ERR] == `CHX_ERR_FAULT) cov_fault_comp++;
      rsp_order.push_back(t);
      if (t < NUM_TRK) begin
        if (first && model.e[t].data) write_data(t);
        if (!first && model.e[t].ack && auto_ack && !model.e[t].fault)
          schedule(later(), EV_RSP, t, `CHX_RSP_COMP_ACK, fault_or_ok(), 0, '0, requester_of(t));
      end
    end
    if (trk_rd_valid && trk_rd_ready) begin
      trace(int'(trk_rd_trk), "late read");
      model.read_flit(int'(trk_rd_trk), trk_rd_line);
      schedule(later() + 2, EV_CDAT, int'(trk_rd_trk), 0, 0);
      cov_late_read++;
    end
    if (trk_wr_valid && trk_wr_ready) begin
      model.write_flit(int'(trk_wr_trk), trk_wr_line);
      schedule(later(), EV_WRQ, int'(trk_wr_trk), 0, 0, 0, trk_wr_line);
    end
  endtask

  // B ends the outstanding write at the end of its cycle
  task automatic b_stage();
    if (rdq_end_valid) begin
      rdq_line.delete(int'(rdq_end_idx));
      model.rdq_end(int'(rdq_end_idx));
    end
    rdq_reb_busy = 1'b0;
    if (model.rebuild_active())
      foreach (rdq_line[q]) if (set_of(rdq_line[q]) == model.rebuild_set()) rdq_reb_busy = 1'b1;
    model.rdq_in_set = rdq_reb_busy;
    if (wbq_rel_valid) begin
      int w = int'(wbq_rel_idx);
      trk_line_t found[$];
      foreach (owt_wid[l]) if (owt_wid[l] == w) found.push_back(l);
      foreach (found[k]) owt_wid.delete(found[k]);
      wid_busy[w] = 0;
      model.write_done(w);
    end
  endtask

  // live entries and pending events, printed when a test stalls
  task automatic dump_state();
    foreach (model.e[i])
      if (model.e[i].used)
        $display(
            "  entry %0d kind %0d run %b cam %b tail %b wait %b/%b replay %b pipe %b pend %b open %b rsp %b comp %b snp2 %b nofwd %b data %b ack %b cdat %b wrq %b fault %b",
            i,
            entry_kind[i],
            model.e[i].run,
            model.e[i].in_cam,
            model.e[i].tail,
            model.e[i].chain_wait,
            model.e[i].write_wait,
            model.e[i].replay,
            model.e[i].in_pipe,
            model.e[i].pend,
            model.e[i].open,
            model.e[i].rsp_now,
            model.e[i].comp,
            model.e[i].snp2,
            model.e[i].nofwd,
            model.e[i].data,
            model.e[i].ack,
            model.e[i].cdat,
            model.e[i].wrq,
            model.e[i].fault
        );
    $display("  tracker run %b nofwd %b read %b cdat %b ack %b fault %b fwded %b comp %b",
             dut.run_reg, dut.nofwd_reg, dut.read_reg, dut.cdat_reg, dut.ack_reg, dut.fault_reg,
             dut.fwded_reg, dut.comp_reg);
    foreach (events[k])
      $display(
          "  event at %0d kind %0d entry %0d op %0d",
          events[k].at,
          events[k].kind,
          events[k].trk,
          events[k].op
      );
  endtask

  // One clock cycle. The work runs in a single process that cycle() wakes, because Verilator
  // inlines a task at every call site and forty copies of this body made the build take an hour.
  int        step_kind = -1;
  trk_line_t step_line = '0;
  event      step_go;
  event      step_done;

  task automatic cycle(input int force_kind = -1, input trk_line_t force_line = '0);
    step_kind = force_kind;
    step_line = force_line;
    ->step_go;
    @(step_done);
  endtask

  initial
    forever begin
      @(step_go);
      step_body(step_kind, step_line);
      ->step_done;
    end

  // The limits in step_body only run while the bench calls cycle(), so this one counts clocks
  // that pass with no cycle, as when the bench waits on something that never comes.
  int stall_clocks = 0;
  int stall_now = 0;

  always @(posedge clk) begin
    if (now != stall_now) begin
      stall_now = now;
      stall_clocks = 0;
    end else begin
      stall_clocks++;
      if (stall_clocks > 1000) begin
        $display("ERROR cycle %0d: 1000 clocks without a testbench cycle", now);
        $display("%0d passed, %0d failed", passed, failed + 1);
        $fatal(1, "tracker unit test failed");
      end
    end
  end

  task automatic step_body(input int force_kind, input trk_line_t force_line);
    @(posedge clk);
    #1;
    now++;
    if (rel_valid || model.live_count() == 0) last_progress = now;
    if (now > cycle_limit || now - last_progress > 4000) begin
      $display("ERROR cycle %0d: no release for 4000 cycles or cycle limit reached", now);
      dump_state();
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tracker unit test failed");
    end
    registered_checks();
    pool_checks();
    rebuild_stage();
    trk_snp_ready = chance(ready_pct[PORT_SNP]);
    trk_rsp_ready = chance(ready_pct[PORT_RSP]);
    trk_rd_ready  = chance(ready_pct[PORT_RD]);
    trk_wr_ready  = chance(ready_pct[PORT_WR]);
    #1;
    read_record_check();
    issue_stage(force_kind, force_line);
    decision_stage();
    event_stage();
    #1;
    slot_check();
    port_stage();
    b_stage();
    model.resolve();
    foreach (model.errors[k]) error(model.errors[k]);
    model.errors.delete();
  endtask

  // run until the pool is empty and nothing is in flight
  task automatic drain(input int limit);
    int start = now;
    auto_issue = 1;
    requests_left = 0;
    take_pct = 100;
    rebuild_pct = 0;
    clear_pct = 100;
    while ((model.live_count() > 0 || pipe.size() > 0 || events.size() > 0) && now - start < limit)
      cycle();
    repeat (4) cycle();
    if (model.live_count() > 0 || pipe.size() > 0) begin
      error($sformatf("%0d entries still live after %0d cycles", model.live_count(), limit));
      dump_state();
    end
  endtask

  task automatic default_knobs();
    auto_issue = 1;
    requests_left = 0;
    new_pct = 70;
    take_pct = 70;
    foreach (ready_pct[p]) ready_pct[p] = 80;
    foreach (kind_weight[k]) kind_weight[k] = 10;
    kind_weight[K_ACK_ONLY] = 0;
    kind_weight[K_EMPTY] = 0;
    evict_pct = 10;
    cancel_pct = 20;
    replay_pct = 4;
    error_pct = 3;
    fault_pct = 2;
    inject_pct = 3;
    burst = 0;
    auto_ack = 1;
    manual_b = 0;
    delay_max = 20;
    b_delay_min = 5;
    b_delay_max = 60;
    hit_way = -1;
    foreign_pct = 1;
    force_target = -1;
    force_answer_op = -1;
    state_bad_pct = 2;
    rebuild_pct = 0;
    clear_pct = 30;
    rebuild_data_pct = 20;
    rebuild_sets.delete();
    force_agent = -1;
    force_excl  = -1;
    lines.delete();
    for (int k = 0; k < 12; k++) begin
      trk_line_t l = trk_line_t'({$urandom(), $urandom()});
      l[`CHX_LINE_SET]   = SET_W'(k % 3);
      l[`CHX_LINE_SLICE] = 2'b00;
      lines.push_back(l);
    end
  endtask

  task automatic quiet_knobs();
    default_knobs();
    auto_issue = 0;
    evict_pct = 0;
    cancel_pct = 0;
    foreign_pct = 0;
    state_bad_pct = 0;
    replay_pct = 0;
    error_pct = 0;
    fault_pct = 0;
    inject_pct = 0;
    foreach (ready_pct[p]) ready_pct[p] = 100;
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    iss_valid = 1'b0;
    rpl_take = 1'b0;
    d_look_valid = 1'b0;
    d_valid = 1'b0;
    d_ev_valid = 1'b0;
    d_park = 1'b0;
    reb_start = 1'b0;
    reb_start_line = '0;
    reb_clear = 1'b0;
    ev_rsp_valid = '0;
    rd_move_valid = 1'b0;
    rdq_end_valid = 1'b0;
    ev_wrq_valid = 1'b0;
    wbq_rel_valid = 1'b0;
    trk_snp_ready = 1'b0;
    trk_rsp_ready = 1'b0;
    trk_rd_ready = 1'b0;
    trk_wr_ready = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    model = new(NUM_TRK);
    pipe.delete();
    events.delete();
    owt_wid.delete();
    rdq_line.delete();
    foreach (wid_busy[w]) wid_busy[w] = 0;
    expect_perr = '{default: 0};
    rsp_stash   = '{default: '{default: 0}};
    dat_stash   = '{default: 0};
    dat_open.delete();
    expect_wr_valid = 0;
    s_rsp_valid = '0;
    s_dat_valid = 1'b0;
    chain_tail_last = -1;
  endtask

  // results
  task automatic finish_test(string name, bit ok);
    $fflush();
    if (ok && test_errors == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, test_errors);
    end
    test_errors = 0;
  endtask

  // directed: three requests to one line are served in order
  task automatic test_chain_of_three();
    trk_line_t l;
    int first[$];
    int chains = cov_chain;
    quiet_knobs();
    l = lines[0];
    rel_order.delete();
    for (int k = 0; k < 3; k++) begin
      first.push_back(model.lowest_free());
      cycle(K_ACK_ONLY, l);
    end
    drain(2000);
    finish_test("chain of three",
                cov_chain - chains == 2 && rel_order.size() == 3 && rel_order[0] ==
                first[0] && rel_order[1] == first[1] && rel_order[2] == first[2]);
  endtask

  // directed: the tail's CompAck lands around the cycle a new pass links behind it
  task automatic test_link_end();
    trk_line_t l;
    int a;
    int hits;
    int link_hits = 0;
    quiet_knobs();
    auto_ack = 0;
    l = lines[1];
    for (int offset = -4; offset <= 4; offset++) begin
      int link_cycle;
      a = model.lowest_free();
      cycle(K_ACK_ONLY, l);
      repeat (5) cycle();
      auto_ack   = 1;
      link_cycle = now + 1 + 4;
      schedule(link_cycle - 1 + offset, EV_RSP, a, `CHX_RSP_COMP_ACK, `CHX_ERR_OK, 0, '0,
               requester_of(a));
      hits = cov_link_end;
      cycle(K_ACK_ONLY, l);
      repeat (12) cycle();
      if (cov_link_end != hits) link_hits++;
      drain(500);
      auto_ack = 0;
    end
    if (link_hits != 1)
      error($sformatf("%0d offsets released in the cycle of the link", link_hits));
    finish_test("link and end in one cycle, all phase offsets", 1);
  endtask

  // directed: a read behind an outstanding write waits for B
  task automatic test_wait_write();
    trk_line_t l;
    int wakes = 0;
    quiet_knobs();
    manual_b = 1;
    for (int offset = -2; offset <= 3; offset++) begin
      int w;
      int d_cycle;
      int waits;
      int same;
      l = lines[2+(offset+2)%4];
      cycle(K_WRITE_BACK, l);
      repeat (200) if (!owt_wid.exists(l)) cycle();
      if (!owt_wid.exists(l)) begin
        error("the write-back never reached the write queue");
        break;
      end
      w = owt_wid[l];
      repeat (2) cycle();
      d_cycle = now + 1 + 4;
      schedule(d_cycle + offset, EV_B, 0, 0, 0, w, l);
      waits = cov_wait_wr;
      same  = cov_wake_same_cycle;
      cycle(K_READ_MISS, l);
      repeat (12) cycle();
      if ((cov_wait_wr != waits) != (offset >= 0))
        error($sformatf("offset %0d: wait on the write %b", offset, cov_wait_wr != waits));
      wakes += cov_wake_same_cycle - same;
      drain(500);
    end
    if (wakes != 1) error($sformatf("B arrived in the cycle of the wait %0d times", wakes));
    finish_test("wait on an outstanding write, woken by B", 1);
  endtask

  // busy_ways for the set of a line, read between cycles
  task automatic expect_busy(input trk_line_t l, input int way, input string what);
    d_look_set = SET_W'(set_of(l));
    #1;
    if (busy_ways[way] !== 1'b1)
      error($sformatf("%s: way %0d of set %0d not busy", what, way, set_of(l)));
  endtask

  // directed: a line held by a waiter keeps its way out of victim choice
  task automatic test_waiter_way();
    trk_line_t l;
    int a;
    int b;
    quiet_knobs();
    auto_ack = 0;
    l = lines[0];

    // waiter that recorded the way itself
    a = model.lowest_free();
    hit_way = 5;
    cycle(K_ACK_ONLY, l);
    b = model.lowest_free();
    cycle(K_ACK_ONLY, l);
    repeat (6) cycle();
    expect_busy(l, 5, "chained waiter");
    schedule(now + 1, EV_RSP, a, `CHX_RSP_COMP_ACK, `CHX_ERR_OK, 0, '0, requester_of(a));
    repeat (4) cycle();
    if (!model.e[b].replay) error("waiter not released to the replay vector");
    expect_busy(l, 5, "released waiter");
    hit_way  = -1;
    auto_ack = 1;
    drain(500);

    // waiter that joined before the head had a way takes the head's
    auto_issue = 0;
    auto_ack = 0;
    a = model.lowest_free();
    hit_way = 7;
    cycle(K_ACK_ONLY, l);
    b = model.lowest_free();
    hit_way = -2;
    cycle(K_ACK_ONLY, l);
    repeat (6) cycle();
    if (!model.e[b].chain_wait || model.e[b].way_valid)
      error("waiter did not chain without a way of its own");
    schedule(now + 1, EV_RSP, a, `CHX_RSP_COMP_ACK, `CHX_ERR_OK, 0, '0, requester_of(a));
    repeat (4) cycle();
    if (!model.e[b].replay) error("waiter not released to the replay vector");
    expect_busy(l, 7, "waiter after the head left");
    hit_way  = -1;
    auto_ack = 1;
    drain(500);

    // head waiting on a write to its line
    auto_issue = 0;
    manual_b = 1;
    auto_ack = 1;
    hit_way = -2;
    cycle(K_WRITE_BACK, l);
    repeat (200) if (!owt_wid.exists(l)) cycle();
    if (!owt_wid.exists(l)) error("the write-back never reached the write queue");
    repeat (4) cycle();
    b = model.lowest_free();
    hit_way = 9;
    cycle(K_READ_MISS, l);
    repeat (6) cycle();
    if (!model.e[b].write_wait) error("read did not wait on the write");
    expect_busy(l, 9, "write waiter");
    schedule(now + 1, EV_B, 0, 0, 0, owt_wid[l], l);
    repeat (4) cycle();
    if (!model.e[b].replay) error("write waiter not woken");
    expect_busy(l, 9, "woken write waiter");
    hit_way = -1;
    drain(500);
    finish_test("waiting entries keep the line's way", 1);
  endtask

  // directed: write beats with an opcode other than the request's own (CopyBackWrData for a
  // WriteUnique, NonCopyBackWrData for a WriteBack, CompData, reserved) end in Comp FAULT, and
  // each beat is reported
  task automatic test_foreign_write_opcode();
    int faults = cov_fault_comp;
    int flagged = cov_proto_err;
    int opcodes = cov_perr_reason[`CHX_PERR_OPCODE];
    quiet_knobs();
    foreign_pct = 100;
    for (int k = 0; k < 8; k++) begin
      repeat (200) if (model.lowest_free() < 0) cycle();
      cycle(k < 4 ? K_WRITE_UNIQUE : K_WRITE_BACK, fresh_line());
    end
    drain(1000);
    if (cov_fault_comp - faults != 8)
      error($sformatf("%0d Comp FAULT for 8 malformed writes", cov_fault_comp - faults));
    if (cov_proto_err != flagged) error("a malformed write beat was dropped as unmatched");
    if (cov_perr_reason[`CHX_PERR_OPCODE] - opcodes != 16)
      error($sformatf(
            "%0d opcode reports for 16 malformed beats", cov_perr_reason[`CHX_PERR_OPCODE] - opcodes
            ));
    finish_test("write beats with a foreign opcode", 1);
  endtask

  // directed: one request of an agent, run to its end
  task automatic excl_step(input int kind, input int agent, input bit excl, input trk_line_t l);
    force_agent = agent;
    force_excl  = excl;
    cycle(kind, l);
    force_agent = -1;
    force_excl  = -1;
    drain(1000);
    auto_issue = 0;
  endtask

  // directed: monitors set by exclusive reads, cleared by other agents' writes and unique
  // requests, and exclusive stores that pass or fail on them
  task automatic test_exclusive_monitors();
    trk_line_t x;
    trk_line_t y;
    int want[$] = '{1, 0, 1, 0, 0, 0, 1, 0, 0, 0, 1};
    quiet_knobs();
    x = fresh_line();
    y = fresh_line();
    while (y == x) y = fresh_line();
    excl_results.delete();

    // read then store, and a second store without a read
    excl_step(K_READ_MISS, 1, 1, x);
    excl_step(K_CLEAN_UNIQUE, 1, 1, x);
    excl_step(K_CLEAN_UNIQUE, 1, 1, x);

    // two agents race, the first store wins
    excl_step(K_READ_MISS, 1, 1, x);
    excl_step(K_READ_MISS, 2, 1, x);
    excl_step(K_CLEAN_UNIQUE, 2, 1, x);
    excl_step(K_CLEAN_UNIQUE, 1, 1, x);

    // another agent's ReadUnique, another agent's write, the agent's own write
    excl_step(K_READ_ONCE, 9, 1, x);
    excl_step(K_READ_UNIQUE, 3, 0, x);
    excl_step(K_WRITE_UNIQUE, 9, 1, x);
    excl_step(K_READ_ONCE, 9, 1, x);
    excl_step(K_WRITE_UNIQUE, 10, 0, x);
    excl_step(K_WRITE_UNIQUE, 9, 1, x);
    excl_step(K_READ_ONCE, 9, 1, x);
    excl_step(K_WRITE_UNIQUE, 9, 0, x);
    excl_step(K_WRITE_UNIQUE, 9, 1, x);

    // another agent's WriteBack, and a read of another line that moves the monitor
    excl_step(K_READ_MISS, 1, 1, x);
    excl_step(K_WRITE_BACK, 4, 0, x);
    excl_step(K_CLEAN_UNIQUE, 1, 1, x);
    excl_step(K_READ_MISS, 1, 1, x);
    excl_step(K_READ_MISS, 1, 1, y);
    excl_step(K_CLEAN_UNIQUE, 1, 1, x);

    // a failed store leaves every monitor as it was
    excl_step(K_READ_MISS, 5, 1, x);
    excl_step(K_CLEAN_UNIQUE, 6, 1, x);
    excl_step(K_CLEAN_UNIQUE, 5, 1, x);

    if (excl_results != want)
      error($sformatf("exclusive store results %p, expected %p", excl_results, want));
    finish_test("exclusive monitors", 1);
  endtask

  // directed: every pass evicts a line
  task automatic test_evictions();
    int evicts;
    int writes;
    default_knobs();
    evict_pct = 100;
    requests_left = 300;
    evicts = cov_evict;
    writes = cov_evict_write;
    while (requests_left > 0) cycle();
    drain(3000);
    if (cov_evict - evicts < 20) error($sformatf("only %0d evictions", cov_evict - evicts));
    if (cov_evict_write == writes) error("no eviction got dirty data");
    finish_test("eviction entries", 1);
  endtask

  // directed: all responses of a snoop arrive together
  task automatic test_event_bursts();
    int multi;
    default_knobs();
    burst = 1;
    foreach (kind_weight[k]) kind_weight[k] = 0;
    kind_weight[K_READ_UNIQUE] = 10;
    kind_weight[K_CLEAN_UNIQUE] = 10;
    kind_weight[K_WRITE_UNIQUE] = 10;
    requests_left = 200;
    multi = cov_multi_event;
    while (requests_left > 0) cycle();
    drain(3000);
    if (cov_multi_event == multi) error("no cycle with three events for one entry");
    finish_test("several events in one cycle", 1);
  endtask

  // directed: responses queued while m_rsp is blocked leave in round-robin order
  task automatic test_response_fairness();
    int count;
    int wraps = 0;
    quiet_knobs();
    ready_pct[PORT_RSP] = 0;
    count = NUM_TRK - 2;
    for (int k = 0; k < count; k++) cycle(K_EVICT, fresh_line());
    repeat (8) cycle();
    rsp_order.delete();
    ready_pct[PORT_RSP] = 60;
    repeat (20 * NUM_TRK) if (rsp_order.size() < count && model.live_count() > 0) cycle();
    for (int k = 1; k < rsp_order.size(); k++) if (rsp_order[k] < rsp_order[k-1]) wraps++;
    if (rsp_order.size() != count)
      error($sformatf("%0d responses of %0d", rsp_order.size(), count));
    if (wraps > 1) error($sformatf("response order wrapped %0d times", wraps));
    drain(1000);
    finish_test("response arbitration", 1);
  endtask

  // directed: fill the pool, check the count and the eviction reserve, then empty it
  task automatic test_pool_limits();
    quiet_knobs();
    auto_ack = 0;
    cov_min_free = NUM_TRK;
    repeat (4 * NUM_TRK) if (model.lowest_free() >= 0) cycle(K_ACK_ONLY, fresh_line());
    repeat (6) cycle();
    if (trk_free_count !== 1) error("pool not empty but for the rebuild tracker");
    if (ev_avail !== 1'b0) error("eviction entry offered from an empty pool");
    foreach (model.e[i])
      if (model.e[i].ack)
        schedule(now + 1 + i, EV_RSP, i, `CHX_RSP_COMP_ACK, `CHX_ERR_OK, 0, '0, requester_of(i));
    drain(2000);
    finish_test("free count and reserves", cov_min_free == 1);
  endtask

  // a line of the given set that no entry holds
  function automatic trk_line_t line_in_set(int set);
    trk_line_t l;
    do begin
      l = fresh_line();
      l[`CHX_LINE_SET] = SET_W'(set);
    end while (model.line_held(
        l
    ));
    return l;
  endfunction

  task automatic start_rebuild(input int set);
    rebuild_sets = '{set};
    rebuild_pct  = 100;
    clear_pct    = 0;
    cycle();
    rebuild_pct = 0;
    if (!model.rebuild_active()) error("rebuild did not start");
  endtask

  // directed: general requests to the set park from the start and replay after the release,
  // copy-backs run, and SnpCleanInvSet waits for the request that was active at the start
  task automatic test_rebuild_park();
    trk_line_t x;
    trk_line_t y;
    trk_line_t z;
    int a;
    int b;
    int c;
    int w;
    int reb = NUM_TRK - 1;
    quiet_knobs();
    auto_ack = 0;
    x = line_in_set(1);
    y = line_in_set(1);
    z = line_in_set(1);

    // an active read and an Evict in the set before the start
    a = model.lowest_free();
    cycle(K_ACK_ONLY, x);
    cycle(K_EVICT, y);
    repeat (6) cycle();
    start_rebuild(1);

    // a new read of another line parks, a read of the active line parks instead of chaining,
    // and a WriteBack of a third line runs
    b = model.lowest_free();
    cycle(K_READ_MISS, z);
    c = model.lowest_free();
    cycle(K_ACK_ONLY, x);
    w = model.lowest_free();
    cycle(K_WRITE_BACK, line_in_set(1));
    repeat (30) cycle();
    if (!model.e[b].park || !model.e[c].park) error("reads of the set did not park");
    if (!model.e[reb].snp2) error("SnpCleanInvSet left while a read of the set was active");
    if (model.e[w].used && !model.e[w].run) error("the WriteBack did not run");

    // the active read ends, the snoop goes, the answers come in
    schedule(now + 1, EV_RSP, a, `CHX_RSP_COMP_ACK, `CHX_ERR_OK, 0, '0, requester_of(a));
    repeat (200) if (!model.rebuild_ready()) cycle();
    if (!model.rebuild_ready()) error("rebuild answers never complete");
    repeat (10) cycle();
    if (model.e[b].replay || model.e[c].replay) error("parked request replayed before the end");
    if (!model.e[b].park) error("parked request lost its place");
    clear_pct = 100;
    cycle();
    repeat (6) cycle();
    if (model.rebuild_active()) error("rebuild tracker not released after the clear");
    auto_ack = 1;
    drain(1000);
    finish_test("rebuild parks general requests and waits for the set", cov_rebuild > 0);
  endtask

  // directed: a chain head that parks hands the line on, so its successors park in turn and a
  // copy-back of the line runs meanwhile
  task automatic test_rebuild_chain();
    trk_line_t x;
    int h;
    int s1;
    int s2;
    int parks = cov_park_successor;
    quiet_knobs();
    auto_ack = 0;
    x = line_in_set(2);
    h = model.lowest_free();
    cycle(K_ACK_ONLY, x);
    s1 = model.lowest_free();
    cycle(K_ACK_ONLY, x);
    s2 = model.lowest_free();
    cycle(K_ACK_ONLY, x);
    repeat (6) cycle();
    if (!model.e[s1].chain_wait || !model.e[s2].chain_wait) error("chain not built");
    start_rebuild(2);
    auto_issue = 1;
    schedule(now + 1, EV_RSP, h, `CHX_RSP_COMP_ACK, `CHX_ERR_OK, 0, '0, requester_of(h));
    repeat (40) cycle();
    if (!model.e[s1].park || !model.e[s2].park) error("chained requests did not park");
    if (model.line_held(x)) error("a parked request still holds its line");
    cycle(K_EVICT, x);
    repeat (20) cycle();
    if (model.line_held(x)) error("the Evict did not run");
    clear_pct = 100;
    repeat (300) if (model.rebuild_active()) cycle();
    if (model.rebuild_active()) error("rebuild never ended");
    auto_ack = 1;
    drain(1000);
    finish_test("rebuild with a chain of waiters", cov_park_successor > parks);
  endtask

  // random traffic with rebuilds of the three sets in use
  task automatic test_random_rebuild(int n);
    int rebuilds = cov_rebuild;
    default_knobs();
    rebuild_sets  = '{0, 1, 2};
    rebuild_pct   = 2;
    requests_left = n;
    while (requests_left > 0) cycle();
    drain(8000);
    if (cov_rebuild - rebuilds < 3)
      error($sformatf("only %0d rebuilds sent their snoop", cov_rebuild - rebuilds));
    finish_test($sformatf("random with rebuilds, %0d requests", n), 1);
  endtask

  // directed: a response with an opcode the entry cannot take is consumed as malformed, as the
  // CompAck when the requester sends it, else as a snoop answer that ends in Comp FAULT
  task automatic test_misfit_responses();
    int a;
    int b;
    int misfits = cov_misfit;
    int faults = cov_fault_comp;
    quiet_knobs();
    auto_ack = 0;
    force_agent = 3;
    force_target = 6;
    a = model.lowest_free();
    cycle(K_ACK_ONLY, fresh_line());
    b = model.lowest_free();
    cycle(K_READ_FWD, fresh_line());
    force_agent = -1;
    // in the cycle after the decision, ahead of the real snoop answer
    schedule(now + 5, EV_RSP, b, `CHX_RSP_DBID_RESP, `CHX_ERR_OK, 0, '0, 6);
    repeat (6) cycle();
    force_target = -1;
    schedule(now + 1, EV_RSP, a, `CHX_RSP_SNP_RESP, `CHX_ERR_OK, 0, '0, 3);
    repeat (40) cycle();
    if (model.e[a].used) error("a SnpResp from the requester did not end the CompAck wait");
    if (cov_misfit - misfits != 2)
      error($sformatf("%0d misfit responses of 2", cov_misfit - misfits));
    if (cov_fault_comp == faults) error("the misfit snoop answer sent no Comp FAULT");
    auto_ack = 1;
    drain(1000);
    finish_test("responses with an opcode the entry cannot take", 1);
  endtask

  // directed: beats into live entries from agents they expect nothing from are dropped and
  // reported one by one, and the entries end as if the beats had never come
  task automatic test_unmatched_beats();
    int unmatched = cov_perr_reason[`CHX_PERR_UNMATCHED];
    int faults = cov_fault_comp;
    int w;
    int r;
    int stranger;
    quiet_knobs();
    // A write may snoop all eight clusters, which leaves no stranger, so it snoops one at most.
    force_target = rand_range(0, `CHX_PRES_W - 1);
    force_agent  = 9;
    cycle(K_WRITE_UNIQUE, fresh_line());
    w = last_issued;
    force_agent = 2;
    cycle(K_READ_MISS, fresh_line());
    r = last_issued;
    force_agent = -1;
    repeat (4) cycle();
    force_target = -1;

    // a cluster that the write did not snoop, and another I/O agent
    stranger = 0;
    while (stranger < `CHX_PRES_W && model.e[w].pend[stranger]) stranger++;
    if (stranger == `CHX_PRES_W) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "the write snooped every cluster, so no cluster can send it a stray beat");
    end
    schedule(now + 1, EV_DAT, w, `CHX_DAT_SNP_RESP_DATA, 0, 0, '0, stranger);
    schedule(now + 1, EV_DAT, w, `CHX_DAT_NCB_WR_DATA, 0, 0, '0, 10);
    // the read's own requester, which owes no data
    schedule(now + 1, EV_DAT, r, `CHX_DAT_CB_WR_DATA, 0, 0, '0, 2);
    drain(1000);
    if (cov_perr_reason[`CHX_PERR_UNMATCHED] - unmatched != 6)
      error($sformatf(
            "%0d unmatched reports for 6 beats", cov_perr_reason[`CHX_PERR_UNMATCHED] - unmatched));
    if (cov_fault_comp != faults) error("an unmatched beat ended a transaction with Comp FAULT");
    finish_test("beats from agents that owe no data", 1);
  endtask

  // directed: a snoop answer from an agent that was not snooped, and a second answer from one
  // that was, match nothing, and the entry goes on waiting for the answer it is owed
  task automatic test_answers_by_sender();
    int unmatched = cov_perr_reason[`CHX_PERR_UNMATCHED];
    int faults = cov_fault_comp;
    int b;
    quiet_knobs();
    auto_ack = 0;
    force_agent = 3;
    force_target = 5;
    // A plain SnpResp would send the read to memory and move it, and the tracker would end
    // without its CompAck, so the owed answer always forwards.
    force_answer_op = `CHX_RSP_SNP_RESP_FWDED;
    cycle(K_READ_FWD, fresh_line());
    b = last_issued;
    force_agent = -1;
    // ahead of the real answer, which comes at the earliest two cycles after the decision
    schedule(now + 5, EV_RSP, b, `CHX_RSP_SNP_RESP, `CHX_ERR_OK, 0, '0, 2, D_NONE, `CHX_ST_I);
    schedule(now + 5, EV_RSP, b, `CHX_RSP_SNP_RESP, `CHX_ERR_OK, 0, '0, 9, D_NONE, `CHX_ST_I);
    repeat (46) cycle();
    force_target = -1;
    force_answer_op = -1;
    if (model.e[b].pend != 0) error("the snooped agent's answer was not taken");
    schedule(now + 1, EV_RSP, b, `CHX_RSP_SNP_RESP, `CHX_ERR_OK, 0, '0, 5, D_NONE, `CHX_ST_I);
    repeat (10) cycle();
    if (!model.e[b].used) error("the entry ended before its CompAck");
    schedule(now + 1, EV_RSP, b, `CHX_RSP_COMP_ACK, `CHX_ERR_OK, 0, '0, 3);
    drain(1000);
    if (cov_perr_reason[`CHX_PERR_UNMATCHED] - unmatched != 3)
      error($sformatf(
            "%0d unmatched reports for 3 answers", cov_perr_reason[`CHX_PERR_UNMATCHED] - unmatched
            ));
    if (cov_fault_comp != faults) error("an unmatched answer ended the transaction in a fault");
    finish_test("snoop answers matched by sender", 1);
  endtask

  // directed: every snoop answer carries a STATE the rules forbid for its snoop, so each one is
  // reported as STATE. A transaction ends with Comp FAULT unless the bad state came on the
  // SnpRespFwded of a forward that was made, after which the requester already has its data.
  task automatic test_answer_states();
    int states = cov_perr_reason[`CHX_PERR_STATE];
    int faults = cov_fault_comp;
    int faulted = cov_faulted;
    int answers = 0;
    int invalidated = 0;
    quiet_knobs();
    state_bad_pct = 100;
    force_excl = 0;
    for (int k = 0; k < 12; k++) begin
      int t;
      // the last four forward and answer SnpRespFwded
      if (k == 8) force_answer_op = `CHX_RSP_SNP_RESP_FWDED;
      repeat (200) if (model.lowest_free() < 0) cycle();
      cycle(k % 2 && k < 8 ? K_CLEAN_UNIQUE : K_READ_FWD, fresh_line());
      t = last_issued;
      repeat (4) cycle();
      repeat (100) if (!model.e[t].run) cycle();
      answers += tracker_model::count_ones(model.e[t].pend);
      if (k % 2 && k < 8 && model.e[t].pend != 0) invalidated++;
    end
    drain(2000);
    force_answer_op = -1;
    force_excl = -1;
    if (cov_perr_reason[`CHX_PERR_STATE] - states != answers)
      error($sformatf(
            "%0d state reports for %0d answers", cov_perr_reason[`CHX_PERR_STATE] - states, answers
            ));
    if (cov_fault_comp - faults != cov_faulted - faulted || cov_faulted - faulted < invalidated ||
        invalidated < 3)
      error($sformatf(
            "%0d Comp FAULT for %0d faulted transactions, %0d invalidating",
            cov_fault_comp - faults,
            cov_faulted - faulted,
            invalidated
            ));
    finish_test("snoop answers with a forbidden state", 1);
  endtask

  // random traffic with every feature
  task automatic test_random(string name, int n);
    int flagged = cov_proto_err;
    int reads = cov_late_read;
    default_knobs();
    requests_left = n;
    while (requests_left > 0) cycle();
    drain(5000);
    if (cov_proto_err == flagged) error("no unexpected flit was flagged");
    if (cov_late_read == reads) error("no late read was sent");
    if (cov_unmatched_live == 0) error("no beat reached a live entry unmatched");
    if (cov_bcast_s == 0) error("no broadcast holder answered SnpResp S");
    foreach (cov_perr_reason[r])
      if (r <= `CHX_PERR_UNMATCHED && cov_perr_reason[r] == 0)
        error($sformatf("no protocol error with reason %0d", r));
    finish_test($sformatf("%s, %0d requests", name, n), 1);
  endtask

  // random traffic on one line with slow ports
  task automatic test_random_one_line(int n);
    default_knobs();
    lines = '{lines[0]};
    foreach (ready_pct[p]) ready_pct[p] = 30;
    requests_left = n;
    while (requests_left > 0) cycle();
    drain(8000);
    finish_test($sformatf("one line, slow ports, %0d requests", n), 1);
  endtask

  // reset in the middle of traffic
  task automatic test_reset_in_traffic();
    default_knobs();
    requests_left = 200;
    repeat (150) cycle();
    reset_dut();
    test_random("reset in traffic, then random", 400);
  endtask

  initial begin
    int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("trace=%d", trace_trk));
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    test_errors = 0;
    now = 0;
    cov_link_end = 0;
    cov_chain = 0;
    cov_wait_wr = 0;
    cov_wake_same_cycle = 0;
    cov_evict = 0;
    cov_evict_write = 0;
    cov_multi_event = 0;
    cov_proto_err = 0;
    cov_late_read = 0;
    cov_min_free = NUM_TRK;
    cov_no_evict_avail = 0;
    cov_replay = 0;
    cov_fault_comp = 0;
    cov_park = 0;
    cov_park_successor = 0;
    cov_park_at_end = 0;
    cov_misfit = 0;
    cov_rebuild_data = 0;
    cov_rebuild = 0;
    cov_unmatched_live = 0;
    cov_bad_state = 0;
    cov_bcast_s = 0;
    cov_faulted = 0;
    cycle_limit = 400000;
    default_knobs();
    reset_dut();

    test_chain_of_three();
    test_link_end();
    test_wait_write();
    test_waiter_way();
    test_foreign_write_opcode();
    test_exclusive_monitors();
    test_evictions();
    test_event_bursts();
    test_response_fairness();
    test_pool_limits();
    test_random("random", NUM_TRK > 16 ? 4000 : 2000);
    test_random_one_line(400);
    test_reset_in_traffic();
    test_misfit_responses();
    test_unmatched_beats();
    test_answers_by_sender();
    test_answer_states();
    test_rebuild_park();
    test_rebuild_chain();
    test_random_rebuild(NUM_TRK > 16 ? 3000 : 1500);

    $display("coverage: link-and-end %0d, chains %0d, write waits %0d, B in the wait cycle %0d",
             cov_link_end, cov_chain, cov_wait_wr, cov_wake_same_cycle);
    $display("coverage: evictions %0d, eviction writes %0d, multi-event cycles %0d, replays %0d",
             cov_evict, cov_evict_write, cov_multi_event, cov_replay);
    $display("coverage: protocol errors by reason %p, exclusive stores %0d passed %0d failed",
             cov_perr_reason, cov_excl_pass, cov_excl_fail);
    $display("coverage: misfit responses taken as malformed %0d, snoop data to a rebuild %0d",
             cov_misfit, cov_rebuild_data);
    $display(
        "coverage: unmatched beats into live entries %0d, forbidden states %0d, broadcast SnpResp S %0d",
        cov_unmatched_live, cov_bad_state, cov_bcast_s);
    $display(
        "coverage: parked passes %0d (%0d in the release cycle), parked heads with a successor %0d, rebuild snoops %0d",
        cov_park, cov_park_at_end, cov_park_successor, cov_rebuild);
    $display("coverage: read-queue waits %0d, chains handed to a queued read %0d", cov_wait_rd,
             model.handovers);
    if (cov_wait_rd == 0 || model.handovers == 0) begin
      $display("ERROR: no pass waited on a queued read, or no chain was handed to one");
      failed++;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tracker unit test failed");
    $finish;
  end

endmodule
