// Tracker proof harness: the tracker with a thin stand-in for ingress and stage D. Passes issue
// from free inputs, reach stage D four cycles later, and take any action that stage D could pick
// for their lookup. Events, readies and inbound flits are free. No set rebuild is started.

`include "chx_defines.vh"

module fv_tracker #(
    parameter NUM_TRK  = 8,
    parameter TRK_W    = 3,
    parameter SET_W    = 2,
    parameter NUM_WAYS = `CHX_NUM_WAYS,
    parameter WAY_W    = 4
) (
    input wire clk,
    input wire rst_n,

    // issue stage
    input wire                    issue_new,
    input wire                    issue_replay,
    input wire [`CHX_CLASS_W-1:0] issue_class,
    input wire [  `CHX_REQ_W-1:0] issue_req,

    // stage D choice
    input wire [`CHX_ACT_W-1:0] pick_action,
    input wire                  pick_evict,

    input wire [`CHX_AWID_W-1:0] d_wid,
    input wire [WAY_W-1:0] d_way,
    input wire d_way_valid,
    input wire [`CHX_PLAN_W-1:0] d_plan,
    input wire [`CHX_SNP_OP_W-1:0] d_snp_op,
    input wire [`CHX_LINE_W-1:0] d_ev_line,
    input wire [`CHX_PRES_W-1:0] d_ev_tgt,
    input wire trk_snp_ready,
    input wire trk_rsp_ready,
    input wire trk_rd_ready,
    input wire trk_wr_ready,
    input wire [TRK_W-1:0] info_trk,
    input wire [1:0] ev_rsp_valid,
    input wire [2*TRK_W-1:0] ev_rsp_trk,
    input wire [2*`CHX_RSP_OP_W-1:0] ev_rsp_op,
    input wire [2*`CHX_ST_W-1:0] ev_rsp_state,
    input wire [2*`CHX_ERR_W-1:0] ev_rsp_err,
    input wire ev_cdat_valid,
    input wire [TRK_W-1:0] ev_cdat_trk,
    input wire ev_wrq_valid,
    input wire [TRK_W-1:0] ev_wrq_trk,
    input wire ev_b_valid,
    input wire [`CHX_AWID_W-1:0] ev_b_wid,
    input wire [1:0] s_rsp_valid,
    input wire [2*`CHX_RSP_W-1:0] s_rsp_flit,
    input wire s_dat_valid,
    input wire [`CHX_DAT_W-1:0] s_dat_flit
);

  localparam LINE_W = `CHX_LINE_W;
  localparam SET_LSB = `CHX_LINE_W - `CHX_TAG_W - `CHX_SET_W;
  localparam STAGES = 4;

  wire [TRK_W:0] trk_free_count;
  wire [TRK_W-1:0] trk_alloc_idx;
  wire rpl_valid;
  wire [TRK_W-1:0] rpl_trk;
  wire [`CHX_REQ_W-1:0] rpl_req;
  wire cam_chain;
  wire [TRK_W-1:0] cam_tail;
  wire [NUM_WAYS-1:0] busy_ways;
  wire ev_avail;
  wire [TRK_W-1:0] ev_idx;
  wire excl_hold;
  wire reb_idle;
  wire reb_ready;
  wire reb_end;
  wire trk_snp_valid;
  wire [`CHX_SNP_W-1:0] trk_snp_flit;
  wire trk_rsp_valid;
  wire [`CHX_RSP_W-1:0] trk_rsp_flit;
  wire trk_rd_valid;
  wire [TRK_W-1:0] trk_rd_trk;
  wire [`CHX_LINE_W-1:0] trk_rd_line;
  wire trk_wr_valid;
  wire [TRK_W-1:0] trk_wr_trk;
  wire [`CHX_LINE_W-1:0] trk_wr_line;
  wire slot_wr_valid;
  wire slot_wr_snoop;
  wire slot_clr_valid;
  wire [TRK_W-1:0] slot_clr_trk;
  wire [`CHX_AGENT_W-1:0] info_agent;
  wire [`CHX_TXNID_W-1:0] info_txnid;
  wire [`CHX_ST_W-1:0] info_state;
  wire rel_valid;
  wire [TRK_W-1:0] rel_trk;
  wire ev_proto_err_valid;
  wire ev_proto_err_more;
  wire [`CHX_AGENT_W-1:0] ev_proto_err_agent;
  wire [`CHX_PCHAN_W-1:0] ev_proto_err_chan;
  wire [`CHX_DAT_OP_W-1:0] ev_proto_err_opcode;
  wire [`CHX_PERR_W-1:0] ev_proto_err_reason;

  // issue, as ingress makes it: a replay takes the offered entry, a new pass the lowest free one
  wire rpl_take = issue_replay && rpl_valid;
  wire new_go = issue_new && !rpl_take && trk_free_count > 1;
  wire iss_valid = rpl_take || new_go;
  wire [`CHX_PASS_W-1:0] iss_kind = rpl_take ? `CHX_PASS_REPLAY : `CHX_PASS_NEW;
  wire [TRK_W-1:0] iss_trk = rpl_take ? rpl_trk : trk_alloc_idx;
  wire [`CHX_CLASS_W-1:0] iss_class = issue_class == `CHX_CLASS_SCRUB ?
  `CHX_CLASS_GENERAL
  : issue_class;
  wire [`CHX_REQ_W-1:0] iss_req = rpl_take ? rpl_req : issue_req;

  // passes on their way to stage D
  reg [STAGES-1:0] pass_valid_reg;
  reg [STAGES*TRK_W-1:0] pass_trk_reg;
  reg [STAGES*LINE_W-1:0] pass_line_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_valid_reg <= {STAGES{1'b0}};
    end else begin
      pass_valid_reg <= {pass_valid_reg[STAGES-2:0], iss_valid};
    end
    pass_trk_reg  <= {pass_trk_reg[(STAGES-1)*TRK_W-1:0], iss_trk};
    pass_line_reg <= {pass_line_reg[(STAGES-1)*LINE_W-1:0], iss_req[`CHX_REQ_ADDR]};
  end

  // stage D: an action that the decision could take for this lookup
  wire d_valid = pass_valid_reg[STAGES-1];
  wire [TRK_W-1:0] d_trk = pass_trk_reg[(STAGES-1)*TRK_W+:TRK_W];
  wire [`CHX_LINE_W-1:0] d_line = pass_line_reg[(STAGES-1)*LINE_W+:LINE_W];
  wire d_look_valid = d_valid;
  wire [TRK_W-1:0] d_look_trk = d_trk;
  wire [`CHX_LINE_W-1:0] d_look_line = d_line;
  wire [SET_W-1:0] d_look_set = d_line[SET_LSB+:SET_W];
  wire [SET_W-1:0] d_set = d_look_set;
  wire [TRK_W-1:0] d_tail = cam_tail;
  wire d_park = 1'b0;
  wire [ `CHX_ACT_W-1:0] d_action = cam_chain ?
      (pick_action == `CHX_ACT_ERROR ? `CHX_ACT_ERROR : `CHX_ACT_CHAIN) :
      (pick_action == `CHX_ACT_CHAIN || pick_action > `CHX_ACT_ERROR ? `CHX_ACT_RUN : pick_action);
  wire d_ev_valid = d_valid && d_action == `CHX_ACT_RUN && pick_evict && ev_avail;
  wire [TRK_W-1:0] d_ev_trk = ev_idx;

  // no set rebuild
  wire reb_start = 1'b0;
  wire reb_clear = 1'b0;
  wire [`CHX_LINE_W-1:0] reb_start_line = {`CHX_LINE_W{1'b0}};

  chx_tracker #(
      .NUM_TRK (NUM_TRK),
      .TRK_W   (TRK_W),
      .SET_W   (SET_W),
      .NUM_WAYS(NUM_WAYS),
      .WAY_W   (WAY_W)
  ) u_tracker (
      .clk(clk),
      .rst_n(rst_n),
      .iss_valid(iss_valid),
      .iss_kind(iss_kind),
      .iss_trk(iss_trk),
      .iss_class(iss_class),
      .iss_req(iss_req),
      .trk_free_count(trk_free_count),
      .trk_alloc_idx(trk_alloc_idx),
      .rpl_valid(rpl_valid),
      .rpl_trk(rpl_trk),
      .rpl_req(rpl_req),
      .rpl_take(rpl_take),
      .d_look_valid(d_look_valid),
      .d_look_trk(d_look_trk),
      .d_look_line(d_look_line),
      .d_look_set(d_look_set),
      .cam_chain(cam_chain),
      .cam_tail(cam_tail),
      .busy_ways(busy_ways),
      .ev_avail(ev_avail),
      .ev_idx(ev_idx),
      .excl_hold(excl_hold),
      .d_valid(d_valid),
      .d_trk(d_trk),
      .d_action(d_action),
      .d_tail(d_tail),
      .d_wid(d_wid),
      .d_set(d_set),
      .d_way(d_way),
      .d_way_valid(d_way_valid),
      .d_plan(d_plan),
      .d_snp_op(d_snp_op),
      .d_ev_valid(d_ev_valid),
      .d_ev_trk(d_ev_trk),
      .d_ev_line(d_ev_line),
      .d_ev_tgt(d_ev_tgt),
      .d_park(d_park),
      .reb_start(reb_start),
      .reb_start_line(reb_start_line),
      .reb_clear(reb_clear),
      .reb_idle(reb_idle),
      .reb_ready(reb_ready),
      .reb_end(reb_end),
      .trk_snp_valid(trk_snp_valid),
      .trk_snp_flit(trk_snp_flit),
      .trk_snp_ready(trk_snp_ready),
      .trk_rsp_valid(trk_rsp_valid),
      .trk_rsp_flit(trk_rsp_flit),
      .trk_rsp_ready(trk_rsp_ready),
      .trk_rd_valid(trk_rd_valid),
      .trk_rd_trk(trk_rd_trk),
      .trk_rd_line(trk_rd_line),
      .trk_rd_ready(trk_rd_ready),
      .trk_wr_valid(trk_wr_valid),
      .trk_wr_trk(trk_wr_trk),
      .trk_wr_line(trk_wr_line),
      .trk_wr_ready(trk_wr_ready),
      .slot_wr_valid(slot_wr_valid),
      .slot_wr_snoop(slot_wr_snoop),
      .slot_clr_valid(slot_clr_valid),
      .slot_clr_trk(slot_clr_trk),
      .info_trk(info_trk),
      .info_agent(info_agent),
      .info_txnid(info_txnid),
      .info_state(info_state),
      .ev_rsp_valid(ev_rsp_valid),
      .ev_rsp_trk(ev_rsp_trk),
      .ev_rsp_op(ev_rsp_op),
      .ev_rsp_state(ev_rsp_state),
      .ev_rsp_err(ev_rsp_err),
      .ev_cdat_valid(ev_cdat_valid),
      .ev_cdat_trk(ev_cdat_trk),
      .ev_wrq_valid(ev_wrq_valid),
      .ev_wrq_trk(ev_wrq_trk),
      .ev_b_valid(ev_b_valid),
      .ev_b_wid(ev_b_wid),
      .s_rsp_valid(s_rsp_valid),
      .s_rsp_flit(s_rsp_flit),
      .s_dat_valid(s_dat_valid),
      .s_dat_flit(s_dat_flit),
      .rel_valid(rel_valid),
      .rel_trk(rel_trk),
      .ev_proto_err_valid(ev_proto_err_valid),
      .ev_proto_err_more(ev_proto_err_more),
      .ev_proto_err_agent(ev_proto_err_agent),
      .ev_proto_err_chan(ev_proto_err_chan),
      .ev_proto_err_opcode(ev_proto_err_opcode),
      .ev_proto_err_reason(ev_proto_err_reason)
  );

  // The victim is another line of the pass's set, and never one held by a live transaction,
  // because stage D picks it among the valid ways that no entry uses.
  reg [NUM_TRK-1:0] victim_held;
  integer entry;

  always @* begin
    for (entry = 0; entry < NUM_TRK; entry = entry + 1) begin
      victim_held[entry] = u_tracker.cam_reg[entry]
                         && u_tracker.entry_line[entry*LINE_W+:LINE_W] == d_ev_line;
    end
  end

`ifdef FORMAL
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always @(*) begin
    if (!started_reg) assume (!rst_n);
    if (d_ev_valid) begin
      assume (victim_held == {NUM_TRK{1'b0}});
      assume (d_ev_line != d_line);
      assume (d_ev_line[SET_LSB-1:0] == d_line[SET_LSB-1:0]);
      assume (d_ev_line[SET_LSB+:SET_W] == d_line[SET_LSB+:SET_W]);
    end
  end
`endif

  fv_tracker_check #(
      .NUM_TRK(NUM_TRK),
      .TRK_W  (TRK_W)
  ) u_check (
      .clk           (clk),
      .rst_n         (rst_n && started_reg),
      .iss_valid     (iss_valid),
      .iss_kind      (iss_kind),
      .iss_trk       (iss_trk),
      .d_ev_valid    (d_ev_valid),
      .d_ev_trk      (d_ev_trk),
      .free_reg      (u_tracker.free_reg),
      .cam_reg       (u_tracker.cam_reg),
      .chain_wait_reg(u_tracker.chain_wait_reg),
      .read_wait_reg (u_tracker.read_wait_reg),
      .run_reg       (u_tracker.run_reg),
      .replay_reg    (u_tracker.replay_reg),
      .write_wait_reg(u_tracker.write_wait_reg),
      .entry_line    (u_tracker.entry_line)
  );

endmodule
