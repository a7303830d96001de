// AXI port buffer behind the comparator. Entries carry even parity and both pointers are kept
// twice. Every occupied entry is checked in every cycle and a parity or pointer error is reported
// at once. A push into a full buffer is dropped and reported from the next cycle, which keeps the
// error off the push path. A new entry is presented only while its owner allows it and never once
// the slice is fenced, but a valid that has not had its handshake stays, as AXI requires.

module chx_port_buf #(
    parameter WIDTH = 1,
    parameter DEPTH = 4,
    parameter PTR_W = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             push_valid,
    input  wire [WIDTH-1:0] push_data,
    input  wire             fenced,
    input  wire             allow,
    output wire             out_valid,
    output wire [WIDTH-1:0] out_data,
    output wire             out_bad,
    input  wire             out_ready,
    output wire             error
);

  localparam [PTR_W:0] DEPTH_COUNT = DEPTH;

  reg  [DEPTH*WIDTH-1:0] store_reg;
  reg  [      DEPTH-1:0] parity_reg;
  reg  [        PTR_W:0] wr_ptr_reg;
  reg  [        PTR_W:0] wr_ptr_copy_reg;
  reg  [        PTR_W:0] rd_ptr_reg;
  reg  [        PTR_W:0] rd_ptr_copy_reg;
  reg                    overflow_reg;
  reg                    keep_reg;

  wire [        PTR_W:0] count = wr_ptr_reg - rd_ptr_reg;
  wire                   empty = (count == {(PTR_W + 1) {1'b0}});
  wire                   full = count[PTR_W];
  wire                   pop = out_valid && out_ready;
  wire                   push = push_valid && !full;
  wire [      PTR_W-1:0] head = rd_ptr_reg[PTR_W-1:0];

  // storage
  always @(posedge clk) begin
    if (push) begin
      store_reg[wr_ptr_reg[PTR_W-1:0]*WIDTH+:WIDTH] <= push_data;
      parity_reg[wr_ptr_reg[PTR_W-1:0]] <= ^push_data;
    end
  end

  // duplicated pointers and the pending valid
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg      <= {(PTR_W + 1) {1'b0}};
      wr_ptr_copy_reg <= {(PTR_W + 1) {1'b0}};
      rd_ptr_reg      <= {(PTR_W + 1) {1'b0}};
      rd_ptr_copy_reg <= {(PTR_W + 1) {1'b0}};
      overflow_reg    <= 1'b0;
      keep_reg        <= 1'b0;
    end else begin
      keep_reg <= out_valid && !out_ready;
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
  assign error = (|parity_err) || pointer_err || overflow_reg;

  // A new entry is presented only after its parity has been checked, so a corrupted entry never
  // raises a valid. A kept valid stays, because AXI forbids taking it back.
  wire present_new = !parity_err[head] && !pointer_err && !fenced && allow;

  assign out_valid = !empty && (keep_reg || present_new);
  assign out_data  = store_reg[head*WIDTH+:WIDTH];

  // the presented entry fails its check, possibly after the valid rose
  assign out_bad   = !empty && (parity_err[head] || pointer_err);

endmodule
