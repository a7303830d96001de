// Bound checkers for the AXI manager and its read-data FIFO

`include "chx_defines.vh"

module chx_axi_mgr_sva #(
    parameter AXI_RD_IDS = `CHX_AXI_RD_IDS,
    parameter AXI_WR_IDS = `CHX_AXI_WR_IDS,
    parameter RDQ_W      = `CHX_RDQ_W
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      fenced,
    input logic                      d_ar_valid,
    input logic [   `CHX_LINE_W-1:0] d_ar_line,
    input logic                      ar_send,
    input logic                      send_late,
    input logic                      late_valid_reg,
    input logic                      iss_rd_rsv,
    input logic [               3:0] rsv_pipe_reg,
    input logic                      rd_room,
    input logic                      rd_free,
    input logic                      rd_age_hold,
    input logic                      ar_crd,
    input logic [     `CHX_ARID_W:0] rid_used_reg,
    input logic [    AXI_RD_IDS-1:0] rid_report_reg,
    input logic                      report_fire,
    input logic                      sweep_done,
    input logic                      rready,
    input logic                      ev_axi_err_valid,
    input logic                      ev_axi_err_write,
    input logic [   `CHX_ARID_W-1:0] ev_axi_err_id,
    input logic [               1:0] ev_axi_err_resp,
    input logic [               1:0] b_resp,
    input logic                      ar_valid,
    input logic [   `CHX_ARID_W-1:0] ar_id,
    input logic [   `CHX_LINE_W-1:0] ar_line,
    input logic [`CHX_OUT_CRD_W-1:0] ar_crd_reg,
    input logic [    AXI_RD_IDS-1:0] rid_busy_reg,
    input logic [   `CHX_ARID_W-1:0] rid_free,
    input logic                      r_event,
    input logic [   `CHX_ARID_W-1:0] r_id,
    input logic                      trk_wr_valid,
    input logic                      trk_wr_ready,
    input logic                      ev_wrq_valid,
    input logic                      b_event,
    input logic [   `CHX_AWID_W-1:0] b_id,
    input logic                      bready,
    input logic [           RDQ_W:0] rdq_free,
    input logic                      rd_move_valid,
    input logic                      ev_move_valid
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || fenced);

  // verilog_format: off

  // AR path
  a_ar_credit: assert property (ar_send |-> ar_crd_reg != 0 || ar_crd);
  a_ar_credit_bound: assert property (int'(ar_crd_reg) <= `CHX_AR_BUF_DEPTH);
  a_ar_id_free: assert property (ar_send |-> !rid_busy_reg[rid_free]);
  a_ar_out: assert property (ar_send |=> ar_valid && rid_busy_reg[ar_id]);
  a_ar_idle: assert property (!ar_send |=> !ar_valid);
  a_first_direct: assert property (d_ar_valid |=> ar_valid && ar_line == $past(d_ar_line));
  a_first_reserved: assert property (d_ar_valid |-> rsv_pipe_reg[3]);
  a_late_not_first: assert property (send_late |-> !d_ar_valid);

  // reservations: every pass in stages A to D that could read holds an ID and an AR credit
  int credits;
  int spare_ids;
  int reserved;

  assign credits   = int'(ar_crd_reg) + int'(ar_crd);
  assign spare_ids = AXI_RD_IDS - int'(rid_used_reg);
  assign reserved  = $countones(rsv_pipe_reg);

  a_used_count: assert property (int'(rid_used_reg) == $countones(rid_busy_reg));
  spare_credit_same_cycle: assert property (credits >= reserved);
  a_reserve_ids: assert property (spare_ids >= reserved);
  a_room: assert property (rd_room == (credits > reserved && spare_ids + int'(rd_free) > reserved
                                      && int'(rdq_free) > reserved));
  a_reserve_entries: assert property (int'(rdq_free) >= reserved);
  a_reserve_with_room: assert property (iss_rd_rsv |-> rd_room && !rd_age_hold);
  a_late_spare: assert property (send_late |-> credits >= reserved + (rd_age_hold ? 1 : 2)
                                 && spare_ids >= reserved + (rd_age_hold ? 1 : 2)
                                 && int'(rdq_free) >= reserved + (rd_age_hold ? 1 : 2));

  // every AR is a move, shown beside the AR
  a_move_is_ar: assert property (rd_move_valid == ar_send);
  a_move_event: assert property (ev_move_valid == ar_valid);
  a_age_hold_until_sent: assert property (rd_age_hold && !send_late |=> rd_age_hold);
  late_read_starve: assert property (rd_age_hold && late_valid_reg && !d_ar_valid &&
                                     credits > reserved && spare_ids > reserved |-> send_late);

  // failed reads keep their ID until the error event names it
  a_report_busy: assert property ((rid_report_reg & ~rid_busy_reg) == '0);
  a_err_read_event: assert property (report_fire |=> ev_axi_err_valid && !ev_axi_err_write
                                     && ev_axi_err_resp[1]);
  a_err_write_event: assert property (b_event && b_resp[1] |=> ev_axi_err_valid
                                      && ev_axi_err_write && ev_axi_err_resp == $past(b_resp)
                                      && ev_axi_err_id == `CHX_ARID_W'($past(b_id)));
  a_err_no_event: assert property (!(b_event && b_resp[1]) && !report_fire |=> !ev_axi_err_valid);

  // nothing is taken from R or B during the sweep
  a_sweep_no_ready: assert property (!sweep_done |-> !rready && !bready);
  a_r_outstanding: assert property (r_event |-> rid_busy_reg[r_id]);

  // a write is queued in the cycle it is taken, and the tracker hears of it in the next
  a_wrq_taken: assert property (trk_wr_valid && trk_wr_ready |=> ev_wrq_valid);
  a_wrq_only: assert property (!(trk_wr_valid && trk_wr_ready) |=> !ev_wrq_valid);
  a_bready: assert property (sweep_done |=> bready);

  // verilog_format: on

endmodule

// Read-data FIFO and RREADY accounting
module chx_axi_rdata_sva #(
    parameter DEPTH = `CHX_RDATA_FIFO
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         fenced,
    input logic                         push_valid,
    input logic                         rdf_valid,
    input logic                         rdf_pop,
    input logic                         rdf_beat,
    input logic [$clog2(DEPTH + 1)-1:0] count_reg,
    input logic [    $clog2(DEPTH)-1:0] push_ptr_reg,
    input logic [    $clog2(DEPTH)+1:0] rdf_slot,
    input logic [    $clog2(DEPTH)-1:0] pick,
    input logic                         rready_reg,
    input logic                         rready_d1_reg,
    input logic                         rready_d2_reg,
    input logic                         rready_d3_reg,
    input logic [            DEPTH-1:0] partner,
    input logic [            DEPTH-1:0] valid_reg,
    input logic [            DEPTH-1:0] leave_reg,
    input logic                         pick_paired,
    input logic                         stuck
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || fenced);

  // verilog_format: off

  // A beat reaches us one cycle after its port cycle, which is four cycles after its RREADY was
  // decided. It takes the next FIFO slot, which must be empty.
  a_no_overflow: assert property (push_valid |-> int'(count_reg) < DEPTH);
  a_push_slot_free: assert property (push_valid |-> !valid_reg[push_ptr_reg]);
  a_room_for_in_flight: assert property (int'(count_reg) + int'(rready_reg) +
                                         int'(rready_d1_reg) + int'(rready_d2_reg) +
                                         int'(rready_d3_reg) + int'($past(rready_d3_reg)) <= DEPTH);
  a_slot_named: assert property (rdf_valid |-> rdf_slot[$clog2(DEPTH)-1:0] == pick);

  // R4: the shell reads a slot in the compare cycle of its CompData, two cycles after the m_dat
  // register, so the beat that next fills the slot must reach the port no earlier than that.
  longint cycle;
  longint popped_at[DEPTH];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      for (int slot = 0; slot < DEPTH; slot++) popped_at[slot] <= -100;
    end else begin
      cycle <= cycle + 1;
      if (rdf_pop) popped_at[pick] <= cycle;
    end
  end

  a_fifo_slot_reuse: assert property (push_valid |-> cycle - 1 >= popped_at[push_ptr_reg] + 3);
  a_no_underflow: assert property (rdf_pop |-> count_reg != 0);
  a_count_valid: assert property (int'(count_reg) == $countones(valid_reg));
  a_one_partner: assert property ($onehot0(partner));
  a_first_waits: assert property (rdf_valid && !rdf_beat
                                  |-> pick_paired || stuck);
  a_stuck_only_blocked: assert property (stuck |-> valid_reg[push_ptr_reg]);
  a_ready_leaves: assert property (|(valid_reg & leave_reg) |-> rdf_valid);

  // verilog_format: on

endmodule

bind chx_axi_mgr chx_axi_mgr_sva #(
    .AXI_RD_IDS(AXI_RD_IDS),
    .AXI_WR_IDS(AXI_WR_IDS),
    .RDQ_W     (RDQ_W)
) u_axi_mgr_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .fenced          (1'b0),
    .d_ar_valid      (d_ar_valid),
    .d_ar_line       (d_ar_rec[`CHX_MV_LINE]),
    .ar_send         (ar_send),
    .send_late       (send_late),
    .late_valid_reg  (late_valid_reg),
    .iss_rd_rsv      (iss_rd_rsv),
    .rsv_pipe_reg    (rsv_pipe_reg),
    .rd_room         (rd_room),
    .rd_free         (rd_free),
    .rd_age_hold     (rd_age_hold),
    .ar_crd          (ar_crd),
    .rid_used_reg    (rid_used_reg),
    .rid_report_reg  (rid_report_reg),
    .report_fire     (report_fire),
    .sweep_done      (sweep_done),
    .rready          (rready),
    .ev_axi_err_valid(ev_axi_err_valid),
    .ev_axi_err_write(ev_axi_err_write),
    .ev_axi_err_id   (ev_axi_err_id),
    .ev_axi_err_resp (ev_axi_err_resp),
    .b_resp          (b_resp),
    .ar_valid        (ar_valid),
    .ar_id           (ar_id),
    .ar_line         (ar_line),
    .ar_crd_reg      (ar_crd_reg),
    .rid_busy_reg    (rid_busy_reg),
    .rid_free        (rid_free),
    .r_event         (r_event),
    .r_id            (r_id),
    .trk_wr_valid    (trk_wr_valid),
    .trk_wr_ready    (trk_wr_ready),
    .ev_wrq_valid    (ev_wrq_valid),
    .b_event         (b_event),
    .b_id            (b_id),
    .bready          (bready),
    .rdq_free        (rdq_free),
    .rd_move_valid   (rd_move_valid),
    .ev_move_valid   (ev_move_valid)
);

bind chx_axi_rdata chx_axi_rdata_sva #(
    .DEPTH(DEPTH)
) u_rdata_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .fenced       (1'b0),
    .push_valid   (push_valid),
    .rdf_valid    (rdf_valid),
    .rdf_pop      (rdf_pop),
    .rdf_beat     (rdf_beat),
    .count_reg    (count_reg),
    .push_ptr_reg (push_ptr_reg),
    .rdf_slot     (rdf_slot),
    .pick         (pick),
    .rready_reg   (rready_reg),
    .rready_d1_reg(rready_d1_reg),
    .rready_d2_reg(rready_d2_reg),
    .rready_d3_reg(rready_d3_reg),
    .partner      (partner),
    .valid_reg    (valid_reg),
    .leave_reg    (leave_reg),
    .pick_paired  (pick_paired),
    .stuck        (stuck)
);

// Line-data rules between the core and the shell: read gap and one read port
module chx_core_data_sva #(
    parameter NUM_LINES = 128
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     fenced,
    input logic                     dbw_valid,
    input logic [   `CHX_DBL_W-1:0] dbw_line,
    input logic                     dbw_beat,
    input logic [              1:0] dbw_gen,
    input logic [`CHX_DB_WORDS-1:0] dbw_merge,
    input logic                     w_valid,
    input logic [   `CHX_DBL_W-1:0] w_line,
    input logic                     w_beat,
    input logic [              1:0] w_gen,
    input logic [    `CHX_BE_W-1:0] w_strb
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || fenced);

  longint cycle;
  longint written_at[NUM_LINES][2];
  logic [1:0] write_gen[NUM_LINES][2];
  int dbw_index;
  int w_index;

  assign dbw_index = int'(dbw_line);
  assign w_index   = int'(w_line);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      for (int line = 0; line < NUM_LINES; line++) begin
        for (int beat = 0; beat < 2; beat++) begin
          written_at[line][beat] <= -100;
          write_gen[line][beat]  <= 2'b00;
        end
      end
    end else begin
      cycle <= cycle + 1;
      if (dbw_valid) begin
        written_at[dbw_index][dbw_beat] <= cycle;
        write_gen[dbw_index][dbw_beat]  <= dbw_gen;
      end
    end
  end

  // verilog_format: off

  // R1: the W read of a beat comes CHX_DB_GAP cycles or more after its last write command. A
  // merge can follow the beat's first write by one cycle, because the two beats may reach s_dat
  // back to back and the command latency is fixed, so the buffer orders those itself.
  a_read_gap_w: assert property (w_valid |-> cycle - written_at[w_index][w_beat] >= `CHX_DB_GAP);
  a_read_gap_w_gen: assert property (w_valid && w_strb != 0
                                     |-> write_gen[w_index][w_beat] == w_gen);
  a_merge_after_write: assert property (dbw_valid && dbw_merge != 0
                                        |-> cycle - written_at[dbw_index][dbw_beat] >= 1);

  // R2: a merge takes the read port, so no W command goes out beside it
  a_one_read_port: assert property (!(dbw_valid && dbw_merge != 0 && w_valid));

  // verilog_format: on

endmodule

bind chx_slice_core chx_core_data_sva #(
    .NUM_LINES(1 << `CHX_DBL_W)
) u_core_data_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .fenced   (1'b0),
    .dbw_valid(dbw_valid),
    .dbw_line (dbw_line),
    .dbw_beat (dbw_beat),
    .dbw_gen  (dbw_gen),
    .dbw_merge(dbw_merge),
    .w_valid  (w_valid),
    .w_line   (w_line),
    .w_beat   (w_beat),
    .w_gen    (w_gen),
    .w_strb   (w_strb)
);
