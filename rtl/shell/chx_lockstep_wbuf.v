// AXI W port buffer. Each entry holds the beat's 288-bit code as read from the line-data buffer,
// with the fold it must match (line, beat, generation), the strobes, WLAST and the line address.
// Those side fields sit in a parity-protected port buffer with duplicated pointers, and the codes
// sit beside it without parity, because the code protects itself. The presented beat is decoded
// word by word on its way out: WDATA is the corrected data, and an uncorrectable or mismatched
// word takes every strobe of the beat away and is fatal.

`include "chx_defines.vh"

module chx_lockstep_wbuf #(
    parameter DEPTH = `CHX_W_BUF_DEPTH,
    parameter PTR_W = 3
) (
    input wire clk,
    input wire rst_n,

    input wire                    push_valid,
    input wire [`CHX_DCODE_W-1:0] push_code,
    input wire [             8:0] push_fold,
    input wire [   `CHX_BE_W-1:0] push_strb,
    input wire                    push_last,
    input wire [ `CHX_LINE_W-1:0] push_addr,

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

    // one event per beat that left, registered
    output wire                   ev_ce_valid,
    output wire                   ev_ue_valid,
    output wire                   ev_mismatch,
    output wire [`CHX_LINE_W-1:0] ev_addr,
    output wire                   ev_beat,
    output wire [            1:0] ev_word,
    output wire [            7:0] ev_syndrome,
    output wire [            2:0] ev_ce_count,
    output wire [            2:0] ev_ue_count
);

  localparam WORDS = `CHX_DB_WORDS;
  localparam WORD_CODE_W = 72;
  localparam SIDE_W = 9 + `CHX_BE_W + 1 + `CHX_LINE_W;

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
  wire [8:0] head_fold;
  wire [`CHX_BE_W-1:0] head_strb;
  wire [`CHX_LINE_W-1:0] head_addr;

  chx_port_buf #(
      .WIDTH(SIDE_W),
      .DEPTH(DEPTH),
      .PTR_W(PTR_W)
  ) u_side (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_data ({push_fold, push_strb, push_last, push_addr}),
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

  assign {head_fold, head_strb, out_last, head_addr} = side;

  // Word decoders
  wire [`CHX_DCODE_W-1:0] head_code = code_reg[head_slot];
  wire [WORDS-1:0] word_ce;
  wire [WORDS-1:0] word_ue;
  wire [WORDS-1:0] word_mismatch;
  wire [WORDS*8-1:0] word_syndrome;

  genvar w;
  generate
    for (w = 0; w < WORDS; w = w + 1) begin : g_word
      localparam [1:0] WORD_INDEX = w;
      wire [WORD_CODE_W-1:0] word_code = head_code[w*WORD_CODE_W+:WORD_CODE_W];

      chx_ecc72_dec u_dec (
          .data    (word_code[63:0]),
          .check   (word_code[71:64]),
          .fold    ({WORD_INDEX, head_fold}),
          .data_out(out_data[w*64+:64]),
          .syndrome(word_syndrome[w*8+:8]),
          .ce      (word_ce[w]),
          .ue      (word_ue[w]),
          .mismatch(word_mismatch[w])
      );
    end
  endgenerate

  wire beat_bad = (|word_ue) || (|word_mismatch);

  assign data_ue = out_valid && (|word_ue);
  assign data_mismatch = out_valid && (|word_mismatch);
  assign out_strb = beat_bad ? {`CHX_BE_W{1'b0}} : head_strb;

  // Logged word: the first failing one, or else the first corrected one
  wire [WORDS-1:0] pick_bad = word_ue | word_mismatch;
  wire [WORDS-1:0] pick = beat_bad ? pick_bad : word_ce;
  wire [1:0] pick_word = pick[0] ? 2'd0 : pick[1] ? 2'd1 : pick[2] ? 2'd2 : 2'd3;
  wire unused_pick = pick[3];

  // Events
  wire handshake = out_valid && out_ready;

  reg ev_ce_valid_reg;
  reg ev_ue_valid_reg;
  reg ev_mismatch_reg;
  reg [`CHX_LINE_W-1:0] ev_addr_reg;
  reg ev_beat_reg;
  reg [1:0] ev_word_reg;
  reg [7:0] ev_syndrome_reg;
  reg [2:0] ev_ce_count_reg;
  reg [2:0] ev_ue_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ev_ce_valid_reg <= 1'b0;
      ev_ue_valid_reg <= 1'b0;
      ev_ce_count_reg <= 3'd0;
      ev_ue_count_reg <= 3'd0;
    end else begin
      ev_ce_valid_reg <= handshake && (|word_ce);
      ev_ue_valid_reg <= handshake && beat_bad;
      ev_ce_count_reg <= handshake ? count_ones(word_ce) : 3'd0;
      ev_ue_count_reg <= handshake ? count_ones(pick_bad) : 3'd0;
    end
  end

  always @(posedge clk) begin
    if (handshake) begin
      ev_mismatch_reg <= |word_mismatch;
      ev_addr_reg     <= head_addr;
      ev_beat_reg     <= head_fold[`CHX_DBL_W];
      ev_word_reg     <= pick_word;
      ev_syndrome_reg <= word_syndrome[pick_word*8+:8];
    end
  end

  function [2:0] count_ones;
    input [WORDS-1:0] bits;
    integer i;
    begin
      count_ones = 3'd0;
      for (i = 0; i < WORDS; i = i + 1) begin
        count_ones = count_ones + {2'd0, bits[i]};
      end
    end
  endfunction

  assign ev_ce_valid = ev_ce_valid_reg;
  assign ev_ue_valid = ev_ue_valid_reg;
  assign ev_mismatch = ev_mismatch_reg;
  assign ev_addr     = ev_addr_reg;
  assign ev_beat     = ev_beat_reg;
  assign ev_word     = ev_word_reg;
  assign ev_syndrome = ev_syndrome_reg;
  assign ev_ce_count = ev_ce_count_reg;
  assign ev_ue_count = ev_ue_count_reg;

endmodule
