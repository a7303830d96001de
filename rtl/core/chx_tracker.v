// Transaction tracker of one slice core.
//
// Each of the NUM_TRK entries holds one request (or one eviction) from allocation to release.
// Stage D links same-line passes into per-line hazard chains and writes the plan, which the
// entries execute through four round-robin action ports, and events retire the due items. A read
// moves to the AXI manager's read queue when its AR is sent, so its entry is released soon after,
// and a chain successor then waits on the queued read. The highest entry is the rebuild tracker,
// which empties a quarantined set once only copy-backs and requests parked behind it are left.

`include "chx_defines.vh"

module chx_tracker #(
    parameter NUM_TRK   = `CHX_NUM_TRK,
    parameter TRK_W     = 6,
    // NUM_SETS keeps the parameter list uniform across the core's units, sets are SET_W wide.
    // verilator lint_off UNUSEDPARAM
    parameter NUM_SETS  = `CHX_NUM_SETS,
    // verilator lint_on UNUSEDPARAM
    parameter SET_W     = `CHX_SET_W,
    parameter NUM_WAYS  = `CHX_NUM_WAYS,
    parameter WAY_W     = 4,
    parameter RDQ_DEPTH = `CHX_RDQ_DEPTH,
    parameter RDQ_W     = `CHX_RDQ_W
) (
    input wire clk,
    input wire rst_n,

    // allocation from the issue stage
    input  wire                    iss_valid,
    input  wire [ `CHX_PASS_W-1:0] iss_kind,
    input  wire [       TRK_W-1:0] iss_trk,
    input  wire [`CHX_CLASS_W-1:0] iss_class,
    input  wire [  `CHX_REQ_W-1:0] iss_req,
    output wire [         TRK_W:0] trk_free_count,
    output wire [       TRK_W-1:0] trk_alloc_idx,

    // replay vector
    output wire                  rpl_valid,
    output wire [     TRK_W-1:0] rpl_trk,
    output wire [`CHX_REQ_W-1:0] rpl_req,
    input  wire                  rpl_take,

    // stage D lookups
    input  wire                   d_look_valid,
    input  wire [      TRK_W-1:0] d_look_trk,
    input  wire [`CHX_LINE_W-1:0] d_look_line,
    input  wire [      SET_W-1:0] d_look_set,
    input  wire [   NUM_WAYS-1:0] rdq_ways,
    input  wire [   NUM_WAYS-1:0] wbq_ways,
    output wire                   cam_chain,
    output wire [      TRK_W-1:0] cam_tail,
    output wire [   NUM_WAYS-1:0] busy_ways,
    output wire                   ev_avail,
    output wire [      TRK_W-1:0] ev_idx,
    output wire                   excl_hold,

    // stage D decision
    input wire                     d_valid,
    input wire [        TRK_W-1:0] d_trk,
    input wire [   `CHX_ACT_W-1:0] d_action,
    input wire [        TRK_W-1:0] d_tail,
    input wire [   `CHX_WBQ_W-1:0] d_wbq,
    input wire [        RDQ_W-1:0] d_rdq,
    input wire [        SET_W-1:0] d_set,
    input wire [        WAY_W-1:0] d_way,
    input wire                     d_way_valid,
    input wire [  `CHX_PLAN_W-1:0] d_plan,
    input wire [`CHX_SNP_OP_W-1:0] d_snp_op,
    input wire                     d_ev_valid,
    input wire [        TRK_W-1:0] d_ev_trk,
    input wire [  `CHX_LINE_W-1:0] d_ev_line,
    input wire [  `CHX_PRES_W-1:0] d_ev_tgt,
    input wire                     d_park,

    // set rebuild
    input  wire                   reb_start,
    input  wire [`CHX_LINE_W-1:0] reb_start_line,
    input  wire                   reb_clear,
    output wire                   reb_idle,
    output wire                   reb_ready,
    output wire                   reb_end,
    output wire [      SET_W-1:0] rebuild_set,
    input  wire                   rdq_reb_busy,
    input  wire                   wbq_reb_busy,

    // action ports
    output wire                   trk_snp_valid,
    output wire [ `CHX_SNP_W-1:0] trk_snp_flit,
    input  wire                   trk_snp_ready,
    output wire                   trk_rsp_valid,
    output wire [ `CHX_RSP_W-1:0] trk_rsp_flit,
    input  wire                   trk_rsp_ready,
    output wire                   trk_rd_valid,
    output wire [      TRK_W-1:0] trk_rd_trk,
    output wire [  `CHX_MV_W-1:0] trk_rd_rec,
    input  wire                   trk_rd_ready,
    output wire                   trk_wr_valid,
    output wire [      TRK_W-1:0] trk_wr_trk,
    output wire [`CHX_LINE_W-1:0] trk_wr_line,
    output wire [      WAY_W-1:0] trk_wr_way,
    output wire                   trk_wr_way_valid,
    input  wire                   trk_wr_ready,
    output wire                   slot_wr_valid,
    output wire                   slot_wr_snoop,
    output wire [`CHX_LINE_W-1:0] slot_wr_addr,
    output wire [    NUM_TRK-1:0] trk_alloc,
    output wire                   slot_clr_valid,
    output wire [      TRK_W-1:0] slot_clr_trk,

    // the move to the read queue and the end of a queued read
    input  wire             rd_move_valid,
    input  wire [TRK_W-1:0] rd_move_trk,
    input  wire [RDQ_W-1:0] rd_move_idx,
    output wire             rd_move_ack,
    input  wire             rdq_end_valid,
    input  wire [RDQ_W-1:0] rdq_end_idx,

    // events
    input wire [                1:0] ev_rsp_valid,
    input wire [ 2*`CHX_TXNID_W-1:0] ev_rsp_hid,
    input wire [2*`CHX_RSP_OP_W-1:0] ev_rsp_op,
    input wire [    2*`CHX_ST_W-1:0] ev_rsp_state,
    input wire [   2*`CHX_ERR_W-1:0] ev_rsp_err,
    input wire                       ev_wrq_valid,
    input wire [          TRK_W-1:0] ev_wrq_trk,
    input wire                       wbq_rel_valid,
    input wire [     `CHX_WBQ_W-1:0] wbq_rel_idx,

    // responses to the read queue, judged there
    output wire [2*`CHX_AGENT_W-1:0] rsp_agent,
    input  wire [               1:0] rdq_rsp_taken,
    input  wire [               1:0] rdq_rsp_misfit,

    // inbound flits, for protocol error reports
    input wire [             1:0] s_rsp_valid,
    input wire [2*`CHX_RSP_W-1:0] s_rsp_flit,
    input wire                    s_dat_valid,
    input wire [ `CHX_DATH_W-1:0] s_dat_flit,

    // release and errors
    output wire                     rel_valid,
    output wire [        TRK_W-1:0] rel_trk,
    output wire                     ev_proto_err_valid,
    output wire                     ev_proto_err_more,
    output wire [ `CHX_AGENT_W-1:0] ev_proto_err_agent,
    output wire [ `CHX_PCHAN_W-1:0] ev_proto_err_chan,
    output wire [`CHX_DAT_OP_W-1:0] ev_proto_err_opcode,
    output wire [  `CHX_PERR_W-1:0] ev_proto_err_reason
);

  localparam PRES_W = `CHX_PRES_W;
  localparam OP_W = `CHX_DAT_OP_W;
  localparam [NUM_TRK-1:0] ONE_TRK = {{(NUM_TRK - 1) {1'b0}}, 1'b1};
  localparam LINE_W = `CHX_LINE_W;
  localparam WR_PAY_W = 1 + WAY_W + LINE_W;
  localparam REQ_W = `CHX_REQ_W;
  localparam PLAN_W = `CHX_PLAN_W;
  localparam SET_LSB = `CHX_LINE_W - `CHX_TAG_W - `CHX_SET_W;
  localparam integer REBUILD = NUM_TRK - 1;

  // per-entry state
  reg [NUM_TRK-1:0] free_reg;
  reg [NUM_TRK-1:0] cam_reg;
  reg [NUM_TRK-1:0] tail_reg;
  reg [NUM_TRK-1:0] link_reg;
  reg [NUM_TRK-1:0] chain_wait_reg;
  reg [NUM_TRK-1:0] write_wait_reg;
  reg [NUM_TRK-1:0] read_wait_reg;
  reg [NUM_TRK-1:0] moved_reg;
  reg [NUM_TRK-1:0] replay_reg;
  reg [NUM_TRK-1:0] run_reg;
  reg [NUM_TRK-1:0] way_valid_reg;
  reg [NUM_TRK-1:0] rsp_now_reg;
  reg [NUM_TRK-1:0] comp_reg;
  reg [NUM_TRK-1:0] snp2_reg;
  reg [NUM_TRK-1:0] nofwd_reg;
  reg [NUM_TRK-1:0] fwded_reg;
  reg [NUM_TRK-1:0] read_reg;
  reg [NUM_TRK-1:0] cdat_reg;
  reg [NUM_TRK-1:0] data_reg;
  reg [NUM_TRK-1:0] cancel_reg;
  reg [NUM_TRK-1:0] snp_data_reg;
  reg [NUM_TRK-1:0] write_check_reg;
  reg [NUM_TRK-1:0] write_reg;
  reg [NUM_TRK-1:0] wrq_reg;
  reg [NUM_TRK-1:0] ack_reg;
  reg [NUM_TRK-1:0] fault_reg;
  reg [NUM_TRK-1:0] clear_reg;
  reg [NUM_TRK-1:0] park_reg;

  wire [NUM_TRK-1:0] free_next;
  wire [NUM_TRK-1:0] cam_next;
  wire [NUM_TRK-1:0] tail_next;
  wire [NUM_TRK-1:0] link_next;
  wire [NUM_TRK-1:0] chain_wait_next;
  wire [NUM_TRK-1:0] write_wait_next;
  wire [NUM_TRK-1:0] read_wait_next;
  wire [NUM_TRK-1:0] moved_next;
  wire [NUM_TRK-1:0] replay_next;
  wire [NUM_TRK-1:0] run_next;
  wire [NUM_TRK-1:0] way_valid_next;
  wire [NUM_TRK-1:0] rsp_now_next;
  wire [NUM_TRK-1:0] comp_next;
  wire [NUM_TRK-1:0] snp2_next;
  wire [NUM_TRK-1:0] nofwd_next;
  wire [NUM_TRK-1:0] fwded_next;
  wire [NUM_TRK-1:0] read_next;
  wire [NUM_TRK-1:0] cdat_next;
  wire [NUM_TRK-1:0] data_next;
  wire [NUM_TRK-1:0] cancel_next;
  wire [NUM_TRK-1:0] snp_data_next;
  wire [NUM_TRK-1:0] write_check_next;
  wire [NUM_TRK-1:0] write_next;
  wire [NUM_TRK-1:0] wrq_next;
  wire [NUM_TRK-1:0] ack_next;
  wire [NUM_TRK-1:0] fault_next;
  wire [NUM_TRK-1:0] clear_next;
  wire [NUM_TRK-1:0] park_next;
  wire [NUM_TRK*RDQ_W-1:0] rdq_idx_next;

  // per-entry fields, written without reset
  reg [NUM_TRK*REQ_W-1:0] req_reg;
  reg [NUM_TRK*`CHX_CLASS_W-1:0] class_reg;
  reg [NUM_TRK*PLAN_W-1:0] plan_reg;
  reg [NUM_TRK*SET_W-1:0] set_reg;
  reg [NUM_TRK*WAY_W-1:0] way_reg;
  reg [NUM_TRK*TRK_W-1:0] next_reg;
  reg [NUM_TRK*`CHX_WBQ_W-1:0] wbq_idx_reg;
  reg [NUM_TRK*RDQ_W-1:0] rdq_idx_reg;

  // what each entry did with the flits of this cycle
  wire [NUM_TRK-1:0] done;
  wire [NUM_TRK-1:0] rsp0_taken;
  wire [NUM_TRK-1:0] rsp1_taken;
  wire [NUM_TRK-1:0] rsp0_misfit;
  wire [NUM_TRK-1:0] rsp1_misfit;
  wire [NUM_TRK-1:0] rsp0_state_bad;
  wire [NUM_TRK-1:0] rsp1_state_bad;
  wire [NUM_TRK-1:0] dat_taken;
  wire [NUM_TRK-1:0] dat_snoop;
  wire [NUM_TRK-1:0] dat_repeat;
  wire [NUM_TRK-1:0] dat_op_bad;
  wire [NUM_TRK-1:0] dat_state_bad;
  wire [NUM_TRK-1:0] dat_keep;
  wire [NUM_TRK-1:0] entry_in_set;
  wire [NUM_TRK-1:0] ack_left;
  wire [NUM_TRK-1:0] load_vec;
  wire [NUM_TRK-1:0] snoops_idle;
  wire [NUM_TRK-1:0] ack_taken;
  wire [NUM_TRK-1:0] fwded_now;
  wire [NUM_TRK-1:0] fault_now;
  wire [NUM_TRK-1:0] data_done;
  wire [NUM_TRK-1:0] data_cancel;
  wire [NUM_TRK-1:0] snoop_data_done;
  wire [PRES_W-1:0] rebuild_pend;

  // action port requests and payloads
  wire [NUM_TRK-1:0] snp_req;
  wire [NUM_TRK-1:0] rsp_req;
  wire [NUM_TRK-1:0] read_req;
  wire [NUM_TRK-1:0] write_req;
  wire [NUM_TRK*`CHX_SNP_W-1:0] snp_payload;
  wire [NUM_TRK*`CHX_RSP_W-1:0] rsp_payload;
  wire [NUM_TRK*`CHX_MV_W-1:0] read_payload;
  wire [NUM_TRK*WR_PAY_W-1:0] write_payload;
  wire [NUM_TRK-1:0] snp_load;
  wire [NUM_TRK-1:0] rsp_load;
  wire [NUM_TRK-1:0] read_load;
  wire [NUM_TRK-1:0] write_load;
  wire [TRK_W-1:0] snp_out_idx;
  wire [TRK_W-1:0] rsp_out_idx;

  // pool
  wire [NUM_TRK-1:0] replay_grant;
  wire [NUM_TRK-1:0] rel_grant;
  wire [TRK_W-1:0] rel_idx;
  wire rel_fire;
  wire [NUM_TRK-1:0] clear_grant;
  wire rel_link;
  wire [TRK_W-1:0] rel_successor;
  wire rel_way_valid;
  wire [SET_W-1:0] rel_set;
  wire [WAY_W-1:0] rel_way;
  wire rel_moved;
  wire [RDQ_W-1:0] rel_moved_idx;
  wire rebuild_cleared_reg;
  wire rebuild_quiet_reg;

  // inbound headers
  wire beat_valid;
  wire [`CHX_AGENT_W-1:0] beat_agent;
  wire [OP_W-1:0] beat_op;
  wire [TRK_W-1:0] beat_slot;
  wire beat_index;
  wire beat_err;
  wire beat_be_bad;
  wire beat_state_bad;
  wire beat_bad;

  // decoded inputs
  wire iss_alloc;
  wire [NUM_TRK-1:0] iss_sel;
  wire [NUM_TRK-1:0] d_sel;
  wire [NUM_TRK-1:0] tail_sel;
  wire [NUM_TRK-1:0] evict_sel;
  wire [NUM_TRK-1:0] rsp0_sel;
  wire [NUM_TRK-1:0] rsp1_sel;
  wire [NUM_TRK-1:0] wrq_sel;
  wire [NUM_TRK-1:0] beat_sel;
  wire [NUM_TRK-1:0] take_sel;
  wire [NUM_TRK-1:0] successor_sel;
  wire act_run;
  wire act_chain;
  wire act_wait;
  wire act_wait_rd;
  wire act_replay;
  wire act_error;
  wire act_park;
  wire link_end;
  wire park_link;
  wire [NUM_TRK-1:0] park_successor_sel;
  reg [TRK_W-1:0] park_successor;
  wire b_now;
  wire rdq_end_now;
  wire handover_end;
  reg [`CHX_REQ_W-1:0] evict_req;
  reg [`CHX_PLAN_W-1:0] evict_plan;
  reg [`CHX_REQ_W-1:0] rebuild_req;
  reg [`CHX_PLAN_W-1:0] rebuild_plan;
  reg [`CHX_PLAN_W-1:0] d_plan_used;
  integer i;

  // input decode
  assign iss_alloc = iss_valid && iss_kind == `CHX_PASS_NEW;
  assign act_run = d_valid && d_action == `CHX_ACT_RUN;
  assign act_chain = d_valid && d_action == `CHX_ACT_CHAIN;
  assign act_wait = d_valid && d_action == `CHX_ACT_WAIT_WR;
  assign act_wait_rd = d_valid && d_action == `CHX_ACT_WAIT_RD;
  assign act_replay = d_valid && d_action == `CHX_ACT_REPLAY && !d_park;
  assign act_error = d_valid && d_action == `CHX_ACT_ERROR;
  // A parked pass is a replay that waits for the end of the rebuild.
  assign act_park = d_valid && d_action == `CHX_ACT_REPLAY && d_park;
  assign b_now = wbq_rel_valid && d_wbq == wbq_rel_idx;
  assign rdq_end_now = rdq_end_valid && d_rdq == rdq_end_idx;

  // A late read may meet its CompAck before it moves, so the queue learns at the move whether
  // one is still due.
  assign rd_move_ack = |(ack_left & (ONE_TRK << rd_move_trk));

  // Home IDs above the trackers name read-queue entries, which take their own responses.
  wire [`CHX_TXNID_W-1:0] hid0 = ev_rsp_hid[0+:`CHX_TXNID_W];
  wire [`CHX_TXNID_W-1:0] hid1 = ev_rsp_hid[`CHX_TXNID_W+:`CHX_TXNID_W];
  wire hid0_trk = hid0[`CHX_TXNID_W-1:TRK_W] == {(`CHX_TXNID_W - TRK_W) {1'b0}};
  wire hid1_trk = hid1[`CHX_TXNID_W-1:TRK_W] == {(`CHX_TXNID_W - TRK_W) {1'b0}};

  assign iss_sel = iss_alloc ? ONE_TRK << iss_trk : {NUM_TRK{1'b0}};
  assign d_sel = d_valid ? ONE_TRK << d_trk : {NUM_TRK{1'b0}};
  assign tail_sel = act_chain ? ONE_TRK << d_tail : {NUM_TRK{1'b0}};
  assign evict_sel = d_ev_valid ? ONE_TRK << d_ev_trk : {NUM_TRK{1'b0}};
  assign rsp0_sel = (ev_rsp_valid[0] && hid0_trk) ? ONE_TRK << hid0[TRK_W-1:0] : {NUM_TRK{1'b0}};
  assign rsp1_sel = (ev_rsp_valid[1] && hid1_trk) ? ONE_TRK << hid1[TRK_W-1:0] : {NUM_TRK{1'b0}};
  assign wrq_sel = ev_wrq_valid ? ONE_TRK << ev_wrq_trk : {NUM_TRK{1'b0}};
  assign take_sel = rpl_take ? replay_grant : {NUM_TRK{1'b0}};

  // synthesized plans and requests
  always @(*) begin
    evict_req = {`CHX_REQ_W{1'b0}};
    evict_req[`CHX_REQ_ADDR] = d_ev_line;

    evict_plan = {`CHX_PLAN_W{1'b0}};
    evict_plan[`CHX_PLAN_SNP2] = 1'b1;
    evict_plan[`CHX_PLAN_SNP2_OP] = `CHX_SNP_CLEAN_INV;
    evict_plan[`CHX_PLAN_SNP2_TGT] = d_ev_tgt;

    rebuild_req = {`CHX_REQ_W{1'b0}};
    rebuild_req[`CHX_REQ_ADDR] = reb_start_line;

    rebuild_plan = {`CHX_PLAN_W{1'b0}};
    rebuild_plan[`CHX_PLAN_SNP2] = 1'b1;
    rebuild_plan[`CHX_PLAN_SNP2_OP] = `CHX_SNP_CLEAN_INV_SET;
    rebuild_plan[`CHX_PLAN_SNP2_TGT] = {`CHX_PRES_W{1'b1}};

    d_plan_used = d_plan;
    if (d_action == `CHX_ACT_ERROR) begin
      d_plan_used = {`CHX_PLAN_W{1'b0}};
      d_plan_used[`CHX_PLAN_RSP_NOW] = 1'b1;
      d_plan_used[`CHX_PLAN_RSP_OP] = `CHX_RSP_COMP;
      d_plan_used[`CHX_PLAN_STATE] = `CHX_ST_I;
      d_plan_used[`CHX_PLAN_ERR] = `CHX_ERR_FAULT;
    end
  end

  // chain hand-over at release
  assign successor_sel = (rel_fire && rel_link) ? ONE_TRK << rel_successor : {NUM_TRK{1'b0}};

  // A pass linked behind a tail that is released in the same cycle is handed over at once.
  assign link_end = rel_fire && act_chain && d_tail == rel_idx;

  // A released head whose read is still queued hands that entry to its successor, which waits
  // for its end. If the entry ends in this very cycle the successor replays instead.
  assign handover_end = rdq_end_valid && rel_moved_idx == rdq_end_idx;

  // A parked entry gives up its line, so its chain successor replays at once and parks in turn.
  // Left waiting, the successor would hold the line, and a copy-back that the rebuild depends
  // on would chain behind it.
  always @(*) begin
    park_successor = {TRK_W{1'b0}};
    for (i = 0; i < NUM_TRK; i = i + 1) begin
      park_successor = park_successor | (next_reg[i*TRK_W+:TRK_W] & {TRK_W{d_sel[i]}});
    end
  end

  assign park_link = act_park && |(link_reg & d_sel);
  assign park_successor_sel = park_link ? ONE_TRK << park_successor : {NUM_TRK{1'b0}};

  // inbound flits, judged one cycle behind the port like the events
  chx_tracker_check #(
      .NUM_TRK  (NUM_TRK),
      .TRK_W    (TRK_W),
      .RDQ_DEPTH(RDQ_DEPTH)
  ) u_check (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_rsp_valid        (s_rsp_valid),
      .s_rsp_flit         (s_rsp_flit),
      .s_dat_valid        (s_dat_valid),
      .s_dat_flit         (s_dat_flit),
      .rsp_agent          (rsp_agent),
      .beat_valid         (beat_valid),
      .beat_agent         (beat_agent),
      .beat_op            (beat_op),
      .beat_slot          (beat_slot),
      .beat_index         (beat_index),
      .beat_err           (beat_err),
      .beat_be_bad        (beat_be_bad),
      .beat_state_bad     (beat_state_bad),
      .beat_bad           (beat_bad),
      .ev_rsp_valid       (ev_rsp_valid),
      .ev_rsp_err         (ev_rsp_err),
      .rsp_taken          ({|rsp1_taken, |rsp0_taken} | rdq_rsp_taken),
      .rsp_misfit         ({|rsp1_misfit, |rsp0_misfit} | rdq_rsp_misfit),
      .rsp_state_bad      ({|rsp1_state_bad, |rsp0_state_bad}),
      .dat_taken          (|dat_taken),
      .dat_repeat         (|dat_repeat),
      .dat_op_bad         (|dat_op_bad),
      .dat_state_bad      (|dat_state_bad),
      .ev_proto_err_valid (ev_proto_err_valid),
      .ev_proto_err_more  (ev_proto_err_more),
      .ev_proto_err_agent (ev_proto_err_agent),
      .ev_proto_err_chan  (ev_proto_err_chan),
      .ev_proto_err_opcode(ev_proto_err_opcode),
      .ev_proto_err_reason(ev_proto_err_reason)
  );

  // matching by sender
  chx_tracker_match #(
      .NUM_TRK(NUM_TRK)
  ) u_match (
      .clk            (clk),
      .rst_n          (rst_n),
      .run            (run_reg),
      .ack_due        (ack_reg),
      .data_due       (data_reg),
      .req            (req_reg),
      .plan           (plan_reg),
      .rel            (rel_fire ? rel_grant : {NUM_TRK{1'b0}}),
      .load           (load_vec),
      .evict          (evict_sel),
      .snp_load       (snp_load),
      .d_snp1         (d_plan_used[`CHX_PLAN_SNP1]),
      .d_snp1_tgt     (d_plan_used[`CHX_PLAN_SNP1_TGT]),
      .d_snp1_fwd     (d_plan_used[`CHX_PLAN_SNP1_FWD]),
      .d_snp_op       (d_snp_op),
      .rsp0_sel       (rsp0_sel),
      .rsp1_sel       (rsp1_sel),
      .ev_rsp_op      (ev_rsp_op),
      .ev_rsp_state   (ev_rsp_state),
      .ev_rsp_err     (ev_rsp_err),
      .rsp_agent      (rsp_agent),
      .beat_sel       (beat_sel),
      .beat_agent     (beat_agent),
      .beat_op        (beat_op),
      .beat_index     (beat_index),
      .beat_bad       (beat_bad),
      .beat_state_bad (beat_state_bad),
      .rebuild_pend   (rebuild_pend),
      .snoops_idle    (snoops_idle),
      .ack_taken      (ack_taken),
      .fwded_now      (fwded_now),
      .fault_now      (fault_now),
      .data_done      (data_done),
      .data_cancel    (data_cancel),
      .snoop_data_done(snoop_data_done),
      .rsp0_taken     (rsp0_taken),
      .rsp1_taken     (rsp1_taken),
      .rsp0_misfit    (rsp0_misfit),
      .rsp1_misfit    (rsp1_misfit),
      .rsp0_state_bad (rsp0_state_bad),
      .rsp1_state_bad (rsp1_state_bad),
      .dat_taken      (dat_taken),
      .dat_snoop      (dat_snoop),
      .dat_repeat     (dat_repeat),
      .dat_op_bad     (dat_op_bad),
      .dat_state_bad  (dat_state_bad),
      .dat_keep       (dat_keep)
  );

  // beat under judgement
  assign beat_sel = beat_valid ? ONE_TRK << beat_slot : {NUM_TRK{1'b0}};

  // A matched beat keeps its bytes only if nothing about it is malformed. A WriteUnique that
  // fails after dirty snoop data has reached its line is still written, with the requester's
  // bytes from its good beats alone.
  assign slot_wr_valid = |dat_keep && !beat_err && !beat_be_bad && !(|dat_op_bad) &&
      !(|dat_state_bad);
  assign slot_wr_snoop = |dat_snoop;

  // line address of the judged beat's tracker, for the buffer's log
  // verilator lint_off UNUSEDSIGNAL
  wire [REQ_W-1:0] beat_req = req_reg[beat_slot*REQ_W+:REQ_W];
  // verilator lint_on UNUSEDSIGNAL
  assign slot_wr_addr = beat_req[`CHX_REQ_ADDR];

  // A new use of a tracker is a new use of its buffer line.
  assign trk_alloc = iss_sel | evict_sel | (reb_start ? ONE_TRK << REBUILD : {NUM_TRK{1'b0}});

  // entries
  genvar g;
  generate
    for (g = 0; g < NUM_TRK; g = g + 1) begin : g_entry
      localparam [`CHX_DBID_W-1:0] ENTRY_ID = g;

      wire evict_here = evict_sel[g];

      // Only some fields of the stored request and plan are read by the entry logic.
      // verilator lint_off UNUSEDSIGNAL
      wire [REQ_W-1:0] req = req_reg[g*REQ_W+:REQ_W];
      wire [PLAN_W-1:0] plan = plan_reg[g*PLAN_W+:PLAN_W];
      wire [PLAN_W-1:0] new_plan = evict_here ? evict_plan : d_plan_used;
      // verilator lint_on UNUSEDSIGNAL
      wire [LINE_W-1:0] line = req[`CHX_REQ_ADDR];
      wire [`CHX_AGENT_W-1:0] agent = req[`CHX_REQ_SRCID];
      wire [`CHX_TXNID_W-1:0] txnid = req[`CHX_REQ_TXNID];
      wire [`CHX_RSP_OP_W-1:0] plan_rsp_op = plan[`CHX_PLAN_RSP_OP];
      wire [`CHX_ST_W-1:0] plan_state = plan[`CHX_PLAN_STATE];
      wire [`CHX_ERR_W-1:0] plan_err = plan[`CHX_PLAN_ERR];
      wire [`CHX_SNP_OP_W-1:0] plan_snp2_op = plan[`CHX_PLAN_SNP2_OP];
      wire [`CHX_PRES_W-1:0] plan_snp2_tgt = plan[`CHX_PLAN_SNP2_TGT];
      wire plan_memwr = plan[`CHX_PLAN_MEMWR];
      wire scrub = class_reg[g*`CHX_CLASS_W+:`CHX_CLASS_W] == `CHX_CLASS_SCRUB;
      wire copyback = class_reg[g*`CHX_CLASS_W+:`CHX_CLASS_W] == `CHX_CLASS_COPYBACK;
      localparam REBUILD_ENTRY = g == NUM_TRK - 1;

      // commands for this entry
      wire rel_here = rel_fire && rel_grant[g];
      wire run_here = act_run && d_sel[g];
      wire chain_here = act_chain && d_sel[g];
      wire wait_here = act_wait && d_sel[g];
      wire wait_rd_here = act_wait_rd && d_sel[g];
      wire move_here = rd_move_valid && rd_move_trk == g;
      wire handover_here = successor_sel[g] || (chain_here && link_end);
      wire rdq_end_here = rdq_end_valid && rdq_idx_reg[g*RDQ_W+:RDQ_W] == rdq_end_idx;
      wire replay_here = act_replay && d_sel[g];
      wire error_here = act_error && d_sel[g];
      wire park_here = act_park && d_sel[g];
      wire start_here = REBUILD_ENTRY && reb_start;
      wire load_plan = run_here || error_here || evict_here;
      assign load_vec[g] = load_plan;
      wire new_rsp_now = new_plan[`CHX_PLAN_RSP_NOW];
      wire new_snp2 = new_plan[`CHX_PLAN_SNP2];
      wire [`CHX_PRES_W-1:0] new_snp2_tgt = new_plan[`CHX_PLAN_SNP2_TGT];
      wire new_memrd = new_plan[`CHX_PLAN_MEMRD];
      wire new_nofwd = new_plan[`CHX_PLAN_MEMRD_NOFWD];
      wire new_comp_after = new_plan[`CHX_PLAN_COMP_AFTER];
      wire new_data_in = new_plan[`CHX_PLAN_DATA_IN];
      wire new_compack = new_plan[`CHX_PLAN_COMPACK];
      wire enter = chain_here || evict_here ||
                ((run_here && !scrub || wait_here || wait_rd_here) && !cam_reg[g]);
      wire b_here = wbq_rel_valid && wbq_idx_reg[g*`CHX_WBQ_W+:`CHX_WBQ_W] == wbq_rel_idx;

      // progress from registered state
      wire snoops_done = snoops_idle[g] && !snp2_reg[g];
      wire nofwd_fire = run_reg[g] && nofwd_reg[g] && snoops_done;
      wire late_read = nofwd_fire && !fwded_reg[g] && !fault_reg[g];
      wire write_fire = run_reg[g] && write_check_reg[g] && snoops_done && !data_reg[g];
      wire write_need = (plan_memwr && !cancel_reg[g] && !fault_reg[g]) || snp_data_reg[g];
      wire comp_ready = run_reg[g] && comp_reg[g] && snoops_done && !data_reg[g] && !rsp_now_reg[g];
      wire held = (trk_snp_valid && snp_out_idx == g) ||
                (trk_rsp_valid && rsp_out_idx == g) || (trk_rd_valid && trk_rd_trk == g) ||
                (trk_wr_valid && trk_wr_trk == g);
      wire handover_wait = handover_here && rel_moved && !handover_end;

      assign snp_req[g] = run_reg[g] && snp2_reg[g] && snoops_idle[g] &&
                (!REBUILD_ENTRY || rebuild_quiet_reg);
      assign rsp_req[g] = run_reg[g] && (rsp_now_reg[g] || comp_ready);
      assign read_req[g] = run_reg[g] && read_reg[g];
      assign write_req[g] = run_reg[g] && write_reg[g];

      assign done[g] = run_reg[g] && snoops_idle[g] && !held && !(rsp_now_reg[g] ||
                comp_reg[g] || snp2_reg[g] || nofwd_reg[g] || read_reg[g] || cdat_reg[g] ||
                data_reg[g] || write_check_reg[g] || write_reg[g] || wrq_reg[g] ||
                (ack_reg[g] && !fault_reg[g])) && (!REBUILD_ENTRY || rebuild_cleared_reg);

      // line, chain and pool state
      assign free_next[g] = rel_here || (free_reg[g] && !iss_sel[g] && !evict_here && !start_here);
      assign cam_next[g] = !rel_here && !park_here && (cam_reg[g] || enter);
      assign tail_next[g] = !rel_here && !park_here && ((tail_reg[g] && !tail_sel[g]) || enter);
      assign link_next[g] = !rel_here && !park_here && (link_reg[g] || tail_sel[g]);
      assign chain_wait_next[g] = !rel_here &&
                ((chain_wait_reg[g] && !successor_sel[g] && !park_successor_sel[g]) ||
                 (chain_here && !link_end));
      assign write_wait_next[g] = !rel_here &&
                ((write_wait_reg[g] && !b_here) || (wait_here && !b_now));
      assign replay_next[g] = !rel_here && ((replay_reg[g] && !take_sel[g]) || replay_here ||
                (handover_here && !handover_wait) || (write_wait_reg[g] && b_here) ||
                (wait_here && b_now) || (read_wait_reg[g] && rdq_end_here) ||
                (wait_rd_here && rdq_end_now) || park_successor_sel[g] ||
                ((park_reg[g] || park_here) && reb_end));
      assign read_wait_next[g] = !rel_here && ((read_wait_reg[g] && !rdq_end_here) ||
                (wait_rd_here && !rdq_end_now) || handover_wait);
      assign moved_next[g] = !rel_here && ((moved_reg[g] && !rdq_end_here) || move_here);
      assign rdq_idx_next[g*RDQ_W+:RDQ_W] = wait_rd_here ? d_rdq :
                handover_wait ? rel_moved_idx : move_here ? rd_move_idx :
                rdq_idx_reg[g*RDQ_W+:RDQ_W];
      assign park_next[g] = !rel_here && (park_reg[g] || park_here) && !reb_end;
      assign run_next[g] = !rel_here && (run_reg[g] || load_plan || start_here);
      assign way_valid_next[g] = !rel_here && (d_sel[g] ? d_way_valid :
                (way_valid_reg[g] || (successor_sel[g] && rel_way_valid)));
      assign clear_next[g] = (clear_reg[g] && !clear_grant[g]) || rel_here;

      // due items
      assign rsp_now_next[g] = !rel_here && (load_plan ? new_rsp_now :
                rsp_now_reg[g] && !rsp_load[g]);
      assign comp_next[g] = !rel_here && (load_plan ? new_comp_after :
                (comp_reg[g] && !(rsp_load[g] && !rsp_now_reg[g])) ||
                (fault_now[g] && !REBUILD_ENTRY));
      assign snp2_next[g] = !rel_here && (load_plan ?
                new_snp2 && |new_snp2_tgt :
                start_here || (snp2_reg[g] && !snp_load[g]));
      assign nofwd_next[g] = !rel_here && (load_plan ? new_nofwd : nofwd_reg[g] && !nofwd_fire);
      assign fwded_next[g] = !rel_here && !load_plan && (fwded_reg[g] || fwded_now[g]);
      assign read_next[g] = !rel_here && !load_plan &&
                ((read_reg[g] && !read_load[g]) || late_read);
      // The move hands CompData and the CompAck to the read queue.
      assign cdat_next[g] = !rel_here && !move_here && (load_plan ? new_memrd :
                cdat_reg[g] || late_read);
      assign data_next[g] = !rel_here && (load_plan ? new_data_in : data_reg[g] && !data_done[g]);
      assign cancel_next[g] = !rel_here && !load_plan && (cancel_reg[g] || data_cancel[g]);
      assign snp_data_next[g] = !rel_here && !load_plan && (snp_data_reg[g] || snoop_data_done[g]);
      assign write_check_next[g] = !rel_here && (load_plan ? !error_here :
                write_check_reg[g] && !write_fire);
      assign write_next[g] = !rel_here && !load_plan &&
                ((write_reg[g] && !write_load[g]) || (write_fire && write_need));
      assign wrq_next[g] = !rel_here && !load_plan &&
                ((wrq_reg[g] && !wrq_sel[g]) || write_load[g]);
      assign ack_left[g] = ack_reg[g] && !ack_taken[g];
      assign ack_next[g] = !rel_here && !move_here && (load_plan ? new_compack : ack_left[g]);
      assign fault_next[g] = !rel_here && !load_plan && (fault_reg[g] || fault_now[g]);

      // lookups
      assign entry_in_set[g] = !free_reg[g] && !park_reg[g] && !copyback && !REBUILD_ENTRY &&
                line[SET_LSB+:SET_W] == rebuild_set;

      assign write_payload[g*WR_PAY_W+:WR_PAY_W] = {
        way_valid_reg[g], way_reg[g*WAY_W+:WAY_W], line
      };

      // late read with the fields that the read queue keeps
      assign read_payload[g*`CHX_MV_W+:`CHX_MV_W] = {
        ack_reg[g], plan_state, txnid, agent, way_valid_reg[g], way_reg[g*WAY_W+:WAY_W], line
      };

      // second snoop or eviction snoop
      assign snp_payload[g*`CHX_SNP_W+:`CHX_SNP_W] = {
        line, txnid, agent, ENTRY_ID, plan_snp2_tgt, plan_snp2_op
      };

      // Immediate response, or Comp after the snoops and data. A consumed malformed flit
      // turns that Comp into Comp FAULT with state I, or adds one if the plan had none.
      // The plan's status belongs to the Comp, so a DBIDResp before it carries OK.
      assign rsp_payload[g*`CHX_RSP_W+:`CHX_RSP_W] = {
        {(`CHX_RSP_W - 28) {1'b0}},
        (!rsp_now_reg[g] && fault_reg[g]) ? `CHX_ERR_FAULT :
                (rsp_now_reg[g] && plan_rsp_op == `CHX_RSP_DBID_RESP) ? `CHX_ERR_OK : plan_err,
        (!rsp_now_reg[g] && fault_reg[g]) ? `CHX_ST_I : plan_state,
        ENTRY_ID,
        txnid,
        agent,
        rsp_now_reg[g] ? plan_rsp_op : `CHX_RSP_COMP
      };
    end
  endgenerate

  // lookups, monitors and the rebuild's quiet flag
  // verilator lint_off UNUSEDSIGNAL
  wire [ REQ_W-1:0] rebuild_entry_req = req_reg[REBUILD*REQ_W+:REQ_W];
  wire [LINE_W-1:0] rebuild_line = rebuild_entry_req[`CHX_REQ_ADDR];
  // verilator lint_on UNUSEDSIGNAL
  assign rebuild_set = rebuild_line[SET_LSB+:SET_W];

  chx_tracker_look #(
      .NUM_TRK (NUM_TRK),
      .TRK_W   (TRK_W),
      .SET_W   (SET_W),
      .NUM_WAYS(NUM_WAYS),
      .WAY_W   (WAY_W)
  ) u_look (
      .clk            (clk),
      .rst_n          (rst_n),
      .cam            (cam_reg),
      .tail           (tail_reg),
      .way_valid      (way_valid_reg),
      .set            (set_reg),
      .way            (way_reg),
      .req            (req_reg),
      .d_look_valid   (d_look_valid),
      .d_look_trk     (d_look_trk),
      .d_look_line    (d_look_line),
      .d_look_set     (d_look_set),
      .rdq_ways       (rdq_ways),
      .wbq_ways       (wbq_ways),
      .cam_chain      (cam_chain),
      .cam_tail       (cam_tail),
      .busy_ways      (busy_ways),
      .excl_hold      (excl_hold),
      .act_run        (act_run),
      .d_trk          (d_trk),
      .d_plan_err     (d_plan[`CHX_PLAN_ERR]),
      .d_plan_memwr   (d_plan[`CHX_PLAN_MEMWR]),
      .d_plan_mon_clr (d_plan[`CHX_PLAN_MON_CLR]),
      .rebuild_run    (run_reg[REBUILD]),
      .in_set         (entry_in_set),
      .rdq_in_set     (rdq_reb_busy),
      .wbq_in_set     (wbq_reb_busy),
      .reb_clear      (reb_clear),
      .reb_end        (reb_end),
      .rebuild_cleared(rebuild_cleared_reg),
      .rebuild_quiet  (rebuild_quiet_reg)
  );

  // allocation, release, replay and slot clearing
  chx_tracker_pool #(
      .NUM_TRK(NUM_TRK),
      .TRK_W  (TRK_W),
      .SET_W  (SET_W),
      .WAY_W  (WAY_W),
      .RDQ_W  (RDQ_W)
  ) u_pool (
      .clk           (clk),
      .rst_n         (rst_n),
      .free          (free_reg),
      .done          (done),
      .replay        (replay_reg),
      .clear         (clear_reg),
      .link          (link_reg),
      .next          (next_reg),
      .way_valid     (way_valid_reg),
      .set           (set_reg),
      .way           (way_reg),
      .moved         (moved_reg),
      .moved_idx     (rdq_idx_reg),
      .req           (req_reg),
      .iss_alloc     (iss_alloc),
      .ev_alloc      (d_ev_valid),
      .reb_alloc     (reb_start),
      .trk_free_count(trk_free_count),
      .trk_alloc_idx (trk_alloc_idx),
      .ev_avail      (ev_avail),
      .ev_idx        (ev_idx),
      .rel_fire      (rel_fire),
      .rel_grant     (rel_grant),
      .rel_idx       (rel_idx),
      .rel_link      (rel_link),
      .rel_successor (rel_successor),
      .rel_way_valid (rel_way_valid),
      .rel_set       (rel_set),
      .rel_way       (rel_way),
      .rel_moved     (rel_moved),
      .rel_moved_idx (rel_moved_idx),
      .rel_valid     (rel_valid),
      .rel_trk       (rel_trk),
      .rpl_take      (rpl_take),
      .rpl_valid     (rpl_valid),
      .rpl_trk       (rpl_trk),
      .rpl_req       (rpl_req),
      .replay_grant  (replay_grant),
      .clear_grant   (clear_grant),
      .slot_clr_valid(slot_clr_valid),
      .slot_clr_trk  (slot_clr_trk)
  );

  // set rebuild
  assign reb_idle = free_reg[REBUILD];
  assign reb_ready = run_reg[REBUILD] && rebuild_pend == {PRES_W{1'b0}} && !snp2_reg[REBUILD] &&
        !rebuild_cleared_reg;
  assign reb_end = rel_fire && rel_grant[REBUILD];

  // action ports
  chx_tracker_port #(
      .N    (NUM_TRK),
      .W    (TRK_W),
      .PAY_W(`CHX_SNP_W)
  ) u_snp_port (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (snp_req),
      .payload    (snp_payload),
      .load       (snp_load),
      .out_valid  (trk_snp_valid),
      .out_payload(trk_snp_flit),
      .out_idx    (snp_out_idx),
      .out_ready  (trk_snp_ready)
  );

  chx_tracker_port #(
      .N    (NUM_TRK),
      .W    (TRK_W),
      .PAY_W(`CHX_RSP_W)
  ) u_rsp_port (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (rsp_req),
      .payload    (rsp_payload),
      .load       (rsp_load),
      .out_valid  (trk_rsp_valid),
      .out_payload(trk_rsp_flit),
      .out_idx    (rsp_out_idx),
      .out_ready  (trk_rsp_ready)
  );

  chx_tracker_port #(
      .N    (NUM_TRK),
      .W    (TRK_W),
      .PAY_W(`CHX_MV_W)
  ) u_read_port (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (read_req),
      .payload    (read_payload),
      .load       (read_load),
      .out_valid  (trk_rd_valid),
      .out_payload(trk_rd_rec),
      .out_idx    (trk_rd_trk),
      .out_ready  (trk_rd_ready)
  );

  chx_tracker_port #(
      .N    (NUM_TRK),
      .W    (TRK_W),
      .PAY_W(WR_PAY_W)
  ) u_write_port (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (write_req),
      .payload    (write_payload),
      .load       (write_load),
      .out_valid  (trk_wr_valid),
      .out_payload({trk_wr_way_valid, trk_wr_way, trk_wr_line}),
      .out_idx    (trk_wr_trk),
      .out_ready  (trk_wr_ready)
  );

  // control registers
  always @(posedge clk) begin
    if (!rst_n) begin
      free_reg        <= {NUM_TRK{1'b1}};
      cam_reg         <= {NUM_TRK{1'b0}};
      tail_reg        <= {NUM_TRK{1'b0}};
      link_reg        <= {NUM_TRK{1'b0}};
      chain_wait_reg  <= {NUM_TRK{1'b0}};
      write_wait_reg  <= {NUM_TRK{1'b0}};
      read_wait_reg   <= {NUM_TRK{1'b0}};
      moved_reg       <= {NUM_TRK{1'b0}};
      replay_reg      <= {NUM_TRK{1'b0}};
      run_reg         <= {NUM_TRK{1'b0}};
      way_valid_reg   <= {NUM_TRK{1'b0}};
      rsp_now_reg     <= {NUM_TRK{1'b0}};
      comp_reg        <= {NUM_TRK{1'b0}};
      snp2_reg        <= {NUM_TRK{1'b0}};
      nofwd_reg       <= {NUM_TRK{1'b0}};
      fwded_reg       <= {NUM_TRK{1'b0}};
      read_reg        <= {NUM_TRK{1'b0}};
      cdat_reg        <= {NUM_TRK{1'b0}};
      data_reg        <= {NUM_TRK{1'b0}};
      cancel_reg      <= {NUM_TRK{1'b0}};
      snp_data_reg    <= {NUM_TRK{1'b0}};
      write_check_reg <= {NUM_TRK{1'b0}};
      write_reg       <= {NUM_TRK{1'b0}};
      wrq_reg         <= {NUM_TRK{1'b0}};
      ack_reg         <= {NUM_TRK{1'b0}};
      fault_reg       <= {NUM_TRK{1'b0}};
      clear_reg       <= {NUM_TRK{1'b1}};
      park_reg        <= {NUM_TRK{1'b0}};
    end else begin
      free_reg        <= free_next;
      cam_reg         <= cam_next;
      tail_reg        <= tail_next;
      link_reg        <= link_next;
      chain_wait_reg  <= chain_wait_next;
      write_wait_reg  <= write_wait_next;
      read_wait_reg   <= read_wait_next;
      moved_reg       <= moved_next;
      replay_reg      <= replay_next;
      run_reg         <= run_next;
      way_valid_reg   <= way_valid_next;
      rsp_now_reg     <= rsp_now_next;
      comp_reg        <= comp_next;
      snp2_reg        <= snp2_next;
      nofwd_reg       <= nofwd_next;
      fwded_reg       <= fwded_next;
      read_reg        <= read_next;
      cdat_reg        <= cdat_next;
      data_reg        <= data_next;
      cancel_reg      <= cancel_next;
      snp_data_reg    <= snp_data_next;
      write_check_reg <= write_check_next;
      write_reg       <= write_next;
      wrq_reg         <= wrq_next;
      ack_reg         <= ack_next;
      fault_reg       <= fault_next;
      clear_reg       <= clear_next;
      park_reg        <= park_next;
    end
  end

  // read-queue entry, read only while a wait or a move is open
  always @(posedge clk) begin
    rdq_idx_reg <= rdq_idx_next;
  end

  // entry fields
  always @(posedge clk) begin
    for (i = 0; i < NUM_TRK; i = i + 1) begin
      if (iss_sel[i]) begin
        req_reg[i*REQ_W+:REQ_W] <= iss_req;
        class_reg[i*`CHX_CLASS_W+:`CHX_CLASS_W] <= iss_class;
      end else if (evict_sel[i]) begin
        req_reg[i*REQ_W+:REQ_W] <= evict_req;
        class_reg[i*`CHX_CLASS_W+:`CHX_CLASS_W] <= `CHX_CLASS_EVICT;
      end else if (reb_start && i == NUM_TRK - 1) begin
        req_reg[i*REQ_W+:REQ_W] <= rebuild_req;
        class_reg[i*`CHX_CLASS_W+:`CHX_CLASS_W] <= `CHX_CLASS_SCRUB;
      end

      if (evict_sel[i]) begin
        plan_reg[i*PLAN_W+:PLAN_W] <= evict_plan;
      end else if (d_sel[i] && (act_run || act_error)) begin
        plan_reg[i*PLAN_W+:PLAN_W] <= d_plan_used;
      end else if (reb_start && i == NUM_TRK - 1) begin
        plan_reg[i*PLAN_W+:PLAN_W] <= rebuild_plan;
      end

      if (d_sel[i] && d_way_valid) begin
        set_reg[i*SET_W+:SET_W] <= d_set;
        way_reg[i*WAY_W+:WAY_W] <= d_way;
      end else if (successor_sel[i] && rel_way_valid) begin
        set_reg[i*SET_W+:SET_W] <= rel_set;
        way_reg[i*WAY_W+:WAY_W] <= rel_way;
      end

      if (tail_sel[i]) next_reg[i*TRK_W+:TRK_W] <= d_trk;
      if (d_sel[i] && act_wait) wbq_idx_reg[i*`CHX_WBQ_W+:`CHX_WBQ_W] <= d_wbq;
    end
  end

endmodule
