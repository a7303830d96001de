// AXI W port buffer. Each entry holds the beat's 288-bit code as read from the line-data buffer,
// with the fold it must match (line, beat, generation), the strobes, WLAST and the line address.
// Those side fields sit in a parity-protected port buffer with duplicated pointers, and the codes
// sit beside it without parity, because the code protects itself. The presented beat is decoded
// word by word on its way out: WDATA is the corrected data, and an uncorrectable or mismatched
// word takes every strobe of the beat away and is fatal. Only words with a strobe are checked,
// because a word the write never touched may still hold an earlier use of the line. A row index
// that failed at the buffer read comes along and counts as a mismatch of its words.

`include "chx_defines.vh"

module chx_lockstep_wbuf #(
    parameter DEPTH  = `CHX_W_BUF_DEPTH,
    parameter PTR_W  = 3,
    parameter FOLD_W = `CHX_DBL_W + 3
) (
    input wire clk,
    input wire rst_n,

    input wire                     push_valid,
    input wire [ `CHX_DCODE_W-1:0] push_code,
    input wire [       FOLD_W-1:0] push_fold,
    input wire [    `CHX_BE_W-1:0] push_strb,
    input wire [`CHX_DB_WORDS-1:0] push_row_mismatch,
    input wire                     push_last,
    input wire [  `CHX_LINE_W-1:0] push_addr,

    input  wire                   fenced,
    input  wire                   allow,
    output wire                   out_valid,
    output wire [`CHX_DATA_W-1:0] out_data,
    output wire [  `CHX_BE_W-1:0] out_strb,
    output wire                   out_last,
    output wire                   out_bad,
    input  wire                   out_ready,
    output wire                   error,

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

  localparam SIDE_W = FOLD_W + `CHX_BE_W + `CHX_DB_WORDS + 1 + `CHX_LINE_W;
  localparam WORDS = `CHX_DB_WORDS;
  localparam WORD_BYTES = `CHX_BE_W / WORDS;

  // Codes, written with the side entry and read at the presented head
  reg [`CHX_DCODE_W-1:0] code_reg[0:DEPTH-1];

  wire push_taken;
  wire [PTR_W-1:0] push_slot;
  wire [PTR_W-1:0] head_slot;

  always @(posedge clk) begin
    if (push_taken) begin
      code_reg[push_slot] <= push_code;
    end
  end

  // Side fields
  wire [SIDE_W-1:0] side;
  wire [FOLD_W-1:0] head_fold;
  wire [`CHX_BE_W-1:0] head_strb;
  wire [`CHX_DB_WORDS-1:0] head_row_mismatch;
  wire [`CHX_LINE_W-1:0] head_addr;

  chx_port_buf #(
      .WIDTH(SIDE_W),
      .DEPTH(DEPTH),
      .PTR_W(PTR_W)
  ) u_side (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_data ({push_fold, push_strb, push_row_mismatch, push_last, push_addr}),
      .fenced    (fenced),
      .allow     (allow),
      .out_valid (out_valid),
      .out_data  (side),
      .out_bad   (out_bad),
      .out_ready (out_ready),
      .error     (error),
      .push_taken(push_taken),
      .push_slot (push_slot),
      .head_slot (head_slot)
  );

  assign {head_fold, head_strb, head_row_mismatch, out_last, head_addr} = side;

  // Word decoders
  wire [`CHX_DATA_W-1:0] decoded;
  wire [WORDS-1:0] word_ce;
  wire [WORDS-1:0] word_ue;
  wire [WORDS-1:0] word_mismatch;

  chx_data_check u_check (
      .code    (code_reg[head_slot]),
      .place   (head_fold),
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
      assign word_used[i] = |head_strb[i*WORD_BYTES+:WORD_BYTES];
    end
    for (i = 0; i < `CHX_BE_W; i = i + 1) begin : g_mask
      assign byte_mask[i*8+:8] = {8{head_strb[i]}};
    end
  endgenerate

  assign wp_ce = word_ce & word_used;
  assign wp_ue = word_ue & word_used;
  assign wp_mismatch = (word_mismatch | head_row_mismatch) & word_used;

  wire beat_bad = (|wp_ue) || (|wp_mismatch);

  assign data_ue = out_valid && (|wp_ue);
  assign data_mismatch = out_valid && (|wp_mismatch);
  assign out_data = decoded & byte_mask;
  assign out_strb = beat_bad ? {`CHX_BE_W{1'b0}} : head_strb;

  assign wp_valid = out_valid && out_ready;
  assign wp_addr = head_addr;
  assign wp_beat = head_fold[`CHX_DBL_W];

endmodule
