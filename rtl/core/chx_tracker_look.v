// Stage D lookups of the tracker, the exclusive monitors and the rebuild's quiet-set flag.
//
// The line CAM names the tail of the line's hazard chain, and the busy-way mask collects the ways
// of the looked-up set that live entries and queued reads hold. The monitors are updated by RUN
// decisions and answer the exclusive check of the pass in D.

`include "chx_defines.vh"

module chx_tracker_look #(
    parameter NUM_TRK  = `CHX_NUM_TRK,
    parameter TRK_W    = 6,
    parameter SET_W    = `CHX_SET_W,
    parameter NUM_WAYS = `CHX_NUM_WAYS,
    parameter WAY_W    = 4
) (
    input wire clk,
    input wire rst_n,

    // entry state
    input wire [           NUM_TRK-1:0] cam,
    input wire [           NUM_TRK-1:0] tail,
    input wire [           NUM_TRK-1:0] way_valid,
    input wire [     NUM_TRK*SET_W-1:0] set,
    input wire [     NUM_TRK*WAY_W-1:0] way,
    input wire [NUM_TRK*`CHX_REQ_W-1:0] req,

    // stage D lookup
    input  wire                   d_look_valid,
    input  wire [      TRK_W-1:0] d_look_trk,
    input  wire [`CHX_LINE_W-1:0] d_look_line,
    input  wire [      SET_W-1:0] d_look_set,
    input  wire [   NUM_WAYS-1:0] rdq_ways,
    input  wire [   NUM_WAYS-1:0] wbq_ways,
    output wire                   cam_chain,
    output wire [      TRK_W-1:0] cam_tail,
    output reg  [   NUM_WAYS-1:0] busy_ways,
    output wire                   excl_hold,

    // monitor update by a RUN decision
    input wire                  act_run,
    input wire [     TRK_W-1:0] d_trk,
    input wire [`CHX_ERR_W-1:0] d_plan_err,
    input wire                  d_plan_memwr,
    input wire                  d_plan_mon_clr,

    // set rebuild
    input  wire               rebuild_run,
    input  wire [NUM_TRK-1:0] in_set,
    input  wire               rdq_in_set,
    input  wire               wbq_in_set,
    input  wire               reb_clear,
    input  wire               reb_end,
    output reg                rebuild_cleared,
    output reg                rebuild_quiet
);

  localparam REQ_W = `CHX_REQ_W;
  localparam LINE_W = `CHX_LINE_W;
  localparam [NUM_TRK-1:0] ONE_TRK = {{(NUM_TRK - 1) {1'b0}}, 1'b1};
  localparam [NUM_WAYS-1:0] ONE_WAY = {{(NUM_WAYS - 1) {1'b0}}, 1'b1};

  integer i;

  wire [NUM_TRK-1:0] look_sel = ONE_TRK << d_look_trk;
  wire [NUM_TRK-1:0] d_sel = ONE_TRK << d_trk;

  // CAM answer
  reg [NUM_TRK-1:0] cam_match;
  // verilator lint_off UNUSEDSIGNAL
  reg [REQ_W-1:0] entry_req;
  // verilator lint_on UNUSEDSIGNAL
  wire tail_any;

  // verilator lint_off UNUSEDSIGNAL
  wire [NUM_TRK-1:0] tail_onehot;
  // verilator lint_on UNUSEDSIGNAL

  always @(*) begin
    busy_ways = rdq_ways | wbq_ways;
    for (i = 0; i < NUM_TRK; i = i + 1) begin
      entry_req = req[i*REQ_W+:REQ_W];
      cam_match[i] = cam[i] && entry_req[`CHX_REQ_ADDR] == d_look_line;
      if (way_valid[i] && set[i*SET_W+:SET_W] == d_look_set) begin
        busy_ways = busy_ways | (ONE_WAY << way[i*WAY_W+:WAY_W]);
      end
    end
  end

  chx_tracker_first #(
      .N      (NUM_TRK),
      .W      (TRK_W),
      .HIGHEST(0)
  ) u_tail_pick (
      .vec   (cam_match & tail),
      .any   (tail_any),
      .onehot(tail_onehot),
      .idx   (cam_tail)
  );

  assign cam_chain = d_look_valid && tail_any && !(|(cam & look_sel));

  // exclusive monitors
  reg [REQ_W-1:0] look_req;
  reg [REQ_W-1:0] d_req;
  wire [`CHX_AGENT_W-1:0] look_agent = look_req[`CHX_REQ_SRCID];

  always @(*) begin
    look_req = {REQ_W{1'b0}};
    d_req = {REQ_W{1'b0}};
    for (i = 0; i < NUM_TRK; i = i + 1) begin
      look_req = look_req | (req[i*REQ_W+:REQ_W] & {REQ_W{look_sel[i]}});
      d_req = d_req | (req[i*REQ_W+:REQ_W] & {REQ_W{d_sel[i]}});
    end
  end

  wire [`CHX_REQ_OP_W-1:0] d_req_op = d_req[`CHX_REQ_OPCODE];
  wire d_req_excl = d_req[`CHX_REQ_EXCL];
  wire d_excl_fail = d_plan_err == `CHX_ERR_EXFAIL;
  wire d_excl_read = d_req_excl &&
      (d_req_op == `CHX_OP_READ_SHARED || d_req_op == `CHX_OP_READ_ONCE);
  wire d_excl_store = d_req_excl &&
      (d_req_op == `CHX_OP_CLEAN_UNIQUE || d_req_op == `CHX_OP_WRITE_UNIQUE);
  wire d_writes = d_req_op == `CHX_OP_READ_UNIQUE || d_req_op == `CHX_OP_CLEAN_UNIQUE ||
      ((d_req_op == `CHX_OP_WRITE_UNIQUE || d_req_op == `CHX_OP_WRITE_BACK) &&
       d_plan_memwr);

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
      .upd_clear    ((d_writes || d_plan_mon_clr) && !(d_excl_store && d_excl_fail)),
      .upd_clear_own(d_excl_store),
      .mon_valid    (mon_valid),
      .mon_line     (mon_line)
  );

  // The quiet flag is taken only from cycles in which the rebuild already ran, so a pass that
  // decided in the start cycle is seen in the set. Queued reads and writes of the set count like
  // entries.
  always @(posedge clk) begin
    if (!rst_n) begin
      rebuild_cleared <= 1'b0;
      rebuild_quiet   <= 1'b0;
    end else begin
      rebuild_cleared <= !reb_end && (rebuild_cleared || reb_clear);
      rebuild_quiet   <= rebuild_run && !(|in_set) && !rdq_in_set && !wbq_in_set;
    end
  end

endmodule
