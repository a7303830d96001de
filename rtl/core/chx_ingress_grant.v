// Retry and grant side of the request ingress: admission rooms, RetryAck and PCrdGrant.
//
// We count the retries owed to each agent and class and the trackers promised by PCrdGrants and
// to the urgent request, and compare them and the tracker's free count with the reserves to decide
// whether stage I may admit a first send. The grant engine sends PCrdGrant to owed agents in
// round-robin order, and the retry pick moves one refused head a cycle out of the buffer with
// RetryAck, round-robin within each class. Both flits share a small queue towards m_rsp, so neither
// ever takes an issue slot. A retry left owed through 16 grant slots makes the grant of its class
// due, and until it goes, Comp FAULT requests (and for the general grant, copy-backs) leave room
// for it.

`include "chx_defines.vh"

module chx_ingress_grant #(
    parameter NUM_TRK = `CHX_NUM_TRK,
    parameter TRK_W   = 6,
    parameter SOURCES = 1 << `CHX_AGENT_W
) (
    input wire clk,
    input wire rst_n,
    input wire sweep_done,
    input wire reb_idle,

    // tracker pool and the rooms stage I admits against
    input  wire [      TRK_W:0] trk_free_count,
    output wire [          1:0] room,
    output wire                 room_error,
    output wire [          2:0] spare_one,
    output wire [          2:0] spare_two,
    output wire [          1:0] retry_room,
    output wire                 ev_room,
    output wire [2*SOURCES-1:0] granted,

    // tracker promised to the urgent request
    input wire urgent_promise,

    // retry pick among the agents with a refused head, two bits per agent by class
    input  wire [   2*SOURCES-1:0] agent_refuse,
    output wire                    retry_copyback,
    input  wire [`CHX_TXNID_W-1:0] retry_txnid,
    output wire                    retry_go,
    output reg  [     SOURCES-1:0] retry_onehot,

    // the pass that issues
    input wire               new_go,
    input wire               pick_promise,
    input wire               pick_copyback,
    input wire [SOURCES-1:0] pick_onehot,

    // RetryAck and PCrdGrant
    output wire                  ing_rsp_valid,
    output wire [`CHX_RSP_W-1:0] ing_rsp_flit,
    input  wire                  ing_rsp_ready
);

  localparam OWED_W = `CHX_TXNID_W + 1;
  localparam TOTAL_W = OWED_W + `CHX_AGENT_W;
  localparam COUNT_W = TRK_W + 2;
  localparam NEED_W = TOTAL_W + 2;
  localparam RSPQ_DEPTH = 4;
  localparam [NEED_W-1:0] BOUND_GENERAL = `CHX_RSV_COPYBACK + `CHX_RSV_EVICT + `CHX_RSV_SCRUB;
  localparam [NEED_W-1:0] BOUND_COPYBACK = `CHX_RSV_EVICT + `CHX_RSV_SCRUB;
  localparam [NEED_W-1:0] BOUND_ERROR = `CHX_RSV_SCRUB;
  localparam [2:0] RSPQ_FULL = RSPQ_DEPTH;
  localparam [NEED_W-1:0] RETRY_ROOM = 4;
  localparam LIMIT_W = 3;
  // Reduced sizes keep one retry out per class, so that the promises leave room above the reserves.
  localparam [COUNT_W-1:0] RETRY_LIMIT = (NUM_TRK >= 32) ? 4 : 1;

  integer source;
  integer class_index;

  // owed retries, promised trackers, grants and the m_rsp queue
  reg [2:0] rsp_count_reg;
  reg [1:0] rsp_head_reg;
  reg [1:0] rsp_tail_reg;
  reg [`CHX_RSP_W-1:0] rsp_flit_reg[0:RSPQ_DEPTH-1];
  reg [OWED_W-1:0] owed_reg[0:2*SOURCES-1];
  reg [TOTAL_W-1:0] owed_total_reg[0:1];
  reg [COUNT_W-1:0] promised_reg[0:1];
  reg [OWED_W-1:0] granted_reg[0:2*SOURCES-1];
  reg [2*SOURCES-1:0] retry_event_reg;
  reg [2*SOURCES-1:0] grant_event_reg;
  reg [2*SOURCES-1:0] resend_event_reg;
  reg [`CHX_AGENT_W-1:0] grant_rr_reg[0:1];
  reg grant_pref_reg;
  reg [`CHX_AGENT_W-1:0] retry_rr_reg[0:1];
  reg retry_pref_reg;

  // trackers that can still be given out
  wire [COUNT_W-1:0] promised_total = promised_reg[0] + promised_reg[1];
  wire [COUNT_W-1:0] free_count = {1'b0, trk_free_count};
  // The bound checker reads the available count, the logic compares bounds instead.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [COUNT_W-1:0] avail = (free_count > promised_total) ? free_count - promised_total
                                                            : {COUNT_W{1'b0}};
  /* verilator lint_on UNUSEDSIGNAL */

  // The per-agent counts take each cycle's events one cycle late, so that the wide update no
  // longer sits behind the issue and retry picks. A count is nonzero now if its register,
  // corrected by the events still pending, is nonzero.
  localparam [OWED_W-1:0] OWED_ONE = 1;
  wire [2*SOURCES-1:0] owed_now;
  wire [2*SOURCES-1:0] granted_now;

  genvar count_index;
  generate
    for (count_index = 0; count_index < 2 * SOURCES; count_index = count_index + 1) begin : g_now
      wire owed_zero = (owed_reg[count_index] == {OWED_W{1'b0}});
      wire owed_one = (owed_reg[count_index] == OWED_ONE);
      wire owed_up = retry_event_reg[count_index];
      wire owed_down = grant_event_reg[count_index];
      wire granted_zero = (granted_reg[count_index] == {OWED_W{1'b0}});
      wire granted_one = (granted_reg[count_index] == OWED_ONE);
      wire granted_up = grant_event_reg[count_index];
      wire granted_down = resend_event_reg[count_index];

      assign owed_now[count_index] = (owed_up & ~owed_down)
                                   | (owed_down & ~owed_up & ~owed_zero & ~owed_one)
                                   | (~(owed_up ^ owed_down) & ~owed_zero);
      assign granted_now[count_index] = (granted_up & ~granted_down)
                                      | (granted_down & ~granted_up & ~granted_zero & ~granted_one)
                                      | (~(granted_up ^ granted_down) & ~granted_zero);
    end
  endgenerate

  // PCrdGrant
  reg [SOURCES-1:0] owed_general;
  reg [SOURCES-1:0] owed_copyback;

  always @* begin
    for (source = 0; source < SOURCES; source = source + 1) begin
      owed_general[source]  = owed_now[2*source];
      owed_copyback[source] = owed_now[2*source+1];
    end
  end

  // Admission bounds. The tracker's free count arrives late in the cycle, so we compare it with
  // bounds built from registered counts alone, one bound for each outcome of this cycle's grant,
  // instead of subtracting from it. A bound of P + k stands for "available above k".
  // The retry limit keeps every owed and promised count at 4 or less, so the bounds are built
  // from the low bits of those counts only.
  wire [NEED_W-1:0] free_wide = {{(NEED_W - TRK_W - 1) {1'b0}}, trk_free_count};
  wire [NEED_W-1:0] promised_wide = {{(NEED_W - LIMIT_W) {1'b0}}, promised_reg[0][LIMIT_W-1:0]}
                                  + {{(NEED_W - LIMIT_W) {1'b0}}, promised_reg[1][LIMIT_W-1:0]};
  wire [NEED_W-1:0] owed_general_now = {
    {(NEED_W - LIMIT_W) {1'b0}}, owed_total_reg[0][LIMIT_W-1:0]
  };
  wire [NEED_W-1:0] owed_copyback_now = {
    {(NEED_W - LIMIT_W) {1'b0}}, owed_total_reg[1][LIMIT_W-1:0]
  };
  wire [NEED_W-1:0] owed_both_now = owed_general_now + owed_copyback_now;
  wire [NEED_W-1:0] one_wide = {{(NEED_W - 1) {1'b0}}, 1'b1};

  // Owed retries keep at most RETRY_ROOM trackers in hand. That is enough for the grant engine to
  // run ahead of new requests, and a long backlog drains at the m_rsp rate without refusing
  // every new request in the meantime.
  function [NEED_W-1:0] capped;
    input [NEED_W-1:0] count;
    begin
      capped = (count > RETRY_ROOM) ? RETRY_ROOM : count;
    end
  endfunction

  // Whether the urgent request holds a tracker is known later than the registered counts, so it
  // selects between compares with and without that tracker rather than entering the bounds.
  function above;
    input [NEED_W-1:0] bound;
    begin
      above = urgent_promise ? (free_wide > bound + one_wide) : (free_wide > bound);
    end
  endfunction

  wire [NEED_W-1:0] bound_general_idle = promised_wide + BOUND_GENERAL + capped(owed_both_now);
  wire [NEED_W-1:0] bound_general_grant = promised_wide + BOUND_GENERAL + one_wide + capped(
      owed_both_now - one_wide
  );
  wire [NEED_W-1:0] bound_copyback_idle = promised_wide + BOUND_COPYBACK + capped(
      owed_copyback_now
  );
  wire [NEED_W-1:0] bound_copyback_other = promised_wide + BOUND_COPYBACK + one_wide + capped(
      owed_copyback_now
  );
  wire [NEED_W-1:0] bound_copyback_same = promised_wide + BOUND_COPYBACK + one_wide + capped(
      owed_copyback_now - one_wide
  );

  // General grant hold. A general retry owed through 16 grant slots without a general grant makes
  // the general grant due. The count stops at 16, so its top bit is the due flag. It is held at
  // zero while a set rebuild runs, because the rebuild can wait for copy-backs that the hold would
  // refuse.
  localparam HOLD_W = 5;
  reg [HOLD_W-1:0] hold_count_reg;
  wire general_due = hold_count_reg[HOLD_W-1];
  wire hold = general_due & reb_idle;

  // Copy-back grant hold, counted the same way. A set rebuild does not stop it, because it holds
  // back only Comp FAULT requests.
  reg [HOLD_W-1:0] copyback_count_reg;
  wire copyback_due = copyback_count_reg[HOLD_W-1];

  wire [1:0] owed_any = {|owed_copyback, |owed_general};
  wire above_general = above(promised_wide + BOUND_GENERAL);
  wire ready_copyback = owed_any[1] & ~hold & above(promised_wide + BOUND_COPYBACK);
  wire ready_general = owed_any[0] & above_general;
  wire [1:0] grant_ready = {ready_copyback, ready_general};
  wire grant_slot = sweep_done & (rsp_count_reg != RSPQ_FULL);
  wire grant_fire = grant_slot & (|grant_ready);

  // A due copy-back grant wins the turn, so it goes in the first slot it has room for.
  wire grant_turn = grant_pref_reg | copyback_due;
  wire grant_class = (&grant_ready) ? grant_turn : grant_ready[1];

  // Round-robin picks are masked find-firsts: the lowest agent at or above the pointer, else the
  // lowest one. Both grant classes are picked ahead, and the late class selects one.
  function [SOURCES-1:0] first_from;
    input [SOURCES-1:0] request;
    input [`CHX_AGENT_W-1:0] pointer;
    reg [SOURCES-1:0] upper;
    reg [SOURCES-1:0] pool;
    reg [SOURCES-1:0] lower;
    integer index;
    begin
      upper = request & ({SOURCES{1'b1}} << pointer);
      pool  = (|upper) ? upper : request;
      lower = {SOURCES{1'b0}};
      for (index = 0; index < SOURCES; index = index + 1) begin
        first_from[index] = pool[index] & ~|lower;
        lower[index] = pool[index];
      end
    end
  endfunction

  function [`CHX_AGENT_W-1:0] agent_of;
    input [SOURCES-1:0] onehot;
    integer index;
    begin
      agent_of = {`CHX_AGENT_W{1'b0}};
      for (index = 0; index < SOURCES; index = index + 1) begin
        agent_of = agent_of | ({`CHX_AGENT_W{onehot[index]}} & index[`CHX_AGENT_W-1:0]);
      end
    end
  endfunction

  wire [SOURCES-1:0] grant_general_onehot = first_from(owed_general, grant_rr_reg[0]);
  wire [SOURCES-1:0] grant_copyback_onehot = first_from(owed_copyback, grant_rr_reg[1]);
  wire [SOURCES-1:0] grant_onehot = grant_class ? grant_copyback_onehot : grant_general_onehot;
  wire [`CHX_AGENT_W-1:0] grant_agent = agent_of(grant_onehot);

  // Admission of a first send, counted after this cycle's grant. Owed retries count as taken,
  // so a new request gets a tracker only when every owed retry of its class can still be granted
  // after it. A general request also leaves room for the owed copy-backs.
  wire room_general = grant_fire ? above(bound_general_grant) : above(bound_general_idle);
  wire room_copyback_own = ~grant_fire ? above(
      bound_copyback_idle
  ) : grant_class ? above(
      bound_copyback_same
  ) : above(
      bound_copyback_other
  );
  wire room_copyback = hold ? room_general : room_copyback_own;
  assign room = {room_copyback, room_general};

  // A retry is out from its RetryAck until its resend issues. A class with RETRY_LIMIT retries
  // out sends no further RetryAck, and a head it would refuse is held in the buffer instead. The
  // limit covers promised trackers as well as owed grants, so promises can never use up the
  // trackers that held requests need to be admitted.
  wire [COUNT_W-1:0] out_general = owed_total_reg[0][COUNT_W-1:0] + promised_reg[0];
  wire [COUNT_W-1:0] out_copyback = owed_total_reg[1][COUNT_W-1:0] + promised_reg[1];
  assign retry_room = {out_copyback < RETRY_LIMIT, out_general < RETRY_LIMIT};
  // The grant only selects among compares with the idle bound, because an adder behind it would
  // put the grant in front of the admission rooms and the urgent choice.
  localparam [NEED_W-1:0] TWO = 2;
  localparam [NEED_W-1:0] THREE = 3;
  wire [NEED_W-1:0] bound_error = promised_wide + BOUND_ERROR;
  wire [3:0] above_error = {
    above(bound_error + THREE),
    above(bound_error + TWO),
    above(bound_error + one_wide),
    above(bound_error)
  };

  // While a grant is due, a request that ends with Comp FAULT must leave the due grant its tracker
  // even in a cycle without a grant, so it needs available one above that grant's bound after
  // this cycle's grant. A stream of them could otherwise keep the due grant out. The general hold
  // comes first, as its bound is the higher one.
  wire [NEED_W-1:0] bound_fault_general = promised_wide + BOUND_GENERAL + one_wide;
  wire [NEED_W-1:0] bound_fault_copyback = promised_wide + BOUND_COPYBACK + one_wide;
  wire [3:0] above_fault_general = {
    above(bound_fault_general + THREE),
    above(bound_fault_general + TWO),
    above(bound_fault_general + one_wide),
    above(bound_fault_general)
  };
  wire [3:0] above_fault_copyback = {
    above(bound_fault_copyback + THREE),
    above(bound_fault_copyback + TWO),
    above(bound_fault_copyback + one_wide),
    above(bound_fault_copyback)
  };
  wire [3:0] above_fault = hold ? above_fault_general
                         : copyback_due ? above_fault_copyback : above_error;
  assign room_error = grant_fire ? above_fault[1] : above_fault[0];

  // Margins above each bound, after this cycle's grant, for the choice of the urgent request. One
  // to spare lets an eviction decide in the same cycle, and two let a first send issue as well.
  wire margin_general_one = grant_fire ? above(
      bound_general_grant + one_wide
  ) : above(
      bound_general_idle + one_wide
  );
  wire margin_general_two = grant_fire ? above(
      bound_general_grant + TWO
  ) : above(
      bound_general_idle + TWO
  );
  wire margin_copyback_one = ~grant_fire ? above(
      bound_copyback_idle + one_wide
  ) : grant_class ? above(
      bound_copyback_same + one_wide
  ) : above(
      bound_copyback_other + one_wide
  );
  wire margin_copyback_two = ~grant_fire ? above(
      bound_copyback_idle + TWO
  ) : grant_class ? above(
      bound_copyback_same + TWO
  ) : above(
      bound_copyback_other + TWO
  );
  assign spare_one = {
    grant_fire ? above_fault[2] : above_fault[1],
    hold ? margin_general_one : margin_copyback_one,
    margin_general_one
  };
  assign spare_two = {
    grant_fire ? above_fault[3] : above_fault[2],
    hold ? margin_general_two : margin_copyback_two,
    margin_general_two
  };

  // An eviction in stage D may not take a tracker that a PCrdGrant or the urgent request holds.
  assign ev_room = above_error[0];

  // grants in hand of each agent and class
  assign granted = granted_now;

  // Retry pick, round-robin within each class and the classes in turn when both have a refused
  // head. A pointer shared by both classes would let copy-back retries carry it past a general
  // agent in the cycles its class cannot refuse.
  reg [SOURCES-1:0] refuse_general;
  reg [SOURCES-1:0] refuse_copyback;

  always @* begin
    for (source = 0; source < SOURCES; source = source + 1) begin
      refuse_general[source]  = agent_refuse[2*source];
      refuse_copyback[source] = agent_refuse[2*source+1];
    end
  end

  wire [1:0] retry_ready = {|refuse_copyback, |refuse_general};
  wire retry_any = |retry_ready;
  assign retry_copyback = (&retry_ready) ? retry_pref_reg : retry_ready[1];
  wire [SOURCES-1:0] retry_general_onehot = first_from(refuse_general, retry_rr_reg[0]);
  wire [SOURCES-1:0] retry_copyback_onehot = first_from(refuse_copyback, retry_rr_reg[1]);
  reg [`CHX_AGENT_W-1:0] retry_agent;

  always @* begin
    retry_onehot = retry_copyback ? retry_copyback_onehot : retry_general_onehot;
    retry_agent  = agent_of(retry_onehot);
  end

  wire [`CHX_CLASS_W-1:0] retry_class = retry_copyback ? `CHX_CLASS_COPYBACK : `CHX_CLASS_GENERAL;

  wire retry_space = grant_fire ? (rsp_count_reg < RSPQ_FULL - 3'd1) : (rsp_count_reg < RSPQ_FULL);
  assign retry_go = retry_any & retry_space;

  // RetryAck and PCrdGrant queue, two pushes and one pop a cycle
  wire [`CHX_RSP_W-1:0] retry_flit = {
    retry_class,
    `CHX_ERR_OK,
    `CHX_ST_I,
    {`CHX_DBID_W{1'b0}},
    retry_txnid,
    retry_agent,
    `CHX_RSP_RETRY_ACK
  };
  wire [`CHX_RSP_W-1:0] grant_flit = {
    {1'b0, grant_class},
    `CHX_ERR_OK,
    `CHX_ST_I,
    {`CHX_DBID_W{1'b0}},
    {`CHX_TXNID_W{1'b0}},
    grant_agent,
    `CHX_RSP_PCRD_GRANT
  };

  wire rsp_pop = ing_rsp_valid & ing_rsp_ready;
  wire [2:0] rsp_pushes = {2'b00, retry_go} + {2'b00, grant_fire};

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_count_reg <= 3'd0;
      rsp_head_reg  <= 2'd0;
      rsp_tail_reg  <= 2'd0;
    end else begin
      rsp_count_reg <= rsp_count_reg + rsp_pushes - {2'b00, rsp_pop};
      rsp_tail_reg  <= rsp_tail_reg + rsp_pushes[1:0];
      if (rsp_pop) rsp_head_reg <= rsp_head_reg + 2'd1;
    end
  end

  // A grant goes ahead of a RetryAck queued in the same cycle. It was chosen before that retry
  // was owed, so at the port it must not look as if it had skipped the newly owed agent.
  always @(posedge clk) begin
    if (grant_fire) rsp_flit_reg[rsp_tail_reg] <= grant_flit;
    if (retry_go) rsp_flit_reg[rsp_tail_reg+{1'b0, grant_fire}] <= retry_flit;
  end

  assign ing_rsp_valid = (rsp_count_reg != 3'd0);
  assign ing_rsp_flit  = rsp_flit_reg[rsp_head_reg];

  // owed retries per agent and class, promised trackers per class

  // The class totals are stepped up or down from their registers ahead of time, and the late
  // events only select the step.
  reg [TOTAL_W-1:0] owed_total_step[0:1];
  reg [COUNT_W-1:0] promised_step  [0:1];
  reg               retry_here;
  reg               grant_here;
  reg               resend_here;

  always @* begin
    for (class_index = 0; class_index < 2; class_index = class_index + 1) begin
      retry_here  = retry_go & (retry_copyback == class_index[0]);
      grant_here  = grant_fire & (grant_class == class_index[0]);
      resend_here = new_go & pick_promise & (pick_copyback == class_index[0]);
      case ({
        retry_here, grant_here
      })
        2'b10:   owed_total_step[class_index] = owed_total_reg[class_index] + 1'b1;
        2'b01:   owed_total_step[class_index] = owed_total_reg[class_index] - 1'b1;
        default: owed_total_step[class_index] = owed_total_reg[class_index];
      endcase
      case ({
        grant_here, resend_here
      })
        2'b10:   promised_step[class_index] = promised_reg[class_index] + 1'b1;
        2'b01:   promised_step[class_index] = promised_reg[class_index] - 1'b1;
        default: promised_step[class_index] = promised_reg[class_index];
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (source = 0; source < 2 * SOURCES; source = source + 1) begin
        owed_reg[source] <= {OWED_W{1'b0}};
      end
      for (class_index = 0; class_index < 2; class_index = class_index + 1) begin
        promised_reg[class_index]   <= {COUNT_W{1'b0}};
        owed_total_reg[class_index] <= {TOTAL_W{1'b0}};
      end
      grant_rr_reg[0] <= {`CHX_AGENT_W{1'b0}};
      grant_rr_reg[1] <= {`CHX_AGENT_W{1'b0}};
      grant_pref_reg  <= 1'b0;
    end else begin
      for (source = 0; source < 2 * SOURCES; source = source + 1) begin
        owed_reg[source] <= owed_reg[source] + {{(OWED_W - 1) {1'b0}}, retry_event_reg[source]}
                          - {{(OWED_W - 1) {1'b0}}, grant_event_reg[source]};
      end
      if (grant_fire) begin
        grant_rr_reg[grant_class] <= grant_agent + 1'b1;
        grant_pref_reg <= ~grant_class;
      end
      for (class_index = 0; class_index < 2; class_index = class_index + 1) begin
        owed_total_reg[class_index] <= owed_total_step[class_index];
        promised_reg[class_index]   <= promised_step[class_index];
      end
    end
  end

  // Grant slots lost by the general class. A slot is a cycle in which a PCrdGrant could be queued.
  wire general_owed = (owed_total_reg[0] != {TOTAL_W{1'b0}});
  wire general_grant = grant_fire & ~grant_class;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_count_reg <= {HOLD_W{1'b0}};
    end else if (~general_owed | general_grant | ~reb_idle) begin
      hold_count_reg <= {HOLD_W{1'b0}};
    end else if (grant_slot & ~general_due) begin
      hold_count_reg <= hold_count_reg + 1'b1;
    end
  end

  // grant slots lost by the copy-back class
  wire copyback_owed = (owed_total_reg[1] != {TOTAL_W{1'b0}});
  wire copyback_grant = grant_fire & grant_class;

  always @(posedge clk) begin
    if (!rst_n) begin
      copyback_count_reg <= {HOLD_W{1'b0}};
    end else if (~copyback_owed | copyback_grant) begin
      copyback_count_reg <= {HOLD_W{1'b0}};
    end else if (grant_slot & ~copyback_due) begin
      copyback_count_reg <= copyback_count_reg + 1'b1;
    end
  end

  // grants held by each agent and class until the resend issues
  always @(posedge clk) begin
    if (!rst_n) begin
      for (source = 0; source < 2 * SOURCES; source = source + 1) begin
        granted_reg[source] <= {OWED_W{1'b0}};
      end
    end else begin
      for (source = 0; source < 2 * SOURCES; source = source + 1) begin
        granted_reg[source] <= granted_reg[source]
            + {{(OWED_W - 1) {1'b0}}, grant_event_reg[source]}
            - {{(OWED_W - 1) {1'b0}}, resend_event_reg[source]};
      end
    end
  end

  // events of this cycle for each agent and class, counted in the next
  reg [2*SOURCES-1:0] retry_event;
  reg [2*SOURCES-1:0] grant_event;
  reg [2*SOURCES-1:0] resend_event;

  always @* begin
    for (source = 0; source < SOURCES; source = source + 1) begin
      retry_event[2*source]    = retry_go & retry_onehot[source] & ~retry_copyback;
      retry_event[2*source+1]  = retry_go & retry_onehot[source] & retry_copyback;
      grant_event[2*source]    = grant_fire & grant_onehot[source] & ~grant_class;
      grant_event[2*source+1]  = grant_fire & grant_onehot[source] & grant_class;
      resend_event[2*source]   = new_go & pick_promise & pick_onehot[source] & ~pick_copyback;
      resend_event[2*source+1] = new_go & pick_promise & pick_onehot[source] & pick_copyback;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      retry_event_reg  <= {(2 * SOURCES) {1'b0}};
      grant_event_reg  <= {(2 * SOURCES) {1'b0}};
      resend_event_reg <= {(2 * SOURCES) {1'b0}};
    end else begin
      retry_event_reg  <= retry_event;
      grant_event_reg  <= grant_event;
      resend_event_reg <= resend_event;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      retry_rr_reg[0] <= {`CHX_AGENT_W{1'b0}};
      retry_rr_reg[1] <= {`CHX_AGENT_W{1'b0}};
      retry_pref_reg  <= 1'b0;
    end else if (retry_go) begin
      retry_rr_reg[retry_copyback] <= retry_agent + 1'b1;
      retry_pref_reg <= ~retry_copyback;
    end
  end

endmodule
