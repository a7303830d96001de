// Wait counts and the urgent request of stage I.
//
// Every candidate counts the cycles it has waited, and once one has waited WAIT cycles it can
// become the urgent request, one at a time and in turn from a rotating entry pointer. While the
// urgent request is in hand (a resend with a grant, or admitted by its class), other passes keep
// off its bank and the rooms it needs, and a first send also keeps the trackers its class admits
// against, so it issues soon after its bank clears. We build the holds here as masks from
// registers, and stage I gates them with the late in-hand bit where admission joins.

`include "chx_defines.vh"

module chx_ingress_urgent #(
    parameter SET_W     = `CHX_SET_W,
    parameter REQ_DEPTH = `CHX_REQ_DEPTH
) (
    input wire clk,
    input wire rst_n,
    input wire sweep_done,

    // candidates and what they need
    input wire [      REQ_DEPTH-1:0] candidate,
    input wire [REQ_DEPTH*SET_W-1:0] entry_set,
    input wire [      REQ_DEPTH-1:0] needs_snoop,
    input wire [      REQ_DEPTH-1:0] needs_read,
    input wire [      REQ_DEPTH-1:0] entry_promise,
    input wire [      REQ_DEPTH-1:0] entry_bad,
    input wire [      REQ_DEPTH-1:0] entry_copyback,

    // admission of a first send if no grant goes in this cycle, and of a Comp FAULT request
    input wire [1:0] room_idle,
    input wire       room_error,

    // entries that leave the buffer in this cycle
    input wire [REQ_DEPTH-1:0] leave,

    // the replay and the scrub step on offer
    input wire [`CHX_BANK_W-1:0] replay_bank,
    input wire                   replay_snoop,
    input wire                   replay_read,
    input wire                   scrub_req,
    input wire                   scrub_waited,
    input wire [`CHX_BANK_W-1:0] scrub_bank,

    output wire [REQ_DEPTH-1:0] urgent_entry,
    output wire                 urgent_in_hand,
    output reg  [REQ_DEPTH-1:0] urgent_hold,
    output wire                 grant_hold,
    output wire                 replay_hold,
    output wire                 scrub_hold
);

  localparam IDX_W = $clog2(REQ_DEPTH);
  localparam WAIT = 32;
  localparam WAIT_W = 6;

  integer entry;

  // wait counts
  reg [WAIT_W-1:0] wait_reg[0:REQ_DEPTH-1];
  reg [REQ_DEPTH-1:0] due;

  always @* begin
    for (entry = 0; entry < REQ_DEPTH; entry = entry + 1) begin
      due[entry] = candidate[entry] & (wait_reg[entry] == WAIT[WAIT_W-1:0]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (entry = 0; entry < REQ_DEPTH; entry = entry + 1) begin
        wait_reg[entry] <= {WAIT_W{1'b0}};
      end
    end else begin
      for (entry = 0; entry < REQ_DEPTH; entry = entry + 1) begin
        if (!sweep_done || !candidate[entry]) begin
          wait_reg[entry] <= {WAIT_W{1'b0}};
        end else if (!due[entry]) begin
          wait_reg[entry] <= wait_reg[entry] + 1'b1;
        end
      end
    end
  end

  // urgent entry, one-hot
  reg [REQ_DEPTH-1:0] urgent_reg;
  reg [IDX_W-1:0] urgent_pointer_reg;

  // its fields, read from the buffer through the one-hot register
  reg [`CHX_BANK_W-1:0] urgent_bank;
  reg urgent_snoop;
  reg urgent_read;
  reg urgent_copyback;
  reg urgent_promise;
  reg urgent_bad;
  reg urgent_candidate;

  always @* begin
    urgent_bank      = {`CHX_BANK_W{1'b0}};
    urgent_snoop     = 1'b0;
    urgent_read      = 1'b0;
    urgent_copyback  = 1'b0;
    urgent_promise   = 1'b0;
    urgent_bad       = 1'b0;
    urgent_candidate = 1'b0;
    for (entry = 0; entry < REQ_DEPTH; entry = entry + 1) begin
      urgent_bank = urgent_bank
                  | ({`CHX_BANK_W{urgent_reg[entry]}} & entry_set[entry*SET_W+:`CHX_BANK_W]);
      urgent_snoop = urgent_snoop | urgent_reg[entry] & needs_snoop[entry];
      urgent_read = urgent_read | urgent_reg[entry] & needs_read[entry];
      urgent_copyback = urgent_copyback | urgent_reg[entry] & entry_copyback[entry];
      urgent_promise = urgent_promise | urgent_reg[entry] & entry_promise[entry];
      urgent_bad = urgent_bad | urgent_reg[entry] & entry_bad[entry];
      urgent_candidate = urgent_candidate | urgent_reg[entry] & candidate[entry];
    end
  end

  wire urgent_first = ~urgent_promise & ~urgent_bad;

  // A first send is in hand when its class admits it with no grant in this cycle, and then the
  // grant waits. Judging it against the no-grant bound keeps the grant out of its own condition.
  assign grant_hold = urgent_candidate & urgent_first & room_idle[urgent_copyback];
  assign urgent_in_hand = grant_hold
                        | urgent_candidate & (urgent_promise | urgent_bad & room_error);

  // Entries held while the urgent entry is in hand: its bank, the rooms it needs, and for a
  // first send the first sends that admission weighs against it and every Comp FAULT request.
  reg bank_match;
  reg room_match;
  reg tracker_match;

  always @* begin
    for (entry = 0; entry < REQ_DEPTH; entry = entry + 1) begin
      bank_match = (entry_set[entry*SET_W+:`CHX_BANK_W] == urgent_bank);
      room_match = needs_snoop[entry] & urgent_snoop | needs_read[entry] & urgent_read;
      tracker_match = urgent_first
                    & (entry_bad[entry]
                       | ~entry_promise[entry] & (entry_copyback[entry] | ~urgent_copyback));
      urgent_hold[entry] = (|urgent_reg) & ~urgent_reg[entry]
                         & (bank_match | room_match | tracker_match);
    end
  end

  assign replay_hold = urgent_in_hand
                     & ((replay_bank == urgent_bank)
                        | replay_snoop & urgent_snoop | replay_read & urgent_read);

  // A scrub step that has waited its limit is never held, and no entry of its bank is chosen.
  assign scrub_hold = urgent_in_hand & ~scrub_waited & (scrub_bank == urgent_bank);

  // Choice of the next urgent entry, in the cycle the last one leaves or when there is none. The
  // pointer moves past each choice, so a due entry waits for at most one urgency of each other.
  reg [REQ_DEPTH-1:0] ready;

  always @* begin
    for (entry = 0; entry < REQ_DEPTH; entry = entry + 1) begin
      ready[entry] = due[entry] & ~leave[entry]
                   & ~(scrub_req & scrub_waited
                       & (entry_set[entry*SET_W+:`CHX_BANK_W] == scrub_bank));
    end
  end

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

  wire choose = ~|urgent_reg | |(urgent_reg & leave);

  always @(posedge clk) begin
    if (!rst_n) begin
      urgent_reg         <= {REQ_DEPTH{1'b0}};
      urgent_pointer_reg <= {IDX_W{1'b0}};
    end else if (choose) begin
      urgent_reg <= chosen;
      if (|ready) urgent_pointer_reg <= chosen_index + 1'b1;
    end
  end

  assign urgent_entry = urgent_reg;

endmodule
