// Row m80 against the unmutated lookup unit, both from reset with the same inputs

`include "chx_defines.vh"

module equiv_m80 #(
    parameter NUM_TRK  = 4,
    parameter TRK_W    = 2,
    parameter SET_W    = 2,
    parameter NUM_WAYS = 4,
    parameter WAY_W    = 2
) (
    input wire clk,
    input wire rst_n,
    input wire [NUM_TRK-1:0] cam,
    input wire [NUM_TRK-1:0] tail,
    input wire [NUM_TRK-1:0] way_valid,
    input wire [NUM_TRK*SET_W-1:0] set,
    input wire [NUM_TRK*WAY_W-1:0] way,
    input wire [NUM_TRK*`CHX_REQ_W-1:0] req,
    input wire d_look_valid,
    input wire [TRK_W-1:0] d_look_trk,
    input wire [`CHX_LINE_W-1:0] d_look_line,
    input wire [SET_W-1:0] d_look_set,
    input wire [NUM_WAYS-1:0] rdq_ways,
    input wire [NUM_WAYS-1:0] wbq_ways,
    input wire act_run,
    input wire [TRK_W-1:0] d_trk,
    input wire [`CHX_ERR_W-1:0] d_plan_err,
    input wire d_plan_memwr,
    input wire d_plan_mon_clr,
    input wire rebuild_run,
    input wire [NUM_TRK-1:0] in_set,
    input wire rdq_in_set,
    input wire wbq_in_set,
    input wire reb_clear,
    input wire reb_end
);

  wire gold_cam_chain;
  wire [TRK_W-1:0] gold_cam_tail;
  wire [NUM_WAYS-1:0] gold_busy_ways;
  wire gold_excl_hold;
  wire gold_rebuild_cleared;
  wire gold_rebuild_quiet;
  wire mutant_cam_chain;
  wire [TRK_W-1:0] mutant_cam_tail;
  wire [NUM_WAYS-1:0] mutant_busy_ways;
  wire mutant_excl_hold;
  wire mutant_rebuild_cleared;
  wire mutant_rebuild_quiet;

  chx_tracker_look #(
      .NUM_TRK (NUM_TRK),
      .TRK_W   (TRK_W),
      .SET_W   (SET_W),
      .NUM_WAYS(NUM_WAYS),
      .WAY_W   (WAY_W)
  ) u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .cam(cam),
      .tail(tail),
      .way_valid(way_valid),
      .set(set),
      .way(way),
      .req(req),
      .d_look_valid(d_look_valid),
      .d_look_trk(d_look_trk),
      .d_look_line(d_look_line),
      .d_look_set(d_look_set),
      .rdq_ways(rdq_ways),
      .wbq_ways(wbq_ways),
      .act_run(act_run),
      .d_trk(d_trk),
      .d_plan_err(d_plan_err),
      .d_plan_memwr(d_plan_memwr),
      .d_plan_mon_clr(d_plan_mon_clr),
      .rebuild_run(rebuild_run),
      .in_set(in_set),
      .rdq_in_set(rdq_in_set),
      .wbq_in_set(wbq_in_set),
      .reb_clear(reb_clear),
      .reb_end(reb_end),
      .cam_chain(gold_cam_chain),
      .cam_tail(gold_cam_tail),
      .busy_ways(gold_busy_ways),
      .excl_hold(gold_excl_hold),
      .rebuild_cleared(gold_rebuild_cleared),
      .rebuild_quiet(gold_rebuild_quiet)
  );

  chx_tracker_look_mutant #(
      .NUM_TRK (NUM_TRK),
      .TRK_W   (TRK_W),
      .SET_W   (SET_W),
      .NUM_WAYS(NUM_WAYS),
      .WAY_W   (WAY_W)
  ) u_mutant (
      .clk(clk),
      .rst_n(rst_n),
      .cam(cam),
      .tail(tail),
      .way_valid(way_valid),
      .set(set),
      .way(way),
      .req(req),
      .d_look_valid(d_look_valid),
      .d_look_trk(d_look_trk),
      .d_look_line(d_look_line),
      .d_look_set(d_look_set),
      .rdq_ways(rdq_ways),
      .wbq_ways(wbq_ways),
      .act_run(act_run),
      .d_trk(d_trk),
      .d_plan_err(d_plan_err),
      .d_plan_memwr(d_plan_memwr),
      .d_plan_mon_clr(d_plan_mon_clr),
      .rebuild_run(rebuild_run),
      .in_set(in_set),
      .rdq_in_set(rdq_in_set),
      .wbq_in_set(wbq_in_set),
      .reb_clear(reb_clear),
      .reb_end(reb_end),
      .cam_chain(mutant_cam_chain),
      .cam_tail(mutant_cam_tail),
      .busy_ways(mutant_busy_ways),
      .excl_hold(mutant_excl_hold),
      .rebuild_cleared(mutant_rebuild_cleared),
      .rebuild_quiet(mutant_rebuild_quiet)
  );

  // Outputs as the tracker reads them. The tracker uses the quiet flag only together with the
  // rebuild entry's run bit, which is the rebuild_run input here.
  wire outputs_agree = gold_cam_chain == mutant_cam_chain && gold_cam_tail == mutant_cam_tail &&
      gold_busy_ways == mutant_busy_ways && gold_excl_hold == mutant_excl_hold &&
      gold_rebuild_cleared == mutant_rebuild_cleared &&
      (!rebuild_run || gold_rebuild_quiet == mutant_rebuild_quiet);

  // Both copies hold the same monitors, and the quiet flag differs only in the cycle after reset.
  reg after_reset_reg;

  always @(posedge clk) begin
    after_reset_reg <= !rst_n;
  end

  wire [`CHX_NUM_AGENTS-1:0] monitor_valid = u_gold.u_excl_mon.valid_reg;
  wire [`CHX_NUM_AGENTS*`CHX_LINE_W-1:0] line_difference = u_gold.u_excl_mon.line_reg ^
      u_mutant.u_excl_mon.line_reg;
  wire [`CHX_NUM_AGENTS-1:0] line_agree;

  genvar agent;
  generate
    for (agent = 0; agent < `CHX_NUM_AGENTS; agent = agent + 1) begin : gen_agent
      assign line_agree[agent] = !monitor_valid[agent] ||
          line_difference[agent*`CHX_LINE_W+:`CHX_LINE_W] == {`CHX_LINE_W{1'b0}};
    end
  endgenerate

  wire state_agree = monitor_valid == u_mutant.u_excl_mon.valid_reg && &line_agree &&
      (after_reset_reg || gold_rebuild_quiet == mutant_rebuild_quiet);

`ifdef FORMAL
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always @(*) begin
    if (!started_reg) assume (!rst_n);

    // The rebuild entry's run bit has a synchronous reset in the tracker.
    if (after_reset_reg) assume (!rebuild_run);

    if (started_reg) begin
      a_outputs : assert (outputs_agree);
      a_state : assert (state_agree);
    end
  end
`endif

endmodule
