// Bound checker for the write-back queue

`include "chx_defines.vh"

module chx_axi_wbq_sva #(
    parameter DEPTH      = `CHX_WBQ_DEPTH,
    parameter IDX_W      = `CHX_WBQ_W,
    parameter AXI_WR_IDS = `CHX_AXI_WR_IDS
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      fenced,
    input logic                      in_valid,
    input logic                      in_ready,
    input logic                      take,
    input logic [         IDX_W-1:0] free_pick,
    input logic [         DEPTH-1:0] in_match,
    input logic [         DEPTH-1:0] valid_reg,
    input logic [         DEPTH-1:0] line_match,
    input logic [           IDX_W:0] count,
    input logic [           IDX_W:0] waiting_reg,
    input logic                      start,
    input logic [         IDX_W-1:0] start_idx,
    input logic                      send_busy_reg,
    input logic [         IDX_W-1:0] send_idx_reg,
    input logic [   `CHX_AWID_W-1:0] send_wid_reg,
    input logic                      aw_done_reg,
    input logic                      aw_send,
    input logic                      w_send,
    input logic                      send_done,
    input logic [`CHX_OUT_CRD_W-1:0] aw_crd_reg,
    input logic [`CHX_OUT_CRD_W-1:0] w_crd_reg,
    input logic [    AXI_WR_IDS-1:0] wid_busy_reg,
    input logic                      wid_any_free,
    input logic [   `CHX_AWID_W-1:0] wid_free,
    input logic [     `CHX_AWID_W:0] wid_count,
    input logic                      b_event,
    input logic [   `CHX_AWID_W-1:0] b_id,
    input logic [         IDX_W-1:0] b_entry,
    input logic                      rel_valid,
    input logic [         IDX_W-1:0] rel_idx,
    input logic                      w_valid,
    input logic                      w_last
);

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || fenced);

  // entries that entered and have no write ID yet
  logic [DEPTH-1:0] queued;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
    end else begin
      queued <= (queued & ~(start ? DEPTH'(1) << start_idx : '0)) |
          (take ? DEPTH'(1) << free_pick : '0);
    end
  end

  // verilog_format: off

  // occupancy, and no entry given out before its B
  a_count: assert property (int'(count) == $countones(valid_reg));
  a_no_overflow: assert property (int'(count) <= DEPTH);
  a_full_refuses: assert property (int'(count) == DEPTH |-> !in_ready);
  a_take_free: assert property (take |-> !valid_reg[free_pick]);
  a_take_lowest: assert property (take |-> (valid_reg & ((1 << free_pick) - 1)) ==
                                   ((1 << free_pick) - 1));
  a_waiting: assert property (int'(waiting_reg) == $countones(queued));
  a_queued_valid: assert property ((queued & ~valid_reg) == '0);

  // one entry per line, and a second write of a line waits
  a_one_line: assert property ($onehot0(line_match));
  a_same_line_waits: assert property (in_match != '0 |-> !in_ready);

  // write IDs: each start takes a free ID for an entry that waits, each entry is sent once
  a_wid_count: assert property (int'(wid_count) == $countones(wid_busy_reg));
  a_start_free_id: assert property (start |-> wid_any_free && !wid_busy_reg[wid_free]);
  a_start_queued: assert property (start |-> queued[start_idx] && valid_reg[start_idx]);
  a_start_progress: assert property (waiting_reg != 0 && wid_any_free && !send_busy_reg |->
                                     start);
  a_send_owns_id: assert property (send_busy_reg |-> wid_busy_reg[send_wid_reg] &&
                                   valid_reg[send_idx_reg] && !queued[send_idx_reg]);

  // AW and W handshakes towards the port buffers
  a_aw_credit: assert property (aw_send |-> aw_crd_reg != 0);
  a_w_credit: assert property (w_send |-> w_crd_reg != 0);
  a_aw_credit_bound: assert property (int'(aw_crd_reg) <= `CHX_AW_BUF_DEPTH);
  a_w_credit_bound: assert property (int'(w_crd_reg) <= `CHX_W_BUF_DEPTH);
  a_aw_once: assert property (aw_send |-> !aw_done_reg);
  a_w_after_aw: assert property (w_send |-> aw_send || aw_done_reg);
  a_last_beat: assert property (send_done |=> w_valid && w_last);

  // B ends the entry that holds its ID
  a_b_outstanding: assert property (b_event |-> wid_busy_reg[b_id] && valid_reg[b_entry]);
  a_b_after_send: assert property (b_event |-> !(send_busy_reg && send_wid_reg == b_id));
  a_rel_follows: assert property (b_event |=> rel_valid && rel_idx == $past(b_entry));
  a_rel_only: assert property (!b_event |=> !rel_valid);

  // verilog_format: on

endmodule

bind chx_axi_wbq chx_axi_wbq_sva #(
    .DEPTH     (DEPTH),
    .IDX_W     (IDX_W),
    .AXI_WR_IDS(AXI_WR_IDS)
) u_wbq_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .fenced       (1'b0),
    .in_valid     (in_valid),
    .in_ready     (in_ready),
    .take         (take),
    .free_pick    (free_pick),
    .in_match     (in_match),
    .valid_reg    (valid_reg),
    .line_match   (line_match),
    .count        (count),
    .waiting_reg  (waiting_reg),
    .start        (start),
    .start_idx    (start_idx),
    .send_busy_reg(send_busy_reg),
    .send_idx_reg (send_idx_reg),
    .send_wid_reg (send_wid_reg),
    .aw_done_reg  (aw_done_reg),
    .aw_send      (aw_send),
    .w_send       (w_send),
    .send_done    (send_done),
    .aw_crd_reg   (aw_crd_reg),
    .w_crd_reg    (w_crd_reg),
    .wid_busy_reg (wid_busy_reg),
    .wid_any_free (wid_any_free),
    .wid_free     (wid_free),
    .wid_count    (wid_count),
    .b_event      (b_event),
    .b_id         (b_id),
    .b_entry      (b_entry),
    .rel_valid    (rel_valid),
    .rel_idx      (rel_idx),
    .w_valid      (w_valid),
    .w_last       (w_last)
);

// R5 and R6: buffer line owners and generations, and the queue entries' ready time for R1
module chx_line_map_sva #(
    parameter NUM_TRK   = 64,
    parameter WBQ_DEPTH = 48
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   fenced,
    input logic [    NUM_TRK-1:0] alloc,
    input logic                   swap_valid,
    input logic [            5:0] swap_trk,
    input logic [ `CHX_DBL_W-1:0] trk_line_reg[  NUM_TRK],
    input logic [  2*NUM_TRK-1:0] trk_gen_reg,
    input logic [ `CHX_DBL_W-1:0] wbq_line_reg[WBQ_DEPTH],
    input logic [2*WBQ_DEPTH-1:0] wbq_gen_reg,
    input logic                   dbw_valid,
    input logic [ `CHX_DBL_W-1:0] dbw_line,
    input logic [ `CHX_DBL_W-1:0] wbq_line,
    input logic                   wbq_ready
);

  localparam int Owned = NUM_TRK + WBQ_DEPTH;

  default clocking @(posedge clk);
  endclocking
  default disable iff (!rst_n || fenced);

  // each allocated tracker's generation one Gray step on, 00 01 11 10
  function automatic logic [2*NUM_TRK-1:0] gray_step(logic [2*NUM_TRK-1:0] gen,
                                                     logic [NUM_TRK-1:0] step);
    logic [1:0] next[4] = '{2'b01, 2'b11, 2'b00, 2'b10};
    gray_step = gen;
    for (int trk = 0; trk < NUM_TRK; trk++) begin
      if (step[trk]) gray_step[2*trk+:2] = next[gen[2*trk+:2]];
    end
  endfunction

  longint cycle;
  longint written_at[1 << `CHX_DBL_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      foreach (written_at[line]) written_at[line] <= -100;
    end else begin
      cycle <= cycle + 1;
      if (dbw_valid) written_at[dbw_line] <= cycle;
    end
  end

  // every owned line once, and never the spare line or above
  function automatic bit owners_ok();
    bit [(1 << `CHX_DBL_W)-1:0] seen = '0;
    for (int trk = 0; trk < NUM_TRK; trk++) begin
      if (seen[trk_line_reg[trk]] || int'(trk_line_reg[trk]) >= Owned) return 0;
      seen[trk_line_reg[trk]] = 1'b1;
    end
    for (int entry = 0; entry < WBQ_DEPTH; entry++) begin
      if (seen[wbq_line_reg[entry]] || int'(wbq_line_reg[entry]) >= Owned) return 0;
      seen[wbq_line_reg[entry]] = 1'b1;
    end
    return 1;
  endfunction

  // verilog_format: off

  a_owners: assert property (owners_ok());

  a_alloc_not_swapped: assert property (swap_valid |-> (alloc & (1 << swap_trk)) == 0);
  a_gen_advances: assert property (##1 !$past(swap_valid) |-> trk_gen_reg == gray_step($past(trk_gen_reg), $past(alloc)));
  a_gen_kept_in_queue: assert property (##1 !$past(swap_valid) |-> wbq_gen_reg == $past(wbq_gen_reg));

  // ready time: a W command sent now is compared CHX_DB_GAP cycles or more after the last write
  // command of the entry's line
  a_ready_gap: assert property (wbq_ready |-> cycle - written_at[wbq_line] >= `CHX_DB_GAP - 1);

  // verilog_format: on

endmodule

bind chx_line_map chx_line_map_sva #(
    .NUM_TRK  (NUM_TRK),
    .WBQ_DEPTH(WBQ_DEPTH)
) u_line_map_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .fenced      (1'b0),
    .alloc       (alloc),
    .swap_valid  (swap_valid),
    .swap_trk    (6'(swap_trk)),
    .trk_line_reg(trk_line_reg),
    .trk_gen_reg (trk_gen_reg),
    .wbq_line_reg(wbq_line_reg),
    .wbq_gen_reg (wbq_gen_reg),
    .dbw_valid   (dbw_valid),
    .dbw_line    (dbw_line),
    .wbq_line    (wbq_line),
    .wbq_ready   (wbq_ready)
);
