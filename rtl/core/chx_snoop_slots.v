// Per-tracker data slots with requester and snoop byte masks.
//
// Each s_dat beat is written into the slot named by its TxnID. Requester bytes always land, and
// snoop bytes land only where the requester has not written, so the two sources merge in either
// order. Beats are paired per slot and source by arrival, and the second beat of a pair raises
// one ev_dat event. The AXI manager reads a slot combinationally to build its write beats.

`include "chx_defines.vh"

module chx_snoop_slots #(
    parameter NUM_TRK = `CHX_NUM_TRK,
    parameter TRK_W   = 6
) (
    input wire clk,
    input wire rst_n,

    input wire                  s_dat_valid,
    input wire [`CHX_DAT_W-1:0] s_dat_flit,

    input  wire                     slot_clr_valid,
    input  wire [        TRK_W-1:0] slot_clr_trk,
    input  wire [        TRK_W-1:0] slot_rd_trk,
    output wire [2*`CHX_DATA_W-1:0] slot_rd_data,
    output wire [  2*`CHX_BE_W-1:0] slot_rd_mask,

    output wire                     ev_dat_valid,
    output wire [        TRK_W-1:0] ev_dat_trk,
    output wire [`CHX_DAT_OP_W-1:0] ev_dat_op,
    output wire [   `CHX_ERR_W-1:0] ev_dat_err
);

  localparam BE_W = `CHX_BE_W;
  localparam LINE_BYTES = 2 * BE_W;
  localparam OP_W = `CHX_DAT_OP_W;
  localparam integer TRK_COUNT = NUM_TRK;
  localparam [`CHX_TXNID_W:0] TXNID_LIMIT = TRK_COUNT[`CHX_TXNID_W:0];
  localparam SOURCES = 2 * NUM_TRK;

  // beat fields
  // lint_off: the AGENT, DBID and STATE fields of an inbound data beat are not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`CHX_DAT_W-1:0] flit = s_dat_flit;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`CHX_TXNID_W-1:0] txnid = flit[`CHX_DAT_TXNID];
  wire [OP_W-1:0] op = flit[`CHX_DAT_OPCODE];
  wire beat = flit[`CHX_DAT_BEAT];
  wire [BE_W-1:0] be = flit[`CHX_DAT_BE];
  wire [`CHX_DATA_W-1:0] data = flit[`CHX_DAT_DATA];
  wire [`CHX_ERR_W-1:0] err = flit[`CHX_DAT_ERR];
  wire [TRK_W-1:0] slot = txnid[TRK_W-1:0];

  // A TxnID that names no tracker matches nothing, so the beat is dropped here.
  wire hit = s_dat_valid & ({1'b0, txnid} < TXNID_LIMIT);
  wire from_snoop = op == `CHX_DAT_SNP_RESP_DATA;
  wire from_requester = (op == `CHX_DAT_CB_WR_DATA) | (op == `CHX_DAT_NCB_WR_DATA);
  wire full_line_op = from_snoop | (op == `CHX_DAT_CB_WR_DATA);
  wire [TRK_W:0] source = {slot, from_snoop};
  wire clear_same = slot_clr_valid & (slot_clr_trk == slot);

  // pairing state
  reg [SOURCES-1:0] seen_reg;
  reg [SOURCES-1:0] first_beat;
  reg [SOURCES-1:0] first_bad;
  reg [SOURCES*OP_W-1:0] first_op;
  wire seen_old = ~clear_same & seen_reg[source];

  // A beat whose own fields are malformed keeps its bytes out of the slot. Only the checks that
  // need no tracker state are made here, and the tracker judges the opcode.
  wire beat_bad = (err != `CHX_ERR_OK) | (full_line_op & ~&be) |
      (seen_old & (first_beat[source] == beat));
  wire writes = hit & (from_snoop | from_requester) & ~beat_bad;

  // byte masks
  reg [NUM_TRK*LINE_BYTES-1:0] requester_mask_reg;
  reg [NUM_TRK*LINE_BYTES-1:0] snoop_mask_reg;
  wire [LINE_BYTES-1:0] requester_old =
      clear_same ? {LINE_BYTES{1'b0}} : requester_mask_reg[slot*LINE_BYTES+:LINE_BYTES];
  wire [LINE_BYTES-1:0] snoop_old =
      clear_same ? {LINE_BYTES{1'b0}} : snoop_mask_reg[slot*LINE_BYTES+:LINE_BYTES];
  wire [BE_W-1:0] requester_half =
      beat ? requester_old[LINE_BYTES-1:BE_W] : requester_old[BE_W-1:0];
  wire [BE_W-1:0] snoop_half = beat ? snoop_old[LINE_BYTES-1:BE_W] : snoop_old[BE_W-1:0];
  wire [BE_W-1:0] byte_we = {BE_W{writes}} & be & (from_requester ? {BE_W{1'b1}} : ~requester_half);

  always @(posedge clk) begin
    if (!rst_n) begin
      requester_mask_reg <= {(NUM_TRK * LINE_BYTES) {1'b0}};
      snoop_mask_reg     <= {(NUM_TRK * LINE_BYTES) {1'b0}};
    end else begin
      if (slot_clr_valid) begin
        requester_mask_reg[slot_clr_trk*LINE_BYTES+:LINE_BYTES] <= {LINE_BYTES{1'b0}};
        snoop_mask_reg[slot_clr_trk*LINE_BYTES+:LINE_BYTES]     <= {LINE_BYTES{1'b0}};
      end
      if (writes & from_requester) begin
        requester_mask_reg[slot*LINE_BYTES+beat*BE_W+:BE_W] <= requester_half | be;
        snoop_mask_reg[slot*LINE_BYTES+beat*BE_W+:BE_W]     <= snoop_half;
      end
      if (writes & from_snoop) begin
        requester_mask_reg[slot*LINE_BYTES+beat*BE_W+:BE_W] <= requester_half;
        snoop_mask_reg[slot*LINE_BYTES+beat*BE_W+:BE_W]     <= snoop_half | be;
      end
    end
  end

  // slot bytes
  reg [`CHX_DATA_W-1:0] low_beat[0:NUM_TRK-1];
  reg [`CHX_DATA_W-1:0] high_beat[0:NUM_TRK-1];
  integer byte_index;

  always @(posedge clk) begin
    for (byte_index = 0; byte_index < BE_W; byte_index = byte_index + 1) begin
      if (byte_we[byte_index] & ~beat) begin
        low_beat[slot][byte_index*8+:8] <= data[byte_index*8+:8];
      end
      if (byte_we[byte_index] & beat) begin
        high_beat[slot][byte_index*8+:8] <= data[byte_index*8+:8];
      end
    end
  end

  // slot read
  wire [LINE_BYTES-1:0] read_requester = requester_mask_reg[slot_rd_trk*LINE_BYTES+:LINE_BYTES];
  wire [LINE_BYTES-1:0] read_snoop = snoop_mask_reg[slot_rd_trk*LINE_BYTES+:LINE_BYTES];

  // Bytes never written since the slot was cleared read as zero. The main and shadow cores start
  // with different flop contents, and a stale byte on w_data would look like a divergence.
  wire [LINE_BYTES-1:0] read_written = read_requester | read_snoop;
  reg [2*`CHX_DATA_W-1:0] read_data;

  integer read_byte;

  always @* begin
    read_data = {high_beat[slot_rd_trk], low_beat[slot_rd_trk]};
    for (read_byte = 0; read_byte < LINE_BYTES; read_byte = read_byte + 1) begin
      if (!read_written[read_byte]) begin
        read_data[read_byte*8+:8] = 8'h00;
      end
    end
  end

  assign slot_rd_data = read_data;
  assign slot_rd_mask = (|read_snoop) ? {LINE_BYTES{1'b1}} : read_requester;

  // Pair beats per slot and source in arrival order, whatever their BEAT fields say. A pair with
  // a malformed beat or two different opcodes is reported with status FAULT, so a malformed beat
  // still ends its transfer and the tracker decides what to do with it.
  reg ev_dat_valid_reg;
  reg [TRK_W-1:0] ev_dat_trk_reg;
  reg [OP_W-1:0] ev_dat_op_reg;
  reg [`CHX_ERR_W-1:0] ev_dat_err_reg;

  wire pair_bad = beat_bad | first_bad[source] | (first_op[source*OP_W+:OP_W] != op);

  assign ev_dat_valid = ev_dat_valid_reg;
  assign ev_dat_trk   = ev_dat_trk_reg;
  assign ev_dat_op    = ev_dat_op_reg;
  assign ev_dat_err   = ev_dat_err_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_reg <= {SOURCES{1'b0}};
      ev_dat_valid_reg <= 1'b0;
    end else begin
      if (slot_clr_valid) begin
        seen_reg[{slot_clr_trk, 1'b0}] <= 1'b0;
        seen_reg[{slot_clr_trk, 1'b1}] <= 1'b0;
      end
      if (hit) begin
        seen_reg[source] <= ~seen_old;
      end
      ev_dat_valid_reg <= hit & seen_old;
    end
  end

  always @(posedge clk) begin
    if (hit & ~seen_old) begin
      first_beat[source] <= beat;
      first_bad[source] <= beat_bad;
      first_op[source*OP_W+:OP_W] <= op;
    end
    if (hit & seen_old) begin
      ev_dat_trk_reg <= slot;
      ev_dat_op_reg  <= op;
      ev_dat_err_reg <= pair_bad ? `CHX_ERR_FAULT : `CHX_ERR_OK;
    end
  end

endmodule
