// Bound checkers for the AXI manager and its read-data FIFO

`include "chx_defines.vh"

module chx_axi_mgr_sva #(
    parameter AXI_RD_IDS = `CHX_AXI_RD_IDS,
    parameter AXI_WR_IDS = `CHX_AXI_WR_IDS
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            d_ar_valid,
    input logic [         `CHX_LINE_W-1:0] d_ar_line,
    input logic                            ar_go,
    input logic                            ar_send,
    input logic                            push_first,
    input logic                            send_queued,
    input logic                            send_late,
    input logic [$clog2(`CHX_ARQ_DEPTH):0] arq_count_reg,
    input logic                            ar_hold,
    input logic                            ar_valid,
    input logic [         `CHX_ARID_W-1:0] ar_id,
    input logic [         `CHX_LINE_W-1:0] ar_line,
    input logic [      `CHX_OUT_CRD_W-1:0] ar_crd_reg,
    input logic [          AXI_RD_IDS-1:0] rid_busy_reg,
    input logic [         `CHX_ARID_W-1:0] rid_free,
    input logic                            r_event,
    input logic [         `CHX_ARID_W-1:0] r_id,
    input logic                            wr_take,
    input logic                            wr_busy_reg,
    input logic                            wr_aw_done_reg,
    input logic [         `CHX_AWID_W-1:0] wr_wid_reg,
    input logic                            aw_send,
    input logic                            w_send,
    input logic                            wr_done,
    input logic [      `CHX_OUT_CRD_W-1:0] aw_crd_reg,
    input logic [      `CHX_OUT_CRD_W-1:0] w_crd_reg,
    input logic [          AXI_WR_IDS-1:0] wid_busy_reg,
    input logic [         `CHX_AWID_W-1:0] wid_free,
    input logic [          AXI_WR_IDS-1:0] owt_match,
    input logic                            owt_hit,
    input logic                            w_valid,
    input logic                            w_last,
    input logic                            ev_wrq_valid,
    input logic                            b_event,
    input logic [         `CHX_AWID_W-1:0] b_id,
    input logic                            bready,
    input logic [           `CHX_ARID_W:0] rd_err_owed_reg
);

  localparam int ArqDepth = `CHX_ARQ_DEPTH;
  localparam int HoldLevel = `CHX_ARQ_DEPTH - `CHX_STAGES_I_TO_D;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // verilog_format: off

  // AR path
  a_ar_credit: assert property (ar_send |-> ar_crd_reg != 0);
  a_ar_credit_bound: assert property (int'(ar_crd_reg) <= `CHX_AR_BUF_DEPTH);
  a_ar_id_free: assert property (ar_send |-> !rid_busy_reg[rid_free]);
  a_ar_out: assert property (ar_send |=> ar_valid && rid_busy_reg[ar_id]);
  a_ar_idle: assert property (!ar_send |=> !ar_valid);
  a_first_direct: assert property (d_ar_valid && ar_go && arq_count_reg == 0
                                   |=> ar_valid && ar_line == $past(d_ar_line));
  a_first_queued: assert property (d_ar_valid && !(ar_go && arq_count_reg == 0) |-> push_first);
  a_queue_first: assert property (ar_go && arq_count_reg != 0 |-> send_queued);
  a_queue_no_overflow: assert property (push_first |-> int'(arq_count_reg) < ArqDepth);
  a_queue_no_underflow: assert property (send_queued |-> arq_count_reg != 0);
  a_queue_before_late: assert property (send_late |-> arq_count_reg == 0);
  a_hold_level: assert property (int'(arq_count_reg) > HoldLevel |-> ar_hold);
  a_r_outstanding: assert property (r_event |-> rid_busy_reg[r_id]);

  // write path
  a_aw_credit: assert property (aw_send |-> aw_crd_reg != 0);
  a_w_credit: assert property (w_send |-> w_crd_reg != 0);
  a_aw_credit_bound: assert property (int'(aw_crd_reg) <= `CHX_AW_BUF_DEPTH);
  a_w_credit_bound: assert property (int'(w_crd_reg) <= `CHX_W_BUF_DEPTH);
  a_wid_free: assert property (wr_take |-> !wid_busy_reg[wid_free]);
  a_write_owns_id: assert property (wr_busy_reg |-> wid_busy_reg[wr_wid_reg]);
  a_aw_once: assert property (aw_send |-> !wr_aw_done_reg);
  a_w_after_aw: assert property (w_send |-> aw_send || wr_aw_done_reg);
  a_wrq_done: assert property (wr_done |=> ev_wrq_valid);
  a_wrq_after_last: assert property (ev_wrq_valid |-> w_valid && w_last);
  a_owt_single: assert property ($onehot0(owt_match));
  a_owt_hit: assert property (owt_hit == |owt_match);
  a_b_outstanding: assert property (b_event |-> wid_busy_reg[b_id]);
  a_bready: assert property (##1 bready);
  a_err_owed_bound: assert property (int'(rd_err_owed_reg) <= AXI_RD_IDS);

  // verilog_format: on

endmodule

// Read-data FIFO and RREADY accounting
module chx_axi_rdata_sva #(
    parameter DEPTH = `CHX_RDATA_FIFO
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         push_valid,
    input logic                         rdf_valid,
    input logic                         rdf_pop,
    input logic                         rdf_beat,
    input logic [$clog2(DEPTH + 1)-1:0] count_reg,
    input logic                         rready_reg,
    input logic                         rready_d1_reg,
    input logic                         rready_d2_reg,
    input logic [            DEPTH-1:0] partner,
    input logic [            DEPTH-1:0] valid_reg,
    input logic [            DEPTH-1:0] leave_reg,
    input logic                         pick_paired,
    input logic                         stuck
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // verilog_format: off

  // A beat lands in the port cycle of a RREADY decided three cycles earlier. Everything that the
  // RREADY cycles still on their way can bring must fit next to what the FIFO holds.
  a_no_overflow: assert property (push_valid |-> int'(count_reg) < DEPTH);
  a_room_for_in_flight: assert property (int'(count_reg) + int'(rready_reg) +
                                         int'(rready_d1_reg) + int'(rready_d2_reg) +
                                         int'($past(rready_d2_reg)) <= DEPTH);
  a_no_underflow: assert property (rdf_pop |-> count_reg != 0);
  a_count_valid: assert property (int'(count_reg) == $countones(valid_reg));
  a_one_partner: assert property ($onehot0(partner));
  a_first_waits: assert property (rdf_valid && !rdf_beat
                                  |-> pick_paired || stuck);
  a_stuck_only_full: assert property (stuck |-> int'(count_reg) == DEPTH);
  a_ready_leaves: assert property (|(valid_reg & leave_reg) |-> rdf_valid);

  // verilog_format: on

endmodule

bind chx_axi_mgr chx_axi_mgr_sva #(
    .AXI_RD_IDS(AXI_RD_IDS),
    .AXI_WR_IDS(AXI_WR_IDS)
) u_axi_mgr_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .d_ar_valid     (d_ar_valid),
    .d_ar_line      (d_ar_line),
    .ar_go          (ar_go),
    .ar_send        (ar_send),
    .push_first     (push_first),
    .send_queued    (send_queued),
    .send_late      (send_late),
    .arq_count_reg  (arq_count_reg),
    .ar_hold        (ar_hold),
    .ar_valid       (ar_valid),
    .ar_id          (ar_id),
    .ar_line        (ar_line),
    .ar_crd_reg     (ar_crd_reg),
    .rid_busy_reg   (rid_busy_reg),
    .rid_free       (rid_free),
    .r_event        (r_event),
    .r_id           (r_id),
    .wr_take        (wr_take),
    .wr_busy_reg    (wr_busy_reg),
    .wr_aw_done_reg (wr_aw_done_reg),
    .wr_wid_reg     (wr_wid_reg),
    .aw_send        (aw_send),
    .w_send         (w_send),
    .wr_done        (wr_done),
    .aw_crd_reg     (aw_crd_reg),
    .w_crd_reg      (w_crd_reg),
    .wid_busy_reg   (wid_busy_reg),
    .wid_free       (wid_free),
    .owt_match      (owt_match),
    .owt_hit        (owt_hit),
    .w_valid        (w_valid),
    .w_last         (w_last),
    .ev_wrq_valid   (ev_wrq_valid),
    .b_event        (b_event),
    .b_id           (b_id),
    .bready         (bready),
    .rd_err_owed_reg(rd_err_owed_reg)
);

bind chx_axi_rdata chx_axi_rdata_sva #(
    .DEPTH(DEPTH)
) u_rdata_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .push_valid   (push_valid),
    .rdf_valid    (rdf_valid),
    .rdf_pop      (rdf_pop),
    .rdf_beat     (rdf_beat),
    .count_reg    (count_reg),
    .rready_reg   (rready_reg),
    .rready_d1_reg(rready_d1_reg),
    .rready_d2_reg(rready_d2_reg),
    .partner      (partner),
    .valid_reg    (valid_reg),
    .leave_reg    (leave_reg),
    .pick_paired  (pick_paired),
    .stuck        (stuck)
);
