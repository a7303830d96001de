// Requester and snoop byte masks per tracker, and the line-data buffer's write commands.
//
// Each s_dat header is held for one cycle while the tracker matches it, and a kept beat becomes a
// write command in the next cycle. Requester bytes are always taken, snoop bytes only where the
// requester has not written, so the two sources merge in either order. A word that already holds
// bytes this beat does not replace is marked for read-modify-write in the buffer.

`include "chx_defines.vh"

module chx_snoop_slots #(
    parameter NUM_TRK = `CHX_NUM_TRK,
    parameter TRK_W   = 6
) (
    input wire clk,
    input wire rst_n,

    input wire                   s_dat_valid,
    input wire [`CHX_DATH_W-1:0] s_dat_flit,

    // tracker's verdict on the held beat
    input wire                   slot_wr_valid,
    input wire                   slot_wr_snoop,
    input wire [`CHX_LINE_W-1:0] slot_wr_addr,

    // buffer line of the held beat's tracker
    output wire [     TRK_W-1:0] map_trk,
    input  wire [`CHX_DBL_W-1:0] map_line,
    input  wire [           1:0] map_gen,

    input  wire                   slot_clr_valid,
    input  wire [      TRK_W-1:0] slot_clr_trk,
    input  wire [      TRK_W-1:0] slot_rd_trk,
    output wire [2*`CHX_BE_W-1:0] slot_rd_mask,

    // buffer write command
    output reg                     dbw_valid,
    output reg [   `CHX_DBL_W-1:0] dbw_line,
    output reg                     dbw_beat,
    output reg [              1:0] dbw_gen,
    output reg [    `CHX_BE_W-1:0] dbw_take,
    output reg [`CHX_DB_WORDS-1:0] dbw_merge,
    output reg [  `CHX_LINE_W-1:0] dbw_addr,

    // a merge may go out next cycle, so the write-back queue holds its W beat
    output wire merge_hold
);

  localparam BE_W = `CHX_BE_W;
  localparam WORDS = `CHX_DB_WORDS;
  localparam WORD_BYTES = BE_W / WORDS;
  localparam LINE_BYTES = 2 * BE_W;

  // held beat
  // lint_off: the AGENT, DBID, STATE and ERR fields are judged by the tracker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`CHX_DATH_W-1:0] flit = s_dat_flit;
  wire [`CHX_TXNID_W-1:0] txnid = flit[`CHX_DAT_TXNID];
  /* verilator lint_on UNUSEDSIGNAL */

  reg held_valid_reg;
  reg [TRK_W-1:0] slot;
  reg beat;
  reg [BE_W-1:0] be;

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
    end
  end

  assign map_trk = slot;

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
  wire [BE_W-1:0] held_half = requester_half | snoop_half;

  // A beat takes one snoop write per use. A second snoop answer with data for the same beat is
  // a protocol error elsewhere, and dropping it keeps every beat to two writes.
  wire snoop_again = |snoop_half;
  wire snoop_lands = from_snoop & ~snoop_again;

  reg [BE_W-1:0] take;
  reg [WORDS-1:0] merge;
  integer word;

  always @* begin
    take = from_requester ? be : (snoop_lands ? be & ~requester_half : {BE_W{1'b0}});
    for (word = 0; word < WORDS; word = word + 1) begin
      merge[word] = |take[word*WORD_BYTES+:WORD_BYTES] &&
          |(held_half[word*WORD_BYTES+:WORD_BYTES] & ~take[word*WORD_BYTES+:WORD_BYTES]);
    end
  end

  // Any held byte in the beat may turn into a merge, whoever the tracker says the beat is from.
  assign merge_hold = held_valid_reg & |held_half;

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
      if (snoop_lands) begin
        requester_mask_reg[slot*LINE_BYTES+beat*BE_W+:BE_W] <= requester_half;
        snoop_mask_reg[slot*LINE_BYTES+beat*BE_W+:BE_W]     <= be;
      end
    end
  end

  // write command
  always @(posedge clk) begin
    if (!rst_n) begin
      dbw_valid <= 1'b0;
      dbw_line  <= {`CHX_DBL_W{1'b0}};
      dbw_beat  <= 1'b0;
      dbw_gen   <= 2'b00;
      dbw_take  <= {BE_W{1'b0}};
      dbw_merge <= {WORDS{1'b0}};
      dbw_addr  <= {`CHX_LINE_W{1'b0}};
    end else begin
      dbw_valid <= |take;
      dbw_merge <= merge;
      if (|take) begin
        dbw_line <= map_line;
        dbw_beat <= beat;
        dbw_gen  <= map_gen;
        dbw_take <= take;
        dbw_addr <= slot_wr_addr;
      end
    end
  end

  // strobes of a queued write
  wire [LINE_BYTES-1:0] read_requester = requester_mask_reg[slot_rd_trk*LINE_BYTES+:LINE_BYTES];
  wire [LINE_BYTES-1:0] read_snoop = snoop_mask_reg[slot_rd_trk*LINE_BYTES+:LINE_BYTES];

  assign slot_rd_mask = (|read_snoop) ? {LINE_BYTES{1'b1}} : read_requester;

endmodule
