// Request ingress of one core: request buffer, stage I, admission, retries and credits.
//
// Requests wait in a buffer that keeps each agent's arrival order. Stage I issues at most one pass
// a cycle (the reset sweep while it runs, else the replay the tracker offers, else the oldest
// request of one agent in round-robin order, else a scrub step), and only once the m_snp credit,
// read ID and AR buffer entry that its first snoop or read could need are reserved. Beside the
// issue pick, a second pick moves a head whose tracker class is full out of the buffer with
// RetryAck, and a grant engine sends PCrdGrant, so neither ever takes an issue slot.

`include "chx_defines.vh"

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
    output wire                  ev_room,

    // RetryAck and PCrdGrant
    output wire                  ing_rsp_valid,
    output wire [`CHX_RSP_W-1:0] ing_rsp_flit,
    input  wire                  ing_rsp_ready,

    // first snoop and first read reservations
    input  wire snp_room,
    input  wire snp_age_hold,
    input  wire rd_room,
    input  wire rd_age_hold,
    output wire iss_snp_rsv,
    output wire iss_rd_rsv,

    // scrub walk
    input  wire             scrub_req,
    input  wire [SET_W-1:0] scrub_set,
    output wire             scrub_take,

    // acceptance events
    output wire                    acc_valid,
    output wire [       TRK_W-1:0] acc_trk,
    output wire [`CHX_AGENT_W-1:0] acc_agent,
    output wire [`CHX_TXNID_W-1:0] acc_txnid,

    output wire sweep_done
);

  localparam IDX_W = $clog2(REQ_DEPTH);
  localparam CRD_W = $clog2(REQ_DEPTH + 1);
  localparam SOURCES = 1 << `CHX_AGENT_W;
  localparam OWED_W = `CHX_TXNID_W + 1;
  localparam TOTAL_W = OWED_W + `CHX_AGENT_W;
  localparam COUNT_W = TRK_W + 2;
  localparam NEED_W = TOTAL_W + 2;
  localparam SET_LSB = `CHX_LINE_W - `CHX_TAG_W - `CHX_SET_W;
  localparam ADDR_LSB = `CHX_REQ_EXCL - `CHX_LINE_W;
  localparam BANK_LSB = ADDR_LSB + SET_LSB;
  localparam RING = 7;
  localparam RSPQ_DEPTH = 4;
  localparam [NEED_W-1:0] BOUND_GENERAL = `CHX_RSV_COPYBACK + `CHX_RSV_EVICT + `CHX_RSV_SCRUB;
  localparam [NEED_W-1:0] BOUND_COPYBACK = `CHX_RSV_EVICT + `CHX_RSV_SCRUB;
  localparam [NEED_W-1:0] BOUND_ERROR = `CHX_RSV_SCRUB;
  localparam [2:0] RSPQ_FULL = RSPQ_DEPTH;
  localparam [NEED_W-1:0] RETRY_ROOM = 4;
  localparam LIMIT_W = 3;
  localparam SCRUB_WAIT = 32;
  localparam SCRUB_WAIT_W = 6;
  // Reduced sizes keep one retry out per class, so that the promises leave room above the reserves.
  localparam [COUNT_W-1:0] RETRY_LIMIT = (NUM_TRK >= 32) ? 4 : 1;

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
  // refused while its class had RETRY_LIMIT retries out, and out of its agent's order since
  reg     [   REQ_DEPTH-1:0] held_reg;
  reg     [  `CHX_REQ_W-1:0] buf_req_reg    [ 0:REQ_DEPTH-1];
  // bit other of row entry: request other is from the same agent and arrived earlier
  reg     [   REQ_DEPTH-1:0] buf_ahead_reg  [ 0:REQ_DEPTH-1];

  // pass history for the bank and set checks, index 0 issued one cycle ago
  reg     [        RING-1:0] ring_valid_reg;
  reg     [ `CHX_BANK_W-1:0] ring_bank_reg  [      0:RING-1];
  reg     [       SET_W-1:0] last_set_reg;

  // sweep, credits, retries
  reg     [       SET_W-1:0] sweep_set_reg;
  reg                        sweep_done_reg;
  reg     [       CRD_W-1:0] crd_owed_reg;
  reg                        crd_reg;
  reg     [             2:0] rsp_count_reg;
  reg     [             1:0] rsp_head_reg;
  reg     [             1:0] rsp_tail_reg;
  reg     [  `CHX_RSP_W-1:0] rsp_flit_reg   [0:RSPQ_DEPTH-1];
  reg     [      OWED_W-1:0] owed_reg       [ 0:2*SOURCES-1];
  reg     [     TOTAL_W-1:0] owed_total_reg [           0:1];
  reg     [     COUNT_W-1:0] promised_reg   [           0:1];
  reg     [      OWED_W-1:0] granted_reg    [ 0:2*SOURCES-1];
  reg     [`CHX_AGENT_W-1:0] grant_rr_reg   [           0:1];
  reg                        grant_pref_reg;
  reg     [`CHX_AGENT_W-1:0] rr_reg;
  reg     [`CHX_AGENT_W-1:0] retry_rr_reg;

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

  // what the first snoop or read of a pass could need
  function may_snoop;
    input [`CHX_REQ_OP_W-1:0] opcode;
    begin
      may_snoop = (opcode == `CHX_OP_READ_SHARED) | (opcode == `CHX_OP_READ_UNIQUE)
                | (opcode == `CHX_OP_CLEAN_UNIQUE) | (opcode == `CHX_OP_READ_ONCE)
                | (opcode == `CHX_OP_WRITE_UNIQUE);
    end
  endfunction

  function may_read;
    input [`CHX_REQ_OP_W-1:0] opcode;
    begin
      may_read = (opcode == `CHX_OP_READ_SHARED) | (opcode == `CHX_OP_READ_UNIQUE)
               | (opcode == `CHX_OP_CLEAN_UNIQUE) | (opcode == `CHX_OP_READ_ONCE);
    end
  endfunction

  // A request that ends with Comp FAULT at once holds no class count and reserves nothing.
  function request_ok;
    input [`CHX_REQ_OP_W-1:0] opcode;
    input [`CHX_AGENT_W-1:0] agent;
    input [`CHX_BANK_W-1:0] slice;
    reg cluster;
    reg io;
    begin
      cluster = agent < `CHX_NUM_CLUSTERS;
      io = (agent >= `CHX_NUM_CLUSTERS) & (agent < `CHX_NUM_AGENTS);
      request_ok = ((cluster & (may_read(opcode) & (opcode != `CHX_OP_READ_ONCE) |
                                (opcode == `CHX_OP_WRITE_BACK) | (opcode == `CHX_OP_EVICT))) |
                    (io & ((opcode == `CHX_OP_READ_ONCE) | (opcode == `CHX_OP_WRITE_UNIQUE)))) &
          (slice == SLICE_ID[`CHX_BANK_W-1:0]);
    end
  endfunction

  function resources_ok;
    input [`CHX_REQ_OP_W-1:0] opcode;
    input snoop_ok;
    input read_ok;
    begin
      resources_ok = (~may_snoop(opcode) | snoop_ok) & (~may_read(opcode) | read_ok);
    end
  endfunction

  wire snoop_ok = snp_room & ~snp_age_hold;
  wire read_ok = rd_room & ~rd_age_hold;

  // trackers that can still be given out
  wire [COUNT_W-1:0] promised_total = promised_reg[0] + promised_reg[1];
  wire [COUNT_W-1:0] free_count = {1'b0, trk_free_count};
  // The bound checker reads the available count, the logic compares bounds instead.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [COUNT_W-1:0] avail = (free_count > promised_total) ? free_count - promised_total
                                                            : {COUNT_W{1'b0}};
  /* verilator lint_on UNUSEDSIGNAL */

  // PCrdGrant
  reg [SOURCES-1:0] owed_general;
  reg [SOURCES-1:0] owed_copyback;

  always @* begin
    for (source = 0; source < SOURCES; source = source + 1) begin
      owed_general[source]  = (owed_reg[2*source] != {OWED_W{1'b0}});
      owed_copyback[source] = (owed_reg[2*source+1] != {OWED_W{1'b0}});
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

  wire [1:0] owed_any = {|owed_copyback, |owed_general};
  wire [1:0] grant_ready = {
    owed_any[1] & (free_wide > promised_wide + BOUND_COPYBACK),
    owed_any[0] & (free_wide > promised_wide + BOUND_GENERAL)
  };
  wire grant_fire = sweep_done_reg & (rsp_count_reg != RSPQ_FULL) & (|grant_ready);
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

  // Admission of a first send, counted after this cycle's grant. Owed retries count as taken,
  // so a new request gets a tracker only when every owed retry of its class can still be granted
  // after it. A general request also leaves room for the owed copy-backs.
  wire room_general = grant_fire ? (free_wide > bound_general_grant)
                                 : (free_wide > bound_general_idle);
  wire room_copyback = ~grant_fire ? (free_wide > bound_copyback_idle)
                     : grant_class ? (free_wide > bound_copyback_same)
                                   : (free_wide > bound_copyback_other);
  wire [1:0] room = {room_copyback, room_general};

  // A retry is out from its RetryAck until its resend issues. A class with RETRY_LIMIT retries
  // out sends no further RetryAck, and a head it would refuse is held in the buffer instead. The
  // limit covers promised trackers as well as owed grants, so promises can never use up the
  // trackers that held requests need to be admitted.
  wire [COUNT_W-1:0] out_general = owed_total_reg[0][COUNT_W-1:0] + promised_reg[0];
  wire [COUNT_W-1:0] out_copyback = owed_total_reg[1][COUNT_W-1:0] + promised_reg[1];
  wire [1:0] retry_room = {out_copyback < RETRY_LIMIT, out_general < RETRY_LIMIT};
  wire room_error = free_wide > promised_wide + BOUND_ERROR + {{(NEED_W - 1) {1'b0}}, grant_fire};

  // An eviction in stage D may not take a tracker that a PCrdGrant has promised.
  assign ev_room = free_wide > promised_wide + BOUND_ERROR;

  // replay
  wire [`CHX_REQ_OP_W-1:0] rpl_opcode = rpl_req[`CHX_REQ_OPCODE];
  wire rpl_bad = ~request_ok(rpl_opcode, rpl_req[`CHX_REQ_SRCID], rpl_req[ADDR_LSB+:`CHX_BANK_W]);
  wire rpl_path = path_clear(
      rpl_req[BANK_LSB+:SET_W],
      ring_valid_reg[RING-1],
      ring_bank_reg[RING-1],
      ring_valid_reg[0],
      last_set_reg
  );
  wire [3:0] variant_replay;
  wire replay_go;

  // copy-back entries, and the held requests of each class
  reg [REQ_DEPTH-1:0] buf_copyback;

  always @* begin
    for (entry = 0; entry < REQ_DEPTH; entry = entry + 1) begin
      buf_copyback[entry] = (buf_req_reg[entry][`CHX_REQ_OPCODE] == `CHX_OP_WRITE_BACK)
                          | (buf_req_reg[entry][`CHX_REQ_OPCODE] == `CHX_OP_EVICT);
    end
  end

  wire [REQ_DEPTH-1:0] held_buf_general = buf_valid_reg & held_reg & ~buf_copyback;
  wire [REQ_DEPTH-1:0] held_buf_copyback = buf_valid_reg & held_reg & buf_copyback;

  // A scrub step that has waited SCRUB_WAIT cycles goes ahead of new requests, though not of
  // replays, so a saturated slice still ends a set rebuild, whose last step is a scrub pass.
  reg [SCRUB_WAIT_W-1:0] scrub_wait_reg;
  wire scrub_path = path_clear(
      scrub_set, ring_valid_reg[RING-1], ring_bank_reg[RING-1], ring_valid_reg[0], last_set_reg
  );
  wire scrub_first = scrub_req & scrub_path & (scrub_wait_reg == SCRUB_WAIT[SCRUB_WAIT_W-1:0]);

  // candidates: each agent's oldest request, and its oldest held request of each class
  reg [REQ_DEPTH-1:0] head;
  reg [REQ_DEPTH-1:0] older_held;
  reg [REQ_DEPTH-1:0] path_ok;
  reg [REQ_DEPTH-1:0] admit;
  reg [REQ_DEPTH-1:0] issue_base;
  reg [REQ_DEPTH-1:0] needs_snoop;
  reg [REQ_DEPTH-1:0] needs_read;
  reg [REQ_DEPTH-1:0] refuse;
  reg [REQ_DEPTH-1:0] hold;
  reg [REQ_DEPTH-1:0] candidate;
  reg [REQ_DEPTH-1:0] uses_promise;
  reg [REQ_DEPTH-1:0] entry_bad;
  reg [SOURCES-1:0] agent_refuse;
  reg [`CHX_AGENT_W-1:0] entry_agent;
  reg [`CHX_REQ_OP_W-1:0] entry_opcode;
  reg entry_class;
  reg [`CHX_CLASS_W-1:0] entry_pcrd;
  reg entry_allow;

  always @* begin
    agent_refuse = {SOURCES{1'b0}};
    for (entry = 0; entry < REQ_DEPTH; entry = entry + 1) begin
      entry_agent = buf_req_reg[entry][`CHX_REQ_SRCID];
      entry_opcode = buf_req_reg[entry][`CHX_REQ_OPCODE];
      entry_class = buf_copyback[entry];
      entry_pcrd = buf_req_reg[entry][`CHX_REQ_PCRDTYPE];
      entry_allow = buf_req_reg[entry][`CHX_REQ_ALLOWRETRY];
      entry_bad[entry] =
          ~request_ok(entry_opcode, entry_agent, buf_req_reg[entry][ADDR_LSB+:`CHX_BANK_W]);
      uses_promise[entry] = ~entry_bad[entry] & ~entry_allow & (entry_pcrd == {1'b0, entry_class})
                          & (granted_reg[2*entry_agent+entry_class] != {OWED_W{1'b0}});
      // A resend without a grant of its own class is taken as a first send. A request that
      // will get Comp FAULT is never retried, because its agent may not exist to resend it. It
      // takes any tracker but the scrubber's for a few cycles. Waiting for a class limit could
      // fill the buffer with such requests while granted resends wait behind them.
      admit[entry] = entry_bad[entry] ? room_error : (uses_promise[entry] | room[entry_class]);

      // A held request no longer keeps its agent's later requests of the other class waiting,
      // as after a RetryAck. Within a class an agent's requests still go oldest first, so a head
      // behind a held request of its own class is held too. Resends and requests that end in
      // Comp FAULT never wait for held requests.
      head[entry] = buf_valid_reg[entry] & ~held_reg[entry]
                  & ~|(buf_ahead_reg[entry] & buf_valid_reg & ~held_reg);
      older_held[entry] =
          |(buf_ahead_reg[entry] & (entry_class ? held_buf_copyback : held_buf_general));
      candidate[entry] =
          (head[entry] & (entry_bad[entry] | uses_promise[entry] | ~older_held[entry]))
          | (buf_valid_reg[entry] & held_reg[entry] & ~older_held[entry]);
      path_ok[entry] = path_clear(
        buf_req_reg[entry][BANK_LSB+:SET_W],
        ring_valid_reg[RING-1],
        ring_bank_reg[RING-1],
        ring_valid_reg[0],
        last_set_reg
      );

      issue_base[entry] = sweep_done_reg & ~scrub_first & candidate[entry] & admit[entry]
                        & path_ok[entry];
      needs_snoop[entry] = ~entry_bad[entry] & may_snoop(entry_opcode);
      needs_read[entry] = ~entry_bad[entry] & may_read(entry_opcode);
      refuse[entry] = sweep_done_reg & candidate[entry] & ~admit[entry] & ~entry_bad[entry]
                    & retry_room[entry_class];
      hold[entry] = sweep_done_reg & head[entry] & ~entry_bad[entry] & ~uses_promise[entry]
                  & (older_held[entry] | ~admit[entry] & ~retry_room[entry_class]);
      if (refuse[entry]) agent_refuse[entry_agent] = 1'b1;
    end
  end

  // Issue pick, round-robin between agents: the lowest agent at or above rr_reg, else the
  // lowest one. It feeds the tag-RAM address in the same cycle, so it is built as a masked
  // find-first and a one-hot entry select rather than a rotating scan and an index mux. The
  // snoop and read rooms include credits returned in this cycle and arrive late, so we make the
  // pick for each of their four values and select one at the end.
  wire [            3:0] variant_any;
  wire [REQ_DEPTH*4-1:0] variant_select;
  wire [  SOURCES*4-1:0] variant_onehot;
  wire [    SET_W*4-1:0] variant_set;

  genvar variant;
  generate
    for (variant = 0; variant < 4; variant = variant + 1) begin : g_variant
      wire                    snoop_case = variant[0];
      wire                    read_case = variant[1];
      reg     [REQ_DEPTH-1:0] issue;
      reg     [  SOURCES-1:0] agents;
      reg     [  SOURCES-1:0] onehot;
      reg     [  SOURCES-1:0] lower;
      reg     [REQ_DEPTH-1:0] match;
      reg     [REQ_DEPTH-1:0] select;
      reg     [REQ_DEPTH-1:0] higher;
      reg     [    SET_W-1:0] set;
      integer                 index;

      assign variant_replay[variant] = sweep_done_reg & rpl_valid & rpl_path
          & (rpl_bad | resources_ok(
          rpl_opcode, snoop_case, read_case
      ));

      always @* begin
        agents = {SOURCES{1'b0}};
        for (index = 0; index < REQ_DEPTH; index = index + 1) begin
          issue[index] = issue_base[index] & (~needs_snoop[index] | snoop_case)
                       & (~needs_read[index] | read_case);
          if (issue[index]) agents[buf_req_reg[index][`CHX_REQ_SRCID]] = 1'b1;
        end
      end

      wire [SOURCES-1:0] upper = agents & ({SOURCES{1'b1}} << rr_reg);
      wire [SOURCES-1:0] pool = (|upper) ? upper : agents;

      always @* begin
        lower = {SOURCES{1'b0}};
        for (index = 0; index < SOURCES; index = index + 1) begin
          onehot[index] = pool[index] & ~|lower;
          lower[index]  = pool[index];
        end
      end

      // the picked agent's candidate, the highest entry if it has more than one
      always @* begin
        higher = {REQ_DEPTH{1'b0}};
        set    = {SET_W{1'b0}};
        for (index = REQ_DEPTH - 1; index >= 0; index = index - 1) begin
          match[index] = issue[index] & onehot[buf_req_reg[index][`CHX_REQ_SRCID]];
          select[index] = match[index] & ~|higher;
          higher[index] = match[index];
          set = set | ({SET_W{select[index]}} & buf_req_reg[index][BANK_LSB+:SET_W]);
        end
      end

      assign variant_any[variant] = |agents;
      assign variant_select[variant*REQ_DEPTH+:REQ_DEPTH] = select;
      assign variant_onehot[variant*SOURCES+:SOURCES] = onehot;
      assign variant_set[variant*SET_W+:SET_W] = set;
    end
  endgenerate

  // A replay goes first. It arrives late from the tracker, so it only blocks the pick at the end.
  wire [1:0] room_case = {read_ok, snoop_ok};
  assign replay_go = variant_replay[room_case];
  wire pick_any = variant_any[room_case] & ~replay_go;
  wire [REQ_DEPTH-1:0] pick_select = variant_select[room_case*REQ_DEPTH+:REQ_DEPTH]
                                   & {REQ_DEPTH{~replay_go}};
  wire [SOURCES-1:0] pick_onehot = variant_onehot[room_case*SOURCES+:SOURCES];
  wire [SET_W-1:0] pick_set = variant_set[room_case*SET_W+:SET_W];
  reg [`CHX_AGENT_W-1:0] pick_agent;

  always @* begin
    pick_agent = {`CHX_AGENT_W{1'b0}};
    for (scan = 0; scan < SOURCES; scan = scan + 1) begin
      if (pick_onehot[scan]) pick_agent = scan[`CHX_AGENT_W-1:0];
    end
  end

  // retry pick, its own round-robin
  reg [`CHX_AGENT_W-1:0] retry_agent;
  reg [`CHX_AGENT_W-1:0] retry_rotate;
  reg                    retry_any;

  always @* begin
    retry_agent = {`CHX_AGENT_W{1'b0}};
    retry_any   = 1'b0;
    for (scan = 0; scan < SOURCES; scan = scan + 1) begin
      retry_rotate = retry_rr_reg + scan[`CHX_AGENT_W-1:0];
      if (!retry_any && agent_refuse[retry_rotate]) begin
        retry_any   = 1'b1;
        retry_agent = retry_rotate;
      end
    end
  end

  reg [IDX_W-1:0] pick_entry;
  reg [IDX_W-1:0] retry_entry;

  always @* begin
    pick_entry  = {IDX_W{1'b0}};
    retry_entry = {IDX_W{1'b0}};
    for (slot = 0; slot < REQ_DEPTH; slot = slot + 1) begin
      if (pick_select[slot]) pick_entry = slot[IDX_W-1:0];
      if (refuse[slot] && buf_req_reg[slot][`CHX_REQ_SRCID] == retry_agent) begin
        retry_entry = slot[IDX_W-1:0];
      end
    end
  end

  reg [`CHX_REQ_W-1:0] pick_req;

  always @* begin
    pick_req = {`CHX_REQ_W{1'b0}};
    for (slot = 0; slot < REQ_DEPTH; slot = slot + 1) begin
      pick_req = pick_req | ({`CHX_REQ_W{pick_select[slot]}} & buf_req_reg[slot]);
    end
  end

  wire [`CHX_REQ_OP_W-1:0] retry_opcode = buf_req_reg[retry_entry][`CHX_REQ_OPCODE];
  wire [`CHX_TXNID_W-1:0] retry_txnid = buf_req_reg[retry_entry][`CHX_REQ_TXNID];
  wire new_go = pick_any;
  wire retry_go = retry_any & (rsp_count_reg + {2'b00, grant_fire} < RSPQ_FULL);
  wire pick_promise = |(pick_select & uses_promise);
  wire pick_copyback = |(pick_select & buf_copyback);
  wire [`CHX_CLASS_W-1:0] retry_class = class_of(retry_opcode);

  // scrub step in a slot that no request or replay uses
  wire scrub_go = sweep_done_reg & scrub_req & ~replay_go & ~new_go & scrub_path;

  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_wait_reg <= {SCRUB_WAIT_W{1'b0}};
    end else if (!scrub_req || scrub_go) begin
      scrub_wait_reg <= {SCRUB_WAIT_W{1'b0}};
    end else if (scrub_wait_reg != SCRUB_WAIT[SCRUB_WAIT_W-1:0]) begin
      scrub_wait_reg <= scrub_wait_reg + 1'b1;
    end
  end

  // stage I outputs
  wire sweep_go = ~sweep_done_reg;
  wire [SET_W-1:0] walk_set = sweep_go ? sweep_set_reg : scrub_set;
  wire [`CHX_LINE_W-1:0] walk_line = {
    {(`CHX_LINE_W - SET_LSB - SET_W) {1'b0}}, walk_set, SLICE_ID[SET_LSB-1:0]
  };
  wire [`CHX_REQ_W-1:0] walk_req = {{(`CHX_REQ_W - 16 - `CHX_LINE_W) {1'b0}}, walk_line, 16'd0};
  wire walk_go = sweep_go | scrub_go;
  wire [`CHX_REQ_W-1:0] chosen_req = walk_go ? walk_req : (replay_go ? rpl_req : pick_req);
  // The RAM set takes the short way round, the same set as chosen_req whenever a pass issues.
  wire [SET_W-1:0] chosen_set = sweep_go ? sweep_set_reg
                              : replay_go ? rpl_req[BANK_LSB+:SET_W]
                              : pick_any ? pick_set : scrub_set;
  wire [`CHX_SET_W-1:0] chosen_set_full;
  wire [`CHX_REQ_OP_W-1:0] chosen_opcode = chosen_req[`CHX_REQ_OPCODE];
  wire request_go = replay_go | new_go;

  generate
    if (SET_W < `CHX_SET_W) begin : g_set_pad
      assign chosen_set_full = {{(`CHX_SET_W - SET_W) {1'b0}}, chosen_set};
    end else begin : g_set_full
      assign chosen_set_full = chosen_set;
    end
  endgenerate

  assign iss_valid = walk_go | request_go;
  assign iss_kind = sweep_go ? `CHX_PASS_SWEEP :
                    scrub_go ? `CHX_PASS_SCRUB :
                    replay_go ? `CHX_PASS_REPLAY : `CHX_PASS_NEW;
  assign iss_trk = replay_go ? rpl_trk : trk_alloc_idx;
  assign iss_class = scrub_go ? `CHX_CLASS_SCRUB : class_of(chosen_opcode);
  assign iss_req = chosen_req;
  assign rpl_take = replay_go;
  assign scrub_take = scrub_go;
  wire chosen_ok = request_ok(
      chosen_opcode, chosen_req[`CHX_REQ_SRCID], chosen_req[ADDR_LSB+:`CHX_BANK_W]
  );

  assign iss_snp_rsv = request_go & chosen_ok & may_snoop(chosen_opcode);
  assign iss_rd_rsv = request_go & chosen_ok & may_read(chosen_opcode);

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

  always @(posedge clk) begin
    if (!rst_n) begin
      buf_valid_reg <= {REQ_DEPTH{1'b0}};
      held_reg      <= {REQ_DEPTH{1'b0}};
    end else begin
      if (new_go) buf_valid_reg[pick_entry] <= 1'b0;
      if (retry_go) buf_valid_reg[retry_entry] <= 1'b0;
      if (accept) buf_valid_reg[free_entry] <= 1'b1;
      held_reg <= held_reg | hold;
      if (accept) held_reg[free_entry] <= 1'b0;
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

  // Request credits, the full depth once the sweep ends and then one per freed entry. The first
  // credit waits until the last sweep pass no longer holds its bank, so that the first request
  // after reset issues as at an idle slice.
  reg  [2:0] settle_reg;
  wire       credit_open = (settle_reg == RING[2:0]);

  always @(posedge clk) begin
    if (!rst_n) begin
      settle_reg <= 3'd0;
    end else if (sweep_done_reg && !credit_open) begin
      settle_reg <= settle_reg + 3'd1;
    end
  end

  wire crd_pulse = credit_open & (crd_owed_reg != {CRD_W{1'b0}});
  wire [CRD_W-1:0] freed = {{(CRD_W - 1) {1'b0}}, new_go} + {{(CRD_W - 1) {1'b0}}, retry_go};

  always @(posedge clk) begin
    if (!rst_n) begin
      crd_owed_reg <= {CRD_W{1'b0}};
      crd_reg      <= 1'b0;
    end else begin
      crd_reg <= crd_pulse;
      if (sweep_go && sweep_set_reg == NUM_SETS[SET_W-1:0] - 1'b1) begin
        crd_owed_reg <= REQ_DEPTH[CRD_W-1:0];
      end else begin
        crd_owed_reg <= crd_owed_reg + freed - {{(CRD_W - 1) {1'b0}}, crd_pulse};
      end
    end
  end

  assign s_req_crd = crd_reg;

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
        owed_reg[source] <= owed_reg[source]
            + {{(OWED_W - 1) {1'b0}}, retry_go & (2 * retry_agent + retry_class[0] == source)}
            - {{(OWED_W - 1) {1'b0}}, grant_fire & (2 * grant_agent + grant_class == source)};
      end
      if (grant_fire) begin
        grant_rr_reg[grant_class] <= grant_agent + 1'b1;
        grant_pref_reg <= ~grant_class;
      end
      for (class_index = 0; class_index < 2; class_index = class_index + 1) begin
        owed_total_reg[class_index] <= owed_total_reg[class_index]
            + {{(TOTAL_W - 1) {1'b0}}, retry_go & (retry_class[0] == class_index[0])}
            - {{(TOTAL_W - 1) {1'b0}}, grant_fire & (grant_class == class_index[0])};
        promised_reg[class_index] <= promised_reg[class_index]
            + {{(COUNT_W - 1) {1'b0}}, grant_fire & (grant_class == class_index[0])}
            - {{(COUNT_W - 1) {1'b0}}, new_go & pick_promise & (pick_copyback == class_index[0])};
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
                                      & (2 * pick_req[`CHX_REQ_SRCID] + pick_copyback == source)};
      end
    end
  end

  // agent round-robin pointers
  always @(posedge clk) begin
    if (!rst_n) begin
      rr_reg       <= {`CHX_AGENT_W{1'b0}};
      retry_rr_reg <= {`CHX_AGENT_W{1'b0}};
    end else begin
      if (pick_any) rr_reg <= pick_agent + 1'b1;
      if (retry_go) retry_rr_reg <= retry_agent + 1'b1;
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
      acc_valid_reg <= request_go;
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
