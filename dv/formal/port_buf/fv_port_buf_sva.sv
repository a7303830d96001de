// Concurrent twins of the port-buffer proof, for simulation

module fv_port_buf_sva #(
    parameter DEPTH = 4,
    parameter PTR_W = 2,
    parameter WIDTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [  PTR_W:0] count,
    input logic [  PTR_W:0] credits,
    input logic [PTR_W+2:0] credits_total,
    input logic             error
);

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid && !out_ready |=> out_valid && $stable(out_data));

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count <= DEPTH);

  a_credits :
  assert property (@(posedge clk) disable iff (!rst_n) credits <= DEPTH);

  a_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) credits_total == DEPTH);

  a_no_error :
  assert property (@(posedge clk) disable iff (!rst_n) !error);

endmodule

bind fv_port_buf fv_port_buf_sva #(
    .DEPTH(DEPTH),
    .PTR_W(PTR_W),
    .WIDTH(WIDTH)
) u_fv_port_buf_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .out_valid    (out_valid),
    .out_ready    (out_ready),
    .out_data     (out_data),
    .count        (u_buf.count),
    .credits      (credit_reg),
    .credits_total(credits_total),
    .error        (error)
);
