// Register window of one slice, written from the register table of the specification

typedef enum int {
  REG_RO,
  REG_RW,
  REG_W1C,
  REG_WC,
  REG_WO
} reg_access_t;

typedef struct {
  string               name;
  bit [31:0]           reset;
  bit [31:0]           rw_mask;         // stored read-write bits
  bit [31:0]           w1c_mask;        // write-1-to-clear bits
  bit [31:0]           ro_mask;         // read-only bits the design drives
  reg_access_t access;                  // WC and WO act on the whole register
  bit                  volatile_value;
  bit                  config_reg;
} reg_desc_t;

class chx_reg_model;
  static reg_desc_t        desc[int];
  bit               [31:0] value[int];
  int                      slice;

  // offsets
  localparam int ID = 'h000, CTRL = 'h004, SCRUB_INTERVAL = 'h008, STATUS = 'h00c, FAULT_CAUSE = 'h010;
  localparam int IRQ_ENABLE = 'h014, IRQ_STATUS = 'h018;
  localparam int INJ_ARRAY_SET = 'h040, INJ_ARRAY = 'h044, INJ_CMP = 'h048, INJ_PIPE = 'h04c, INJ_ARM = 'h050;
  localparam int INJ_DATA = 'h054;
  localparam int CE_LOG = 'h080, UE_LOG = 'h084, AXI_LOG = 'h088, PROTO_LOG = 'h08c;
  localparam int DCE_LOG = 'h090, DCE_ADDR = 'h094, DUE_LOG = 'h098, DUE_ADDR = 'h09c;
  localparam int CE_COUNT = 'h0c0, UE_COUNT = 'h0c4, AXI_ERR_COUNT = 'h0c8, PROTO_ERR_COUNT = 'h0cc;
  localparam int RETRY_COUNT = 'h0d0, DCE_COUNT = 'h0d4, DUE_COUNT = 'h0d8, QUAR_ENTRY0 = 'h100;

  // interrupt sources
  localparam int IRQ_CE = 0, IRQ_UE = 1, IRQ_AXI = 2, IRQ_PROTO = 3, IRQ_INJ = 4, IRQ_DCE = 5;
  localparam int IRQ_DUE = 6;
  localparam bit [31:0] IRQ_MASK = 32'h7f;

  // STATUS bits
  localparam int ST_READY = 0, ST_FENCE = 1, ST_FAULT = 2, ST_ARRAY_FIRED = 8, ST_CMP_FIRED = 9;
  localparam int ST_PIPE_FIRED = 10, ST_CMP_SEEN = 11, ST_DATA_FIRED = 12;

  // FAULT_CAUSE bits and the line-data log ports
  localparam int CAUSE_DIVERGENCE = 0, CAUSE_PORT_BUF = 1, CAUSE_CONFIG = 2, CAUSE_QUARANTINE = 3;
  localparam int CAUSE_DATA_UE = 4, CAUSE_DATA_ADDR = 5;
  localparam int DPORT_W = 0, DPORT_MDAT = 1, DPORT_MERGE = 2, DPORT_ARRAY = 3;

  static function void add(int offset, string name, bit [31:0] reset, reg_access_t access,
                           bit [31:0] rw, bit [31:0] w1c, bit [31:0] ro, bit volatile_value,
                           bit config_reg);
    desc[offset] = '{
        name: name,
        reset: reset,
        rw_mask: rw,
        w1c_mask: w1c,
        ro_mask: ro,
        access : access,
        volatile_value: volatile_value,
        config_reg: config_reg
    };
  endfunction

  static function void build_table();
    if (desc.size() > 0) return;
    add(ID, "ID", 32'h43480100, REG_RO, 0, 0, 32'hffffffff, 0, 0);
    add(CTRL, "CTRL", 0, REG_RW, 32'h1, 0, 0, 0, 1);
    add(SCRUB_INTERVAL, "SCRUB_INTERVAL", 32'h100, REG_RW, 32'hffff, 0, 0, 0, 1);
    add(STATUS, "STATUS", 0, REG_RO, 0, 0, 32'h1f77, 1, 0);
    add(FAULT_CAUSE, "FAULT_CAUSE", 0, REG_RO, 0, 0, 32'h3f3f, 1, 0);
    add(IRQ_ENABLE, "IRQ_ENABLE", 0, REG_RW, IRQ_MASK, 0, 0, 0, 1);
    add(IRQ_STATUS, "IRQ_STATUS", 0, REG_W1C, 0, IRQ_MASK, 0, 1, 0);
    add(INJ_ARRAY_SET, "INJ_ARRAY_SET", 0, REG_RW, 32'h3ff, 0, 0, 0, 1);
    add(INJ_ARRAY, "INJ_ARRAY", 0, REG_RW, 32'h003f3ff7, 0, 0, 0, 1);
    add(INJ_CMP, "INJ_CMP", 0, REG_RW, 32'h1f, 0, 0, 0, 1);
    add(INJ_PIPE, "INJ_PIPE", 0, REG_RW, 32'hffffb3ff, 0, 0, 0, 1);
    add(INJ_ARM, "INJ_ARM", 0, REG_WO, 0, 0, 0, 0, 0);
    add(INJ_DATA, "INJ_DATA", 0, REG_RW, 32'h0017ffff, 0, 0, 0, 1);
    add(CE_LOG, "CE_LOG", 0, REG_W1C, 0, 32'h1, 32'h03ff7ff6, 1, 0);
    add(UE_LOG, "UE_LOG", 0, REG_W1C, 0, 32'h1, 32'h03ff7ff6, 1, 0);
    add(AXI_LOG, "AXI_LOG", 0, REG_W1C, 0, 32'h1, 32'h1f36, 1, 0);
    add(PROTO_LOG, "PROTO_LOG", 0, REG_W1C, 0, 32'h1, 32'h000773f2, 1, 0);
    add(DCE_LOG, "DCE_LOG", 0, REG_W1C, 0, 32'h1, 32'h0000ff7e, 1, 0);
    add(DCE_ADDR, "DCE_ADDR", 0, REG_RO, 0, 0, 32'hffffffff, 1, 0);
    add(DUE_LOG, "DUE_LOG", 0, REG_W1C, 0, 32'h1, 32'h0000fffe, 1, 0);
    add(DUE_ADDR, "DUE_ADDR", 0, REG_RO, 0, 0, 32'hffffffff, 1, 0);
    add(CE_COUNT, "CE_COUNT", 0, REG_WC, 0, 0, 32'hffffffff, 1, 0);
    add(UE_COUNT, "UE_COUNT", 0, REG_WC, 0, 0, 32'hffffffff, 1, 0);
    add(AXI_ERR_COUNT, "AXI_ERR_COUNT", 0, REG_WC, 0, 0, 32'hffffffff, 1, 0);
    add(PROTO_ERR_COUNT, "PROTO_ERR_COUNT", 0, REG_WC, 0, 0, 32'hffffffff, 1, 0);
    add(RETRY_COUNT, "RETRY_COUNT", 0, REG_WC, 0, 0, 32'hffffffff, 1, 0);
    add(DCE_COUNT, "DCE_COUNT", 0, REG_WC, 0, 0, 32'hffffffff, 1, 0);
    add(DUE_COUNT, "DUE_COUNT", 0, REG_WC, 0, 0, 32'hffffffff, 1, 0);
    for (int n = 0; n < 4; n++)
    add(QUAR_ENTRY0 + 4 * n, $sformatf("QUAR_ENTRY%0d", n), 0, REG_RO, 0, 0, 32'h03ff0003, 1, 0);
  endfunction

  function new(int slice);
    this.slice = slice;
    build_table();
    reset();
  endfunction

  function void reset();
    foreach (desc[o]) value[o] = desc[o].reset;
  endfunction

  static function bit mapped(int offset);
    return desc.exists(offset & 'hffc);
  endfunction

  static function bit [31:0] strobe_mask(bit [3:0] strb);
    bit [31:0] m;
    for (int b = 0; b < 4; b++) m[b*8+:8] = {8{strb[b]}};
    return m;
  endfunction

  // Value that a read returns now
  function bit [31:0] read(int offset);
    offset &= 'hffc;
    if (!mapped(offset)) return 0;
    if (desc[offset].access == REG_WO) return 0;
    return value[offset];
  endfunction

  // A completed write; returns 1 if the transfer gets PSLVERR
  function bit write(int offset, bit [31:0] data, bit [3:0] strb);
    bit [31:0] m = strobe_mask(strb);
    offset &= 'hffc;
    if (!mapped(offset)) return 1;
    case (desc[offset].access)
      REG_RW:
      value[offset] = (value[offset] & ~(m & desc[offset].rw_mask)) | (data & m & desc[offset].rw_mask);
      REG_W1C: begin
        bit [31:0] clear = data & m & desc[offset].w1c_mask;
        value[offset] &= ~clear;
        // a log's VALID takes OVERFLOW with it
        if (offset inside {CE_LOG, UE_LOG, AXI_LOG, PROTO_LOG, DCE_LOG, DUE_LOG} && clear[0])
          value[offset][1] = 0;
      end
      REG_WC: if (strb != 0) value[offset] = 0;
      REG_WO: if (offset == INJ_ARM && strb[0]) arm(data[3:0]);
      default: ;
    endcase
    return 0;
  endfunction

  // Arming clears the matching done flags
  function void arm(bit [3:0] which);
    if (which[0]) value[STATUS][ST_ARRAY_FIRED] = 0;
    if (which[3]) value[STATUS][ST_DATA_FIRED] = 0;
    if (which[1]) begin
      value[STATUS][ST_CMP_FIRED] = 0;
      value[STATUS][ST_CMP_SEEN]  = 0;
    end
    if (which[2]) value[STATUS][ST_PIPE_FIRED] = 0;
  endfunction

  function bit irq();
    return (value[IRQ_STATUS] & value[IRQ_ENABLE] & IRQ_MASK) != 0;
  endfunction

  function void count(int offset, int n = 1);
    longint unsigned v = longint'(value[offset]) + n;
    value[offset] = v > 64'hffffffff ? 32'hffffffff : 32'(v);
  endfunction

  function void log(int offset, bit [31:0] fields);
    bit overflow = value[offset][0];
    value[offset] = (fields & desc[offset].ro_mask) | 32'h1;
    value[offset][1] = overflow;
  endfunction

  // events

  // One entry's tag error, as a pass that finds no other reports it
  function void ecc_event(bit uncorrectable, int set, int way, int syndrome, bit index);
    int none[int];
    int one [int];
    one[way] = syndrome;
    if (uncorrectable) ecc_pass(set, none, one, index);
    else ecc_pass(set, one, none, 0);
  endfunction

  // Everything one pass reports, as syndromes by way. Each log takes the lowest way of its
  // kind, and each counter adds every entry of its kind. A row-address mismatch is one
  // uncorrectable error with INDEX set, and the row's corrected entries are not reported.
  function void ecc_pass(int set, int corrected[int], int uncorrectable[int], bit index);
    int way = 0;
    if (index) begin
      void'(uncorrectable.first(way));
      log(UE_LOG, {
          6'h0,
          10'(set),
          1'b0,
          7'(uncorrectable.exists(way) ? uncorrectable[way] : 0),
          4'(way),
          4'h4
          });
      count(UE_COUNT);
      value[IRQ_STATUS][IRQ_UE] = 1;
      return;
    end
    if (corrected.first(way)) begin
      log(CE_LOG, {6'h0, 10'(set), 1'b0, 7'(corrected[way]), 4'(way), 4'h0});
      count(CE_COUNT, corrected.num());
      value[IRQ_STATUS][IRQ_CE] = 1;
    end
    if (uncorrectable.first(way)) begin
      log(UE_LOG, {6'h0, 10'(set), 1'b0, 7'(uncorrectable[way]), 4'(way), 4'h0});
      count(UE_COUNT, uncorrectable.num());
      value[IRQ_STATUS][IRQ_UE] = 1;
    end
  endfunction

  function void axi_event(bit write, int id, int resp);
    bit [31:0] f = {19'h0, 5'(id), 2'b0, 2'(resp), 1'b0, write, 2'b0};
    log(AXI_LOG, f);
    count(AXI_ERR_COUNT);
    value[IRQ_STATUS][IRQ_AXI] = 1;
  endfunction

  function void proto_event(int agent, int chan, int opcode, int reason);
    bit [31:0] f = {13'h0, 3'(reason), 1'b0, 3'(opcode), 2'b0, 2'(chan), 4'(agent), 4'h0};
    log(PROTO_LOG, f);
    count(PROTO_ERR_COUNT);
    value[IRQ_STATUS][IRQ_PROTO] = 1;
  endfunction

  function void retry_event();
    count(RETRY_COUNT);
  endfunction

  // One line-data word through a decoder. A corrected word goes to DCE_LOG, an uncorrectable or
  // mismatched one to DUE_LOG. The address field is PA[39:8], line address bits 33:2, and the
  // array test logs address 0.
  function void data_event(bit uncorrectable, bit mismatch, int port, bit [33:0] line, int beat,
                           int word, bit [7:0] syndrome);
    bit [31:0] f = {16'h0, syndrome, mismatch, 2'(word), 1'(beat), 2'(port), 2'b00};
    bit [31:0] addr = port == DPORT_ARRAY ? 32'h0 : line[33:2];
    if (!uncorrectable && !mismatch) begin
      f[7] = 0;
      log(DCE_LOG, f);
      value[DCE_ADDR] = addr;
      count(DCE_COUNT);
      value[IRQ_STATUS][IRQ_DCE] = 1;
    end else begin
      log(DUE_LOG, f);
      value[DUE_ADDR] = addr;
      count(DUE_COUNT);
      value[IRQ_STATUS][IRQ_DUE] = 1;
    end
  endfunction

  // Data array test of the spare line done
  function void data_test_done();
    value[STATUS][ST_DATA_FIRED] = 1;
    value[IRQ_STATUS][IRQ_INJ]   = 1;
  endfunction

  // 0 array, 1 comparator, 2 pipeline, 3 comparator mismatch seen
  function void inj_event(int kind);
    case (kind)
      0: value[STATUS][ST_ARRAY_FIRED] = 1;
      1: value[STATUS][ST_CMP_FIRED] = 1;
      2: value[STATUS][ST_PIPE_FIRED] = 1;
      default: value[STATUS][ST_CMP_SEEN] = 1;
    endcase
    value[IRQ_STATUS][IRQ_INJ] = 1;
  endfunction

  function void set_status(bit ready, bit fence, bit fault);
    value[STATUS][ST_READY] = ready;
    value[STATUS][ST_FENCE] = fence;
    value[STATUS][ST_FAULT] = fault;
  endfunction

  // First cause is kept, later causes only add to SEEN
  function void fatal_event(bit [5:0] causes);
    if (value[FAULT_CAUSE][5:0] == 0) value[FAULT_CAUSE][13:8] = causes;
    value[FAULT_CAUSE][5:0] |= causes;
    set_status(value[STATUS][ST_READY], 1, 1);
  endfunction

  // Offsets that the table leaves unmapped, one or two from each gap
  static function void unmapped_offsets(ref int list[$]);
    list = '{'h01c, 'h03c, 'h058, 'h07c, 'h0a0, 'h0bc, 'h0dc, 'h0fc, 'h110, 'h200, 'h800, 'hffc};
  endfunction
endclass

// Test hooks of the specification, applied by the top level at the next falling edge. Applied
// holds the cycle in which the forced or deposited value was first in effect.
class chx_hook;
  static string                  name;
  static int                     slice      = -1;
  static int                     index;
  static bit              [31:0] value;
  static longint unsigned        applied;

  // line-data hooks: a bank, up to two code bits, a word to look for and what was found
  static int                     bank;
  static int                     column     = -1;
  static int                     bit0       = -1;
  static int                     bit1       = -1;
  static int                     word;
  static bit              [63:0] pattern;
  static bit              [ 7:0] byte_mask;
  static int                     result;
  static int                     hits;

  static function void request(string name, int slice, int index = 0, bit [31:0] value = 0);
    chx_hook::name = name;
    chx_hook::index = index;
    chx_hook::value = value;
    chx_hook::applied = 0;
    chx_hook::slice = slice;
  endfunction

  static function void code_bits(int bank, int bit0, int bit1 = -1);
    chx_hook::bank = bank;
    chx_hook::bit0 = bit0;
    chx_hook::bit1 = bit1;
  endfunction

  static function void look_for(int bank, int word, bit [63:0] pattern, bit [7:0] byte_mask = '1);
    chx_hook::bank = bank;
    chx_hook::word = word;
    chx_hook::pattern = pattern;
    chx_hook::byte_mask = byte_mask;
  endfunction
endclass
