// Write-back queue of the AXI manager.
//
// A tracker's write enters the queue with its line, way and strobes as soon as its data is
// complete, and the tracker and the entry swap buffer lines, so the tracker can be released
// without waiting for a write ID. Entries take write IDs in the order they entered, send AW and
// two W commands one write at a time, and end at their B response. While it lives, an entry
// holds its line against stage D and its way against the victim choice.

`include "chx_defines.vh"

module chx_axi_wbq #(
    parameter DEPTH      = `CHX_WBQ_DEPTH,
    parameter IDX_W      = `CHX_WBQ_W,
    parameter AXI_WR_IDS = `CHX_AXI_WR_IDS,
    parameter SET_W      = `CHX_SET_W,
    parameter NUM_WAYS   = `CHX_NUM_WAYS,
    parameter WAY_W      = 4
) (
    input wire clk,
    input wire rst_n,

    // a tracker's write, with its strobes read in the same cycle
    input  wire                   in_valid,
    input  wire [`CHX_LINE_W-1:0] in_line,
    input  wire [      WAY_W-1:0] in_way,
    input  wire                   in_way_valid,
    input  wire [2*`CHX_BE_W-1:0] in_mask,
    output wire                   in_ready,
    output wire [      IDX_W-1:0] in_idx,

    // buffer line of the entry being sent
    output wire [     IDX_W-1:0] send_idx,
    input  wire [`CHX_DBL_W-1:0] send_line,
    input  wire [           1:0] send_gen,
    input  wire                  send_ready,

    // a merge may take the buffer's read port next cycle
    input wire merge_hold,

    // stage D lookup
    input  wire [`CHX_LINE_W-1:0] d_look_line,
    input  wire [      SET_W-1:0] d_look_set,
    output wire                   look_hit,
    output wire [      IDX_W-1:0] look_idx,
    output reg  [   NUM_WAYS-1:0] look_ways,

    // set under rebuild
    input  wire [SET_W-1:0] reb_set,
    output wire             reb_busy,

    // port buffers, seen as credits
    output reg                    aw_valid,
    output reg  [`CHX_AWID_W-1:0] aw_id,
    output reg  [`CHX_LINE_W-1:0] aw_line,
    input  wire                   aw_crd,
    output reg                    w_valid,
    output reg  [ `CHX_DBL_W-1:0] w_line,
    output reg                    w_beat,
    output reg  [            1:0] w_gen,
    output reg  [  `CHX_BE_W-1:0] w_strb,
    output reg                    w_last,
    output reg  [`CHX_LINE_W-1:0] w_addr,
    input  wire                   w_crd,

    // B handshakes and entry end
    input  wire                   b_event,
    input  wire [`CHX_AWID_W-1:0] b_id,
    output reg                    rel_valid,
    output reg  [      IDX_W-1:0] rel_idx,
    output reg  [        IDX_W:0] count,
    output reg  [  `CHX_AWID_W:0] wid_count
);

  localparam LINE_W = `CHX_LINE_W;
  localparam BE_W = `CHX_BE_W;
  localparam WID_W = `CHX_AWID_W;
  localparam CRD_W = `CHX_OUT_CRD_W;
  localparam SET_LSB = `CHX_LINE_W - `CHX_TAG_W - `CHX_SET_W;
  localparam [DEPTH-1:0] ONE = {{(DEPTH - 1) {1'b0}}, 1'b1};
  localparam [NUM_WAYS-1:0] ONE_WAY = {{(NUM_WAYS - 1) {1'b0}}, 1'b1};
  localparam integer LAST_ENTRY = DEPTH - 1;
  localparam [IDX_W-1:0] LAST_IDX = LAST_ENTRY[IDX_W-1:0];
  localparam [CRD_W-1:0] CRD_ONE = 1;
  localparam [CRD_W-1:0] AW_CRD_RESET = `CHX_AW_BUF_DEPTH;
  localparam [CRD_W-1:0] W_CRD_RESET = `CHX_W_BUF_DEPTH;

  integer i;

  // entry state and fields
  reg [DEPTH-1:0] valid_reg;
  reg [DEPTH-1:0] way_valid_reg;
  reg [LINE_W-1:0] line_reg[0:DEPTH-1];
  reg [WAY_W-1:0] way_reg[0:DEPTH-1];
  reg [2*BE_W-1:0] mask_reg[0:DEPTH-1];

  // lowest free entry, and the entry that already holds the offered line
  reg [IDX_W-1:0] free_pick;
  reg [DEPTH-1:0] in_match;

  always @* begin
    free_pick = {IDX_W{1'b0}};
    for (i = DEPTH - 1; i >= 0; i = i - 1) begin
      if (!valid_reg[i]) free_pick = i[IDX_W-1:0];
      in_match[i] = valid_reg[i] && line_reg[i] == in_line;
    end
  end

  // A second write of a line waits in its tracker until the first one's B, so writes to one line
  // reach AXI one at a time.
  assign in_ready = ~(&valid_reg) & ~(|in_match);
  wire take = in_valid & in_ready;

  assign in_idx = free_pick;

  always @(posedge clk) begin
    if (take) begin
      line_reg[free_pick] <= in_line;
      way_reg[free_pick]  <= in_way;
      mask_reg[free_pick] <= in_mask;
    end
  end

  // write IDs
  reg [AXI_WR_IDS-1:0] wid_busy_reg;
  reg [IDX_W-1:0] wid_entry_reg[0:AXI_WR_IDS-1];
  reg wid_any_free;
  reg [WID_W-1:0] wid_free;

  always @* begin
    wid_any_free = 1'b0;
    wid_free = {WID_W{1'b0}};
    for (i = AXI_WR_IDS - 1; i >= 0; i = i - 1) begin
      if (!wid_busy_reg[i]) begin
        wid_any_free = 1'b1;
        wid_free = i[WID_W-1:0];
      end
    end
  end

  // entries waiting for a write ID, in the order they entered
  reg [IDX_W-1:0] order_reg[0:DEPTH-1];
  reg [IDX_W-1:0] order_head_reg;
  reg [IDX_W-1:0] order_tail_reg;
  reg [IDX_W:0] waiting_reg;

  // write being sent
  reg send_busy_reg;
  reg [IDX_W-1:0] send_idx_reg;
  reg [WID_W-1:0] send_wid_reg;
  reg aw_done_reg;
  reg beat_reg;
  reg [CRD_W-1:0] aw_crd_reg;
  reg [CRD_W-1:0] w_crd_reg;

  wire aw_send = send_busy_reg & ~aw_done_reg & (aw_crd_reg != {CRD_W{1'b0}});
  wire w_send = send_busy_reg & (aw_done_reg | aw_send) & (w_crd_reg != {CRD_W{1'b0}}) &
      send_ready & ~merge_hold;
  wire send_done = w_send & beat_reg;
  wire start = (waiting_reg != {(IDX_W + 1) {1'b0}}) & wid_any_free & (~send_busy_reg | send_done);
  wire [IDX_W-1:0] start_idx = order_reg[order_head_reg];

  always @(posedge clk) begin
    if (take) order_reg[order_tail_reg] <= free_pick;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      order_head_reg <= {IDX_W{1'b0}};
      order_tail_reg <= {IDX_W{1'b0}};
      waiting_reg    <= {(IDX_W + 1) {1'b0}};
    end else begin
      if (take)
        order_tail_reg <= order_tail_reg == LAST_IDX ? {IDX_W{1'b0}} : order_tail_reg + 1'b1;
      if (start)
        order_head_reg <= order_head_reg == LAST_IDX ? {IDX_W{1'b0}} : order_head_reg + 1'b1;
      waiting_reg <= waiting_reg + {{IDX_W{1'b0}}, take} - {{IDX_W{1'b0}}, start};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      send_busy_reg <= 1'b0;
      send_idx_reg  <= {IDX_W{1'b0}};
      send_wid_reg  <= {WID_W{1'b0}};
      aw_done_reg   <= 1'b0;
      beat_reg      <= 1'b0;
    end else if (start) begin
      send_busy_reg <= 1'b1;
      send_idx_reg  <= start_idx;
      send_wid_reg  <= wid_free;
      aw_done_reg   <= 1'b0;
      beat_reg      <= 1'b0;
    end else begin
      if (aw_send) aw_done_reg <= 1'b1;
      if (w_send) beat_reg <= ~beat_reg;
      if (send_done) send_busy_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_crd_reg <= AW_CRD_RESET;
    end else if (aw_crd & ~aw_send) begin
      aw_crd_reg <= aw_crd_reg + CRD_ONE;
    end else if (~aw_crd & aw_send) begin
      aw_crd_reg <= aw_crd_reg - CRD_ONE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      w_crd_reg <= W_CRD_RESET;
    end else if (w_crd & ~w_send) begin
      w_crd_reg <= w_crd_reg + CRD_ONE;
    end else if (~w_crd & w_send) begin
      w_crd_reg <= w_crd_reg - CRD_ONE;
    end
  end

  // entry and write ID state
  wire [IDX_W-1:0] b_entry = wid_entry_reg[b_id];
  wire [DEPTH-1:0] take_sel = take ? ONE << free_pick : {DEPTH{1'b0}};
  wire [DEPTH-1:0] end_sel = b_event ? ONE << b_entry : {DEPTH{1'b0}};

  always @(posedge clk) begin
    if (start) wid_entry_reg[wid_free] <= start_idx;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg     <= {DEPTH{1'b0}};
      way_valid_reg <= {DEPTH{1'b0}};
      wid_busy_reg  <= {AXI_WR_IDS{1'b0}};
      count         <= {(IDX_W + 1) {1'b0}};
      wid_count     <= {(WID_W + 1) {1'b0}};
      rel_valid     <= 1'b0;
      rel_idx       <= {IDX_W{1'b0}};
    end else begin
      valid_reg <= (valid_reg & ~end_sel) | take_sel;
      if (take) way_valid_reg[free_pick] <= in_way_valid;
      if (start) wid_busy_reg[wid_free] <= 1'b1;
      if (b_event) wid_busy_reg[b_id] <= 1'b0;
      count     <= count + {{IDX_W{1'b0}}, take} - {{IDX_W{1'b0}}, b_event};
      wid_count <= wid_count + {{WID_W{1'b0}}, start} - {{WID_W{1'b0}}, b_event};
      rel_valid <= b_event;
      if (b_event) rel_idx <= b_entry;
    end
  end

  assign send_idx = send_idx_reg;

  // AW and W commands
  always @(posedge clk) begin
    if (!rst_n) begin
      aw_valid <= 1'b0;
      aw_id    <= {WID_W{1'b0}};
      aw_line  <= {LINE_W{1'b0}};
      w_valid  <= 1'b0;
      w_line   <= {`CHX_DBL_W{1'b0}};
      w_beat   <= 1'b0;
      w_gen    <= 2'b00;
      w_strb   <= {BE_W{1'b0}};
      w_last   <= 1'b0;
      w_addr   <= {LINE_W{1'b0}};
    end else begin
      aw_valid <= aw_send;
      w_valid  <= w_send;
      if (aw_send) begin
        aw_id   <= send_wid_reg;
        aw_line <= line_reg[send_idx_reg];
      end
      if (w_send) begin
        w_line <= send_line;
        w_beat <= beat_reg;
        w_gen <= send_gen;
        w_addr <= line_reg[send_idx_reg];
        w_strb <= beat_reg ? mask_reg[send_idx_reg][2*BE_W-1:BE_W] :
                             mask_reg[send_idx_reg][BE_W-1:0];
        w_last <= beat_reg;
      end
    end
  end

  // stage D lookup
  reg [DEPTH-1:0] line_match;
  reg [DEPTH-1:0] set_match;
  reg [IDX_W-1:0] match_idx;

  always @* begin
    match_idx = {IDX_W{1'b0}};
    look_ways = {NUM_WAYS{1'b0}};
    for (i = 0; i < DEPTH; i = i + 1) begin
      line_match[i] = valid_reg[i] && line_reg[i] == d_look_line;
      set_match[i]  = valid_reg[i] && line_reg[i][SET_LSB+:SET_W] == reb_set;
      if (line_match[i]) match_idx = i[IDX_W-1:0];
      if (valid_reg[i] && way_valid_reg[i] && line_reg[i][SET_LSB+:SET_W] == d_look_set) begin
        look_ways = look_ways | (ONE_WAY << way_reg[i]);
      end
    end
  end

  // At most one entry holds a line, because a second write of the line is not taken.
  assign look_hit = |line_match;
  assign look_idx = match_idx;
  assign reb_busy = |set_match;

endmodule
