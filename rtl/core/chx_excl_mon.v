// Exclusive monitors, one line address and valid bit per agent.
//
// Stage D asks whether the requester's monitor holds the pass's line, and the decision of the
// same pass updates the monitors at the end of the cycle. An exclusive read sets its agent's
// monitor. A write or unique acquisition clears every other monitor that holds the line, and a
// passing exclusive store clears its own monitor as well.

`include "chx_defines.vh"

module chx_excl_mon #(
    parameter NUM_AGENTS = `CHX_NUM_AGENTS
) (
    input wire clk,
    input wire rst_n,

    // stage D question
    input  wire [`CHX_AGENT_W-1:0] look_agent,
    input  wire [ `CHX_LINE_W-1:0] look_line,
    output wire                    hold,

    // update from the decision
    input wire                    upd_valid,
    input wire [`CHX_AGENT_W-1:0] upd_agent,
    input wire [ `CHX_LINE_W-1:0] upd_line,
    input wire                    upd_set,
    input wire                    upd_clear,
    input wire                    upd_clear_own,

    // state for the checker
    output wire [            NUM_AGENTS-1:0] mon_valid,
    output wire [NUM_AGENTS*`CHX_LINE_W-1:0] mon_line
);

  localparam LINE_W = `CHX_LINE_W;

  reg [NUM_AGENTS-1:0] valid_reg;
  reg [NUM_AGENTS-1:0] valid_next;
  reg [NUM_AGENTS*LINE_W-1:0] line_reg;
  reg [NUM_AGENTS-1:0] hold_vec;
  integer a;

  // question
  always @(*) begin
    for (a = 0; a < NUM_AGENTS; a = a + 1) begin
      hold_vec[a] = valid_reg[a] && look_agent == a[`CHX_AGENT_W-1:0] &&
                line_reg[a*LINE_W+:LINE_W] == look_line;
    end
  end

  assign hold = |hold_vec;

  // update
  always @(*) begin
    for (a = 0; a < NUM_AGENTS; a = a + 1) begin
      valid_next[a] = valid_reg[a];
      if (upd_valid && upd_clear && valid_reg[a] &&
                line_reg[a*LINE_W+:LINE_W] == upd_line &&
                (upd_clear_own || upd_agent != a[`CHX_AGENT_W-1:0])) begin
        valid_next[a] = 1'b0;
      end
      if (upd_valid && upd_set && upd_agent == a[`CHX_AGENT_W-1:0]) begin
        valid_next[a] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {NUM_AGENTS{1'b0}};
    end else begin
      valid_reg <= valid_next;
    end
  end

  always @(posedge clk) begin
    for (a = 0; a < NUM_AGENTS; a = a + 1) begin
      if (upd_valid && upd_set && upd_agent == a[`CHX_AGENT_W-1:0]) begin
        line_reg[a*LINE_W+:LINE_W] <= upd_line;
      end
    end
  end

  assign mon_valid = valid_reg;
  assign mon_line  = line_reg;

endmodule
