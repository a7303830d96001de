// Word checks of the W beat that the W port buffer presents. The beat's code is decoded against
// the place it was read for (line, beat, generation), and WDATA is the corrected data. Only words
// with a strobe are checked, because a word the write never touched may still hold an earlier
// use of the line. An uncorrectable or mismatched word takes every strobe of the beat away and is
// fatal, and a row index that failed at the buffer read counts as a mismatch of its words.

`include "chx_defines.vh"

module chx_lockstep_wcheck #(
    parameter PLACE_W = `CHX_DBL_W + 3
) (
    input  wire                     valid,
    input  wire                     ready,
    input  wire [ `CHX_DCODE_W-1:0] code,
    input  wire [      PLACE_W-1:0] place,
    input  wire [    `CHX_BE_W-1:0] strb,
    input  wire [`CHX_DB_WORDS-1:0] row_mismatch,
    input  wire [  `CHX_LINE_W-1:0] addr,
    output wire [  `CHX_DATA_W-1:0] data,
    output wire [    `CHX_BE_W-1:0] strb_out,

    // presented beat fails its code
    output wire data_ue,
    output wire data_mismatch,

    // word checks of a beat as it leaves
    output wire                                 wp_valid,
    output wire [            `CHX_DB_WORDS-1:0] wp_ce,
    output wire [            `CHX_DB_WORDS-1:0] wp_ue,
    output wire [            `CHX_DB_WORDS-1:0] wp_mismatch,
    output wire [`CHX_DB_WORDS*`CHX_DCHK_W-1:0] wp_syndrome,
    output wire [              `CHX_LINE_W-1:0] wp_addr,
    output wire                                 wp_beat
);

  localparam WORDS = `CHX_DB_WORDS;
  localparam WORD_BYTES = `CHX_BE_W / WORDS;

  // Word decoders
  wire [`CHX_DATA_W-1:0] decoded;
  wire [WORDS-1:0] word_ce;
  wire [WORDS-1:0] word_ue;
  wire [WORDS-1:0] word_mismatch;

  chx_data_check u_check (
      .code    (code),
      .place   (place),
      .data    (decoded),
      .syndrome(wp_syndrome),
      .ce      (word_ce),
      .ue      (word_ue),
      .mismatch(word_mismatch)
  );

  // Words with a strobe, and bytes without one leave as zero
  wire [WORDS-1:0] word_used;
  wire [`CHX_DATA_W-1:0] byte_mask;

  genvar i;
  generate
    for (i = 0; i < WORDS; i = i + 1) begin : g_used
      assign word_used[i] = |strb[i*WORD_BYTES+:WORD_BYTES];
    end
    for (i = 0; i < `CHX_BE_W; i = i + 1) begin : g_mask
      assign byte_mask[i*8+:8] = {8{strb[i]}};
    end
  endgenerate

  assign wp_ce = word_ce & word_used;
  assign wp_ue = word_ue & word_used;
  assign wp_mismatch = (word_mismatch | row_mismatch) & word_used;

  wire beat_bad = (|wp_ue) || (|wp_mismatch);

  assign data_ue = valid && (|wp_ue);
  assign data_mismatch = valid && (|wp_mismatch);
  assign data = decoded & byte_mask;
  assign strb_out = beat_bad ? {`CHX_BE_W{1'b0}} : strb;

  assign wp_valid = valid && ready;
  assign wp_addr = addr;
  assign wp_beat = place[`CHX_DBL_W];

endmodule
