// Reference model and traffic plan of the line-data buffer testbench, written from the contract
// of the buffer's ports: bytes are tracked one by one, and the commands obey the core rules.

localparam int DB_SPARE_LINE = 64;
localparam int DB_LINES = 24;
localparam int DB_SLOTS = 1 << `CHX_RDF_W;
localparam int DB_CMD_LAT = `CHX_DBW_LAT + 2;
localparam int DB_WRD_LAT = 2;
localparam int DB_GAP = `CHX_DB_GAP;
localparam int DB_MD_MIN = 4;
localparam int DB_SWEEP = 1 << `CHX_DBL_W;

typedef logic [1:0] gen_t;

// generations count in Gray order 00 01 11 10
function automatic gen_t gray_next(gen_t gen);
  case (gen)
    2'b00:   return 2'b01;
    2'b01:   return 2'b11;
    2'b11:   return 2'b10;
    default: return 2'b00;
  endcase
endfunction

typedef logic [`CHX_DATA_W-1:0] beat_t;
typedef logic [`CHX_BE_W-1:0] mask_t;
typedef logic [`CHX_LINE_W-1:0] addr_t;

typedef enum int {
  WORD_CLEAN,
  WORD_CE,
  WORD_UE,
  WORD_MISMATCH,
  WORD_SKIP
} word_status_e;

typedef struct {
  logic [`CHX_DBL_W-1:0] line;
  logic                  beat;
  gen_t                  gen;
  mask_t                 take;
  logic [3:0]            merge;
  addr_t                 addr;
} write_cmd_t;

typedef struct {
  logic [`CHX_DBL_W-1:0] line;
  logic                  beat;
  gen_t                  gen;
  mask_t                 strb;
  logic                  last;
  addr_t                 addr;
  beat_t                 data;
  word_status_e          status[4];
  int                    syndrome[4];
} w_read_t;

typedef struct {
  logic [`CHX_RDF_W-1:0] slot;
  gen_t                  gen;
  logic                  beat;
  addr_t                 addr;
  beat_t                 data;
  logic                  ce;
  logic                  ue;
  logic                  mismatch;
} md_read_t;

typedef struct {
  longint     cycle;
  logic [1:0] port;
  addr_t      addr;
  logic       beat;
  logic       dce;
  logic [1:0] dce_word;
  int         dce_syndrome;
  int         dce_count;
  logic       due;
  logic       due_mismatch;
  logic [1:0] due_word;
  int         due_syndrome;
  int         due_count;
} event_t;

// One use of a line: which bytes each write takes, in order, per beat
class line_use;
  typedef enum int {
    FULL,
    PARTIAL,
    REQ_FIRST,
    SNP_FIRST
  } kind_e;

  rand kind_e kind[2];
  rand mask_t req_mask[2];
  rand bit [3:0] word_sel[2];

  constraint kind_c {
    foreach (kind[b])
    kind[b] dist {
      FULL := 2,
      PARTIAL := 2,
      REQ_FIRST := 3,
      SNP_FIRST := 3
    };
  }
  constraint mask_c {
    foreach (req_mask[b]) {
      req_mask[b] != 0;
      req_mask[b] != '1;
    }
  }

  // takes of each write, in arrival order
  mask_t takes[2][$];

  function void post_randomize();
    for (int b = 0; b < 2; b++) begin
      mask_t mask = req_mask[b];
      // whole words now and then, so that some words are replaced without a merge
      for (int w = 0; w < 4; w++) begin
        if (word_sel[b][w]) mask[w*8+:8] = '1;
      end
      if (mask == '1) mask[0] = 1'b0;
      takes[b].delete();
      case (kind[b])
        FULL: takes[b].push_back('1);
        PARTIAL: takes[b].push_back(mask);
        REQ_FIRST: begin
          takes[b].push_back(mask);
          takes[b].push_back(~mask);
        end
        default: begin
          takes[b].push_back('1);
          takes[b].push_back(mask);
        end
      endcase
    end
  endfunction
endclass

class line_state;
  gen_t         gen;
  bit           in_use;
  addr_t        addr;
  mask_t        takes          [2] [$];
  longint       last_write     [2];
  int           writes         [2];
  bit           read_done      [2];
  beat_t        data           [2];
  mask_t        valid          [2];
  // set by a directed test: this beat now reads back with the given word status
  bit           damaged        [2];
  word_status_e damage         [2] [4];
  int           damage_syndrome[2] [4];

  function void reset();
    gen = 2'b00;
    in_use = 1'b0;
    for (int b = 0; b < 2; b++) begin
      takes[b].delete();
      last_write[b] = -100;
      writes[b] = 0;
      read_done[b] = 1'b0;
      valid[b] = '0;
      damaged[b] = 1'b0;
    end
  endfunction
endclass

// Schedule of port inputs and compared commands, the expected outputs, and the byte model
class dbuf_plan;
  longint now;
  line_state lines[DB_LINES + 1];

  // inputs by cycle
  beat_t sdat_at[longint];
  write_cmd_t dbw_at[longint];
  w_read_t wrd_at[longint];
  beat_t push_at[longint];
  md_read_t md_at[longint];

  // expected outputs by cycle
  w_read_t wq_expect[longint];
  event_t events[$];
  bit fatal_ue_at[longint];
  bit fatal_addr_at[longint];
  longint fatal_addr_from;
  longint fatal_addr_until;
  // no command is compared before this cycle (the reset sweep)
  longint quiet_until;

  // read-data FIFO: a ring, with the lap count of the push pointer
  int push_slot;
  gen_t push_lap;
  bit slot_full[DB_SLOTS];
  gen_t slot_lap[DB_SLOTS];
  beat_t slot_data[DB_SLOTS];
  longint slot_push[DB_SLOTS];
  longint slot_free_from[DB_SLOTS];
  md_read_t slot_damage[DB_SLOTS];
  bit slot_damaged[DB_SLOTS];

  int writes_done;
  int merges_done;
  int reads_done;
  int pushes_done;
  int md_done;

  function new();
    foreach (lines[l]) lines[l] = new();
    reset(0);
  endfunction

  // The buffer keeps its contents over a reset and every core generation returns to 0.
  function void reset(longint cycle);
    now = cycle;
    foreach (lines[l]) lines[l].reset();
    sdat_at.delete();
    dbw_at.delete();
    wrd_at.delete();
    push_at.delete();
    md_at.delete();
    wq_expect.delete();
    events.delete();
    fatal_ue_at.delete();
    fatal_addr_at.delete();
    fatal_addr_from = -1;
    fatal_addr_until = -1;
    quiet_until = cycle + DB_SWEEP;
    push_slot = 0;
    push_lap = 2'b00;
    foreach (slot_full[s]) begin
      slot_full[s] = 1'b0;
      slot_lap[s] = 2'b00;
      slot_free_from[s] = 0;
      slot_damaged[s] = 1'b0;
    end
  endfunction

  function beat_t random_beat();
    beat_t value;
    for (int i = 0; i < `CHX_DATA_W; i += 32) value[i+:32] = $urandom;
    return value;
  endfunction

  //------------------------------------------------------------------------------------------
  // Buffer writes

  function void allocate(int line, line_use use_plan);
    line_state state = lines[line];
    state.gen = gray_next(state.gen);
    state.in_use = 1'b1;
    state.addr = {$urandom, 2'b00};
    for (int b = 0; b < 2; b++) begin
      state.takes[b] = use_plan.takes[b];
      state.writes[b] = 0;
      state.read_done[b] = 1'b0;
      state.valid[b] = '0;
      state.damaged[b] = 1'b0;
    end
  endfunction

  // merge bits of a write, from the bytes this use already holds
  function logic [3:0] merge_bits(int line, int beat, mask_t take);
    logic [3:0] merge;
    mask_t held = lines[line].valid[beat];
    for (int w = 0; w < 4; w++) begin
      merge[w] = (|take[w*8+:8]) && (|(held[w*8+:8] & ~take[w*8+:8]));
    end
    return merge;
  endfunction

  // Can the next write of this beat arrive at the port now?
  function bit write_fits(int line, int beat);
    line_state state = lines[line];
    longint compare = now + DB_CMD_LAT;
    logic [3:0] merge;
    if (!state.in_use || state.takes[beat].size() == 0 || sdat_at.exists(now)) return 0;
    if (now + DB_CMD_LAT < quiet_until) return 0;
    merge = merge_bits(line, beat, state.takes[beat][0]);
    return 1;
  endfunction

  // The s_dat beat arrives now and its command is compared DB_CMD_LAT cycles later.
  function write_cmd_t plan_write(int line, int beat, beat_t data);
    line_state state = lines[line];
    longint compare = now + DB_CMD_LAT;
    write_cmd_t cmd;
    mask_t take = state.takes[beat].pop_front();
    cmd.line = line;
    cmd.beat = beat;
    cmd.gen = state.gen;
    cmd.take = take;
    cmd.merge = merge_bits(line, beat, take);
    cmd.addr = state.addr;
    sdat_at[now] = data;
    dbw_at[compare] = cmd;
    for (int i = 0; i < `CHX_BE_W; i++) begin
      if (take[i]) state.data[beat][i*8+:8] = data[i*8+:8];
    end
    state.valid[beat] |= take;
    state.last_write[beat] = compare;
    state.writes[beat]++;
    writes_done++;
    if (cmd.merge != 0) merges_done++;
    return cmd;
  endfunction

  //------------------------------------------------------------------------------------------
  // W reads

  function bit read_fits(int line, int beat);
    line_state state = lines[line];
    if (!state.in_use || state.read_done[beat] || state.takes[beat].size() != 0) return 0;
    if (state.writes[beat] == 0 || now - state.last_write[beat] < DB_GAP) return 0;
    if (wrd_at.exists(now)) return 0;
    if (dbw_at.exists(now) && dbw_at[now].merge != 0) return 0;
    return 1;
  endfunction

  function w_read_t plan_read(int line, int beat);
    line_state state = lines[line];
    w_read_t   read;
    read.line = line;
    read.beat = beat;
    read.gen  = state.gen;
    read.strb = state.valid[beat];
    read.last = beat[0];
    read.addr = state.addr;
    read.data = state.data[beat];
    for (int w = 0; w < 4; w++) begin
      read.status[w]   = (|read.strb[w*8+:8]) ? WORD_CLEAN : WORD_SKIP;
      read.syndrome[w] = 0;
      if (state.damaged[beat] && read.status[w] != WORD_SKIP) begin
        read.status[w]   = state.damage[beat][w];
        read.syndrome[w] = state.damage_syndrome[beat][w];
      end
    end
    wrd_at[now] = read;
    wq_expect[now+DB_WRD_LAT] = read;
    expect_port_result(now + DB_WRD_LAT + 1, read);
    state.read_done[beat] = 1'b1;
    if (state.read_done[0] && state.read_done[1]) state.in_use = 1'b0;
    reads_done++;
    return read;
  endfunction

  //------------------------------------------------------------------------------------------
  // Read-data FIFO

  function bit push_fits();
    return now >= quiet_until && !push_at.exists(now) && !slot_full[push_slot] &&
        slot_free_from[push_slot] <= now;
  endfunction

  // an R beat handshaken now, into the slot at the push pointer
  function int plan_push(beat_t data);
    int slot = push_slot;
    push_at[now] = data;
    slot_full[slot] = 1'b1;
    slot_lap[slot] = push_lap;
    slot_data[slot] = data;
    slot_push[slot] = now;
    slot_damaged[slot] = 1'b0;
    push_slot = (push_slot + 1) % DB_SLOTS;
    if (push_slot == 0) push_lap = gray_next(push_lap);
    pushes_done++;
    return slot;
  endfunction

  function bit md_fits(int slot);
    return slot_full[slot] && now - slot_push[slot] >= DB_MD_MIN && !md_at.exists(now) &&
        now >= quiet_until;
  endfunction

  function md_read_t plan_md(int slot);
    md_read_t read;
    read.slot = slot;
    read.gen = slot_lap[slot];
    read.beat = $urandom_range(1);
    read.addr = {$urandom, 2'b01};
    read.data = slot_data[slot];
    read.ce = 1'b0;
    read.ue = 1'b0;
    read.mismatch = 1'b0;
    if (slot_damaged[slot]) begin
      read.ce = slot_damage[slot].ce;
      read.ue = slot_damage[slot].ue;
      read.mismatch = slot_damage[slot].mismatch;
    end
    md_at[now] = read;
    slot_full[slot] = 1'b0;
    slot_free_from[slot] = now + 1;
    md_done++;
    return read;
  endfunction

  // The W port decoders report the lowest corrected and the lowest failing word of a beat,
  // with the number of words of each kind.
  function void expect_port_result(longint cycle, w_read_t read);
    event_t entry;
    entry.cycle = cycle;
    entry.port = 0;
    entry.addr = read.addr;
    entry.beat = read.beat;
    entry.dce = 1'b0;
    entry.due = 1'b0;
    entry.dce_count = 0;
    entry.due_count = 0;
    for (int w = 3; w >= 0; w--) begin
      if (read.status[w] == WORD_CE) begin
        entry.dce = 1'b1;
        entry.dce_word = w;
        entry.dce_syndrome = read.syndrome[w];
        entry.dce_count++;
      end
      if (read.status[w] inside {WORD_UE, WORD_MISMATCH}) begin
        entry.due = 1'b1;
        entry.due_word = w;
        entry.due_mismatch = read.status[w] == WORD_MISMATCH;
        entry.due_syndrome = read.syndrome[w];
        entry.due_count++;
        if (read.status[w] == WORD_UE) fatal_ue_at[cycle] = 1'b1;
        else fatal_addr_at[cycle] = 1'b1;
      end
    end
    if (entry.dce || entry.due) events.push_back(entry);
  endfunction

  // one failing or corrected word of a beat
  function void expect_md_event(longint cycle, md_read_t read, bit due, bit mismatch, int count);
    event_t entry;
    entry.cycle = cycle;
    entry.port = 1;
    entry.addr = read.addr;
    entry.beat = read.beat;
    entry.dce = !due;
    entry.dce_word = 0;
    entry.dce_syndrome = -1;
    entry.dce_count = due ? 0 : count;
    entry.due = due;
    entry.due_mismatch = mismatch;
    entry.due_word = 0;
    entry.due_syndrome = -1;
    entry.due_count = due ? count : 0;
    events.push_back(entry);
  endfunction

  function void expect_event(longint cycle, bit due, bit mismatch, int port, addr_t addr, bit beat,
                             int word, int syndrome);
    event_t entry;
    entry.cycle = cycle;
    entry.port = port;
    entry.addr = addr;
    entry.beat = beat;
    entry.dce = !due;
    entry.dce_word = word;
    entry.dce_syndrome = syndrome;
    entry.dce_count = due ? 0 : 1;
    entry.due = due;
    entry.due_mismatch = mismatch;
    entry.due_word = word;
    entry.due_syndrome = syndrome;
    entry.due_count = due ? 1 : 0;
    events.push_back(entry);
  endfunction

  //------------------------------------------------------------------------------------------
  // Random traffic for one cycle

  function void random_cycle(int write_pct, int read_pct, int push_pct, int md_pct,
                             bit allocate_lines = 1'b1);
    int candidates[$];
    int pick;

    // keep about half of the lines in use
    if (allocate_lines && $urandom_range(99) < 20 && now + DB_CMD_LAT >= quiet_until) begin
      for (int l = 0; l < DB_LINES; l++) if (!lines[l].in_use) candidates.push_back(l);
      if (candidates.size() > DB_LINES / 2) begin
        line_use use_plan = new();
        pick = candidates[$urandom_range(candidates.size()-1)];
        if (!use_plan.randomize()) $fatal(1, "line use did not randomize");
        allocate(pick, use_plan);
      end
    end

    // s_dat beat, now and then one that gets no command
    if ($urandom_range(99) < write_pct) begin
      candidates.delete();
      for (int slot = 0; slot < 2 * DB_LINES; slot++) begin
        if (write_fits(slot / 2, slot % 2)) begin
          candidates.push_back(slot);
          // second writes soon after the first, so that merges meet writes still in flight
          if (lines[slot/2].writes[slot%2] != 0 &&
              now + DB_CMD_LAT - lines[slot/2].last_write[slot%2] <= 2)
            repeat (4) candidates.push_back(slot);
        end
      end
      if (candidates.size() != 0) begin
        pick = candidates[$urandom_range(candidates.size()-1)];
        void'(plan_write(pick / 2, pick % 2, random_beat()));
      end else if ($urandom_range(9) == 0 && !sdat_at.exists(now)) begin
        sdat_at[now] = random_beat();
      end
    end

    // W read, often in the first cycle the gap allows
    if ($urandom_range(99) < read_pct) begin
      candidates.delete();
      for (int slot = 0; slot < 2 * DB_LINES; slot++) begin
        if (read_fits(slot / 2, slot % 2)) begin
          candidates.push_back(slot);
          if (now - lines[slot/2].last_write[slot%2] == DB_GAP) candidates.push_back(slot);
        end
      end
      if (candidates.size() != 0) begin
        pick = candidates[$urandom_range(candidates.size()-1)];
        void'(plan_read(pick / 2, pick % 2));
      end
    end

    if ($urandom_range(99) < push_pct && push_fits()) void'(plan_push(random_beat()));

    if ($urandom_range(99) < md_pct) begin
      candidates.delete();
      for (int slot = 0; slot < DB_SLOTS; slot++) if (md_fits(slot)) candidates.push_back(slot);
      if (candidates.size() != 0) void'(plan_md(candidates[$urandom_range(candidates.size()-1)]));
    end
  endfunction
endclass
