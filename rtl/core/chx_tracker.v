// Transaction tracker of one slice core.
//
// Each of the NUM_TRK entries holds one request (or one eviction) from allocation to release.
// Stage D compares its line against the entries' address CAM, links same-line passes into
// per-line hazard chains and writes the plan, which the entries then execute through four
// round-robin action ports. Events from the collector and the AXI manager retire the due items,
// and a finished entry is released, one per cycle, handing its line to the chain successor.
// Inbound responses and data beats are matched by TxnID and sender against the agents an entry
// still waits for, and the entry pairs its own data beats and tells the slots which to keep.
// The highest entry is the rebuild tracker. It empties a quarantined set with SnpCleanInvSet once
// no other transaction but copy-backs and the requests parked behind it is left in the set.

`include "chx_defines.vh"

module chx_tracker #(
    parameter NUM_TRK  = `CHX_NUM_TRK,
    parameter TRK_W    = 6,
    // NUM_SETS keeps the parameter list uniform across the core's units, sets are SET_W wide.
    // verilator lint_off UNUSEDPARAM
    parameter NUM_SETS = `CHX_NUM_SETS,
    // verilator lint_on UNUSEDPARAM
    parameter SET_W    = `CHX_SET_W,
    parameter NUM_WAYS = `CHX_NUM_WAYS,
    parameter WAY_W    = 4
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
    output wire                   cam_chain,
    output wire [      TRK_W-1:0] cam_tail,
    output reg  [   NUM_WAYS-1:0] busy_ways,
    output wire                   ev_avail,
    output wire [      TRK_W-1:0] ev_idx,
    output wire                   excl_hold,

    // stage D decision
    input wire                   d_valid,
    input wire [      TRK_W-1:0] d_trk,
    input wire [ `CHX_ACT_W-1:0] d_action,
    input wire [      TRK_W-1:0] d_tail,
    input wire [`CHX_AWID_W-1:0] d_wid,
    input wire [      SET_W-1:0] d_set,
    input wire [      WAY_W-1:0] d_way,
    input wire                   d_way_valid,
    input wire [`CHX_PLAN_W-1:0] d_plan,
    input wire [`CHX_SNP_OP_W-1:0] d_snp_op,
    input wire                   d_ev_valid,
    input wire [      TRK_W-1:0] d_ev_trk,
    input wire [`CHX_LINE_W-1:0] d_ev_line,
    input wire [`CHX_PRES_W-1:0] d_ev_tgt,
    input wire                   d_park,

    // set rebuild
    input  wire                   reb_start,
    input  wire [`CHX_LINE_W-1:0] reb_start_line,
    input  wire                   reb_clear,
    output wire                   reb_idle,
    output wire                   reb_ready,
    output wire                   reb_end,

    // action ports
    output wire                   trk_snp_valid,
    output wire [ `CHX_SNP_W-1:0] trk_snp_flit,
    input  wire                   trk_snp_ready,
    output wire                   trk_rsp_valid,
    output wire [ `CHX_RSP_W-1:0] trk_rsp_flit,
    input  wire                   trk_rsp_ready,
    output wire                   trk_rd_valid,
    output wire [      TRK_W-1:0] trk_rd_trk,
    output wire [`CHX_LINE_W-1:0] trk_rd_line,
    input  wire                   trk_rd_ready,
    output wire                   trk_wr_valid,
    output wire [      TRK_W-1:0] trk_wr_trk,
    output wire [`CHX_LINE_W-1:0] trk_wr_line,
    input  wire                   trk_wr_ready,
    output wire                   slot_wr_valid,
    output wire                   slot_wr_snoop,
    output reg                    slot_clr_valid,
    output reg  [      TRK_W-1:0] slot_clr_trk,

    // entry fields for CompData
    input  wire [       TRK_W-1:0] info_trk,
    output reg  [`CHX_AGENT_W-1:0] info_agent,
    output reg  [`CHX_TXNID_W-1:0] info_txnid,
    output reg  [   `CHX_ST_W-1:0] info_state,

    // events
    input wire [                1:0] ev_rsp_valid,
    input wire [        2*TRK_W-1:0] ev_rsp_trk,
    input wire [2*`CHX_RSP_OP_W-1:0] ev_rsp_op,
    input wire [    2*`CHX_ST_W-1:0] ev_rsp_state,
    input wire [   2*`CHX_ERR_W-1:0] ev_rsp_err,
    input wire                       ev_cdat_valid,
    input wire [          TRK_W-1:0] ev_cdat_trk,
    input wire                       ev_wrq_valid,
    input wire [          TRK_W-1:0] ev_wrq_trk,
    input wire                       ev_b_valid,
    input wire [    `CHX_AWID_W-1:0] ev_b_wid,

    // inbound flits, for protocol error reports
    input wire [             1:0] s_rsp_valid,
    input wire [2*`CHX_RSP_W-1:0] s_rsp_flit,
    input wire                    s_dat_valid,
    input wire [  `CHX_DAT_W-1:0] s_dat_flit,

    // release and errors
    output reg                     rel_valid,
    output reg [        TRK_W-1:0] rel_trk,
    output reg                     ev_proto_err_valid,
    output reg                     ev_proto_err_more,
    output reg [ `CHX_AGENT_W-1:0] ev_proto_err_agent,
    output reg [ `CHX_PCHAN_W-1:0] ev_proto_err_chan,
    output reg [`CHX_DAT_OP_W-1:0] ev_proto_err_opcode,
    output reg [  `CHX_PERR_W-1:0] ev_proto_err_reason
);

    localparam PRES_W = `CHX_PRES_W;
    localparam OP_W = `CHX_DAT_OP_W;
    localparam [NUM_TRK-1:0] ONE_TRK = {{(NUM_TRK - 1) {1'b0}}, 1'b1};
    localparam [NUM_WAYS-1:0] ONE_WAY = {{(NUM_WAYS - 1) {1'b0}}, 1'b1};
    localparam LINE_W = `CHX_LINE_W;
    localparam REQ_W = `CHX_REQ_W;
    localparam PLAN_W = `CHX_PLAN_W;
    localparam SET_LSB = `CHX_LINE_W - `CHX_TAG_W - `CHX_SET_W;
    localparam integer REBUILD = NUM_TRK - 1;
    localparam [NUM_TRK-1:0] REBUILD_BIT = ONE_TRK << REBUILD;

    // per-entry state
    reg [NUM_TRK-1:0] free_reg;
    reg [NUM_TRK-1:0] cam_reg;
    reg [NUM_TRK-1:0] tail_reg;
    reg [NUM_TRK-1:0] link_reg;
    reg [NUM_TRK-1:0] chain_wait_reg;
    reg [NUM_TRK-1:0] write_wait_reg;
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
    reg [NUM_TRK-1:0] req_open_reg;
    reg [NUM_TRK-1:0] req_bad_reg;
    reg [NUM_TRK-1:0] bcast_reg;
    reg [NUM_TRK*PRES_W-1:0] pend_reg;
    reg [NUM_TRK*PRES_W-1:0] open_reg;
    reg [TRK_W:0] free_count_reg;

    wire [NUM_TRK-1:0] free_next;
    wire [NUM_TRK-1:0] cam_next;
    wire [NUM_TRK-1:0] tail_next;
    wire [NUM_TRK-1:0] link_next;
    wire [NUM_TRK-1:0] chain_wait_next;
    wire [NUM_TRK-1:0] write_wait_next;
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
    wire [NUM_TRK-1:0] req_open_next;
    wire [NUM_TRK-1:0] req_bad_next;
    wire [NUM_TRK-1:0] bcast_next;
    wire [NUM_TRK*PRES_W-1:0] pend_next;
    wire [NUM_TRK*PRES_W-1:0] open_next;
    wire [NUM_TRK*`CHX_SNP_OP_W-1:0] kind_next;
    wire [NUM_TRK-1:0] req_beat_next;
    wire [NUM_TRK*OP_W-1:0] req_op_next;
    wire [NUM_TRK*PRES_W-1:0] open_beat_next;
    wire [NUM_TRK*PRES_W-1:0] open_bad_next;
    reg [TRK_W:0] free_count_next;

    // per-entry fields, written without reset
    reg [NUM_TRK*REQ_W-1:0] req_reg;
    reg [NUM_TRK*`CHX_CLASS_W-1:0] class_reg;
    reg [NUM_TRK*PLAN_W-1:0] plan_reg;
    reg [NUM_TRK*SET_W-1:0] set_reg;
    reg [NUM_TRK*WAY_W-1:0] way_reg;
    reg [NUM_TRK*TRK_W-1:0] next_reg;
    reg [NUM_TRK*`CHX_AWID_W-1:0] wid_reg;
    reg [NUM_TRK*`CHX_SNP_OP_W-1:0] kind_reg;
    reg [NUM_TRK-1:0] req_beat_reg;
    reg [NUM_TRK*OP_W-1:0] req_op_reg;
    reg [NUM_TRK*PRES_W-1:0] open_beat_reg;
    reg [NUM_TRK*PRES_W-1:0] open_bad_reg;

    // per-entry views
    wire [NUM_TRK*LINE_W-1:0] entry_line;
    wire [NUM_TRK*`CHX_AGENT_W-1:0] entry_agent;
    wire [NUM_TRK*`CHX_TXNID_W-1:0] entry_txnid;
    wire [NUM_TRK*`CHX_ST_W-1:0] entry_state;
    wire [NUM_TRK-1:0] cam_match;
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
    wire [NUM_TRK*NUM_WAYS-1:0] entry_busy;
    wire [NUM_TRK-1:0] entry_in_set;
    wire [SET_W-1:0] rebuild_set = entry_line[REBUILD*LINE_W+SET_LSB+:SET_W];
    wire [PRES_W-1:0] rebuild_pend = pend_reg[REBUILD*PRES_W+:PRES_W];

    // action port requests and payloads
    wire [NUM_TRK-1:0] snp_req;
    wire [NUM_TRK-1:0] rsp_req;
    wire [NUM_TRK-1:0] read_req;
    wire [NUM_TRK-1:0] write_req;
    wire [NUM_TRK*`CHX_SNP_W-1:0] snp_payload;
    wire [NUM_TRK*`CHX_RSP_W-1:0] rsp_payload;
    wire [NUM_TRK-1:0] snp_load;
    wire [NUM_TRK-1:0] rsp_load;
    wire [NUM_TRK-1:0] read_load;
    wire [NUM_TRK-1:0] write_load;
    wire [TRK_W-1:0] snp_out_idx;
    wire [TRK_W-1:0] rsp_out_idx;

    // pool pickers
    wire alloc_any;
    wire [NUM_TRK-1:0] alloc_onehot;
    wire evict_any;
    wire [NUM_TRK-1:0] evict_onehot;
    wire tail_any;
    wire [NUM_TRK-1:0] tail_onehot;

    // replay, release and slot-clear arbiters
    wire [NUM_TRK-1:0] replay_grant;
    wire [NUM_TRK-1:0] rel_grant;
    wire [TRK_W-1:0] rel_idx;
    wire rel_fire;
    wire clear_any;
    wire [NUM_TRK-1:0] clear_grant;
    wire [TRK_W-1:0] clear_idx;
    wire clear_urgent_any;
    wire [NUM_TRK-1:0] clear_urgent_onehot;
    wire [TRK_W-1:0] clear_urgent_idx;
    wire [NUM_TRK-1:0] clear_plain_onehot;
    wire [TRK_W-1:0] clear_plain_idx;

    // decoded inputs
    wire iss_alloc;
    wire [NUM_TRK-1:0] iss_sel;
    wire [NUM_TRK-1:0] d_sel;
    wire [NUM_TRK-1:0] tail_sel;
    wire [NUM_TRK-1:0] evict_sel;
    wire [NUM_TRK-1:0] look_sel;
    wire [NUM_TRK-1:0] rsp0_sel;
    wire [NUM_TRK-1:0] rsp1_sel;
    wire [NUM_TRK-1:0] cdat_sel;
    wire [NUM_TRK-1:0] wrq_sel;
    wire [NUM_TRK-1:0] beat_sel;
    wire [NUM_TRK-1:0] take_sel;
    wire [NUM_TRK-1:0] successor_sel;
    wire act_run;
    wire act_chain;
    wire act_wait;
    wire act_replay;
    wire act_error;
    wire act_park;
    wire link_end;
    wire park_link;
    wire [NUM_TRK-1:0] park_successor_sel;
    reg [TRK_W-1:0] park_successor;
    wire b_now;
    reg rel_link;
    reg [TRK_W-1:0] rel_successor;
    reg rel_way_valid;
    reg [SET_W-1:0] rel_set;
    reg [WAY_W-1:0] rel_way;
    reg [`CHX_REQ_W-1:0] evict_req;
    reg [`CHX_PLAN_W-1:0] evict_plan;
    reg [`CHX_REQ_W-1:0] rebuild_req;
    reg [`CHX_PLAN_W-1:0] rebuild_plan;
    reg rebuild_cleared_reg;
    reg rebuild_quiet_reg;
    reg [`CHX_PLAN_W-1:0] d_plan_used;
    reg [`CHX_REQ_W-1:0] replay_req_mux;
    integer i;

    // The pickers' one-hot outputs are not needed where only the index is used.
    // verilator lint_off UNUSEDSIGNAL
    wire unused_pickers = &{1'b0, alloc_any, alloc_onehot, evict_any, evict_onehot, tail_onehot};
    // verilator lint_on UNUSEDSIGNAL

    // write opcode that the request's data must carry
    function write_opcode_ok;
        input [`CHX_REQ_OP_W-1:0] request_op;
        input [`CHX_DAT_OP_W-1:0] data_op;
        begin
            if (request_op == `CHX_OP_WRITE_BACK) begin
                write_opcode_ok = data_op == `CHX_DAT_CB_WR_DATA ||
                    data_op == `CHX_DAT_CB_WR_CANCEL;
            end else begin
                write_opcode_ok = data_op == `CHX_DAT_NCB_WR_DATA;
            end
        end
    endfunction

    // STATE of a snoop answer that the snoop rules allow. A broadcast holder in S answers
    // SnpResp with its own state instead of forwarding.
    function snoop_state_ok;
        input [`CHX_SNP_OP_W-1:0] snoop_op;
        input broadcast;
        input fwded;
        input [`CHX_ST_W-1:0] state;
        begin
            if (!fwded) begin
                snoop_state_ok = state == `CHX_ST_I || (state == `CHX_ST_S && broadcast &&
                    (snoop_op == `CHX_SNP_SHARED_FWD || snoop_op == `CHX_SNP_ONCE_FWD));
            end else if (snoop_op == `CHX_SNP_SHARED_FWD) begin
                snoop_state_ok = state == `CHX_ST_S || state == `CHX_ST_O;
            end else if (snoop_op == `CHX_SNP_UNIQUE_FWD) begin
                snoop_state_ok = state == `CHX_ST_I;
            end else begin
                snoop_state_ok = state == `CHX_ST_S || state == `CHX_ST_E || state == `CHX_ST_O ||
                    state == `CHX_ST_M;
            end
        end
    endfunction

    function forwarding_snoop;
        input [`CHX_SNP_OP_W-1:0] snoop_op;
        begin
            forwarding_snoop = snoop_op == `CHX_SNP_SHARED_FWD ||
                snoop_op == `CHX_SNP_UNIQUE_FWD || snoop_op == `CHX_SNP_ONCE_FWD;
        end
    endfunction

    function [PRES_W-1:0] agent_bit;
        input [`CHX_AGENT_W-1:0] agent;
        begin
            agent_bit = {PRES_W{1'b0}};
            if (!agent[`CHX_AGENT_W-1]) agent_bit[agent[2:0]] = 1'b1;
        end
    endfunction

    // input decode
    assign iss_alloc = iss_valid && iss_kind == `CHX_PASS_NEW;
    assign act_run = d_valid && d_action == `CHX_ACT_RUN;
    assign act_chain = d_valid && d_action == `CHX_ACT_CHAIN;
    assign act_wait = d_valid && d_action == `CHX_ACT_WAIT_WR;
    assign act_replay = d_valid && d_action == `CHX_ACT_REPLAY && !d_park;
    assign act_error = d_valid && d_action == `CHX_ACT_ERROR;
    // A parked pass is a replay that waits for the end of the rebuild.
    assign act_park = d_valid && d_action == `CHX_ACT_REPLAY && d_park;
    assign b_now = ev_b_valid && d_wid == ev_b_wid;

    assign iss_sel = iss_alloc ? ONE_TRK << iss_trk : {NUM_TRK{1'b0}};
    assign d_sel = d_valid ? ONE_TRK << d_trk : {NUM_TRK{1'b0}};
    assign tail_sel = act_chain ? ONE_TRK << d_tail : {NUM_TRK{1'b0}};
    assign evict_sel = d_ev_valid ? ONE_TRK << d_ev_trk : {NUM_TRK{1'b0}};
    assign look_sel = ONE_TRK << d_look_trk;
    assign rsp0_sel = ev_rsp_valid[0] ? ONE_TRK << ev_rsp_trk[0+:TRK_W] : {NUM_TRK{1'b0}};
    assign rsp1_sel = ev_rsp_valid[1] ? ONE_TRK << ev_rsp_trk[TRK_W+:TRK_W] : {NUM_TRK{1'b0}};
    assign cdat_sel = ev_cdat_valid ? ONE_TRK << ev_cdat_trk : {NUM_TRK{1'b0}};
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

    // release choice and chain hand-over
    chx_tracker_arb #(
        .N(NUM_TRK),
        .W(TRK_W)
    ) u_rel_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (done),
        .advance    (1'b1),
        .grant_valid(rel_fire),
        .grant      (rel_grant),
        .grant_idx  (rel_idx)
    );

    // The successor inherits the released head's way, because it may have joined the chain
    // before the head allocated the line and so recorded none of its own.
    always @(*) begin
        rel_link = 1'b0;
        rel_successor = {TRK_W{1'b0}};
        rel_way_valid = 1'b0;
        rel_set = {SET_W{1'b0}};
        rel_way = {WAY_W{1'b0}};
        for (i = 0; i < NUM_TRK; i = i + 1) begin
            rel_link = rel_link | (link_reg[i] & rel_grant[i]);
            rel_successor = rel_successor | (next_reg[i*TRK_W+:TRK_W] & {TRK_W{rel_grant[i]}});
            rel_way_valid = rel_way_valid | (way_valid_reg[i] & rel_grant[i]);
            rel_set = rel_set | (set_reg[i*SET_W+:SET_W] & {SET_W{rel_grant[i]}});
            rel_way = rel_way | (way_reg[i*WAY_W+:WAY_W] & {WAY_W{rel_grant[i]}});
        end
    end

    assign successor_sel = (rel_fire && rel_link) ? ONE_TRK << rel_successor : {NUM_TRK{1'b0}};

    // A pass linked behind a tail that is released in the same cycle goes straight to replay.
    assign link_end = rel_fire && act_chain && d_tail == rel_idx;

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

    // inbound flits, one cycle behind like the events
    localparam integer TRK_COUNT = NUM_TRK;
    localparam [`CHX_TXNID_W:0] TXNID_LIMIT = TRK_COUNT[`CHX_TXNID_W:0];

    reg [1:0] rsp_in_valid_reg;
    reg [1:0] rsp_in_miss_reg;
    reg [2*`CHX_AGENT_W-1:0] rsp_in_agent_reg;
    reg [2*`CHX_RSP_OP_W-1:0] rsp_in_op_reg;
    reg dat_in_valid_reg;
    reg dat_in_miss_reg;
    reg [`CHX_AGENT_W-1:0] dat_in_agent_reg;
    reg [OP_W-1:0] dat_in_op_reg;
    reg [TRK_W-1:0] dat_in_slot_reg;
    reg dat_in_beat_reg;
    reg dat_in_err_reg;
    reg dat_in_be_reg;
    reg dat_in_state_reg;

    // Only the header fields of the inbound flits are read here.
    // verilator lint_off UNUSEDSIGNAL
    wire [`CHX_DAT_W-1:0] dat_in = s_dat_flit;
    wire [2*`CHX_RSP_W-1:0] rsp_in = s_rsp_flit;
    // verilator lint_on UNUSEDSIGNAL
    wire [1:0] rsp_taken_any = {|rsp1_taken, |rsp0_taken};
    wire [1:0] rsp_misfit_any = {|rsp1_misfit, |rsp0_misfit};
    wire [1:0] rsp_state_any = {|rsp1_state_bad, |rsp0_state_bad};
    wire [`CHX_TXNID_W-1:0] dat_in_txnid = dat_in[`CHX_DAT_TXNID];
    wire [OP_W-1:0] dat_in_op = dat_in[`CHX_DAT_OPCODE];
    wire dat_in_full = dat_in_op == `CHX_DAT_SNP_RESP_DATA || dat_in_op == `CHX_DAT_CB_WR_DATA;

    always @(posedge clk) begin
        if (!rst_n) begin
            rsp_in_valid_reg <= 2'b00;
            dat_in_valid_reg <= 1'b0;
        end else begin
            rsp_in_valid_reg <= s_rsp_valid;
            dat_in_valid_reg <= s_dat_valid;
        end
    end

    genvar lane;
    generate
        for (lane = 0; lane < 2; lane = lane + 1) begin : g_rsp_in
            // verilator lint_off UNUSEDSIGNAL
            wire [`CHX_RSP_W-1:0] flit = rsp_in[lane*`CHX_RSP_W+:`CHX_RSP_W];
            // verilator lint_on UNUSEDSIGNAL
            wire [`CHX_TXNID_W-1:0] txnid = flit[`CHX_RSP_TXNID];

            always @(posedge clk) begin
                rsp_in_miss_reg[lane] <= {1'b0, txnid} >= TXNID_LIMIT;
                rsp_in_agent_reg[lane*`CHX_AGENT_W+:`CHX_AGENT_W] <= flit[`CHX_RSP_AGENT];
                rsp_in_op_reg[lane*`CHX_RSP_OP_W+:`CHX_RSP_OP_W] <= flit[`CHX_RSP_OPCODE];
            end
        end
    endgenerate

    always @(posedge clk) begin
        dat_in_miss_reg  <= {1'b0, dat_in_txnid} >= TXNID_LIMIT;
        dat_in_agent_reg <= dat_in[`CHX_DAT_AGENT];
        dat_in_op_reg    <= dat_in_op;
        dat_in_slot_reg  <= dat_in_txnid[TRK_W-1:0];
        dat_in_beat_reg  <= dat_in[`CHX_DAT_BEAT];
        dat_in_err_reg   <= dat_in[`CHX_DAT_ERR] != `CHX_ERR_OK;
        dat_in_be_reg    <= dat_in_full && !(&dat_in[`CHX_DAT_BE]);
        dat_in_state_reg <= dat_in[`CHX_DAT_STATE] != `CHX_ST_I;
    end

    // senders as presence bits, zero for an I/O agent, which is never snooped
    wire [`CHX_AGENT_W-1:0] agent0 = rsp_in_agent_reg[0+:`CHX_AGENT_W];
    wire [`CHX_AGENT_W-1:0] agent1 = rsp_in_agent_reg[`CHX_AGENT_W+:`CHX_AGENT_W];
    wire [PRES_W-1:0] sender0 = agent_bit(agent0);
    wire [PRES_W-1:0] sender1 = agent_bit(agent1);
    wire [PRES_W-1:0] sender_dat = agent_bit(dat_in_agent_reg);
    wire [`CHX_RSP_OP_W-1:0] op0 = ev_rsp_op[0+:`CHX_RSP_OP_W];
    wire [`CHX_RSP_OP_W-1:0] op1 = ev_rsp_op[`CHX_RSP_OP_W+:`CHX_RSP_OP_W];
    wire [`CHX_ST_W-1:0] state0 = ev_rsp_state[0+:`CHX_ST_W];
    wire [`CHX_ST_W-1:0] state1 = ev_rsp_state[`CHX_ST_W+:`CHX_ST_W];

    // beat under judgement
    wire beat_valid = dat_in_valid_reg && !dat_in_miss_reg;
    wire [OP_W-1:0] beat_op = dat_in_op_reg;
    wire beat_taken = |dat_taken;
    assign beat_sel = beat_valid ? ONE_TRK << dat_in_slot_reg : {NUM_TRK{1'b0}};

    // A matched beat keeps its bytes unless its ERR, BE or BEAT is bad.
    assign slot_wr_valid = |dat_keep && !dat_in_err_reg && !dat_in_be_reg;
    assign slot_wr_snoop = |dat_snoop;

    // Every offending flit is reported once, with the first reason that applies. A transfer is
    // judged beat by beat, so a pair with one bad beat gives one report.
    reg [2:0] perr_hit;
    reg [3*`CHX_PERR_W-1:0] perr_reason;

    always @(*) begin
        perr_hit = 3'b000;
        perr_reason = {(3 * `CHX_PERR_W) {1'b0}};

        // response lanes
        for (i = 0; i < 2; i = i + 1) begin
            if (rsp_in_valid_reg[i] && rsp_in_miss_reg[i]) begin
                perr_hit[i] = 1'b1;
                perr_reason[i*`CHX_PERR_W+:`CHX_PERR_W] = `CHX_PERR_UNMATCHED;
            end else if (ev_rsp_valid[i] && !rsp_taken_any[i]) begin
                perr_hit[i] = 1'b1;
                perr_reason[i*`CHX_PERR_W+:`CHX_PERR_W] = `CHX_PERR_UNMATCHED;
            end else if (ev_rsp_valid[i] &&
                         ev_rsp_err[i*`CHX_ERR_W+:`CHX_ERR_W] != `CHX_ERR_OK) begin
                perr_hit[i] = 1'b1;
                perr_reason[i*`CHX_PERR_W+:`CHX_PERR_W] = `CHX_PERR_ERR;
            end else if (ev_rsp_valid[i] && rsp_misfit_any[i]) begin
                perr_hit[i] = 1'b1;
                perr_reason[i*`CHX_PERR_W+:`CHX_PERR_W] = `CHX_PERR_OPCODE;
            end else if (ev_rsp_valid[i] && rsp_state_any[i]) begin
                perr_hit[i] = 1'b1;
                perr_reason[i*`CHX_PERR_W+:`CHX_PERR_W] = `CHX_PERR_STATE;
            end
        end

        // data channel
        if (dat_in_valid_reg && (dat_in_miss_reg || !beat_taken)) begin
            perr_hit[2] = 1'b1;
            perr_reason[2*`CHX_PERR_W+:`CHX_PERR_W] = `CHX_PERR_UNMATCHED;
        end else if (beat_valid && dat_in_err_reg) begin
            perr_hit[2] = 1'b1;
            perr_reason[2*`CHX_PERR_W+:`CHX_PERR_W] = `CHX_PERR_ERR;
        end else if (beat_valid && dat_in_be_reg) begin
            perr_hit[2] = 1'b1;
            perr_reason[2*`CHX_PERR_W+:`CHX_PERR_W] = `CHX_PERR_BE;
        end else if (beat_valid && |dat_repeat) begin
            perr_hit[2] = 1'b1;
            perr_reason[2*`CHX_PERR_W+:`CHX_PERR_W] = `CHX_PERR_BEAT;
        end else if (beat_valid && |dat_op_bad) begin
            perr_hit[2] = 1'b1;
            perr_reason[2*`CHX_PERR_W+:`CHX_PERR_W] = `CHX_PERR_OPCODE;
        end else if (beat_valid && |dat_state_bad) begin
            perr_hit[2] = 1'b1;
            perr_reason[2*`CHX_PERR_W+:`CHX_PERR_W] = `CHX_PERR_STATE;
        end
    end

    // a matched beat with any of the reasons above
    wire beat_bad = dat_in_err_reg || dat_in_be_reg || |dat_repeat || |dat_op_bad ||
        |dat_state_bad;

    // report register
    // The fields are reset as well, because both core copies are compared from reset on.
    always @(posedge clk) begin
        if (!rst_n) begin
            ev_proto_err_valid  <= 1'b0;
            ev_proto_err_more   <= 1'b0;
            ev_proto_err_agent  <= {`CHX_AGENT_W{1'b0}};
            ev_proto_err_chan   <= {`CHX_PCHAN_W{1'b0}};
            ev_proto_err_opcode <= {`CHX_DAT_OP_W{1'b0}};
            ev_proto_err_reason <= {`CHX_PERR_W{1'b0}};
        end else begin
            ev_proto_err_valid <= |perr_hit;
            ev_proto_err_more  <= (perr_hit[0] && perr_hit[1]) || (perr_hit[0] && perr_hit[2]) ||
                (perr_hit[1] && perr_hit[2]);
            if (perr_hit[0]) begin
                ev_proto_err_agent  <= rsp_in_agent_reg[0+:`CHX_AGENT_W];
                ev_proto_err_chan   <= `CHX_PCHAN_RSP0;
                ev_proto_err_opcode <= rsp_in_op_reg[0+:`CHX_RSP_OP_W];
                ev_proto_err_reason <= perr_reason[0+:`CHX_PERR_W];
            end else if (perr_hit[1]) begin
                ev_proto_err_agent  <= rsp_in_agent_reg[`CHX_AGENT_W+:`CHX_AGENT_W];
                ev_proto_err_chan   <= `CHX_PCHAN_RSP1;
                ev_proto_err_opcode <= rsp_in_op_reg[`CHX_RSP_OP_W+:`CHX_RSP_OP_W];
                ev_proto_err_reason <= perr_reason[`CHX_PERR_W+:`CHX_PERR_W];
            end else if (perr_hit[2]) begin
                ev_proto_err_agent  <= dat_in_agent_reg;
                ev_proto_err_chan   <= `CHX_PCHAN_DAT;
                ev_proto_err_opcode <= dat_in_op_reg;
                ev_proto_err_reason <= perr_reason[2*`CHX_PERR_W+:`CHX_PERR_W];
            end
        end
    end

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
            wire replay_here = act_replay && d_sel[g];
            wire error_here = act_error && d_sel[g];
            wire park_here = act_park && d_sel[g];
            wire start_here = REBUILD_ENTRY && reb_start;
            wire load_plan = run_here || error_here || evict_here;
            wire new_rsp_now = new_plan[`CHX_PLAN_RSP_NOW];
            wire new_snp1 = new_plan[`CHX_PLAN_SNP1];
            wire [`CHX_PRES_W-1:0] new_snp1_tgt = new_plan[`CHX_PLAN_SNP1_TGT];
            wire new_bcast = new_snp1 && new_plan[`CHX_PLAN_SNP1_FWD] &&
                |(new_snp1_tgt & (new_snp1_tgt - 1'b1));
            wire new_snp2 = new_plan[`CHX_PLAN_SNP2];
            wire [`CHX_PRES_W-1:0] new_snp2_tgt = new_plan[`CHX_PLAN_SNP2_TGT];
            wire new_memrd = new_plan[`CHX_PLAN_MEMRD];
            wire new_nofwd = new_plan[`CHX_PLAN_MEMRD_NOFWD];
            wire new_comp_after = new_plan[`CHX_PLAN_COMP_AFTER];
            wire new_data_in = new_plan[`CHX_PLAN_DATA_IN];
            wire new_compack = new_plan[`CHX_PLAN_COMPACK];
            wire enter = chain_here || evict_here ||
                ((run_here && !scrub || wait_here) && !cam_reg[g]);
            wire b_here = ev_b_valid && wid_reg[g*`CHX_AWID_W+:`CHX_AWID_W] == ev_b_wid;

            // snoop phase under way
            wire [PRES_W-1:0] pend = pend_reg[g*PRES_W+:PRES_W];
            wire [PRES_W-1:0] open = open_reg[g*PRES_W+:PRES_W];
            wire [`CHX_SNP_OP_W-1:0] kind = kind_reg[g*`CHX_SNP_OP_W+:`CHX_SNP_OP_W];
            wire kind_fwd = forwarding_snoop(kind);
            wire kind_data = kind == `CHX_SNP_INVALID || kind == `CHX_SNP_CLEAN_INV;
            wire snoops_idle = pend == {PRES_W{1'b0}} && open == {PRES_W{1'b0}};

            // Responses are taken in lane order. A snoop answer is taken only from an agent
            // that still owes one, and a CompAck only from the requester. A response that fits
            // neither by opcode is taken as malformed: as the CompAck when its requester sends
            // it, else as the answer its sender owes.
            wire from_requester0 = run_reg[g] && ack_reg[g] && agent0 == agent;
            wire owes0 = run_reg[g] && |(pend & sender0);
            wire fits0 = op0 == `CHX_RSP_SNP_RESP || (op0 == `CHX_RSP_SNP_RESP_FWDED && kind_fwd);
            wire snoop0_ok = rsp0_sel[g] && owes0 && fits0;
            wire ack0_ok = rsp0_sel[g] && !snoop0_ok && op0 == `CHX_RSP_COMP_ACK && from_requester0;
            wire ack0_misfit = rsp0_sel[g] && !snoop0_ok && !ack0_ok && from_requester0;
            wire snoop0_misfit = rsp0_sel[g] && !snoop0_ok && !ack0_ok && !ack0_misfit && owes0;
            wire ack0_taken = ack0_ok || ack0_misfit;
            wire [PRES_W-1:0] pend1 = pend & ~(sender0 & {PRES_W{snoop0_ok || snoop0_misfit}});

            wire from_requester1 = run_reg[g] && ack_reg[g] && !ack0_taken && agent1 == agent;
            wire owes1 = run_reg[g] && |(pend1 & sender1);
            wire fits1 = op1 == `CHX_RSP_SNP_RESP || (op1 == `CHX_RSP_SNP_RESP_FWDED && kind_fwd);
            wire snoop1_ok = rsp1_sel[g] && owes1 && fits1;
            wire ack1_ok = rsp1_sel[g] && !snoop1_ok && op1 == `CHX_RSP_COMP_ACK && from_requester1;
            wire ack1_misfit = rsp1_sel[g] && !snoop1_ok && !ack1_ok && from_requester1;
            wire snoop1_misfit = rsp1_sel[g] && !snoop1_ok && !ack1_ok && !ack1_misfit && owes1;
            wire [PRES_W-1:0] pend2 = pend1 & ~(sender1 & {PRES_W{snoop1_ok || snoop1_misfit}});

            wire state0_bad = !snoop_state_ok(kind, bcast_reg[g], op0 == `CHX_RSP_SNP_RESP_FWDED,
                                              state0);
            wire state1_bad = !snoop_state_ok(kind, bcast_reg[g], op1 == `CHX_RSP_SNP_RESP_FWDED,
                                              state1);

            // A data beat belongs to the requester's write transfer when it comes from the
            // requester while write data is due, else to the snoop answer its sender owes or
            // has started. SnpCleanInvSet announces no data, so the rebuild tracker takes none.
            wire beat_here = beat_sel[g] && run_reg[g];
            wire beat_requester = beat_here && data_reg[g] && dat_in_agent_reg == agent;
            wire beat_snooper = beat_here && !beat_requester && !REBUILD_ENTRY &&
                |((pend2 | open) & sender_dat);
            wire beat_second = beat_requester ? req_open_reg[g] : |(open & sender_dat);
            wire first_beat = beat_requester ? req_beat_reg[g] :
                |(open_beat_reg[g*PRES_W+:PRES_W] & sender_dat);
            wire first_bad = beat_requester ? req_bad_reg[g] :
                |(open_bad_reg[g*PRES_W+:PRES_W] & sender_dat);
            wire [OP_W-1:0] first_op = req_op_reg[g*OP_W+:OP_W];
            wire requester_op_bad = !write_opcode_ok(req[`CHX_REQ_OPCODE], beat_op) ||
                (beat_second && !req_bad_reg[g] && beat_op != first_op);
            wire snooper_op_bad = beat_op != `CHX_DAT_SNP_RESP_DATA || !kind_data;
            wire pair_done = (beat_requester || beat_snooper) && beat_second;
            wire pair_bad = first_bad || beat_bad;

            wire snoopd_done = beat_snooper && beat_second;
            wire data_ok = beat_requester && beat_second;
            wire fwded_now = (snoop0_ok && op0 == `CHX_RSP_SNP_RESP_FWDED) ||
                (snoop1_ok && op1 == `CHX_RSP_SNP_RESP_FWDED);
            // SnpRespFwded means the requester already has its CompData, so a bad STATE or ERR on
            // it is reported but sends no Comp FAULT after that final response.
            wire fault_now = (snoop0_ok && op0 == `CHX_RSP_SNP_RESP &&
                (ev_rsp_err[0+:`CHX_ERR_W] != `CHX_ERR_OK || state0_bad)) ||
                (snoop1_ok && op1 == `CHX_RSP_SNP_RESP &&
                (ev_rsp_err[`CHX_ERR_W+:`CHX_ERR_W] != `CHX_ERR_OK || state1_bad)) ||
                snoop0_misfit || snoop1_misfit || (pair_done && pair_bad);

            // what each inbound flit did here
            assign rsp0_taken[g] = snoop0_ok || ack0_taken || snoop0_misfit;
            assign rsp1_taken[g] = snoop1_ok || ack1_ok || ack1_misfit || snoop1_misfit;
            assign rsp0_misfit[g] = ack0_misfit || snoop0_misfit;
            assign rsp1_misfit[g] = ack1_misfit || snoop1_misfit;
            assign rsp0_state_bad[g] = snoop0_ok && state0_bad;
            assign rsp1_state_bad[g] = snoop1_ok && state1_bad;
            assign dat_taken[g] = beat_requester || beat_snooper;
            assign dat_snoop[g] = beat_snooper;
            assign dat_repeat[g] = (beat_requester || beat_snooper) && beat_second &&
                first_beat == dat_in_beat_reg;
            assign dat_op_bad[g] = beat_requester ? requester_op_bad :
                beat_snooper && snooper_op_bad;
            assign dat_state_bad[g] = beat_snooper && dat_in_state_reg;
            assign dat_keep[g] = !dat_repeat[g] && ((beat_requester &&
                (beat_op == `CHX_DAT_CB_WR_DATA || beat_op == `CHX_DAT_NCB_WR_DATA)) ||
                (beat_snooper && beat_op == `CHX_DAT_SNP_RESP_DATA));

            // progress from registered state
            wire snoops_done = snoops_idle && !snp2_reg[g];
            wire nofwd_fire = run_reg[g] && nofwd_reg[g] && snoops_done;
            wire late_read = nofwd_fire && !fwded_reg[g] && !fault_reg[g];
            wire write_fire = run_reg[g] && write_check_reg[g] && snoops_done && !data_reg[g];
            wire write_need = (plan_memwr && !cancel_reg[g] && !fault_reg[g]) || snp_data_reg[g];
            wire comp_ready = run_reg[g] && comp_reg[g] && snoops_done && !data_reg[g] &&
                !rsp_now_reg[g];
            wire held = (trk_snp_valid && snp_out_idx == g) ||
                (trk_rsp_valid && rsp_out_idx == g) || (trk_rd_valid && trk_rd_trk == g) ||
                (trk_wr_valid && trk_wr_trk == g);

            assign snp_req[g] = run_reg[g] && snp2_reg[g] && snoops_idle &&
                (!REBUILD_ENTRY || rebuild_quiet_reg);
            assign rsp_req[g] = run_reg[g] && (rsp_now_reg[g] || comp_ready);
            assign read_req[g] = run_reg[g] && read_reg[g];
            assign write_req[g] = run_reg[g] && write_reg[g];

            assign done[g] = run_reg[g] && snoops_idle && !held && !(rsp_now_reg[g] ||
                comp_reg[g] || snp2_reg[g] || nofwd_reg[g] || read_reg[g] || cdat_reg[g] ||
                data_reg[g] || write_check_reg[g] || write_reg[g] || wrq_reg[g] ||
                (ack_reg[g] && !fault_reg[g])) && (!REBUILD_ENTRY || rebuild_cleared_reg);

            // line, chain and pool state
            assign free_next[g] = rel_here ||
                (free_reg[g] && !iss_sel[g] && !evict_here && !start_here);
            assign cam_next[g] = !rel_here && !park_here && (cam_reg[g] || enter);
            assign tail_next[g] = !rel_here && !park_here &&
                ((tail_reg[g] && !tail_sel[g]) || enter);
            assign link_next[g] = !rel_here && !park_here && (link_reg[g] || tail_sel[g]);
            assign chain_wait_next[g] = !rel_here &&
                ((chain_wait_reg[g] && !successor_sel[g] && !park_successor_sel[g]) ||
                 (chain_here && !link_end));
            assign write_wait_next[g] = !rel_here &&
                ((write_wait_reg[g] && !b_here) || (wait_here && !b_now));
            assign replay_next[g] = !rel_here && ((replay_reg[g] && !take_sel[g]) || replay_here ||
                successor_sel[g] || (chain_here && link_end) || (write_wait_reg[g] && b_here) ||
                (wait_here && b_now) || park_successor_sel[g] ||
                ((park_reg[g] || park_here) && reb_end));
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
                (fault_now && !REBUILD_ENTRY));
            assign snp2_next[g] = !rel_here && (load_plan ?
                new_snp2 && |new_snp2_tgt :
                start_here || (snp2_reg[g] && !snp_load[g]));
            // An agent leaves the pending set with its answer, or with the first beat of its
            // snoop data, which opens a transfer that its second beat closes.
            assign pend_next[g*PRES_W+:PRES_W] = rel_here ? {PRES_W{1'b0}} :
                load_plan ? (new_snp1_tgt & {PRES_W{new_snp1}}) : snp_load[g] ? plan_snp2_tgt :
                pend2 & ~(sender_dat & {PRES_W{beat_snooper && !beat_second}});
            assign open_next[g*PRES_W+:PRES_W] = (rel_here || load_plan || snp_load[g]) ?
                {PRES_W{1'b0}} : (open | (sender_dat & {PRES_W{beat_snooper && !beat_second}})) &
                ~(sender_dat & {PRES_W{snoopd_done}});
            assign bcast_next[g] = !rel_here && (load_plan ? new_bcast :
                bcast_reg[g] && !snp_load[g]);
            assign req_open_next[g] = !rel_here && !load_plan &&
                ((req_open_reg[g] && !data_ok) || (beat_requester && !beat_second));
            assign req_bad_next[g] = (beat_requester && !beat_second) ? beat_bad :
                req_bad_reg[g];
            assign req_beat_next[g] = (beat_requester && !beat_second) ? dat_in_beat_reg :
                req_beat_reg[g];
            assign req_op_next[g*OP_W+:OP_W] = (beat_requester && !beat_second) ? beat_op :
                first_op;
            assign open_beat_next[g*PRES_W+:PRES_W] = (beat_snooper && !beat_second) ?
                (open_beat_reg[g*PRES_W+:PRES_W] & ~sender_dat) |
                (sender_dat & {PRES_W{dat_in_beat_reg}}) : open_beat_reg[g*PRES_W+:PRES_W];
            assign open_bad_next[g*PRES_W+:PRES_W] = (beat_snooper && !beat_second) ?
                (open_bad_reg[g*PRES_W+:PRES_W] & ~sender_dat) |
                (sender_dat & {PRES_W{beat_bad}}) : open_bad_reg[g*PRES_W+:PRES_W];
            assign kind_next[g*`CHX_SNP_OP_W+:`CHX_SNP_OP_W] = (load_plan && new_snp1) ? d_snp_op :
                snp_load[g] ? plan_snp2_op : kind;
            assign nofwd_next[g] = !rel_here && (load_plan ? new_nofwd :
                nofwd_reg[g] && !nofwd_fire);
            assign fwded_next[g] = !rel_here && !load_plan && (fwded_reg[g] || fwded_now);
            assign read_next[g] = !rel_here && !load_plan &&
                ((read_reg[g] && !read_load[g]) || late_read);
            assign cdat_next[g] = !rel_here && (load_plan ? new_memrd :
                (cdat_reg[g] && !cdat_sel[g]) || late_read);
            assign data_next[g] = !rel_here && (load_plan ? new_data_in : data_reg[g] && !data_ok);
            assign cancel_next[g] = !rel_here && !load_plan && (cancel_reg[g] ||
                (data_ok && (beat_op == `CHX_DAT_CB_WR_CANCEL || pair_bad)));
            assign snp_data_next[g] = !rel_here && !load_plan &&
                (snp_data_reg[g] || (snoopd_done && !pair_bad));
            assign write_check_next[g] = !rel_here && (load_plan ? !error_here :
                write_check_reg[g] && !write_fire);
            assign write_next[g] = !rel_here && !load_plan &&
                ((write_reg[g] && !write_load[g]) || (write_fire && write_need));
            assign wrq_next[g] = !rel_here && !load_plan &&
                ((wrq_reg[g] && !wrq_sel[g]) || write_load[g]);
            assign ack_next[g] = !rel_here && (load_plan ? new_compack :
                ack_reg[g] && !(ack0_taken || ack1_ok || ack1_misfit));
            assign fault_next[g] = !rel_here && !load_plan && (fault_reg[g] || fault_now);

            // lookups
            assign entry_line[g*LINE_W+:LINE_W] = line;
            assign entry_agent[g*`CHX_AGENT_W+:`CHX_AGENT_W] = agent;
            assign entry_txnid[g*`CHX_TXNID_W+:`CHX_TXNID_W] = txnid;
            assign entry_state[g*`CHX_ST_W+:`CHX_ST_W] = plan_state;
            assign cam_match[g] = cam_reg[g] && line == d_look_line;
            assign entry_in_set[g] = !free_reg[g] && !park_reg[g] && !copyback && !REBUILD_ENTRY &&
                line[SET_LSB+:SET_W] == rebuild_set;
            assign entry_busy[g*NUM_WAYS+:NUM_WAYS] =
                (way_valid_reg[g] && set_reg[g*SET_W+:SET_W] == d_look_set) ?
                ONE_WAY << way_reg[g*WAY_W+:WAY_W] : {NUM_WAYS{1'b0}};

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

    // exclusive monitors
    reg [`CHX_AGENT_W-1:0] look_agent;
    reg [REQ_W-1:0] d_req;

    always @(*) begin
        look_agent = {`CHX_AGENT_W{1'b0}};
        d_req = {REQ_W{1'b0}};
        for (i = 0; i < NUM_TRK; i = i + 1) begin
            look_agent = look_agent |
                (entry_agent[i*`CHX_AGENT_W+:`CHX_AGENT_W] & {`CHX_AGENT_W{look_sel[i]}});
            d_req = d_req | (req_reg[i*REQ_W+:REQ_W] & {REQ_W{d_sel[i]}});
        end
    end

    wire [`CHX_REQ_OP_W-1:0] d_req_op = d_req[`CHX_REQ_OPCODE];
    wire d_req_excl = d_req[`CHX_REQ_EXCL];
    wire d_excl_fail = d_plan[`CHX_PLAN_ERR] == `CHX_ERR_EXFAIL;
    wire d_excl_read = d_req_excl &&
        (d_req_op == `CHX_OP_READ_SHARED || d_req_op == `CHX_OP_READ_ONCE);
    wire d_excl_store = d_req_excl &&
        (d_req_op == `CHX_OP_CLEAN_UNIQUE || d_req_op == `CHX_OP_WRITE_UNIQUE);
    wire d_writes = d_req_op == `CHX_OP_READ_UNIQUE || d_req_op == `CHX_OP_CLEAN_UNIQUE ||
        ((d_req_op == `CHX_OP_WRITE_UNIQUE || d_req_op == `CHX_OP_WRITE_BACK) &&
         d_plan[`CHX_PLAN_MEMWR]);

    // verilator lint_off UNUSEDSIGNAL
    wire [`CHX_NUM_AGENTS-1:0] mon_valid;
    wire [`CHX_NUM_AGENTS*LINE_W-1:0] mon_line;
    // verilator lint_on UNUSEDSIGNAL

    chx_excl_mon #(
        .NUM_AGENTS(`CHX_NUM_AGENTS)
    ) u_excl_mon (
        .clk          (clk),
        .rst_n        (rst_n),
        .look_agent   (look_agent),
        .look_line    (d_look_line),
        .hold         (excl_hold),
        .upd_valid    (act_run),
        .upd_agent    (d_req[`CHX_REQ_SRCID]),
        .upd_line     (d_req[`CHX_REQ_ADDR]),
        .upd_set      (d_excl_read),
        .upd_clear    ((d_writes || d_plan[`CHX_PLAN_MON_CLR]) && !(d_excl_store && d_excl_fail)),
        .upd_clear_own(d_excl_store),
        .mon_valid    (mon_valid),
        .mon_line     (mon_line)
    );

    // pool pickers
    chx_tracker_first #(
        .N      (NUM_TRK),
        .W      (TRK_W),
        .HIGHEST(0)
    ) u_alloc_pick (
        .vec   (free_reg & ~REBUILD_BIT),
        .any   (alloc_any),
        .onehot(alloc_onehot),
        .idx   (trk_alloc_idx)
    );

    chx_tracker_first #(
        .N      (NUM_TRK),
        .W      (TRK_W),
        .HIGHEST(1)
    ) u_evict_pick (
        .vec   (free_reg & ~REBUILD_BIT),
        .any   (evict_any),
        .onehot(evict_onehot),
        .idx   (ev_idx)
    );

    // The rebuild tracker counts as free even while it runs, because no other class may take it.
    assign trk_free_count = free_count_reg + {{TRK_W{1'b0}}, !free_reg[REBUILD]};
    assign ev_avail = trk_free_count > `CHX_RSV_SCRUB && ev_idx != trk_alloc_idx;

    // set rebuild
    assign reb_idle = free_reg[REBUILD];
    assign reb_ready = run_reg[REBUILD] && rebuild_pend == {PRES_W{1'b0}} && !snp2_reg[REBUILD] &&
        !rebuild_cleared_reg;
    assign reb_end = rel_fire && rel_grant[REBUILD];

    // The quiet flag is taken only from cycles in which the rebuild already ran, so a pass that
    // decided in the start cycle is seen in the set.
    always @(posedge clk) begin
        if (!rst_n) begin
            rebuild_cleared_reg <= 1'b0;
            rebuild_quiet_reg   <= 1'b0;
        end else begin
            rebuild_cleared_reg <= !reb_end && (rebuild_cleared_reg || reb_clear);
            rebuild_quiet_reg   <= run_reg[REBUILD] && !(|entry_in_set);
        end
    end

    // CAM answer
    chx_tracker_first #(
        .N      (NUM_TRK),
        .W      (TRK_W),
        .HIGHEST(0)
    ) u_tail_pick (
        .vec   (cam_match & tail_reg),
        .any   (tail_any),
        .onehot(tail_onehot),
        .idx   (cam_tail)
    );

    assign cam_chain = d_look_valid && tail_any && !(|(cam_reg & look_sel));

    always @(*) begin
        busy_ways = {NUM_WAYS{1'b0}};
        for (i = 0; i < NUM_TRK; i = i + 1)
        busy_ways = busy_ways | entry_busy[i*NUM_WAYS+:NUM_WAYS];
    end

    // replay vector
    chx_tracker_arb #(
        .N(NUM_TRK),
        .W(TRK_W)
    ) u_replay_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (replay_reg),
        .advance    (rpl_take),
        .grant_valid(rpl_valid),
        .grant      (replay_grant),
        .grant_idx  (rpl_trk)
    );

    always @(*) begin
        replay_req_mux = {`CHX_REQ_W{1'b0}};
        for (i = 0; i < NUM_TRK; i = i + 1) begin
            replay_req_mux = replay_req_mux | (req_reg[i*REQ_W+:REQ_W] & {REQ_W{replay_grant[i]}});
        end
    end

    assign rpl_req = replay_req_mux;

    // CompData fields
    always @(*) begin
        info_agent = {`CHX_AGENT_W{1'b0}};
        info_txnid = {`CHX_TXNID_W{1'b0}};
        info_state = {`CHX_ST_W{1'b0}};
        for (i = 0; i < NUM_TRK; i = i + 1) begin
            if (info_trk == i[TRK_W-1:0]) begin
                info_agent = entry_agent[i*`CHX_AGENT_W+:`CHX_AGENT_W];
                info_txnid = entry_txnid[i*`CHX_TXNID_W+:`CHX_TXNID_W];
                info_state = entry_state[i*`CHX_ST_W+:`CHX_ST_W];
            end
        end
    end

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
        .PAY_W(LINE_W)
    ) u_read_port (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (read_req),
        .payload    (entry_line),
        .load       (read_load),
        .out_valid  (trk_rd_valid),
        .out_payload(trk_rd_line),
        .out_idx    (trk_rd_trk),
        .out_ready  (trk_rd_ready)
    );

    chx_tracker_port #(
        .N    (NUM_TRK),
        .W    (TRK_W),
        .PAY_W(LINE_W)
    ) u_write_port (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (write_req),
        .payload    (entry_line),
        .load       (write_load),
        .out_valid  (trk_wr_valid),
        .out_payload(trk_wr_line),
        .out_idx    (trk_wr_trk),
        .out_ready  (trk_wr_ready)
    );

    // Slots are cleared after release and after reset, one per cycle, so both allocations of
    // one cycle find clean slots. An entry allocated while its clear is still queued goes first.
    chx_tracker_first #(
        .N      (NUM_TRK),
        .W      (TRK_W),
        .HIGHEST(0)
    ) u_clear_urgent (
        .vec   (clear_reg & ~free_reg),
        .any   (clear_urgent_any),
        .onehot(clear_urgent_onehot),
        .idx   (clear_urgent_idx)
    );

    chx_tracker_first #(
        .N      (NUM_TRK),
        .W      (TRK_W),
        .HIGHEST(0)
    ) u_clear_any (
        .vec   (clear_reg),
        .any   (clear_any),
        .onehot(clear_plain_onehot),
        .idx   (clear_plain_idx)
    );

    assign clear_grant = clear_urgent_any ? clear_urgent_onehot : clear_plain_onehot;
    assign clear_idx   = clear_urgent_any ? clear_urgent_idx : clear_plain_idx;

    // free count
    always @(*) begin
        free_count_next = free_count_reg;
        if (iss_alloc) free_count_next = free_count_next - 1'b1;
        if (d_ev_valid) free_count_next = free_count_next - 1'b1;
        if (reb_start) free_count_next = free_count_next - 1'b1;
        if (rel_fire) free_count_next = free_count_next + 1'b1;
    end

    // control registers
    always @(posedge clk) begin
        if (!rst_n) begin
            free_reg           <= {NUM_TRK{1'b1}};
            cam_reg            <= {NUM_TRK{1'b0}};
            tail_reg           <= {NUM_TRK{1'b0}};
            link_reg           <= {NUM_TRK{1'b0}};
            chain_wait_reg     <= {NUM_TRK{1'b0}};
            write_wait_reg     <= {NUM_TRK{1'b0}};
            replay_reg         <= {NUM_TRK{1'b0}};
            run_reg            <= {NUM_TRK{1'b0}};
            way_valid_reg      <= {NUM_TRK{1'b0}};
            rsp_now_reg        <= {NUM_TRK{1'b0}};
            comp_reg           <= {NUM_TRK{1'b0}};
            snp2_reg           <= {NUM_TRK{1'b0}};
            nofwd_reg          <= {NUM_TRK{1'b0}};
            fwded_reg          <= {NUM_TRK{1'b0}};
            read_reg           <= {NUM_TRK{1'b0}};
            cdat_reg           <= {NUM_TRK{1'b0}};
            data_reg           <= {NUM_TRK{1'b0}};
            cancel_reg         <= {NUM_TRK{1'b0}};
            snp_data_reg       <= {NUM_TRK{1'b0}};
            write_check_reg    <= {NUM_TRK{1'b0}};
            write_reg          <= {NUM_TRK{1'b0}};
            wrq_reg            <= {NUM_TRK{1'b0}};
            ack_reg            <= {NUM_TRK{1'b0}};
            fault_reg          <= {NUM_TRK{1'b0}};
            clear_reg          <= {NUM_TRK{1'b1}};
            park_reg           <= {NUM_TRK{1'b0}};
            pend_reg           <= {(NUM_TRK * PRES_W) {1'b0}};
            open_reg           <= {(NUM_TRK * PRES_W) {1'b0}};
            bcast_reg          <= {NUM_TRK{1'b0}};
            req_open_reg       <= {NUM_TRK{1'b0}};
            req_bad_reg        <= {NUM_TRK{1'b0}};
            free_count_reg     <= NUM_TRK[TRK_W:0];
            rel_valid          <= 1'b0;
            slot_clr_valid     <= 1'b0;
        end else begin
            free_reg           <= free_next;
            cam_reg            <= cam_next;
            tail_reg           <= tail_next;
            link_reg           <= link_next;
            chain_wait_reg     <= chain_wait_next;
            write_wait_reg     <= write_wait_next;
            replay_reg         <= replay_next;
            run_reg            <= run_next;
            way_valid_reg      <= way_valid_next;
            rsp_now_reg        <= rsp_now_next;
            comp_reg           <= comp_next;
            snp2_reg           <= snp2_next;
            nofwd_reg          <= nofwd_next;
            fwded_reg          <= fwded_next;
            read_reg           <= read_next;
            cdat_reg           <= cdat_next;
            data_reg           <= data_next;
            cancel_reg         <= cancel_next;
            snp_data_reg       <= snp_data_next;
            write_check_reg    <= write_check_next;
            write_reg          <= write_next;
            wrq_reg            <= wrq_next;
            ack_reg            <= ack_next;
            fault_reg          <= fault_next;
            clear_reg          <= clear_next;
            park_reg           <= park_next;
            pend_reg           <= pend_next;
            open_reg           <= open_next;
            bcast_reg          <= bcast_next;
            req_open_reg       <= req_open_next;
            req_bad_reg        <= req_bad_next;
            free_count_reg     <= free_count_next;
            rel_valid          <= rel_fire;
            slot_clr_valid     <= clear_any;
        end
    end

    always @(posedge clk) begin
        if (rel_fire) rel_trk <= rel_idx;
        if (clear_any) slot_clr_trk <= clear_idx;
    end

    // snoop kind and first beats, read only while their phase or transfer is open
    always @(posedge clk) begin
        kind_reg      <= kind_next;
        req_beat_reg  <= req_beat_next;
        req_op_reg    <= req_op_next;
        open_beat_reg <= open_beat_next;
        open_bad_reg  <= open_bad_next;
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
            if (d_sel[i] && act_wait) wid_reg[i*`CHX_AWID_W+:`CHX_AWID_W] <= d_wid;
        end
    end

endmodule
