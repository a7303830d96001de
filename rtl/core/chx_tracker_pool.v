// Tracker pool: allocation, release, replay choice and byte-mask clearing.
//
// New requests take the lowest free entry and evictions the highest, never the rebuild tracker.
// One finished entry is released per cycle, round-robin, and we hand its line, way and any
// queued read to its chain successor. The replay vector offers one waiting entry to stage I, and
// the byte masks of released entries are cleared one per cycle, an entry allocated again going
// first.

`include "chx_defines.vh"

module chx_tracker_pool #(
    parameter NUM_TRK = `CHX_NUM_TRK,
    parameter TRK_W   = 6,
    parameter SET_W   = `CHX_SET_W,
    parameter WAY_W   = 4,
    parameter RDQ_W   = `CHX_RDQ_W
) (
    input wire clk,
    input wire rst_n,

    // entry state
    input wire [           NUM_TRK-1:0] free,
    input wire [           NUM_TRK-1:0] done,
    input wire [           NUM_TRK-1:0] replay,
    input wire [           NUM_TRK-1:0] clear,
    input wire [           NUM_TRK-1:0] link,
    input wire [     NUM_TRK*TRK_W-1:0] next,
    input wire [           NUM_TRK-1:0] way_valid,
    input wire [     NUM_TRK*SET_W-1:0] set,
    input wire [     NUM_TRK*WAY_W-1:0] way,
    input wire [           NUM_TRK-1:0] moved,
    input wire [     NUM_TRK*RDQ_W-1:0] moved_idx,
    input wire [NUM_TRK*`CHX_REQ_W-1:0] req,

    // allocation
    input  wire             iss_alloc,
    input  wire             ev_alloc,
    input  wire             reb_alloc,
    output wire [  TRK_W:0] trk_free_count,
    output wire [TRK_W-1:0] trk_alloc_idx,
    output wire             ev_avail,
    output wire [TRK_W-1:0] ev_idx,

    // release and hand-over
    output wire               rel_fire,
    output wire [NUM_TRK-1:0] rel_grant,
    output wire [  TRK_W-1:0] rel_idx,
    output reg                rel_link,
    output reg  [  TRK_W-1:0] rel_successor,
    output reg                rel_way_valid,
    output reg  [  SET_W-1:0] rel_set,
    output reg  [  WAY_W-1:0] rel_way,
    output reg                rel_moved,
    output reg  [  RDQ_W-1:0] rel_moved_idx,
    output reg                rel_valid,
    output reg  [  TRK_W-1:0] rel_trk,

    // replay vector
    input  wire                  rpl_take,
    output wire                  rpl_valid,
    output wire [     TRK_W-1:0] rpl_trk,
    output reg  [`CHX_REQ_W-1:0] rpl_req,
    output wire [   NUM_TRK-1:0] replay_grant,

    // slot clearing
    output wire [NUM_TRK-1:0] clear_grant,
    output reg                slot_clr_valid,
    output reg  [  TRK_W-1:0] slot_clr_trk
);

  localparam REQ_W = `CHX_REQ_W;
  localparam integer REBUILD = NUM_TRK - 1;
  localparam [NUM_TRK-1:0] ONE_TRK = {{(NUM_TRK - 1) {1'b0}}, 1'b1};
  localparam [NUM_TRK-1:0] REBUILD_BIT = ONE_TRK << REBUILD;

  integer i;

  // The pickers' one-hot outputs are not needed where only the index is used.
  // verilator lint_off UNUSEDSIGNAL
  wire alloc_any;
  wire [NUM_TRK-1:0] alloc_onehot;
  wire evict_any;
  wire [NUM_TRK-1:0] evict_onehot;
  // verilator lint_on UNUSEDSIGNAL

  // pool pickers
  chx_tracker_first #(
      .N      (NUM_TRK),
      .W      (TRK_W),
      .HIGHEST(0)
  ) u_alloc_pick (
      .vec   (free & ~REBUILD_BIT),
      .any   (alloc_any),
      .onehot(alloc_onehot),
      .idx   (trk_alloc_idx)
  );

  chx_tracker_first #(
      .N      (NUM_TRK),
      .W      (TRK_W),
      .HIGHEST(1)
  ) u_evict_pick (
      .vec   (free & ~REBUILD_BIT),
      .any   (evict_any),
      .onehot(evict_onehot),
      .idx   (ev_idx)
  );

  // free count
  reg [TRK_W:0] free_count_reg;
  reg [TRK_W:0] free_count_next;

  // The new-request allocation is known last in the cycle, so it is applied last and only selects
  // between two counts that the other allocations and the release have already moved.
  always @(*) begin
    free_count_next = free_count_reg;
    if (ev_alloc) free_count_next = free_count_next - 1'b1;
    if (reb_alloc) free_count_next = free_count_next - 1'b1;
    if (rel_fire) free_count_next = free_count_next + 1'b1;
    if (iss_alloc) free_count_next = free_count_next - 1'b1;
  end

  // The rebuild tracker counts as free even while it runs, because no other class may take it.
  assign trk_free_count = free_count_reg + {{TRK_W{1'b0}}, !free[REBUILD]};
  assign ev_avail = trk_free_count > `CHX_RSV_SCRUB && ev_idx != trk_alloc_idx;

  // release choice
  // A finished rebuild goes ahead of the round-robin, so its release event comes a fixed two
  // cycles after the pass that emptied the set, which is how the testbench places the end.
  wire rebuild_done = done[REBUILD];
  wire arb_fire;
  wire [NUM_TRK-1:0] arb_grant;
  wire [TRK_W-1:0] arb_idx;

  chx_tracker_arb #(
      .N(NUM_TRK),
      .W(TRK_W)
  ) u_rel_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (done & ~REBUILD_BIT),
      .advance    (!rebuild_done),
      .grant_valid(arb_fire),
      .grant      (arb_grant),
      .grant_idx  (arb_idx)
  );

  assign rel_fire  = rebuild_done || arb_fire;
  assign rel_grant = rebuild_done ? REBUILD_BIT : arb_grant;
  assign rel_idx   = rebuild_done ? REBUILD[TRK_W-1:0] : arb_idx;

  // The successor inherits the released head's way, because it may have joined the chain before
  // the head allocated the line and so recorded none of its own. It also learns of the head's
  // queued read, on which it waits instead of replaying.
  always @(*) begin
    rel_link = 1'b0;
    rel_successor = {TRK_W{1'b0}};
    rel_way_valid = 1'b0;
    rel_set = {SET_W{1'b0}};
    rel_way = {WAY_W{1'b0}};
    rel_moved = 1'b0;
    rel_moved_idx = {RDQ_W{1'b0}};
    for (i = 0; i < NUM_TRK; i = i + 1) begin
      rel_link = rel_link | (link[i] & rel_grant[i]);
      rel_successor = rel_successor | (next[i*TRK_W+:TRK_W] & {TRK_W{rel_grant[i]}});
      rel_way_valid = rel_way_valid | (way_valid[i] & rel_grant[i]);
      rel_set = rel_set | (set[i*SET_W+:SET_W] & {SET_W{rel_grant[i]}});
      rel_way = rel_way | (way[i*WAY_W+:WAY_W] & {WAY_W{rel_grant[i]}});
      rel_moved = rel_moved | (moved[i] & rel_grant[i]);
      rel_moved_idx = rel_moved_idx | (moved_idx[i*RDQ_W+:RDQ_W] & {RDQ_W{rel_grant[i]}});
    end
  end

  // replay vector
  chx_tracker_arb #(
      .N(NUM_TRK),
      .W(TRK_W)
  ) u_replay_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (replay),
      .advance    (rpl_take),
      .grant_valid(rpl_valid),
      .grant      (replay_grant),
      .grant_idx  (rpl_trk)
  );

  always @(*) begin
    rpl_req = {REQ_W{1'b0}};
    for (i = 0; i < NUM_TRK; i = i + 1) begin
      rpl_req = rpl_req | (req[i*REQ_W+:REQ_W] & {REQ_W{replay_grant[i]}});
    end
  end

  // Slots are cleared after release and after reset, one per cycle, so both allocations of one
  // cycle find clean slots. An entry allocated while its clear is still queued goes first.
  wire clear_any;
  wire [TRK_W-1:0] clear_idx;
  wire clear_urgent_any;
  wire [NUM_TRK-1:0] clear_urgent_onehot;
  wire [TRK_W-1:0] clear_urgent_idx;
  wire [NUM_TRK-1:0] clear_plain_onehot;
  wire [TRK_W-1:0] clear_plain_idx;

  chx_tracker_first #(
      .N      (NUM_TRK),
      .W      (TRK_W),
      .HIGHEST(0)
  ) u_clear_urgent (
      .vec   (clear & ~free),
      .any   (clear_urgent_any),
      .onehot(clear_urgent_onehot),
      .idx   (clear_urgent_idx)
  );

  chx_tracker_first #(
      .N      (NUM_TRK),
      .W      (TRK_W),
      .HIGHEST(0)
  ) u_clear_any (
      .vec   (clear),
      .any   (clear_any),
      .onehot(clear_plain_onehot),
      .idx   (clear_plain_idx)
  );

  assign clear_grant = clear_urgent_any ? clear_urgent_onehot : clear_plain_onehot;
  assign clear_idx   = clear_urgent_any ? clear_urgent_idx : clear_plain_idx;

  // registers
  always @(posedge clk) begin
    if (!rst_n) begin
      free_count_reg <= NUM_TRK[TRK_W:0];
      rel_valid      <= 1'b0;
      slot_clr_valid <= 1'b0;
    end else begin
      free_count_reg <= free_count_next;
      rel_valid      <= rel_fire;
      slot_clr_valid <= clear_any;
    end
  end

  always @(posedge clk) begin
    if (rel_fire) rel_trk <= rel_idx;
    if (clear_any) slot_clr_trk <= clear_idx;
  end

endmodule
