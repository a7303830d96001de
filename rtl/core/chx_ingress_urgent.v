// Wait counts and the urgent request of stage I.
//
// Each buffer entry counts the cycles in which it could have issued but for its bank, its set or
// the pick. Once one has counted DUE such cycles it can be chosen as the urgent request, one at a
// time and in turn from a rotating entry pointer, and only while a tracker is spare for it. The
// urgent request holds a tracker of its own until it issues, keeps other passes off the last
// snoop credit or read reservation it needs, and, once its reservation can be made, off its bank.

`include "chx_defines.vh"

module chx_ingress_urgent #(
    parameter SET_W     = `CHX_SET_W,
    parameter REQ_DEPTH = `CHX_REQ_DEPTH,
    parameter DUE       = 32
) (
    input wire clk,
    input wire rst_n,

    // candidates and what they need
    input wire [             REQ_DEPTH-1:0] candidate,
    input wire [       REQ_DEPTH*SET_W-1:0] entry_set,
    input wire [REQ_DEPTH*`CHX_AGENT_W-1:0] entry_agent,
    input wire [             REQ_DEPTH-1:0] needs_snoop,
    input wire [             REQ_DEPTH-1:0] needs_read,
    input wire [             REQ_DEPTH-1:0] entry_promise,
    input wire [             REQ_DEPTH-1:0] entry_bad,
    input wire [             REQ_DEPTH-1:0] entry_copyback,

    // entries that could issue but for bank, set and pick, entries written and entries leaving
    input wire [REQ_DEPTH-1:0] count_step,
    input wire [REQ_DEPTH-1:0] written,
    input wire [REQ_DEPTH-1:0] leaving,

    // trackers to spare above each bound after this cycle's grant: Comp FAULT, copy-back, general
    input wire [2:0] spare_one,
    input wire [2:0] spare_two,

    // rooms from registered counts, without this cycle's returns, and two beyond what a held
    // snoop or read may take
    input wire snoop_early,
    input wire read_early,
    input wire snoop_two,
    input wire read_two,

    // the replay and the scrub step on offer
    input wire [`CHX_BANK_W-1:0] replay_bank,
    input wire                   replay_snoop,
    input wire                   replay_read,
    input wire                   scrub_waited,
    input wire [`CHX_BANK_W-1:0] scrub_bank,
    input wire                   scrub_go,

    output wire [   REQ_DEPTH-1:0] urgent_entry,
    output wire [       SET_W-1:0] urgent_set,
    output wire [`CHX_AGENT_W-1:0] urgent_agent,
    output wire                    urgent_snoop,
    output wire                    urgent_read,
    output wire                    urgent_resend,
    output wire                    urgent_copyback,
    output wire                    urgent_promise,
    output reg  [   REQ_DEPTH-1:0] urgent_hold,
    output wire                    choice_hold,
    output wire                    replay_hold,
    output wire                    scrub_hold
);

  localparam IDX_W = $clog2(REQ_DEPTH);
  localparam COUNT_W = $clog2(DUE + 1);
  localparam [COUNT_W-1:0] DUE_COUNT = DUE;

  integer entry;

  // wait counts
  reg [COUNT_W-1:0] wait_reg[0:REQ_DEPTH-1];
  reg [REQ_DEPTH-1:0] due;

  always @* begin
    for (entry = 0; entry < REQ_DEPTH; entry = entry + 1) begin
      due[entry] = (wait_reg[entry] == DUE_COUNT);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (entry = 0; entry < REQ_DEPTH; entry = entry + 1) begin
        wait_reg[entry] <= {COUNT_W{1'b0}};
      end
    end else begin
      for (entry = 0; entry < REQ_DEPTH; entry = entry + 1) begin
        if (written[entry]) begin
          wait_reg[entry] <= {COUNT_W{1'b0}};
        end else if (count_step[entry] && !due[entry]) begin
          wait_reg[entry] <= wait_reg[entry] + 1'b1;
        end
      end
    end
  end

  // urgent entry, one-hot, cleared when it leaves the buffer
  reg [REQ_DEPTH-1:0] urgent_reg;
  reg [IDX_W-1:0] urgent_pointer_reg;
  reg bank_started_reg;
  reg scrub_used_reg;

  // Its fields are loaded at its choice, because a select through the one-hot register would sit
  // in front of every hold. They stay valid while it is urgent, since a buffer entry is written
  // only while free. Whether it is a resend is kept too, so the grant counts stay off the promise.
  reg [SET_W-1:0] urgent_set_reg;
  reg [`CHX_AGENT_W-1:0] urgent_agent_reg;
  reg urgent_snoop_reg;
  reg urgent_read_reg;
  reg urgent_copyback_reg;
  reg urgent_resend_reg;

  wire urgent_any = |urgent_reg;
  wire [`CHX_BANK_W-1:0] urgent_bank = urgent_set_reg[`CHX_BANK_W-1:0];
  assign urgent_snoop = urgent_any & urgent_snoop_reg;
  assign urgent_read = urgent_any & urgent_read_reg;
  assign urgent_resend = urgent_any & urgent_resend_reg;
  assign urgent_copyback = urgent_any & urgent_copyback_reg;

  // A first send or Comp FAULT request holds a tracker from its first urgent cycle. A resend
  // already holds the one its grant promised.
  assign urgent_promise = urgent_any & ~urgent_resend_reg;

  // Bank hold, from the first cycle in which the urgent request's reservation can be made until it
  // leaves. The early rooms leave out this cycle's returns, so no port signal gates the pick.
  wire reserve_early = (~urgent_snoop_reg | snoop_early) & (~urgent_read_reg | read_early);
  wire bank_hold = urgent_any & (bank_started_reg | reserve_early);
  wire scrub_here = scrub_bank == urgent_bank;

  always @(posedge clk) begin
    if (!rst_n) begin
      bank_started_reg <= 1'b0;
      scrub_used_reg   <= 1'b0;
    end else if (!urgent_any) begin
      bank_started_reg <= 1'b0;
      scrub_used_reg   <= 1'b0;
    end else begin
      if (bank_hold) bank_started_reg <= 1'b1;
      if (bank_hold && scrub_go && scrub_here) scrub_used_reg <= 1'b1;
    end
  end

  // rooms the urgent request needs and that have no second unit to spare
  wire                 snoop_short = urgent_snoop & ~snoop_two;
  wire                 read_short = urgent_read & ~read_two;

  // Choice of the next urgent entry in a cycle with none. A resend is chosen whenever it is due,
  // any other entry only with a tracker to spare above its bound, so that an eviction deciding in
  // this cycle cannot take the tracker it is promised from the next.
  reg  [          1:0] kind;
  reg  [REQ_DEPTH-1:0] ready;
  reg  [          2:0] due_kind;

  always @* begin
    due_kind = 3'b000;
    for (entry = 0; entry < REQ_DEPTH; entry = entry + 1) begin
      kind = entry_bad[entry] ? 2'd2 : {1'b0, entry_copyback[entry]};
      ready[entry] = due[entry] & candidate[entry] & (entry_promise[entry] | spare_one[kind]);
      if (due[entry] && candidate[entry] && !entry_promise[entry]) due_kind[kind] = 1'b1;
    end
  end

  // With less than two to spare, no first send and no Comp FAULT request issues in the choice
  // cycle, the chosen one included. We test each kind that has a due entry rather than the chosen
  // entry, which is known later, and hold a cycle too often at worst.
  assign choice_hold = ~urgent_any & |(due_kind & spare_one & ~spare_two);

  wire [REQ_DEPTH-1:0] ready_upper = ready & ({REQ_DEPTH{1'b1}} << urgent_pointer_reg);
  wire [REQ_DEPTH-1:0] ready_pool = (|ready_upper) ? ready_upper : ready;
  reg [REQ_DEPTH-1:0] chosen;
  reg [REQ_DEPTH-1:0] chosen_lower;
  reg [IDX_W-1:0] chosen_index;

  always @* begin
    chosen_lower = {REQ_DEPTH{1'b0}};
    chosen_index = {IDX_W{1'b0}};
    for (entry = 0; entry < REQ_DEPTH; entry = entry + 1) begin
      chosen[entry] = ready_pool[entry] & ~|chosen_lower;
      chosen_lower[entry] = ready_pool[entry];
      chosen_index = chosen_index | ({IDX_W{chosen[entry]}} & entry[IDX_W-1:0]);
    end
  end

  // fields of the chosen entry
  reg [SET_W-1:0] chosen_set;
  reg [`CHX_AGENT_W-1:0] chosen_agent;

  always @* begin
    chosen_set   = {SET_W{1'b0}};
    chosen_agent = {`CHX_AGENT_W{1'b0}};
    for (entry = 0; entry < REQ_DEPTH; entry = entry + 1) begin
      chosen_set = chosen_set | ({SET_W{chosen[entry]}} & entry_set[entry*SET_W+:SET_W]);
      chosen_agent = chosen_agent
          | ({`CHX_AGENT_W{chosen[entry]}} & entry_agent[entry*`CHX_AGENT_W+:`CHX_AGENT_W]);
    end
  end

  // An entry chosen in the cycle it issues is never urgent, and the pointer still moves past it.
  always @(posedge clk) begin
    if (!rst_n) begin
      urgent_reg         <= {REQ_DEPTH{1'b0}};
      urgent_pointer_reg <= {IDX_W{1'b0}};
    end else if (!urgent_any) begin
      urgent_reg <= chosen & ~leaving;
      if (|ready) urgent_pointer_reg <= chosen_index + 1'b1;
    end else begin
      urgent_reg <= urgent_reg & ~leaving;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      urgent_snoop_reg    <= 1'b0;
      urgent_read_reg     <= 1'b0;
      urgent_copyback_reg <= 1'b0;
      urgent_resend_reg   <= 1'b0;
    end else if (!urgent_any) begin
      urgent_snoop_reg    <= |(chosen & needs_snoop);
      urgent_read_reg     <= |(chosen & needs_read);
      urgent_copyback_reg <= |(chosen & entry_copyback);
      urgent_resend_reg   <= |(chosen & entry_promise);
    end
  end

  always @(posedge clk) begin
    if (!urgent_any) begin
      urgent_set_reg   <= chosen_set;
      urgent_agent_reg <= chosen_agent;
    end
  end

  assign urgent_entry = urgent_reg;
  assign urgent_set   = urgent_set_reg;
  assign urgent_agent = urgent_agent_reg;

  // Entries held back: the urgent bank once its hold has started, the last unit of a room the
  // urgent request needs, and the other resends of an urgent resend's agent and class, which could
  // otherwise spend its grant. The first sends and Comp FAULT requests of a tight choice cycle are
  // held by choice_hold, which arrives late and joins the admission rooms in the pick.
  reg bank_match;
  reg room_match;
  reg grant_match;

  always @* begin
    for (entry = 0; entry < REQ_DEPTH; entry = entry + 1) begin
      bank_match = entry_set[entry*SET_W+:`CHX_BANK_W] == urgent_bank;
      room_match = needs_snoop[entry] & snoop_short | needs_read[entry] & read_short;
      grant_match = urgent_resend & entry_promise[entry]
                  & (entry_agent[entry*`CHX_AGENT_W+:`CHX_AGENT_W] == urgent_agent_reg)
                  & (entry_copyback[entry] == urgent_copyback_reg);
      urgent_hold[entry] = ~urgent_reg[entry] & (bank_hold & bank_match | room_match | grant_match);
    end
  end

  assign replay_hold = bank_hold & (replay_bank == urgent_bank)
                     | replay_snoop & snoop_short | replay_read & read_short;

  // Scrub steps to other banks are never held. One that has waited its limit may pass the bank
  // hold once in an urgency, so that a rebuild still ends.
  assign scrub_hold = bank_hold & scrub_here & (~scrub_waited | scrub_used_reg);

endmodule
