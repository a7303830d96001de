// Read queue of the AXI manager.
//
// Every read takes an entry when its AR is sent, and its tracker is released soon after, so the
// entry carries the read to its end: it names CompData (home ID NUM_TRK plus the entry), holds the
// line and its way against stage D and the victim choice, and takes the requester's CompAck. An
// entry ends once its CompData has left and its CompAck, if one is due, has arrived. One entry
// ends per cycle.

`include "chx_defines.vh"

module chx_axi_rdq #(
    parameter DEPTH    = `CHX_RDQ_DEPTH,
    parameter IDX_W    = `CHX_RDQ_W,
    parameter NUM_TRK  = `CHX_NUM_TRK,
    parameter SET_W    = `CHX_SET_W,
    parameter NUM_WAYS = `CHX_NUM_WAYS,
    parameter WAY_W    = 4
) (
    input wire clk,
    input wire rst_n,

    // allocation at the move
    input  wire                 alloc_valid,
    input  wire [`CHX_MV_W-1:0] alloc_rec,
    output wire [    IDX_W-1:0] free_idx,
    output wire [      IDX_W:0] free_count,

    // stage D lookup
    input  wire [`CHX_LINE_W-1:0] d_look_line,
    input  wire [      SET_W-1:0] d_look_set,
    output wire                   look_hit,
    output wire [      IDX_W-1:0] look_idx,
    output reg  [   NUM_WAYS-1:0] look_ways,

    // set under rebuild
    input  wire [SET_W-1:0] reb_set,
    output wire             reb_busy,

    // CompData fields and progress
    input  wire [       IDX_W-1:0] info_idx,
    output reg  [ `CHX_LINE_W-1:0] info_line,
    output reg  [`CHX_AGENT_W-1:0] info_agent,
    output reg  [`CHX_TXNID_W-1:0] info_txnid,
    output reg  [   `CHX_ST_W-1:0] info_state,
    input  wire                    cdat_valid,
    input  wire [       IDX_W-1:0] cdat_idx,

    // responses, one cycle after the port, with their senders
    input  wire [                1:0] rsp_valid,
    input  wire [ 2*`CHX_TXNID_W-1:0] rsp_hid,
    input  wire [2*`CHX_RSP_OP_W-1:0] rsp_op,
    input  wire [ 2*`CHX_AGENT_W-1:0] rsp_agent,
    output wire [                1:0] rsp_taken,
    output wire [                1:0] rsp_misfit,

    // entry end
    output wire             end_valid,
    output wire [IDX_W-1:0] end_idx,
    output reg              rel_valid,
    output reg  [IDX_W-1:0] rel_idx,
    output reg  [  IDX_W:0] count
);

  localparam LINE_W = `CHX_LINE_W;
  localparam SET_LSB = `CHX_LINE_W - `CHX_TAG_W - `CHX_SET_W;
  localparam [DEPTH-1:0] ONE = {{(DEPTH - 1) {1'b0}}, 1'b1};
  localparam [NUM_WAYS-1:0] ONE_WAY = {{(NUM_WAYS - 1) {1'b0}}, 1'b1};
  localparam integer FIRST_ID = NUM_TRK;
  localparam integer LAST_ID = NUM_TRK + DEPTH - 1;
  localparam [IDX_W:0] DEPTH_COUNT = DEPTH;

  integer i;

  // entry state
  reg [DEPTH-1:0] valid_reg;
  reg [DEPTH-1:0] sent_reg;
  reg [DEPTH-1:0] ack_reg;
  reg [DEPTH-1:0] way_valid_reg;

  // entry fields, written at allocation
  reg [LINE_W-1:0] line_reg[0:DEPTH-1];
  reg [WAY_W-1:0] way_reg[0:DEPTH-1];
  reg [`CHX_AGENT_W-1:0] agent_reg[0:DEPTH-1];
  reg [`CHX_TXNID_W-1:0] txnid_reg[0:DEPTH-1];
  reg [`CHX_ST_W-1:0] state_reg[0:DEPTH-1];

  // lowest free entry and lowest finished entry
  wire [DEPTH-1:0] done = valid_reg & sent_reg & ~ack_reg;
  wire end_any = |done;
  reg [IDX_W-1:0] free_pick;
  reg [IDX_W-1:0] end_pick;

  always @* begin
    free_pick = {IDX_W{1'b0}};
    end_pick  = {IDX_W{1'b0}};
    for (i = DEPTH - 1; i >= 0; i = i - 1) begin
      if (!valid_reg[i]) free_pick = i[IDX_W-1:0];
      if (done[i]) end_pick = i[IDX_W-1:0];
    end
  end

  assign free_idx   = free_pick;
  assign end_idx    = end_pick;
  assign end_valid  = end_any;
  assign free_count = DEPTH_COUNT - count;

  // CompAck matching. An entry takes one response from its requester while the CompAck is due,
  // even one that comes before its CompData has left, so an early CompAck cannot hold the line
  // forever. A second response to it matches nothing.
  reg [1:0] lane_hit;
  // The offset's high bits are zero whenever the lane hits.
  // verilator lint_off UNUSEDSIGNAL
  reg [`CHX_TXNID_W-1:0] lane_offset;
  // verilator lint_on UNUSEDSIGNAL
  reg [IDX_W-1:0] lane_idx;
  reg [1:0] lane_take;
  reg [DEPTH-1:0] ack_done;

  always @* begin
    ack_done = {DEPTH{1'b0}};
    for (i = 0; i < 2; i = i + 1) begin
      lane_hit[i] = rsp_valid[i] &&
          rsp_hid[i*`CHX_TXNID_W+:`CHX_TXNID_W] >= FIRST_ID[`CHX_TXNID_W-1:0] &&
          rsp_hid[i*`CHX_TXNID_W+:`CHX_TXNID_W] <= LAST_ID[`CHX_TXNID_W-1:0];
      lane_offset = rsp_hid[i*`CHX_TXNID_W+:`CHX_TXNID_W] - FIRST_ID[`CHX_TXNID_W-1:0];
      lane_idx = lane_offset[IDX_W-1:0];
      lane_take[i] = lane_hit[i] && valid_reg[lane_idx] && ack_reg[lane_idx] &&
          !ack_done[lane_idx] &&
          agent_reg[lane_idx] == rsp_agent[i*`CHX_AGENT_W+:`CHX_AGENT_W];
      if (lane_take[i]) ack_done = ack_done | (ONE << lane_idx);
    end
  end

  assign rsp_taken  = lane_take;
  assign rsp_misfit = {lane_take[1] && rsp_op[`CHX_RSP_OP_W+:`CHX_RSP_OP_W] != `CHX_RSP_COMP_ACK,
                       lane_take[0] && rsp_op[0+:`CHX_RSP_OP_W] != `CHX_RSP_COMP_ACK};

  // control state
  wire [DEPTH-1:0] alloc_sel = alloc_valid ? ONE << free_idx : {DEPTH{1'b0}};
  wire [DEPTH-1:0] cdat_sel = cdat_valid ? ONE << cdat_idx : {DEPTH{1'b0}};
  wire [DEPTH-1:0] end_sel = end_any ? ONE << end_pick : {DEPTH{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg     <= {DEPTH{1'b0}};
      sent_reg      <= {DEPTH{1'b0}};
      ack_reg       <= {DEPTH{1'b0}};
      way_valid_reg <= {DEPTH{1'b0}};
      count         <= {(IDX_W + 1) {1'b0}};
      rel_valid     <= 1'b0;
      rel_idx       <= {IDX_W{1'b0}};
    end else begin
      valid_reg <= (valid_reg & ~end_sel) | alloc_sel;
      sent_reg  <= (sent_reg & ~end_sel & ~alloc_sel) | cdat_sel;
      ack_reg   <= (ack_reg & ~ack_done & ~alloc_sel) |
          (alloc_sel & {DEPTH{alloc_rec[`CHX_MV_ACK]}});
      if (alloc_valid) way_valid_reg[free_idx] <= alloc_rec[`CHX_MV_WAY_VALID];
      count <= count + {{IDX_W{1'b0}}, alloc_valid} - {{IDX_W{1'b0}}, end_any};
      rel_valid <= end_any;
      if (end_any) rel_idx <= end_idx;
    end
  end

  always @(posedge clk) begin
    if (alloc_valid) begin
      line_reg[free_idx]  <= alloc_rec[`CHX_MV_LINE];
      way_reg[free_idx]   <= alloc_rec[`CHX_MV_WAY];
      agent_reg[free_idx] <= alloc_rec[`CHX_MV_AGENT];
      txnid_reg[free_idx] <= alloc_rec[`CHX_MV_TXNID];
      state_reg[free_idx] <= alloc_rec[`CHX_MV_STATE];
    end
  end

  // stage D lookup
  reg [DEPTH-1:0] line_match;
  reg [DEPTH-1:0] set_match;
  reg [IDX_W-1:0] match_idx;

  always @* begin
    match_idx = {IDX_W{1'b0}};
    look_ways = {NUM_WAYS{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      line_match[i] = valid_reg[i] && line_reg[i] == d_look_line;
      set_match[i]  = valid_reg[i] && line_reg[i][SET_LSB+:SET_W] == reb_set;
      if (line_match[i]) match_idx = i[IDX_W-1:0];
      if (valid_reg[i] && way_valid_reg[i] && line_reg[i][SET_LSB+:SET_W] == d_look_set) begin
        look_ways = look_ways | (ONE_WAY << way_reg[i]);
      end
    end
  end

  // Stage D never lets a second read of a line start while one is queued, so at most one entry
  // matches.
  assign look_hit = |line_match;
  assign look_idx = match_idx;
  assign reb_busy = |set_match;

  // CompData fields
  always @* begin
    info_line  = line_reg[info_idx];
    info_agent = agent_reg[info_idx];
    info_txnid = txnid_reg[info_idx];
    info_state = state_reg[info_idx];
  end

endmodule
