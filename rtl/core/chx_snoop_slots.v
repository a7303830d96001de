// Per-tracker data slots with requester and snoop byte masks.
//
// Each s_dat beat is held for one cycle while the tracker matches it to a transfer by TxnID and
// AGENT, and is written into its slot only if the tracker says so. Requester bytes always land,
// and snoop bytes land only where the requester has not written, so the two sources merge in
// either order. The AXI manager reads a slot combinationally to build its write beats.

`include "chx_defines.vh"

module chx_snoop_slots #(
    parameter NUM_TRK = `CHX_NUM_TRK,
    parameter TRK_W   = 6
) (
    input wire clk,
    input wire rst_n,

    input wire                  s_dat_valid,
    input wire [`CHX_DAT_W-1:0] s_dat_flit,

    // tracker's verdict on the held beat
    input wire slot_wr_valid,
    input wire slot_wr_snoop,

    input  wire                     slot_clr_valid,
    input  wire [        TRK_W-1:0] slot_clr_trk,
    input  wire [        TRK_W-1:0] slot_rd_trk,
    output wire [2*`CHX_DATA_W-1:0] slot_rd_data,
    output wire [  2*`CHX_BE_W-1:0] slot_rd_mask
);

  localparam BE_W = `CHX_BE_W;
  localparam LINE_BYTES = 2 * BE_W;

  // held beat
  // lint_off: the AGENT, DBID, STATE and ERR fields are judged by the tracker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`CHX_DAT_W-1:0] flit = s_dat_flit;
  wire [`CHX_TXNID_W-1:0] txnid = flit[`CHX_DAT_TXNID];
  /* verilator lint_on UNUSEDSIGNAL */

  reg held_valid_reg;
  reg [TRK_W-1:0] slot;
  reg beat;
  reg [BE_W-1:0] be;
  reg [`CHX_DATA_W-1:0] data;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_valid_reg <= 1'b0;
    end else begin
      held_valid_reg <= s_dat_valid;
    end
  end

  always @(posedge clk) begin
    if (s_dat_valid) begin
      slot <= txnid[TRK_W-1:0];
      beat <= flit[`CHX_DAT_BEAT];
      be   <= flit[`CHX_DAT_BE];
      data <= flit[`CHX_DAT_DATA];
    end
  end

  wire writes = held_valid_reg & slot_wr_valid;
  wire from_snoop = writes & slot_wr_snoop;
  wire from_requester = writes & ~slot_wr_snoop;
  wire clear_same = slot_clr_valid & (slot_clr_trk == slot);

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
      if (from_requester) begin
        requester_mask_reg[slot*LINE_BYTES+beat*BE_W+:BE_W] <= requester_half | be;
        snoop_mask_reg[slot*LINE_BYTES+beat*BE_W+:BE_W]     <= snoop_half;
      end
      if (from_snoop) begin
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

endmodule
