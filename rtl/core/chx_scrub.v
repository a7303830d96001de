// Scrubber timer and set counter of one core.
//
// While scrubbing is enabled we ask stage I for a scrub pass of the next set once the configured
// number of cycles has passed since the previous scrub pass, walking every set in order. Stage I
// takes the request only in a cycle where nothing else issues, so a scrub never delays a request.
// Taken passes are at least two cycles apart, because the request drops for a cycle after each.
// Once every answer of a rebuild is in, the next scrub pass goes to the rebuilt set instead, to
// write it all-invalid, whether or not scrubbing is enabled, and the walk resumes after it.

`include "chx_defines.vh"

module chx_scrub #(
    parameter NUM_SETS   = `CHX_NUM_SETS,
    parameter SET_W      = `CHX_SET_W,
    parameter INTERVAL_W = 16
) (
    input wire clk,
    input wire rst_n,

    // configuration
    input wire                  cfg_scrub_en,
    input wire [INTERVAL_W-1:0] cfg_scrub_interval,

    // rebuild end
    input wire             reb_ready,
    input wire [SET_W-1:0] reb_set,

    // stage I
    output wire             scrub_req,
    output wire [SET_W-1:0] scrub_set,
    input  wire             scrub_take
);

  localparam [INTERVAL_W-1:0] ELAPSED_MAX = {INTERVAL_W{1'b1}};
  localparam [SET_W-1:0] LAST_SET = NUM_SETS[SET_W-1:0] - 1'b1;

  reg  [INTERVAL_W-1:0] elapsed_reg;
  reg  [INTERVAL_W-1:0] elapsed_next;
  reg  [     SET_W-1:0] set_reg;
  reg                   req_reg;
  reg                   clear_req_reg;
  reg                   clear_sent_reg;

  wire                  walk_take = scrub_take & ~clear_req_reg;
  wire                  walk_due;
  wire                  clear_want = reb_ready & ~clear_sent_reg & ~(scrub_take & clear_req_reg);

  // cycles since the previous walk pass, saturating
  always @* begin
    if (walk_take) elapsed_next = {{(INTERVAL_W - 1) {1'b0}}, 1'b1};
    else if (elapsed_reg == ELAPSED_MAX) elapsed_next = elapsed_reg;
    else elapsed_next = elapsed_reg + 1'b1;
  end

  assign walk_due = cfg_scrub_en & (elapsed_next >= cfg_scrub_interval);

  always @(posedge clk) begin
    if (!rst_n) begin
      elapsed_reg    <= {INTERVAL_W{1'b0}};
      set_reg        <= {SET_W{1'b0}};
      req_reg        <= 1'b0;
      clear_req_reg  <= 1'b0;
      clear_sent_reg <= 1'b0;
    end else begin
      elapsed_reg    <= elapsed_next;
      req_reg        <= ~scrub_take & (clear_want | walk_due);
      clear_req_reg  <= ~scrub_take & clear_want;
      clear_sent_reg <= reb_ready & (clear_sent_reg | (scrub_take & clear_req_reg));
      if (walk_take) set_reg <= (set_reg == LAST_SET) ? {SET_W{1'b0}} : set_reg + 1'b1;
    end
  end

  assign scrub_req = req_reg;
  assign scrub_set = clear_req_reg ? reb_set : set_reg;

endmodule
