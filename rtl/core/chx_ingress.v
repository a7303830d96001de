// Request ingress of one core: request buffer, stage I, admission, retries and credits.
//
// Requests wait in a 16-entry buffer that keeps each agent's arrival order, and stage I issues at
// most one pass a cycle: the reset sweep while it runs, else the replay the tracker offers, else
// the oldest request of one agent in round-robin order. A request whose tracker class has no room
// gets RetryAck, and a later PCrdGrant promises its agent a tracker for the resend. No pass issues
// to the bank of the pass issued seven cycles earlier, whose row write takes the RAM port in the
// read cycle, or to the set of the pass issued one cycle earlier.

`include "chx_defines.vh"

// NUM_TRK is unused here but kept so every core unit takes the same sizes.
/* verilator lint_off UNUSEDPARAM */
module chx_ingress #(
    parameter SLICE_ID  = 0,
    parameter NUM_TRK   = `CHX_NUM_TRK,
    parameter TRK_W     = 6,
    parameter NUM_SETS  = `CHX_NUM_SETS,
    parameter SET_W     = `CHX_SET_W,
    parameter REQ_DEPTH = `CHX_REQ_DEPTH
) (
    input wire clk,
    input wire rst_n,

    // requests
    input  wire                  s_req_valid,
    input  wire [`CHX_REQ_W-1:0] s_req_flit,
    output wire                  s_req_crd,

    // pass in stage I
    output wire                    iss_valid,
    output wire [ `CHX_PASS_W-1:0] iss_kind,
    output wire [       TRK_W-1:0] iss_trk,
    output wire [`CHX_CLASS_W-1:0] iss_class,
    output wire [  `CHX_REQ_W-1:0] iss_req,
    output wire                    ram_rd_en,
    output wire [ `CHX_BANK_W-1:0] ram_rd_bank,
    output wire [`CHX_INDEX_W-1:0] ram_rd_index,

    // tracker pool and replays
    input  wire [       TRK_W:0] trk_free_count,
    input  wire [     TRK_W-1:0] trk_alloc_idx,
    input  wire                  rpl_valid,
    input  wire [     TRK_W-1:0] rpl_trk,
    input  wire [`CHX_REQ_W-1:0] rpl_req,
    output wire                  rpl_take,

    // RetryAck and PCrdGrant
    output wire                  ing_rsp_valid,
    output wire [`CHX_RSP_W-1:0] ing_rsp_flit,
    input  wire                  ing_rsp_ready,

    // issue holds
    input wire snp_hold,
    input wire ar_hold,

    // The scrubber walk is not built yet, so no scrub pass is ever issued.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire        cfg_scrub_en,
    input wire [15:0] cfg_scrub_interval,
    /* verilator lint_on UNUSEDSIGNAL */

    // acceptance events
    output wire                    acc_valid,
    output wire [       TRK_W-1:0] acc_trk,
    output wire [`CHX_AGENT_W-1:0] acc_agent,
    output wire [`CHX_TXNID_W-1:0] acc_txnid,

    output wire sweep_done
);
  /* verilator lint_on UNUSEDPARAM */

  localparam IDX_W = $clog2(REQ_DEPTH);
  localparam CRD_W = $clog2(REQ_DEPTH + 1);
  localparam SOURCES = 1 << `CHX_AGENT_W;
  localparam OWED_W = `CHX_TXNID_W + 1;
  localparam COUNT_W = TRK_W + 2;
  localparam SET_LSB = `CHX_LINE_W - `CHX_TAG_W - `CHX_SET_W;
  localparam ADDR_LSB = `CHX_REQ_EXCL - `CHX_LINE_W;
  localparam BANK_LSB = ADDR_LSB + SET_LSB;
  localparam RING = 7;
  localparam [COUNT_W-1:0] ROOM_GENERAL = `CHX_RSV_COPYBACK + `CHX_RSV_EVICT + `CHX_RSV_SCRUB;
  localparam [COUNT_W-1:0] ROOM_COPYBACK = `CHX_RSV_EVICT + `CHX_RSV_SCRUB;

  integer                    entry;
  integer                    source;
  integer                    step;
  integer                    scan;
  integer                    slot;
  integer                    shift;
  integer                    class_index;
  integer                    age;

  // request buffer
  reg     [   REQ_DEPTH-1:0] buf_valid_reg;
  reg     [  `CHX_REQ_W-1:0] buf_req_reg    [0:REQ_DEPTH-1];
  // bit other of row entry: request other is from the same agent and arrived earlier
  reg     [   REQ_DEPTH-1:0] buf_ahead_reg  [0:REQ_DEPTH-1];

  // pass history for the bank and set checks, index 0 issued one cycle ago
  reg     [        RING-1:0] ring_valid_reg;
  reg     [ `CHX_BANK_W-1:0] ring_bank_reg  [     0:RING-1];
  reg     [       SET_W-1:0] last_set_reg;

  // sweep, credits, retries
  reg     [       SET_W-1:0] sweep_set_reg;
  reg                        sweep_done_reg;
  reg     [       CRD_W-1:0] crd_owed_reg;
  reg                        crd_reg;
  reg     [             1:0] rsp_count_reg;
  reg                        rsp_head_reg;
  reg                        rsp_tail_reg;
  reg     [  `CHX_RSP_W-1:0] rsp_flit_reg   [          0:1];
  reg     [      OWED_W-1:0] owed_reg       [0:2*SOURCES-1];
  reg     [     COUNT_W-1:0] promised_reg   [          0:1];
  reg     [      OWED_W-1:0] granted_reg    [0:2*SOURCES-1];
  reg     [`CHX_AGENT_W-1:0] grant_rr_reg   [          0:1];
  reg                        grant_pref_reg;
  reg     [`CHX_AGENT_W-1:0] rr_reg;

  // bank and set checks
  function path_clear;
    input [SET_W-1:0] set;
    input write_valid;
    input [`CHX_BANK_W-1:0] write_bank;
    input last_valid;
    input [SET_W-1:0] last_set;
    begin
      path_clear = ~(write_valid & (write_bank == set[`CHX_BANK_W-1:0]))
                 & ~(last_valid & (last_set == set));
    end
  endfunction

  function [`CHX_CLASS_W-1:0] class_of;
    input [`CHX_REQ_OP_W-1:0] opcode;
    begin
      if (opcode == `CHX_OP_WRITE_BACK || opcode == `CHX_OP_EVICT) class_of = `CHX_CLASS_COPYBACK;
      else class_of = `CHX_CLASS_GENERAL;
    end
  endfunction

  // trackers that can still be given out
  wire [COUNT_W-1:0] promised_total = promised_reg[0] + promised_reg[1];
  wire [COUNT_W-1:0] free_count = {1'b0, trk_free_count};
  wire [COUNT_W-1:0] avail = (free_count > promised_total) ? free_count - promised_total
                                                            : {COUNT_W{1'b0}};

  // PCrdGrant
  reg [1:0] owed_any;
  reg [SOURCES-1:0] owed_general;
  reg [SOURCES-1:0] owed_copyback;

  always @* begin
    for (source = 0; source < SOURCES; source = source + 1) begin
      owed_general[source]  = (owed_reg[2*source] != {OWED_W{1'b0}});
      owed_copyback[source] = (owed_reg[2*source+1] != {OWED_W{1'b0}});
    end
    owed_any = {|owed_copyback, |owed_general};
  end

  wire [1:0] grant_ready = {
    owed_any[1] & (avail > ROOM_COPYBACK), owed_any[0] & (avail > ROOM_GENERAL)
  };
  // RetryAck and PCrdGrant wait in a two-entry queue. A slot is free when the queue was not
  // full at the start of the cycle, which keeps ing_rsp_ready out of stage I and still lets one
  // flit a cycle through.
  wire rsp_slot = (rsp_count_reg != 2'd2);
  wire grant_fire = sweep_done_reg & rsp_slot & (|grant_ready);
  wire grant_class = (&grant_ready) ? grant_pref_reg : grant_ready[1];
  wire [SOURCES-1:0] grant_owed = grant_class ? owed_copyback : owed_general;
  wire [`CHX_AGENT_W-1:0] grant_rr = grant_rr_reg[grant_class];
  reg [`CHX_AGENT_W-1:0] grant_agent;
  reg [`CHX_AGENT_W-1:0] grant_rotate;
  reg found;

  always @* begin
    grant_agent = {`CHX_AGENT_W{1'b0}};
    found = 1'b0;
    for (step = 0; step < SOURCES; step = step + 1) begin
      grant_rotate = grant_rr + step[`CHX_AGENT_W-1:0];
      if (!found && grant_owed[grant_rotate]) begin
        found = 1'b1;
        grant_agent = grant_rotate;
      end
    end
  end

  // admission room after this cycle's grant
  wire [COUNT_W-1:0] avail_after = avail - {{(COUNT_W - 1) {1'b0}}, grant_fire};
  wire [1:0] room = {avail_after > ROOM_COPYBACK, avail_after > ROOM_GENERAL};

  // replay
  wire hold = snp_hold | ar_hold;
  wire replay_go = sweep_done_reg & rpl_valid & ~hold & path_clear(
      rpl_req[BANK_LSB+:SET_W],
      ring_valid_reg[RING-1],
      ring_bank_reg[RING-1],
      ring_valid_reg[0],
      last_set_reg
  );

  // candidates: each agent's oldest request
  reg [REQ_DEPTH-1:0] head;
  reg [REQ_DEPTH-1:0] can_issue;
  reg [REQ_DEPTH-1:0] can_retry;
  reg [REQ_DEPTH-1:0] uses_promise;
  reg [SOURCES-1:0] agent_ready;
  reg [`CHX_AGENT_W-1:0] entry_agent;
  reg entry_class;
  reg [`CHX_CLASS_W-1:0] entry_pcrd;
  reg entry_admit;
  reg entry_allow;

  always @* begin
    agent_ready = {SOURCES{1'b0}};
    for (entry = 0; entry < REQ_DEPTH; entry = entry + 1) begin
      head[entry] = buf_valid_reg[entry] & ~|(buf_ahead_reg[entry] & buf_valid_reg);

      entry_agent = buf_req_reg[entry][`CHX_REQ_SRCID];
      entry_class = (buf_req_reg[entry][`CHX_REQ_OPCODE] == `CHX_OP_WRITE_BACK)
                  | (buf_req_reg[entry][`CHX_REQ_OPCODE] == `CHX_OP_EVICT);
      entry_pcrd = buf_req_reg[entry][`CHX_REQ_PCRDTYPE];
      entry_allow = buf_req_reg[entry][`CHX_REQ_ALLOWRETRY];
      uses_promise[entry] = ~entry_allow & (entry_pcrd == {1'b0, entry_class})
                          & (granted_reg[2*entry_agent+entry_class] != {OWED_W{1'b0}});
      // A resend without a grant of its own class is taken as a first send.
      entry_admit = uses_promise[entry] | (room[entry_class] & ~owed_any[entry_class]);

      can_issue[entry] = head[entry] & entry_admit & ~hold & ~replay_go & sweep_done_reg
                       & path_clear(
        buf_req_reg[entry][BANK_LSB+:SET_W],
        ring_valid_reg[RING-1],
        ring_bank_reg[RING-1],
        ring_valid_reg[0],
        last_set_reg
      );
      can_retry[entry] = head[entry] & ~entry_admit & ~replay_go & sweep_done_reg
                       & rsp_slot & ~grant_fire;
      if (can_issue[entry] || can_retry[entry]) agent_ready[entry_agent] = 1'b1;
    end
  end

  // round-robin between agents
  reg [`CHX_AGENT_W-1:0] pick_agent;
  reg [`CHX_AGENT_W-1:0] pick_rotate;
  reg                    pick_any;

  always @* begin
    pick_agent = {`CHX_AGENT_W{1'b0}};
    pick_any   = 1'b0;
    for (scan = 0; scan < SOURCES; scan = scan + 1) begin
      pick_rotate = rr_reg + scan[`CHX_AGENT_W-1:0];
      if (!pick_any && agent_ready[pick_rotate]) begin
        pick_any   = 1'b1;
        pick_agent = pick_rotate;
      end
    end
  end

  reg [IDX_W-1:0] pick_entry;
  reg             pick_issue;

  always @* begin
    pick_entry = {IDX_W{1'b0}};
    pick_issue = 1'b0;
    for (slot = 0; slot < REQ_DEPTH; slot = slot + 1) begin
      if ((can_issue[slot] || can_retry[slot])
          && buf_req_reg[slot][`CHX_REQ_SRCID] == pick_agent) begin
        pick_entry = slot[IDX_W-1:0];
        pick_issue = can_issue[slot];
      end
    end
  end

  wire [`CHX_REQ_W-1:0] pick_req = buf_req_reg[pick_entry];
  wire new_go = pick_any & pick_issue;
  wire retry_go = pick_any & ~pick_issue;
  wire pick_promise = uses_promise[pick_entry];
  wire [`CHX_CLASS_W-1:0] pick_class = class_of(pick_req[`CHX_REQ_OPCODE]);

  // stage I outputs
  wire sweep_go = ~sweep_done_reg;
  wire [`CHX_LINE_W-1:0] sweep_line = {
    {(`CHX_LINE_W - SET_LSB - SET_W) {1'b0}}, sweep_set_reg, SLICE_ID[SET_LSB-1:0]
  };
  wire [`CHX_REQ_W-1:0] sweep_req = {{(`CHX_REQ_W - 16 - `CHX_LINE_W) {1'b0}}, sweep_line, 16'd0};
  wire [`CHX_REQ_W-1:0] chosen_req = sweep_go ? sweep_req : (replay_go ? rpl_req : pick_req);
  wire [SET_W-1:0] chosen_set = chosen_req[BANK_LSB+:SET_W];
  wire [`CHX_SET_W-1:0] chosen_set_full;

  generate
    if (SET_W < `CHX_SET_W) begin : g_set_pad
      assign chosen_set_full = {{(`CHX_SET_W - SET_W) {1'b0}}, chosen_set};
    end else begin : g_set_full
      assign chosen_set_full = chosen_set;
    end
  endgenerate

  assign iss_valid = sweep_go | replay_go | new_go;
  assign iss_kind = sweep_go ? `CHX_PASS_SWEEP : (replay_go ? `CHX_PASS_REPLAY : `CHX_PASS_NEW);
  assign iss_trk = replay_go ? rpl_trk : trk_alloc_idx;
  assign iss_class = class_of(chosen_req[`CHX_REQ_OPCODE]);
  assign iss_req = chosen_req;
  assign rpl_take = replay_go;

  assign ram_rd_en = iss_valid;
  assign ram_rd_bank = chosen_set_full[`CHX_BANK_W-1:0];
  assign ram_rd_index = chosen_set_full[`CHX_SET_W-1:`CHX_BANK_W];

  // buffer write and release
  reg [IDX_W-1:0] free_entry;

  always @* begin
    free_entry = {IDX_W{1'b0}};
    for (shift = REQ_DEPTH - 1; shift >= 0; shift = shift - 1) begin
      if (!buf_valid_reg[shift]) free_entry = shift[IDX_W-1:0];
    end
  end

  // A flit that arrives without a credit has no entry and is dropped, and the checker flags it.
  wire accept = s_req_valid & sweep_done_reg & ~(&buf_valid_reg);
  wire release_entry = new_go | retry_go;

  always @(posedge clk) begin
    if (!rst_n) begin
      buf_valid_reg <= {REQ_DEPTH{1'b0}};
    end else begin
      if (release_entry) buf_valid_reg[pick_entry] <= 1'b0;
      if (accept) buf_valid_reg[free_entry] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      buf_req_reg[free_entry] <= s_req_flit;
      for (age = 0; age < REQ_DEPTH; age = age + 1) begin
        buf_ahead_reg[age][free_entry] <= 1'b0;
        buf_ahead_reg[free_entry][age] <= buf_valid_reg[age]
            & (buf_req_reg[age][`CHX_REQ_SRCID] == s_req_flit[`CHX_REQ_SRCID]);
      end
    end
  end

  // issue history
  always @(posedge clk) begin
    if (!rst_n) begin
      ring_valid_reg <= {RING{1'b0}};
    end else begin
      ring_valid_reg <= {ring_valid_reg[RING-2:0], iss_valid};
    end
  end

  always @(posedge clk) begin
    ring_bank_reg[0] <= ram_rd_bank;
    for (shift = 1; shift < RING; shift = shift + 1) begin
      ring_bank_reg[shift] <= ring_bank_reg[shift-1];
    end
    last_set_reg <= chosen_set;
  end

  // reset sweep, one set per cycle
  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_set_reg  <= {SET_W{1'b0}};
      sweep_done_reg <= 1'b0;
    end else if (sweep_go) begin
      sweep_set_reg <= sweep_set_reg + 1'b1;
      if (sweep_set_reg == NUM_SETS[SET_W-1:0] - 1'b1) sweep_done_reg <= 1'b1;
    end
  end

  assign sweep_done = sweep_done_reg;

  // request credits, the full depth once the sweep ends and then one per freed entry
  wire crd_pulse = sweep_done_reg & (crd_owed_reg != {CRD_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      crd_owed_reg <= {CRD_W{1'b0}};
      crd_reg      <= 1'b0;
    end else begin
      crd_reg <= crd_pulse;
      if (sweep_go && sweep_set_reg == NUM_SETS[SET_W-1:0] - 1'b1) begin
        crd_owed_reg <= REQ_DEPTH[CRD_W-1:0];
      end else begin
        crd_owed_reg <= crd_owed_reg + {{(CRD_W - 1) {1'b0}}, release_entry}
                      - {{(CRD_W - 1) {1'b0}}, crd_pulse};
      end
    end
  end

  assign s_req_crd = crd_reg;

  // RetryAck and PCrdGrant
  wire [`CHX_RSP_W-1:0] retry_flit = {
    pick_class,
    `CHX_ERR_OK,
    `CHX_ST_I,
    {`CHX_DBID_W{1'b0}},
    pick_req[`CHX_REQ_TXNID],
    pick_req[`CHX_REQ_SRCID],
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

  wire rsp_push = retry_go | grant_fire;
  wire rsp_pop = ing_rsp_valid & ing_rsp_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      rsp_count_reg <= 2'd0;
      rsp_head_reg  <= 1'b0;
      rsp_tail_reg  <= 1'b0;
    end else begin
      rsp_count_reg <= rsp_count_reg + {1'b0, rsp_push} - {1'b0, rsp_pop};
      if (rsp_push) rsp_tail_reg <= ~rsp_tail_reg;
      if (rsp_pop) rsp_head_reg <= ~rsp_head_reg;
    end
  end

  always @(posedge clk) begin
    if (retry_go) rsp_flit_reg[rsp_tail_reg] <= retry_flit;
    else if (grant_fire) rsp_flit_reg[rsp_tail_reg] <= grant_flit;
  end

  assign ing_rsp_valid = (rsp_count_reg != 2'd0);
  assign ing_rsp_flit  = rsp_flit_reg[rsp_head_reg];

  // owed retries per agent and class, promised trackers per class
  always @(posedge clk) begin
    if (!rst_n) begin
      for (source = 0; source < 2 * SOURCES; source = source + 1) begin
        owed_reg[source] <= {OWED_W{1'b0}};
      end
      promised_reg[0] <= {COUNT_W{1'b0}};
      promised_reg[1] <= {COUNT_W{1'b0}};
      grant_rr_reg[0] <= {`CHX_AGENT_W{1'b0}};
      grant_rr_reg[1] <= {`CHX_AGENT_W{1'b0}};
      grant_pref_reg  <= 1'b0;
    end else begin
      if (retry_go) begin
        owed_reg[2*pick_req[`CHX_REQ_SRCID]+pick_class[0]]
            <= owed_reg[2*pick_req[`CHX_REQ_SRCID]+pick_class[0]] + 1'b1;
      end
      if (grant_fire) begin
        owed_reg[2*grant_agent+grant_class] <= owed_reg[2*grant_agent+grant_class] - 1'b1;
        grant_rr_reg[grant_class] <= grant_agent + 1'b1;
        grant_pref_reg <= ~grant_class;
      end
      for (class_index = 0; class_index < 2; class_index = class_index + 1) begin
        promised_reg[class_index] <= promised_reg[class_index]
            + {{(COUNT_W - 1) {1'b0}}, grant_fire & (grant_class == class_index[0])}
            - {{(COUNT_W - 1) {1'b0}}, new_go & pick_promise & (pick_class[0] == class_index[0])};
      end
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
            + {{(OWED_W - 1) {1'b0}}, grant_fire & (2 * grant_agent + grant_class == source)}
            - {{(OWED_W - 1) {1'b0}}, new_go & pick_promise
                                      & (2 * pick_req[`CHX_REQ_SRCID] + pick_class[0] == source)};
      end
    end
  end

  // agent round-robin
  always @(posedge clk) begin
    if (!rst_n) begin
      rr_reg <= {`CHX_AGENT_W{1'b0}};
    end else if (pick_any) begin
      rr_reg <= pick_agent + 1'b1;
    end
  end

  // acceptance event
  reg                    acc_valid_reg;
  reg [       TRK_W-1:0] acc_trk_reg;
  reg [`CHX_AGENT_W-1:0] acc_agent_reg;
  reg [`CHX_TXNID_W-1:0] acc_txnid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_valid_reg <= 1'b0;
    end else begin
      acc_valid_reg <= replay_go | new_go;
    end
  end

  always @(posedge clk) begin
    acc_trk_reg   <= iss_trk;
    acc_agent_reg <= chosen_req[`CHX_REQ_SRCID];
    acc_txnid_reg <= chosen_req[`CHX_REQ_TXNID];
  end

  assign acc_valid = acc_valid_reg;
  assign acc_trk   = acc_trk_reg;
  assign acc_agent = acc_agent_reg;
  assign acc_txnid = acc_txnid_reg;

endmodule
