// Request ingress of one core: request buffer, stage I, admission, retries and credits.
//
// Requests wait in a buffer that keeps each agent's arrival order. Stage I issues at most one pass
// a cycle (the reset sweep while it runs, else the urgent request if it can issue, else the replay
// the tracker offers, else a scrub step that has waited its limit, else the oldest request of one
// agent in round-robin order, else a scrub step), and only once the m_snp credit, read ID and AR
// buffer entry that its first snoop or read could need are reserved. The pick is in
// chx_ingress_pick, the wait counts and the urgent request in chx_ingress_urgent, and the admission
// rooms, RetryAck and PCrdGrant in chx_ingress_grant.

`include "chx_defines.vh"

module chx_ingress #(
    parameter SLICE_ID  = 0,
    parameter NUM_TRK   = `CHX_NUM_TRK,
    parameter TRK_W     = 6,
    parameter NUM_SETS  = `CHX_NUM_SETS,
    parameter SET_W     = `CHX_SET_W,
    parameter REQ_DEPTH = `CHX_REQ_DEPTH,
    // rows that the shell's line-data buffer poisons after reset, one per cycle
    parameter DATA_ROWS = 1 << `CHX_DBL_W,
    // cycles a candidate waits, able to issue but for bank, set and pick, before it is due
    parameter DUE       = 32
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
    input  wire                  reb_idle,

    // RetryAck and PCrdGrant
    output wire                  ing_rsp_valid,
    output wire [`CHX_RSP_W-1:0] ing_rsp_flit,
    input  wire                  ing_rsp_ready,

    // first snoop and first read reservations, with their rooms from registered counts
    input  wire snp_room,
    input  wire snp_room_early,
    input  wire snp_room_two,
    input  wire snp_age_hold,
    input  wire rd_room,
    input  wire rd_room_early,
    input  wire rd_room_two,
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
  localparam SET_LSB = `CHX_LINE_W - `CHX_TAG_W - `CHX_SET_W;
  localparam ADDR_LSB = `CHX_REQ_EXCL - `CHX_LINE_W;
  localparam BANK_LSB = ADDR_LSB + SET_LSB;
  localparam RING = 7;
  localparam SCRUB_WAIT = 32;
  localparam SCRUB_WAIT_W = 6;

  integer                   entry;
  integer                   slot;
  integer                   shift;
  integer                   age;

  // request buffer
  reg     [  REQ_DEPTH-1:0] buf_valid_reg;
  // refused while its class had RETRY_LIMIT retries out, and out of its agent's order since
  reg     [  REQ_DEPTH-1:0] held_reg;
  reg     [ `CHX_REQ_W-1:0] buf_req_reg    [0:REQ_DEPTH-1];
  // bit other of row entry: request other is from the same agent and arrived earlier
  reg     [  REQ_DEPTH-1:0] buf_ahead_reg  [0:REQ_DEPTH-1];

  // pass history for the bank and set checks, index 0 issued one cycle ago
  reg     [       RING-1:0] ring_valid_reg;
  reg     [`CHX_BANK_W-1:0] ring_bank_reg  [     0:RING-1];
  reg     [      SET_W-1:0] last_set_reg;

  // sweep and credits
  reg     [      SET_W-1:0] sweep_set_reg;
  reg                       sweep_done_reg;
  reg     [      CRD_W-1:0] crd_owed_reg;
  reg                       crd_reg;

  // sweep still issuing passes, and its last cycle
  wire                      sweep_passing;
  wire                      sweep_last;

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

  wire                    snoop_ok = snp_room & ~snp_age_hold;
  wire                    read_ok = rd_room & ~rd_age_hold;

  // admission rooms, retries and grants
  wire [             1:0] room;
  wire                    room_error;
  wire [             2:0] spare_one;
  wire [             2:0] spare_two;
  wire [             1:0] retry_room;
  wire [   2*SOURCES-1:0] granted;
  wire                    retry_copyback;
  wire [`CHX_TXNID_W-1:0] retry_txnid;
  wire                    retry_go;
  wire [     SOURCES-1:0] retry_onehot;
  wire                    new_go;
  wire                    pick_promise;
  wire                    pick_copyback;
  wire [     SOURCES-1:0] pick_onehot;
  reg  [   2*SOURCES-1:0] agent_refuse;
  // verilator lint_off UNUSEDSIGNAL
  reg  [  `CHX_REQ_W-1:0] pick_req;
  // verilator lint_on UNUSEDSIGNAL

  // urgent request and the holds it places
  wire [   REQ_DEPTH-1:0] urgent_entry;
  wire [       SET_W-1:0] urgent_set;
  wire [`CHX_AGENT_W-1:0] urgent_agent;
  wire                    urgent_snoop;
  wire                    urgent_read;
  wire                    urgent_resend;
  wire                    urgent_copyback;
  wire                    urgent_promise;
  wire [   REQ_DEPTH-1:0] urgent_hold;
  wire                    choice_hold;
  wire                    replay_hold;
  wire                    scrub_hold;

  chx_ingress_grant #(
      .NUM_TRK(NUM_TRK),
      .TRK_W  (TRK_W),
      .SOURCES(SOURCES)
  ) u_grant (
      .clk           (clk),
      .rst_n         (rst_n),
      .sweep_done    (sweep_done_reg),
      .reb_idle      (reb_idle),
      .trk_free_count(trk_free_count),
      .room          (room),
      .room_error    (room_error),
      .spare_one     (spare_one),
      .spare_two     (spare_two),
      .retry_room    (retry_room),
      .ev_room       (ev_room),
      .granted       (granted),
      .urgent_promise(urgent_promise),
      .agent_refuse  (agent_refuse),
      .retry_copyback(retry_copyback),
      .retry_txnid   (retry_txnid),
      .retry_go      (retry_go),
      .retry_onehot  (retry_onehot),
      .new_go        (new_go),
      .pick_promise  (pick_promise),
      .pick_copyback (pick_copyback),
      .pick_onehot   (pick_onehot),
      .ing_rsp_valid (ing_rsp_valid),
      .ing_rsp_flit  (ing_rsp_flit),
      .ing_rsp_ready (ing_rsp_ready)
  );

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
  wire replay_snoop = ~rpl_bad & may_snoop(rpl_opcode);
  wire replay_read = ~rpl_bad & may_read(rpl_opcode);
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
  // replays or the urgent request, so a saturated slice still ends a set rebuild, whose last step
  // is a scrub pass.
  reg [SCRUB_WAIT_W-1:0] scrub_wait_reg;
  wire scrub_path = path_clear(
      scrub_set, ring_valid_reg[RING-1], ring_bank_reg[RING-1], ring_valid_reg[0], last_set_reg
  );
  wire scrub_waited = (scrub_wait_reg == SCRUB_WAIT[SCRUB_WAIT_W-1:0]);
  wire scrub_first = scrub_req & scrub_path & scrub_waited & ~scrub_hold;

  // candidates: each agent's oldest request, and its oldest held request of each class
  reg [REQ_DEPTH-1:0] head;
  reg [REQ_DEPTH-1:0] older_held;
  reg [REQ_DEPTH-1:0] path_ok;
  reg [REQ_DEPTH-1:0] admit;
  // the candidates that can issue and those refused, rooms included, for the checker
  // verilator lint_off UNUSEDSIGNAL
  reg [REQ_DEPTH-1:0] issue_base;
  reg [REQ_DEPTH-1:0] refuse;
  // verilator lint_on UNUSEDSIGNAL
  reg [REQ_DEPTH-1:0] needs_snoop;
  reg [REQ_DEPTH-1:0] needs_read;
  reg [REQ_DEPTH-1:0] hold;
  reg [REQ_DEPTH-1:0] candidate;
  reg [REQ_DEPTH-1:0] uses_promise;
  reg [REQ_DEPTH-1:0] entry_bad;
  reg [`CHX_AGENT_W-1:0] entry_agent;
  reg [`CHX_REQ_OP_W-1:0] entry_opcode;
  reg entry_class;
  reg [`CHX_CLASS_W-1:0] entry_pcrd;
  reg entry_allow;

  always @* begin
    for (entry = 0; entry < REQ_DEPTH; entry = entry + 1) begin
      entry_agent = buf_req_reg[entry][`CHX_REQ_SRCID];
      entry_opcode = buf_req_reg[entry][`CHX_REQ_OPCODE];
      entry_class = buf_copyback[entry];
      entry_pcrd = buf_req_reg[entry][`CHX_REQ_PCRDTYPE];
      entry_allow = buf_req_reg[entry][`CHX_REQ_ALLOWRETRY];
      entry_bad[entry] =
          ~request_ok(entry_opcode, entry_agent, buf_req_reg[entry][ADDR_LSB+:`CHX_BANK_W]);
      uses_promise[entry] = ~entry_bad[entry] & ~entry_allow & (entry_pcrd == {1'b0, entry_class})
                          & granted[2*entry_agent+entry_class];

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
      needs_snoop[entry] = ~entry_bad[entry] & may_snoop(entry_opcode);
      needs_read[entry] = ~entry_bad[entry] & may_read(entry_opcode);
    end
  end

  // Admission and what follows from it, apart from the terms above because the urgent request's
  // holds sit between the two. The urgent entry is admitted by the tracker it holds.
  reg [`CHX_AGENT_W-1:0] check_agent;
  reg check_class;
  reg [REQ_DEPTH-1:0] count_step;
  reg [REQ_DEPTH-1:0] issue_ready;
  reg [REQ_DEPTH-1:0] admit_general;
  reg [REQ_DEPTH-1:0] admit_copyback;
  reg [REQ_DEPTH-1:0] refuse_early;
  reg [2*SOURCES-1:0] refuse_agents;

  always @* begin
    refuse_agents = {(2 * SOURCES) {1'b0}};
    for (entry = 0; entry < REQ_DEPTH; entry = entry + 1) begin
      check_agent = buf_req_reg[entry][`CHX_REQ_SRCID];
      check_class = buf_copyback[entry];
      // A resend without a grant of its own class is taken as a first send. A request that
      // will get Comp FAULT is never retried, because its agent may not exist to resend it. It
      // takes any tracker but the scrubber's for a few cycles. Waiting for a class limit could
      // fill the buffer with such requests while granted resends wait behind them.
      admit[entry] = urgent_entry[entry]
                   | (entry_bad[entry] ? room_error : (uses_promise[entry] | room[check_class]));

      issue_base[entry] = sweep_done_reg & (~scrub_first | urgent_entry[entry]) & candidate[entry]
                        & admit[entry] & path_ok[entry] & ~urgent_hold[entry]
                        & ~(choice_hold & ~uses_promise[entry]);

      // the same without the admission rooms and the urgent entry, for the pick
      issue_ready[entry] = sweep_done_reg & ~scrub_first & candidate[entry] & path_ok[entry]
                         & ~urgent_hold[entry] & ~urgent_entry[entry];
      admit_general[entry] = ~entry_bad[entry] & ~uses_promise[entry] & ~check_class;
      admit_copyback[entry] = ~entry_bad[entry] & ~uses_promise[entry] & check_class;

      count_step[entry] = sweep_done_reg & candidate[entry] & admit[entry]
                        & (~needs_snoop[entry] | snoop_ok) & (~needs_read[entry] | read_ok);
      refuse_early[entry] = sweep_done_reg & candidate[entry] & ~urgent_entry[entry]
                          & ~uses_promise[entry] & ~entry_bad[entry] & retry_room[check_class];
      refuse[entry] = refuse_early[entry] & ~room[check_class];
      hold[entry] = sweep_done_reg & head[entry] & ~entry_bad[entry] & ~uses_promise[entry]
                  & (older_held[entry] | ~admit[entry] & ~retry_room[check_class]);
      if (refuse_early[entry]) refuse_agents[2*check_agent+check_class] = 1'b1;
    end
  end

  // The admission rooms arrive late, so they gate the agents that could refuse rather than each
  // entry.
  always @* begin
    for (shift = 0; shift < SOURCES; shift = shift + 1) begin
      agent_refuse[2*shift]   = refuse_agents[2*shift] & ~room[0];
      agent_refuse[2*shift+1] = refuse_agents[2*shift+1] & ~room[1];
    end
  end

  // bit column of row: entry column is above entry row and from the same agent
  reg [REQ_DEPTH*REQ_DEPTH-1:0] same_agent_higher;

  always @* begin
    for (entry = 0; entry < REQ_DEPTH; entry = entry + 1) begin
      for (slot = 0; slot < REQ_DEPTH; slot = slot + 1) begin
        same_agent_higher[entry*REQ_DEPTH+slot] = (slot > entry)
            && (buf_req_reg[slot][`CHX_REQ_SRCID] == buf_req_reg[entry][`CHX_REQ_SRCID]);
      end
    end
  end

  // replay readiness for each value of the late snoop and read rooms
  genvar variant;
  generate
    for (variant = 0; variant < 4; variant = variant + 1) begin : g_replay
      assign variant_replay[variant] = sweep_done_reg & rpl_valid & rpl_path
          & (rpl_bad | resources_ok(
          rpl_opcode, variant[0], variant[1]
      ));
    end
  endgenerate

  // The urgent entry can issue whenever its set is clear, as it holds its own tracker.
  wire urgent_path = path_clear(
      urgent_set, ring_valid_reg[RING-1], ring_bank_reg[RING-1], ring_valid_reg[0], last_set_reg
  );
  wire urgent_ready = sweep_done_reg & urgent_path & |(urgent_entry & candidate);
  wire [2:0] room_ok = {room_error, room} & {3{~choice_hold}};

  // issue pick
  reg [REQ_DEPTH*`CHX_AGENT_W-1:0] entry_agents;
  reg [REQ_DEPTH*SET_W-1:0] entry_sets;
  wire pick_any;
  wire [REQ_DEPTH-1:0] pick_select;
  wire [REQ_DEPTH-1:0] pick_choice;
  wire [SET_W-1:0] pick_set;
  wire pick_snoop;
  wire pick_read;

  always @* begin
    for (entry = 0; entry < REQ_DEPTH; entry = entry + 1) begin
      entry_agents[entry*`CHX_AGENT_W+:`CHX_AGENT_W] = buf_req_reg[entry][`CHX_REQ_SRCID];
      entry_sets[entry*SET_W+:SET_W] = buf_req_reg[entry][BANK_LSB+:SET_W];
    end
  end

  chx_ingress_pick #(
      .SET_W    (SET_W),
      .REQ_DEPTH(REQ_DEPTH),
      .SOURCES  (SOURCES)
  ) u_pick (
      .clk              (clk),
      .rst_n            (rst_n),
      .issue_ready      (issue_ready),
      .admit_now        (uses_promise),
      .admit_general    (admit_general),
      .admit_copyback   (admit_copyback),
      .admit_error      (entry_bad),
      .room_ok          (room_ok),
      .needs_snoop      (needs_snoop),
      .needs_read       (needs_read),
      .entry_agent      (entry_agents),
      .entry_set        (entry_sets),
      .entry_promise    (uses_promise),
      .entry_copyback   (buf_copyback),
      .urgent_entry     (urgent_entry),
      .urgent_ready     (urgent_ready),
      .urgent_snoop     (urgent_snoop),
      .urgent_read      (urgent_read),
      .urgent_resend    (urgent_resend),
      .urgent_copyback  (urgent_copyback),
      .urgent_set       (urgent_set),
      .urgent_agent     (urgent_agent),
      .same_agent_higher(same_agent_higher),
      .variant_replay   (variant_replay),
      .replay_hold      (replay_hold),
      .snoop_ok         (snoop_ok),
      .read_ok          (read_ok),
      .replay_go        (replay_go),
      .pick_any         (pick_any),
      .pick_select      (pick_select),
      .pick_choice      (pick_choice),
      .pick_onehot      (pick_onehot),
      .pick_promise     (pick_promise),
      .pick_copyback    (pick_copyback),
      .pick_snoop       (pick_snoop),
      .pick_read        (pick_read),
      .pick_set         (pick_set)
  );

  // The retried entry is the refused one of the picked agent and class, the highest if there are
  // two. We select it with a one-hot mask, because the retry pick ends late in the cycle. Each
  // entry knows ahead of the pick whether it is the highest that could be refused for its agent
  // and class, and the rooms need not be applied again, as a picked class has none.
  reg [REQ_DEPTH-1:0] retry_top;
  reg [REQ_DEPTH-1:0] retry_select;
  reg [`CHX_TXNID_W-1:0] retry_txnid_or;

  always @* begin
    retry_txnid_or = {`CHX_TXNID_W{1'b0}};
    for (slot = 0; slot < REQ_DEPTH; slot = slot + 1) begin
      retry_top[slot] = refuse_early[slot] & ~|(refuse_early
          & same_agent_higher[slot*REQ_DEPTH+:REQ_DEPTH]
          & (buf_copyback[slot] ? buf_copyback : ~buf_copyback));
      retry_select[slot] = retry_top[slot] & retry_onehot[buf_req_reg[slot][`CHX_REQ_SRCID]]
                         & (buf_copyback[slot] == retry_copyback);
      retry_txnid_or = retry_txnid_or
                     | ({`CHX_TXNID_W{retry_select[slot]}} & buf_req_reg[slot][`CHX_REQ_TXNID]);
    end
  end

  // entry indices for the checker
  // verilator lint_off UNUSEDSIGNAL
  reg [IDX_W-1:0] pick_entry;
  reg [IDX_W-1:0] retry_entry;
  // verilator lint_on UNUSEDSIGNAL

  always @* begin
    pick_entry  = {IDX_W{1'b0}};
    retry_entry = {IDX_W{1'b0}};
    for (slot = 0; slot < REQ_DEPTH; slot = slot + 1) begin
      if (pick_select[slot]) pick_entry = slot[IDX_W-1:0];
      if (retry_select[slot]) retry_entry = slot[IDX_W-1:0];
    end
  end

  // The request that stage I sends takes the pick before the replay masks it, because the
  // replay selects its own request after the buffer select. The checker reads the masked one.
  reg [`CHX_REQ_W-1:0] choice_req;

  always @* begin
    pick_req   = {`CHX_REQ_W{1'b0}};
    choice_req = {`CHX_REQ_W{1'b0}};
    for (slot = 0; slot < REQ_DEPTH; slot = slot + 1) begin
      pick_req   = pick_req | ({`CHX_REQ_W{pick_select[slot]}} & buf_req_reg[slot]);
      choice_req = choice_req | ({`CHX_REQ_W{pick_choice[slot]}} & buf_req_reg[slot]);
    end
  end

  assign retry_txnid = retry_txnid_or;
  assign new_go = pick_any;

  // urgent request
  wire scrub_go;
  reg [IDX_W-1:0] free_entry;
  wire accept;
  reg [REQ_DEPTH-1:0] written;
  wire [REQ_DEPTH-1:0] leaving = (pick_select & {REQ_DEPTH{new_go}})
                               | (retry_select & {REQ_DEPTH{retry_go}});

  always @* begin
    for (slot = 0; slot < REQ_DEPTH; slot = slot + 1) begin
      written[slot] = accept & (free_entry == slot[IDX_W-1:0]);
    end
  end

  chx_ingress_urgent #(
      .SET_W    (SET_W),
      .REQ_DEPTH(REQ_DEPTH),
      .DUE      (DUE)
  ) u_urgent (
      .clk            (clk),
      .rst_n          (rst_n),
      .candidate      (candidate),
      .entry_set      (entry_sets),
      .entry_agent    (entry_agents),
      .needs_snoop    (needs_snoop),
      .needs_read     (needs_read),
      .entry_promise  (uses_promise),
      .entry_bad      (entry_bad),
      .entry_copyback (buf_copyback),
      .count_step     (count_step),
      .written        (written),
      .leaving        (leaving),
      .spare_one      (spare_one),
      .spare_two      (spare_two),
      .snoop_early    (snp_room_early & ~snp_age_hold),
      .read_early     (rd_room_early & ~rd_age_hold),
      .snoop_two      (snp_room_two),
      .read_two       (rd_room_two),
      .replay_bank    (rpl_req[BANK_LSB+:`CHX_BANK_W]),
      .replay_snoop   (replay_snoop),
      .replay_read    (replay_read),
      .scrub_waited   (scrub_waited),
      .scrub_bank     (scrub_set[`CHX_BANK_W-1:0]),
      .scrub_go       (scrub_go),
      .urgent_entry   (urgent_entry),
      .urgent_set     (urgent_set),
      .urgent_agent   (urgent_agent),
      .urgent_snoop   (urgent_snoop),
      .urgent_read    (urgent_read),
      .urgent_resend  (urgent_resend),
      .urgent_copyback(urgent_copyback),
      .urgent_promise (urgent_promise),
      .urgent_hold    (urgent_hold),
      .choice_hold    (choice_hold),
      .replay_hold    (replay_hold),
      .scrub_hold     (scrub_hold)
  );

  // scrub step in a slot that no request or replay uses
  assign scrub_go = sweep_done_reg & scrub_req & ~replay_go & ~new_go & scrub_path & ~scrub_hold;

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
  wire sweep_go = ~sweep_done_reg & sweep_passing;
  wire [SET_W-1:0] walk_set = sweep_go ? sweep_set_reg : scrub_set;
  wire [`CHX_LINE_W-1:0] walk_line = {
    {(`CHX_LINE_W - SET_LSB - SET_W) {1'b0}}, walk_set, SLICE_ID[SET_LSB-1:0]
  };
  wire [`CHX_REQ_W-1:0] walk_req = {{(`CHX_REQ_W - 16 - `CHX_LINE_W) {1'b0}}, walk_line, 16'd0};
  wire walk_go = sweep_go | scrub_go;
  wire [`CHX_REQ_W-1:0] chosen_req = walk_go ? walk_req : (replay_go ? rpl_req : choice_req);
  // The RAM set takes the short way round, the same set as chosen_req whenever a pass issues.
  wire [SET_W-1:0] chosen_set = sweep_go ? sweep_set_reg
                              : replay_go ? rpl_req[BANK_LSB+:SET_W]
                              : pick_any ? pick_set : scrub_set;
  wire [`CHX_SET_W-1:0] chosen_set_full;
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
  // the class from the pick's own copy-back flag rather than the request select
  assign iss_class = scrub_go ?
      `CHX_CLASS_SCRUB
      : sweep_go ? class_of(
          walk_req[`CHX_REQ_OPCODE]
      ) : replay_go ? class_of(
          rpl_opcode
      ) : pick_copyback ? `CHX_CLASS_COPYBACK : `CHX_CLASS_GENERAL;
  assign iss_req = chosen_req;
  assign rpl_take = replay_go;
  assign scrub_take = scrub_go;

  // Reservations from the needs of each candidate, picked alongside it, rather than decoded from
  // the picked request, which comes out of the wide buffer select late in the cycle.
  assign iss_snp_rsv = replay_go ? replay_snoop : new_go & pick_snoop;
  assign iss_rd_rsv = replay_go ? replay_read : new_go & pick_read;

  assign ram_rd_en = iss_valid;
  assign ram_rd_bank = chosen_set_full[`CHX_BANK_W-1:0];
  assign ram_rd_index = chosen_set_full[`CHX_SET_W-1:`CHX_BANK_W];

  // buffer write and release
  always @* begin
    free_entry = {IDX_W{1'b0}};
    for (shift = REQ_DEPTH - 1; shift >= 0; shift = shift - 1) begin
      if (!buf_valid_reg[shift]) free_entry = shift[IDX_W-1:0];
    end
  end

  // A flit that arrives without a credit has no entry and is dropped, and the checker flags it.
  assign accept = s_req_valid & sweep_done_reg & ~(&buf_valid_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      buf_valid_reg <= {REQ_DEPTH{1'b0}};
      held_reg      <= {REQ_DEPTH{1'b0}};
    end else begin
      buf_valid_reg <= buf_valid_reg & ~(pick_select & {REQ_DEPTH{new_go}})
                     & ~(retry_select & {REQ_DEPTH{retry_go}});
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

  // Reset sweep, one set per cycle. The line-data buffer poisons its rows from the same reset and
  // drops any command that meets its sweep, so with fewer sets than rows the count goes on in
  // laps of the sets, without passes, until its last row is written. Only then is the sweep done.
  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_set_reg  <= {SET_W{1'b0}};
      sweep_done_reg <= 1'b0;
    end else if (!sweep_done_reg) begin
      sweep_set_reg <= sweep_set_reg + 1'b1;
      if (sweep_last) sweep_done_reg <= 1'b1;
    end
  end

  wire sweep_set_last = (sweep_set_reg == NUM_SETS[SET_W-1:0] - 1'b1);

  generate
    if (DATA_ROWS > NUM_SETS) begin : g_row_laps
      localparam LAPS = (DATA_ROWS + NUM_SETS - 1) / NUM_SETS;
      localparam LAP_W = $clog2(LAPS);
      reg [LAP_W-1:0] sweep_lap_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          sweep_lap_reg <= {LAP_W{1'b0}};
        end else if (!sweep_done_reg && sweep_set_last) begin
          sweep_lap_reg <= sweep_lap_reg + 1'b1;
        end
      end

      assign sweep_passing = (sweep_lap_reg == {LAP_W{1'b0}});
      assign sweep_last = sweep_set_last & (sweep_lap_reg == LAPS[LAP_W-1:0] - 1'b1);
    end else begin : g_sets_only
      assign sweep_passing = 1'b1;
      assign sweep_last = sweep_set_last;
    end
  endgenerate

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
      if (!sweep_done_reg && sweep_last) begin
        crd_owed_reg <= REQ_DEPTH[CRD_W-1:0];
      end else begin
        crd_owed_reg <= crd_owed_reg + freed - {{(CRD_W - 1) {1'b0}}, crd_pulse};
      end
    end
  end

  assign s_req_crd = crd_reg;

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
