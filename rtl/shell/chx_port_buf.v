// AXI port buffer behind the comparator. Entries carry even parity and both pointers are kept
// twice. Every occupied entry is checked in every cycle, and the head is checked at the edge
// before it is presented, so the valid depends only on registers and never changes between two
// edges. The presented payload comes from a checked copy of the head, with the stored entry as
// the fallback, so one upset under a waiting valid leaves the payload as it was presented. The W
// buffer also keeps a code field per entry outside the parity, because that field carries its
// own code and is checked on its way out.

module chx_port_buf #(
    parameter WIDTH  = 1,
    parameter DEPTH  = 4,
    parameter PTR_W  = 2,
    parameter CODE_W = 1
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              push_valid,
    input  wire [ WIDTH-1:0] push_data,
    input  wire [CODE_W-1:0] push_code,
    input  wire              fenced,
    input  wire              allow,
    output wire              out_valid,
    output wire [ WIDTH-1:0] out_data,
    output wire              out_bad,
    input  wire              out_ready,
    output wire [CODE_W-1:0] out_code,
    output wire              error
);

  localparam [PTR_W:0] DEPTH_COUNT = DEPTH;
  localparam [PTR_W:0] ONE = 1;

  reg  [DEPTH*WIDTH-1:0] store_reg;
  reg  [     CODE_W-1:0] code_reg                                [0:DEPTH-1];
  reg  [      DEPTH-1:0] parity_reg;
  reg  [        PTR_W:0] wr_ptr_reg;
  reg  [        PTR_W:0] wr_ptr_copy_reg;
  reg  [        PTR_W:0] rd_ptr_reg;
  reg  [        PTR_W:0] rd_ptr_copy_reg;
  reg                    overflow_reg;
  reg                    keep_reg;
  reg                    ready_reg;
  reg  [      WIDTH-1:0] hold_reg;
  reg                    hold_parity_reg;

  wire [        PTR_W:0] count = wr_ptr_reg - rd_ptr_reg;
  wire                   empty = (count == {(PTR_W + 1) {1'b0}});
  wire                   full = count[PTR_W];
  wire                   pop = out_valid && out_ready;
  wire                   push = push_valid && !full;
  wire [      PTR_W-1:0] head = rd_ptr_reg[PTR_W-1:0];
  wire                   kept = out_valid && !out_ready;

  // storage
  always @(posedge clk) begin
    if (push) begin
      store_reg[wr_ptr_reg[PTR_W-1:0]*WIDTH+:WIDTH] <= push_data;
      parity_reg[wr_ptr_reg[PTR_W-1:0]] <= ^push_data;
      code_reg[wr_ptr_reg[PTR_W-1:0]] <= push_code;
    end
  end

  // duplicated pointers
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg      <= {(PTR_W + 1) {1'b0}};
      wr_ptr_copy_reg <= {(PTR_W + 1) {1'b0}};
      rd_ptr_reg      <= {(PTR_W + 1) {1'b0}};
      rd_ptr_copy_reg <= {(PTR_W + 1) {1'b0}};
      overflow_reg    <= 1'b0;
    end else begin
      if (push_valid && full) begin
        overflow_reg <= 1'b1;
      end
      if (push) begin
        wr_ptr_reg      <= wr_ptr_reg + 1'b1;
        wr_ptr_copy_reg <= wr_ptr_copy_reg + 1'b1;
      end
      if (pop) begin
        rd_ptr_reg      <= rd_ptr_reg + 1'b1;
        rd_ptr_copy_reg <= rd_ptr_copy_reg + 1'b1;
      end
    end
  end

  // parity of every occupied entry
  wire [DEPTH-1:0] parity_err;

  genvar i;
  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_check
      localparam [PTR_W-1:0] SLOT = i;
      wire [PTR_W-1:0] offset = SLOT - head;
      wire occupied = ({1'b0, offset} < count);
      assign parity_err[i] = occupied && (parity_reg[i] ^ (^store_reg[i*WIDTH+:WIDTH]));
    end
  endgenerate

  wire pointer_err = (wr_ptr_reg != wr_ptr_copy_reg) || (rd_ptr_reg != rd_ptr_copy_reg) ||
      (count > DEPTH_COUNT);

  // Head of the next cycle: the entry behind a popped head, or the pushed one when nothing else
  // is left. A pushed entry needs no check, because its parity is made from the same bits.
  wire [PTR_W-1:0] head_next = head + {{(PTR_W - 1) {1'b0}}, pop};
  wire next_pushed = empty || (pop && (count == ONE));
  wire next_exists = !next_pushed || push;
  wire next_ok = next_pushed || !parity_err[head_next];
  wire [WIDTH-1:0] next_data = next_pushed ? push_data : store_reg[head_next*WIDTH+:WIDTH];
  wire next_parity = next_pushed ? ^push_data : parity_reg[head_next];
  wire head_checked = next_exists && next_ok && !pointer_err;

  // A kept valid stays whatever the checks say, because AXI forbids taking it back
  always @(posedge clk) begin
    if (!rst_n) begin
      keep_reg  <= 1'b0;
      ready_reg <= 1'b0;
    end else begin
      keep_reg  <= kept;
      ready_reg <= kept || head_checked;
    end
  end

  // The copy is reset and loaded only with an entry that exists, so that an idle push cannot put
  // X on the port payload
  always @(posedge clk) begin
    if (!rst_n) begin
      hold_reg        <= {WIDTH{1'b0}};
      hold_parity_reg <= 1'b0;
    end else if (!kept && next_exists) begin
      hold_reg        <= next_data;
      hold_parity_reg <= next_parity;
    end
  end

  wire hold_ok = !(hold_parity_reg ^ (^hold_reg));

  assign error = (|parity_err) || pointer_err || overflow_reg || (ready_reg && !hold_ok);

  // A new entry is presented only while its owner allows it and never once the slice is fenced
  assign out_valid = ready_reg && (keep_reg || (!fenced && allow));
  assign out_data = hold_ok ? hold_reg : store_reg[head*WIDTH+:WIDTH];

  // the presented entry fails a check, possibly after the valid rose
  assign out_bad = ready_reg && (parity_err[head] || pointer_err || !hold_ok);

  // The code is read from the stored entry, so an upset there reaches the port's decoder
  assign out_code = code_reg[head];

endmodule
