// Set quarantine table of one core.
//
// Stage D enters the set of every pass that found an uncorrectable entry or a row-address
// mismatch, and stage M of later passes looks its own set up here. A set entered at the end of
// cycle t is seen by the pass in M in cycle t+1, which is the pass issued two cycles behind the
// inserting one, so no bypass is needed. Sets leave the table only at reset.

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

    // table state and events
    output wire [      DEPTH-1:0] quar_valid,
    output wire [DEPTH*SET_W-1:0] quar_set,
    output wire [      DEPTH-1:0] quar_rebuild,
    output wire                   ev_quar_overflow
);

  reg     [DEPTH-1:0] valid_reg;
  reg     [SET_W-1:0] set_reg     [0:DEPTH-1];
  reg                 overflow_reg;

  // lookup
  reg     [DEPTH-1:0] match;
  integer             entry;

  always @* begin
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      match[entry] = valid_reg[entry] & (set_reg[entry] == look_set);
    end
  end

  assign look_hit = |match;

  // lowest free entry
  wire [DEPTH-1:0] free = ~valid_reg;
  wire [DEPTH-1:0] free_first = free & (~free + 1'b1);
  wire             full = ~|free;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg    <= {DEPTH{1'b0}};
      overflow_reg <= 1'b0;
    end else begin
      valid_reg    <= valid_reg | ({DEPTH{ins_valid}} & free_first);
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

  // The rebuild is not built yet, so no entry is ever marked as rebuilding.
  assign quar_rebuild     = {DEPTH{1'b0}};
  assign quar_valid       = valid_reg;
  assign ev_quar_overflow = overflow_reg;

endmodule
