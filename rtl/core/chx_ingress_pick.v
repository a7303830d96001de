// Issue choice of stage I: one request among the agents' candidates, round-robin by agent.
//
// The urgent entry takes the slot, ahead of a replay, in every cycle in which it can issue, and the
// round-robin pointer stays where it was. A replay that the urgent entry holds back waits too.

`include "chx_defines.vh"

module chx_ingress_pick #(
    parameter SET_W     = `CHX_SET_W,
    parameter REQ_DEPTH = `CHX_REQ_DEPTH,
    parameter SOURCES   = 1 << `CHX_AGENT_W
) (
    input wire clk,
    input wire rst_n,

    // candidates ready to issue once admitted, how each is admitted, and the late admission
    // rooms {Comp FAULT, copy-back, general}
    input wire [REQ_DEPTH-1:0] issue_ready,
    input wire [REQ_DEPTH-1:0] admit_now,
    input wire [REQ_DEPTH-1:0] admit_general,
    input wire [REQ_DEPTH-1:0] admit_copyback,
    input wire [REQ_DEPTH-1:0] admit_error,
    input wire [          2:0] room_ok,

    // what their first snoop or read needs
    input wire [             REQ_DEPTH-1:0] needs_snoop,
    input wire [             REQ_DEPTH-1:0] needs_read,
    input wire [REQ_DEPTH*`CHX_AGENT_W-1:0] entry_agent,
    input wire [       REQ_DEPTH*SET_W-1:0] entry_set,
    input wire [             REQ_DEPTH-1:0] entry_promise,
    input wire [             REQ_DEPTH-1:0] entry_copyback,
    input wire [             REQ_DEPTH-1:0] urgent_entry,
    input wire                              urgent_ready,
    input wire                              urgent_snoop,
    input wire                              urgent_read,
    input wire                              urgent_resend,
    input wire                              urgent_copyback,
    input wire [                 SET_W-1:0] urgent_set,
    input wire [          `CHX_AGENT_W-1:0] urgent_agent,

    // bit column of row: entry column is above entry row and from the same agent
    input wire [REQ_DEPTH*REQ_DEPTH-1:0] same_agent_higher,

    // replay ready for each value of the rooms, and the rooms of this cycle
    input wire [3:0] variant_replay,
    input wire       replay_hold,
    input wire       snoop_ok,
    input wire       read_ok,

    output wire                 replay_go,
    output wire                 pick_any,
    output wire [REQ_DEPTH-1:0] pick_select,
    output wire [REQ_DEPTH-1:0] pick_choice,
    output wire [  SOURCES-1:0] pick_onehot,
    output wire                 pick_promise,
    output wire                 pick_copyback,
    output wire                 pick_snoop,
    output wire                 pick_read,
    output wire [    SET_W-1:0] pick_set
);

  integer scan;
  reg [`CHX_AGENT_W-1:0] rr_reg;
  reg [`CHX_AGENT_W-1:0] pick_agent;

  wire [SOURCES-1:0] urgent_onehot = {{(SOURCES - 1) {1'b0}}, 1'b1} << urgent_agent;

  // Issue pick, round-robin between agents: the lowest agent at or above rr_reg, else the
  // lowest one. It feeds the tag-RAM address in the same cycle, so it is built as a masked
  // find-first and a one-hot entry select rather than a rotating scan and an index mux. The
  // snoop and read rooms include credits returned in this cycle and arrive late, so we make the
  // pick for each of their four values and select one at the end. The admission rooms follow
  // the tracker's free count and arrive late too, so they gate the agents after the entries of
  // each kind have been gathered. The urgent entry is not in the pick and overrides it.
  wire [3:0] variant_urgent;
  wire [3:0] variant_any;
  wire [REQ_DEPTH*4-1:0] variant_select;
  wire [SOURCES*4-1:0] variant_onehot;
  wire [SET_W*4-1:0] variant_set;
  wire [3:0] variant_promise;
  wire [3:0] variant_copyback;
  wire [3:0] variant_snoop;
  wire [3:0] variant_read;

  wire [REQ_DEPTH-1:0] admit_late = admit_now | admit_general & {REQ_DEPTH{room_ok[0]}}
                                  | admit_copyback & {REQ_DEPTH{room_ok[1]}}
                                  | admit_error & {REQ_DEPTH{room_ok[2]}};

  genvar variant;
  generate
    for (variant = 0; variant < 4; variant = variant + 1) begin : g_variant
      wire                       snoop_case = variant[0];
      wire                       read_case = variant[1];
      reg     [   REQ_DEPTH-1:0] ready;
      reg     [   REQ_DEPTH-1:0] issue;
      reg     [     SOURCES-1:0] agents_now;
      reg     [     SOURCES-1:0] agents_general;
      reg     [     SOURCES-1:0] agents_copyback;
      reg     [     SOURCES-1:0] agents_error;
      reg     [     SOURCES-1:0] onehot;
      reg     [     SOURCES-1:0] lower;
      reg     [     SOURCES-1:0] lower_upper;
      reg     [     SOURCES-1:0] first_all;
      reg     [     SOURCES-1:0] first_upper;
      reg     [   REQ_DEPTH-1:0] match;
      reg     [   REQ_DEPTH-1:0] select;
      reg     [   REQ_DEPTH-1:0] higher;
      reg     [       SET_W-1:0] set;
      reg     [`CHX_AGENT_W-1:0] agent;
      integer                    index;

      always @* begin
        agents_now      = {SOURCES{1'b0}};
        agents_general  = {SOURCES{1'b0}};
        agents_copyback = {SOURCES{1'b0}};
        agents_error    = {SOURCES{1'b0}};
        for (index = 0; index < REQ_DEPTH; index = index + 1) begin
          agent = entry_agent[index*`CHX_AGENT_W+:`CHX_AGENT_W];
          ready[index] = issue_ready[index] & (~needs_snoop[index] | snoop_case)
                       & (~needs_read[index] | read_case);
          if (ready[index] && admit_now[index]) agents_now[agent] = 1'b1;
          if (ready[index] && admit_general[index]) agents_general[agent] = 1'b1;
          if (ready[index] && admit_copyback[index]) agents_copyback[agent] = 1'b1;
          if (ready[index] && admit_error[index]) agents_error[agent] = 1'b1;
          issue[index] = ready[index] & admit_late[index];
        end
      end

      wire [SOURCES-1:0] agents = agents_now | agents_general & {SOURCES{room_ok[0]}}
                                | agents_copyback & {SOURCES{room_ok[1]}}
                                | agents_error & {SOURCES{room_ok[2]}};
      // both find-firsts at once, and the pointer's half chosen after them
      wire [SOURCES-1:0] upper = agents & ({SOURCES{1'b1}} << rr_reg);

      always @* begin
        lower = {SOURCES{1'b0}};
        lower_upper = {SOURCES{1'b0}};
        for (index = 0; index < SOURCES; index = index + 1) begin
          first_all[index] = agents[index] & ~|lower;
          lower[index] = agents[index];
          first_upper[index] = upper[index] & ~|lower_upper;
          lower_upper[index] = upper[index];
        end
        onehot = (|upper) ? first_upper : first_all;
      end

      // The picked agent's candidate, the highest entry if it has more than one. Each entry
      // knows beside the agent pick whether it is the highest of its agent, so the pick only
      // selects among those.
      always @* begin
        set = {SET_W{1'b0}};
        for (index = 0; index < REQ_DEPTH; index = index + 1) begin
          higher[index] = |(issue & same_agent_higher[index*REQ_DEPTH+:REQ_DEPTH]);
          match[index] = issue[index] & ~higher[index];
          select[index] = match[index] & onehot[entry_agent[index*`CHX_AGENT_W+:`CHX_AGENT_W]];
          set = set | ({SET_W{select[index]}} & entry_set[index*SET_W+:SET_W]);
        end
      end

      // the urgent entry instead, whenever it can issue
      wire urgent_go = urgent_ready & (~urgent_snoop | snoop_case) & (~urgent_read | read_case);
      wire [REQ_DEPTH-1:0] chosen = urgent_go ? urgent_entry : select;

      assign variant_urgent[variant] = urgent_go;
      assign variant_any[variant] = urgent_go | (|agents);
      assign variant_select[variant*REQ_DEPTH+:REQ_DEPTH] = chosen;
      assign variant_onehot[variant*SOURCES+:SOURCES] = urgent_go ? urgent_onehot : onehot;
      assign variant_set[variant*SET_W+:SET_W] = urgent_go ? urgent_set : set;
      assign variant_promise[variant] = urgent_go ? urgent_resend : |(select & entry_promise);
      assign variant_copyback[variant] = urgent_go ? urgent_copyback : |(select & entry_copyback);
      assign variant_snoop[variant] = urgent_go ? urgent_snoop : |(select & needs_snoop);
      assign variant_read[variant] = urgent_go ? urgent_read : |(select & needs_read);
    end
  endgenerate

  // A replay goes first, unless the urgent entry can issue or holds it back. It arrives late from
  // the tracker, so it only blocks the pick at the end.
  wire [1:0] room_case = {read_ok, snoop_ok};
  wire urgent_pick = variant_urgent[room_case];
  assign replay_go = variant_replay[room_case] & ~replay_hold & ~urgent_pick;
  assign pick_any = variant_any[room_case] & ~replay_go;
  assign pick_choice = variant_select[room_case*REQ_DEPTH+:REQ_DEPTH];
  assign pick_select = pick_choice & {REQ_DEPTH{~replay_go}};
  assign pick_onehot = variant_onehot[room_case*SOURCES+:SOURCES];
  assign pick_set = variant_set[room_case*SET_W+:SET_W];
  assign pick_promise = variant_promise[room_case];
  assign pick_copyback = variant_copyback[room_case];
  assign pick_snoop = variant_snoop[room_case];
  assign pick_read = variant_read[room_case];

  always @* begin
    pick_agent = {`CHX_AGENT_W{1'b0}};
    for (scan = 0; scan < SOURCES; scan = scan + 1) begin
      if (pick_onehot[scan]) pick_agent = scan[`CHX_AGENT_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rr_reg <= {`CHX_AGENT_W{1'b0}};
    end else if (pick_any && !urgent_pick) begin
      rr_reg <= pick_agent + 1'b1;
    end
  end

endmodule
