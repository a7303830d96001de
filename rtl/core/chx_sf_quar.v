// Set quarantine table of one core.
//
// Stage D enters the set of every pass that found an uncorrectable entry or a row-address
// mismatch, and stage M of later passes looks its own set up here. A set entered at the end of
// cycle t is seen by the pass in M in cycle t+1, which is the pass issued two cycles behind the
// inserting one, so no bypass is needed. We start the rebuild of the lowest waiting entry whenever
// the rebuild tracker is idle, and the entry leaves the table when that tracker is released.

`include "chx_defines.vh"

module chx_sf_quar #(
    parameter SET_W = `CHX_SET_W,
    parameter DEPTH = `CHX_QUAR_DEPTH
) (
    input wire clk,
    input wire rst_n,

    // stage M lookup
    input  wire [SET_W-1:0] look_set,
    output wire             look_hit,

    // stage D insert
    input wire             ins_valid,
    input wire [SET_W-1:0] ins_set,

    // rebuild
    input  wire             reb_idle,
    input  wire             reb_end,
    output wire             reb_start,
    output wire [SET_W-1:0] reb_start_set,
    output wire             reb_active,
    output wire [SET_W-1:0] reb_set,

    // table state and events
    output wire [      DEPTH-1:0] quar_valid,
    output wire [DEPTH*SET_W-1:0] quar_set,
    output wire [      DEPTH-1:0] quar_rebuild,
    output wire                   ev_quar_overflow
);

  reg     [DEPTH-1:0] valid_reg;
  reg     [DEPTH-1:0] rebuild_reg;
  reg     [SET_W-1:0] set_reg      [0:DEPTH-1];
  reg                 overflow_reg;

  // lookup
  reg     [DEPTH-1:0] match;
  reg     [SET_W-1:0] active_set;
  reg     [SET_W-1:0] waiting_set;
  integer             entry;

  // A set whose rebuild ends in this cycle must not reach stage D as quarantined in the next one,
  // because the passes deciding there already count as after the rebuild.
  always @(*) begin
    active_set = {SET_W{1'b0}};
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      match[entry] = valid_reg[entry] & (set_reg[entry] == look_set)
                   & ~(reb_end & rebuild_reg[entry]);
      if (rebuild_reg[entry]) active_set = active_set | set_reg[entry];
    end
  end

  assign look_hit = |match;

  // lowest free entry, counting the one whose rebuild ends now
  wire [DEPTH-1:0] ended = {DEPTH{reb_end}} & rebuild_reg;
  wire [DEPTH-1:0] free = ~valid_reg | ended;
  wire [DEPTH-1:0] free_first = free & (~free + 1'b1);
  wire             full = ~|free;

  // lowest entry waiting for its rebuild
  wire [DEPTH-1:0] waiting = valid_reg & ~rebuild_reg;
  wire [DEPTH-1:0] waiting_first = waiting & (~waiting + 1'b1);
  wire             active = |rebuild_reg;
  wire             start = reb_idle & ~active & (|waiting);

  always @(*) begin
    waiting_set = {SET_W{1'b0}};
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (waiting_first[entry]) waiting_set = waiting_set | set_reg[entry];
    end
  end

  // table update
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg    <= {DEPTH{1'b0}};
      rebuild_reg  <= {DEPTH{1'b0}};
      overflow_reg <= 1'b0;
    end else begin
      valid_reg    <= (valid_reg & ~ended) | ({DEPTH{ins_valid}} & free_first);
      rebuild_reg  <= (rebuild_reg & ~ended) | ({DEPTH{start}} & waiting_first);
      overflow_reg <= ins_valid & full;
    end
  end

  always @(posedge clk) begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (ins_valid && free_first[entry]) set_reg[entry] <= ins_set;
    end
  end

  // outputs
  genvar slot;
  generate
    for (slot = 0; slot < DEPTH; slot = slot + 1) begin : g_out
      assign quar_set[slot*SET_W+:SET_W] = set_reg[slot];
    end
  endgenerate

  assign reb_start        = start;
  assign reb_start_set    = waiting_set;
  assign reb_active       = active;
  assign reb_set          = active_set;
  assign quar_rebuild     = rebuild_reg;
  assign quar_valid       = valid_reg;
  assign ev_quar_overflow = overflow_reg;

endmodule
