// Bound checkers for the AXI port buffers

module chx_port_buf_sva #(
    parameter WIDTH = 1,
    parameter DEPTH = 4,
    parameter PTR_W = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push_valid,
    input logic             fenced,
    input logic             allow,
    input logic             keep_reg,
    input logic             out_valid,
    input logic [WIDTH-1:0] out_data,
    input logic             out_ready,
    input logic             empty,
    input logic             full,
    input logic [  PTR_W:0] count,
    input logic [DEPTH-1:0] parity_err,
    input logic [PTR_W-1:0] head,
    input logic             pointer_err,
    input logic             head_checked,
    input logic             error
);

  // The core never pushes without a credit
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> !full);
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) !error |-> count <= DEPTH);
  a_valid_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !empty);

  // The presented payload is zero after a reset cycle
  a_reset_payload :
  assert property (@(posedge clk) !rst_n |=> out_data == '0);

  // AXI valid and payload stay until the handshake, fenced or not. One upset in the entry or in
  // its checked copy changes neither.
  a_valid_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ));

  // A valid rises only for an entry whose check passed at the edge before
  a_checked_before_presented :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !keep_reg |-> $past(
      head_checked
  ));

  // A fenced buffer presents only a kept entry, and a new entry waits for its owner
  a_fenced_new :
  assert property (@(posedge clk) disable iff (!rst_n) fenced && out_valid |-> keep_reg);
  a_allowed_new :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !keep_reg |-> allow);

  // Occupancy follows pushes and pops
  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !error && !(push_valid && full) |=> count == $past(
      count
  ) + $past(
      push_valid
  ) - $past(
      out_valid && out_ready
  ));

endmodule

bind chx_port_buf chx_port_buf_sva #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH),
    .PTR_W(PTR_W)
) u_port_buf_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .push_valid  (push_valid),
    .fenced      (fenced),
    .allow       (allow),
    .keep_reg    (keep_reg),
    .out_valid   (out_valid),
    .out_data    (out_data),
    .out_ready   (out_ready),
    .empty       (empty),
    .full        (full),
    .count       (count),
    .parity_err  (parity_err),
    .head        (head),
    .pointer_err (pointer_err),
    .head_checked(head_checked),
    .error       (error)
);
