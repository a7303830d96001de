// Bound checker for the read queue

`include "chx_defines.vh"

module chx_axi_rdq_sva #(
    parameter DEPTH = `CHX_RDQ_DEPTH,
    parameter IDX_W = `CHX_RDQ_W
) (
    input logic             clk,
    input logic             rst_n,
    input logic             fenced,
    input logic             alloc_valid,
    input logic [IDX_W-1:0] free_idx,
    input logic [  IDX_W:0] free_count,
    input logic [  IDX_W:0] count,
    input logic [DEPTH-1:0] valid_reg,
    input logic [DEPTH-1:0] sent_reg,
    input logic [DEPTH-1:0] ack_reg,
    input logic             cdat_valid,
    input logic [IDX_W-1:0] cdat_idx,
    input logic             end_valid,
    input logic [IDX_W-1:0] end_idx,
    input logic             rel_valid,
    input logic [IDX_W-1:0] rel_idx,
    input logic [DEPTH-1:0] line_match,
    input logic [      1:0] rsp_taken,
    input logic [      1:0] rsp_misfit,
    input logic [DEPTH-1:0] ack_done
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || fenced);

  // verilog_format: off

  // occupancy
  a_count: assert property (int'(count) == $countones(valid_reg));
  a_free_count: assert property (int'(free_count) + int'(count) == DEPTH);
  a_sent_valid: assert property ((sent_reg & ~valid_reg) == '0);
  a_ack_valid: assert property ((ack_reg & ~valid_reg) == '0);

  // An entry is taken only when free, so it is never given to a second read before it ends.
  a_alloc_free: assert property (alloc_valid |-> count < DEPTH && !valid_reg[free_idx]);
  a_alloc_lowest: assert property (alloc_valid |-> (valid_reg & ((1 << free_idx) - 1)) ==
                                   ((1 << free_idx) - 1));

  // CompData once per entry, and the end only after CompData and CompAck
  a_cdat_live: assert property (cdat_valid |-> valid_reg[cdat_idx] && !sent_reg[cdat_idx]);
  a_end_done: assert property (end_valid |-> valid_reg[end_idx] && sent_reg[end_idx] &&
                               !ack_reg[end_idx]);
  a_end_frees: assert property (end_valid && !(alloc_valid && free_idx == end_idx) |=>
                                !valid_reg[$past(end_idx)]);
  a_rel_follows: assert property (end_valid |=> rel_valid && rel_idx == $past(end_idx));
  a_rel_only: assert property (!end_valid |=> !rel_valid);
  a_done_ends: assert property ((valid_reg & sent_reg & ~ack_reg) != '0 |-> end_valid);

  // one entry per line, one CompAck per entry
  a_one_line: assert property ($onehot0(line_match));
  a_misfit_taken: assert property ((rsp_misfit & ~rsp_taken) == '0);
  a_ack_due: assert property ((ack_done & ~ack_reg) == '0);
  a_two_acks: assert property (rsp_taken == 2'b11 |-> $countones(ack_done) == 2);

  // verilog_format: on

endmodule

bind chx_axi_rdq chx_axi_rdq_sva #(
    .DEPTH(DEPTH),
    .IDX_W(IDX_W)
) u_rdq_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .fenced     (1'b0),
    .alloc_valid(alloc_valid),
    .free_idx   (free_idx),
    .free_count (free_count),
    .count      (count),
    .valid_reg  (valid_reg),
    .sent_reg   (sent_reg),
    .ack_reg    (ack_reg),
    .cdat_valid (cdat_valid),
    .cdat_idx   (cdat_idx),
    .end_valid  (end_valid),
    .end_idx    (end_idx),
    .rel_valid  (rel_valid),
    .rel_idx    (rel_idx),
    .line_match (line_match),
    .rsp_taken  (rsp_taken),
    .rsp_misfit (rsp_misfit),
    .ack_done   (ack_done)
);
