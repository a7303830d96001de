// Concurrent twins of the line-map proof, for simulation

module fv_line_map_sva (
    input logic clk,
    input logic rst_n,
    input logic owners_in_range,
    input logic owners_distinct,
    input logic ready_after_gap
);

  a_owners_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) owners_in_range);

  a_owners_distinct :
  assert property (@(posedge clk) disable iff (!rst_n) owners_distinct);

  a_ready_after_gap :
  assert property (@(posedge clk) disable iff (!rst_n) ready_after_gap);

endmodule

bind fv_line_map fv_line_map_sva u_fv_line_map_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .owners_in_range(owners_in_range),
    .owners_distinct(owners_distinct),
    .ready_after_gap(ready_after_gap)
);
