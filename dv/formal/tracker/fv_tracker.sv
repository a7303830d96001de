// Tracker proof harness: the tracker with a thin stand-in for ingress and stage D. Passes issue
// from free inputs, reach stage D four cycles later, and take any action that stage D could pick
// for their lookup. Events, readies and inbound flits are free. No set rebuild is started.

`include "chx_defines.vh"

module fv_tracker #(
    parameter NUM_TRK  = 8,
    parameter TRK_W    = 3,
    parameter SET_W    = 2,
    parameter NUM_WAYS = `CHX_NUM_WAYS,
    parameter WAY_W    = 4,
    parameter RDQ_DEPTH = 4,
    parameter RDQ_W    = 2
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

    input wire [`CHX_WBQ_W-1:0] d_wbq,
    input wire [RDQ_W-1:0] d_rdq,
    input wire [NUM_WAYS-1:0] rdq_ways,
    input wire [NUM_WAYS-1:0] wbq_ways,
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
    input wire move_pick,
    input wire [TRK_W-1:0] move_trk,
    input wire [RDQ_W-1:0] move_idx,
    input wire end_pick,
    input wire [RDQ_W-1:0] end_idx,
    input wire rdq_reb_busy,
    input wire wbq_reb_busy,
    input wire [1:0] rdq_rsp_taken,
    input wire [1:0] rdq_rsp_misfit,
    input wire [1:0] ev_rsp_valid,
    input wire [2*`CHX_TXNID_W-1:0] ev_rsp_hid,
    input wire [2*`CHX_RSP_OP_W-1:0] ev_rsp_op,
    input wire [2*`CHX_ST_W-1:0] ev_rsp_state,
    input wire [2*`CHX_ERR_W-1:0] ev_rsp_err,
    input wire ev_wrq_valid,
    input wire [TRK_W-1:0] ev_wrq_trk,
    input wire wbq_rel_valid,
    input wire [`CHX_WBQ_W-1:0] wbq_rel_idx,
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
  wire [`CHX_MV_W-1:0] trk_rd_rec;
  wire trk_wr_valid;
  wire [TRK_W-1:0] trk_wr_trk;
  wire [`CHX_LINE_W-1:0] trk_wr_line;
  wire slot_wr_valid;
  wire slot_wr_snoop;
  wire slot_clr_valid;
  wire [TRK_W-1:0] slot_clr_trk;
  wire [SET_W-1:0] rebuild_set;
  wire rd_move_ack;
  wire [2*`CHX_AGENT_W-1:0] rsp_agent;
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

  // New requests name lines of one tag bit and the set bits only, which still lets two passes meet
  // on a line or on a set.
  localparam [LINE_W-1:0] LINE_MASK = {
    {(LINE_W - SET_LSB - SET_W - 1) {1'b0}}, {(SET_W + 1) {1'b1}}, {SET_LSB{1'b0}}
  };
  reg [`CHX_REQ_W-1:0] new_req;

  always @* begin
    new_req = issue_req;
    new_req[`CHX_REQ_ADDR] = issue_req[`CHX_REQ_ADDR] & LINE_MASK;
  end

  wire [`CHX_REQ_W-1:0] iss_req = rpl_take ? rpl_req : new_req;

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
      (pick_action == `CHX_ACT_CHAIN || pick_action == `CHX_ACT_NONE || pick_action > `CHX_ACT_WAIT_RD ?
      `CHX_ACT_RUN : pick_action);
  wire d_ev_valid = d_valid && d_action == `CHX_ACT_RUN && pick_evict && ev_avail;
  wire [TRK_W-1:0] d_ev_trk = ev_idx;

  // read queue: a read moves from a running entry to a free queue entry, which ends later
  reg [RDQ_DEPTH-1:0] rdq_live_reg;
  wire rd_move_valid = move_pick && u_tracker.run_reg[move_trk] && !rdq_live_reg[move_idx];
  wire [TRK_W-1:0] rd_move_trk = move_trk;
  wire [RDQ_W-1:0] rd_move_idx = move_idx;
  wire rdq_end_valid = end_pick && rdq_live_reg[end_idx];
  wire [RDQ_W-1:0] rdq_end_idx = end_idx;

  always @(posedge clk) begin
    if (!rst_n) begin
      rdq_live_reg <= {RDQ_DEPTH{1'b0}};
    end else begin
      rdq_live_reg <= (rdq_live_reg | ({{(RDQ_DEPTH-1){1'b0}}, rd_move_valid} << rd_move_idx))
          & ~({{(RDQ_DEPTH-1){1'b0}}, rdq_end_valid} << rdq_end_idx);
    end
  end

  // no set rebuild
  wire reb_start = 1'b0;
  wire reb_clear = 1'b0;
  wire [`CHX_LINE_W-1:0] reb_start_line = {`CHX_LINE_W{1'b0}};

  chx_tracker #(
      .NUM_TRK  (NUM_TRK),
      .TRK_W    (TRK_W),
      .SET_W    (SET_W),
      .NUM_WAYS (NUM_WAYS),
      .WAY_W    (WAY_W),
      .RDQ_DEPTH(RDQ_DEPTH),
      .RDQ_W    (RDQ_W)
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
      .rdq_ways(rdq_ways),
      .wbq_ways(wbq_ways),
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
      .d_wbq(d_wbq),
      .d_rdq(d_rdq),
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
      .rebuild_set(rebuild_set),
      .rdq_reb_busy(rdq_reb_busy),
      .wbq_reb_busy(wbq_reb_busy),
      .trk_snp_valid(trk_snp_valid),
      .trk_snp_flit(trk_snp_flit),
      .trk_snp_ready(trk_snp_ready),
      .trk_rsp_valid(trk_rsp_valid),
      .trk_rsp_flit(trk_rsp_flit),
      .trk_rsp_ready(trk_rsp_ready),
      .trk_rd_valid(trk_rd_valid),
      .trk_rd_trk(trk_rd_trk),
      .trk_rd_rec(trk_rd_rec),
      .trk_rd_ready(trk_rd_ready),
      .trk_wr_valid(trk_wr_valid),
      .trk_wr_trk(trk_wr_trk),
      .trk_wr_line(trk_wr_line),
      .trk_wr_ready(trk_wr_ready),
      .trk_wr_way(),
      .trk_wr_way_valid(),
      .slot_wr_valid(slot_wr_valid),
      .slot_wr_snoop(slot_wr_snoop),
      .slot_clr_valid(slot_clr_valid),
      .slot_clr_trk(slot_clr_trk),
      .rd_move_valid(rd_move_valid),
      .rd_move_trk(rd_move_trk),
      .rd_move_idx(rd_move_idx),
      .rd_move_ack(rd_move_ack),
      .rdq_end_valid(rdq_end_valid),
      .rdq_end_idx(rdq_end_idx),
      .ev_rsp_valid(ev_rsp_valid),
      .ev_rsp_hid(ev_rsp_hid),
      .ev_rsp_op(ev_rsp_op),
      .ev_rsp_state(ev_rsp_state),
      .ev_rsp_err(ev_rsp_err),
      .ev_wrq_valid(ev_wrq_valid),
      .ev_wrq_trk(ev_wrq_trk),
      .wbq_rel_valid(wbq_rel_valid),
      .wbq_rel_idx(wbq_rel_idx),
      .rsp_agent(rsp_agent),
      .rdq_rsp_taken(rdq_rsp_taken),
      .rdq_rsp_misfit(rdq_rsp_misfit),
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
  wire [NUM_TRK-1:0] victim_held;

  genvar g;
  generate
    for (g = 0; g < NUM_TRK; g = g + 1) begin : gen_victim
      wire [`CHX_REQ_W-1:0] req = u_tracker.req_reg[g*`CHX_REQ_W+:`CHX_REQ_W];
      assign victim_held[g] = u_tracker.cam_reg[g] && req[`CHX_REQ_ADDR] == d_ev_line;
    end
  endgenerate

  // Shape of the line CAM and its chains, asserted alongside the checker's properties so that the
  // induction leaves out states that no run reaches.
  wire [NUM_TRK*NUM_TRK-1:0] shape_ok;
  wire [NUM_TRK-1:0] entry_ok;

  genvar first;
  genvar second;
  generate
    for (first = 0; first < NUM_TRK; first = first + 1) begin : gen_shape_first
      wire [`CHX_REQ_W-1:0] first_req = u_tracker.req_reg[first*`CHX_REQ_W+:`CHX_REQ_W];
      wire [TRK_W-1:0] next = u_tracker.next_reg[first*TRK_W+:TRK_W];
      wire [NUM_TRK-1:0] same_line;
      wire [NUM_TRK-1:0] links_here;
      wire cam = u_tracker.cam_reg[first];
      wire tail = u_tracker.tail_reg[first];
      wire link = u_tracker.link_reg[first];
      wire chain_wait = u_tracker.chain_wait_reg[first];
      wire [5:0] modes = {
        u_tracker.run_reg[first],
        u_tracker.replay_reg[first],
        chain_wait,
        u_tracker.read_wait_reg[first],
        u_tracker.write_wait_reg[first],
        u_tracker.park_reg[first]
      };

      for (second = 0; second < NUM_TRK; second = second + 1) begin : gen_shape_second
        wire [`CHX_REQ_W-1:0] second_req = u_tracker.req_reg[second*`CHX_REQ_W+:`CHX_REQ_W];
        wire [TRK_W-1:0] second_next = u_tracker.next_reg[second*TRK_W+:TRK_W];
        assign same_line[second] = u_tracker.cam_reg[second] &&
            second_req[`CHX_REQ_ADDR] == first_req[`CHX_REQ_ADDR];
        assign links_here[second] = u_tracker.link_reg[second] && second_next == first;
        assign shape_ok[first*NUM_TRK+second] = !(cam && tail && same_line[second] &&
            u_tracker.tail_reg[second]) || first == second;
      end

      wire [`CHX_REQ_W-1:0] next_req = u_tracker.req_reg[next*`CHX_REQ_W+:`CHX_REQ_W];
      assign entry_ok[first] = (!cam || !u_tracker.free_reg[first]) && (!chain_wait || cam) &&
          (!tail || cam) && (!cam || |(same_line & u_tracker.tail_reg)) &&
          (!link || (cam && !tail && next != first && u_tracker.cam_reg[next] &&
                     u_tracker.chain_wait_reg[next] && next_req[`CHX_REQ_ADDR] == first_req[`CHX_REQ_ADDR])) &&
          (!chain_wait || links_here != {NUM_TRK{1'b0}}) && (!cam || tail || link) &&
          (modes & (modes - 1'b1)) == 6'd0 &&
          (!u_tracker.moved_reg[first] || u_tracker.run_reg[first]) &&
          (!u_tracker.free_reg[first] || (modes == 6'd0 && !tail && !link &&
                                         !u_tracker.moved_reg[first])) &&
          ((links_here & (links_here - 1'b1)) == {NUM_TRK{1'b0}});
    end
  endgenerate

  // Chains have no loops: following the links from any entry never comes back to it.
  wire [NUM_TRK-1:0] loop_free;

  genvar start;
  genvar hop;
  generate
    for (start = 0; start < NUM_TRK; start = start + 1) begin : gen_loop
      wire [TRK_W-1:0] at[0:NUM_TRK];
      wire on_chain[0:NUM_TRK];
      wire [NUM_TRK:0] back;
      assign at[0] = start;
      assign on_chain[0] = 1'b1;
      assign back[0] = 1'b0;
      for (hop = 1; hop <= NUM_TRK; hop = hop + 1) begin : gen_hop
        assign on_chain[hop] = on_chain[hop-1] && u_tracker.link_reg[at[hop-1]];
        assign at[hop] = u_tracker.next_reg[at[hop-1]*TRK_W+:TRK_W];
        assign back[hop] = on_chain[hop] && at[hop] == start;
      end
      assign loop_free[start] = back == {(NUM_TRK + 1) {1'b0}};
    end
  endgenerate

  // A pass in flight belongs to an allocated entry that waits for nothing else, carries that
  // entry's line, and is the entry's only pass.
  wire [STAGES*STAGES-1:0] pass_ok;

  genvar stage;
  genvar other;
  generate
    for (stage = 0; stage < STAGES; stage = stage + 1) begin : gen_pass
      wire [TRK_W-1:0] trk = pass_trk_reg[stage*TRK_W+:TRK_W];
      wire [`CHX_REQ_W-1:0] req = u_tracker.req_reg[trk*`CHX_REQ_W+:`CHX_REQ_W];
      wire idle = !u_tracker.free_reg[trk] && !u_tracker.run_reg[trk] &&
          !u_tracker.replay_reg[trk] && !u_tracker.chain_wait_reg[trk] &&
          !u_tracker.read_wait_reg[trk] && !u_tracker.write_wait_reg[trk] &&
          !u_tracker.park_reg[trk] && req[`CHX_REQ_ADDR] == pass_line_reg[stage*LINE_W+:LINE_W];
      for (other = 0; other < STAGES; other = other + 1) begin : gen_other
        assign pass_ok[stage*STAGES+other] = !pass_valid_reg[stage] || (idle &&
            (other == stage || !pass_valid_reg[other] ||
             pass_trk_reg[other*TRK_W+:TRK_W] != trk));
      end
    end
  endgenerate

  // the pool's count of free entries
  reg [TRK_W:0] free_entries;
  integer count_entry;

  always @* begin
    free_entries = {(TRK_W + 1) {1'b0}};
    for (count_entry = 0; count_entry < NUM_TRK; count_entry = count_entry + 1) begin
      free_entries = free_entries + {{TRK_W{1'b0}}, u_tracker.free_reg[count_entry]};
    end
  end

`ifdef FORMAL
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always @(*) begin
    if (!started_reg) assume (!rst_n);
    if (started_reg && rst_n) begin
      a_shape : assert (&shape_ok);
      a_entry : assert (&entry_ok);
      a_pass : assert (&pass_ok);
      a_loop_free : assert (&loop_free);
      a_free_count : assert (u_tracker.u_pool.free_count_reg == free_entries);
      a_no_rebuild :
      assert (u_tracker.free_reg[NUM_TRK-1] && u_tracker.park_reg == {NUM_TRK{1'b0}});
    end
    if (d_ev_valid) begin
      assume (victim_held == {NUM_TRK{1'b0}});
      assume (d_ev_line != d_line);
      assume ((d_ev_line & ~LINE_MASK) == {LINE_W{1'b0}});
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
      .req_reg       (u_tracker.req_reg)
  );

endmodule
