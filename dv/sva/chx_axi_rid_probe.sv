// Read and write ID lifetime probe: where the cycles of each AXI ID go, printed at the end of a run

`include "chx_defines.vh"

module chx_axi_rid_probe #(
    parameter AXI_RD_IDS = `CHX_AXI_RD_IDS,
    parameter AXI_WR_IDS = `CHX_AXI_WR_IDS,
    parameter RDQ_W      = `CHX_RDQ_W
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    sweep_done,
    input logic                    iss_rd_rsv,
    input logic [             2:0] rsv_count,
    input logic                    d_ar_valid,
    input logic                    send_late,
    input logic                    ar_send,
    input logic [ `CHX_ARID_W-1:0] rid_free,
    input logic                    ar_crd,
    input logic                    r_event,
    input logic [ `CHX_ARID_W-1:0] r_id,
    input logic                    r_last,
    input logic [   `CHX_ARID_W:0] rid_used_reg,
    input logic [`CHX_OUT_CRD_W:0] ar_credits,
    input logic [   `CHX_ARID_W:0] rid_spare,
    input logic [         RDQ_W:0] rdq_free,
    input logic                    spare_one,
    input logic                    trk_wr_valid,
    input logic                    wr_take,
    input logic [ `CHX_AWID_W-1:0] wid_free,
    input logic                    wid_any_free,
    input logic [  AXI_WR_IDS-1:0] wid_busy_reg,
    input logic                    aw_send,
    input logic                    w_send,
    input logic                    wr_beat_reg,
    input logic [ `CHX_AWID_W-1:0] wr_wid_reg,
    input logic                    aw_crd,
    input logic                    w_crd,
    input logic                    b_event,
    input logic [ `CHX_AWID_W-1:0] b_id
);

  localparam int STAGES = 4;

  // The window opens 1,000 cycles after the first reservation and its sums are kept at the last
  // cycle with a reservation, so the drain at the end of a test is left out.
  longint unsigned cycle;
  longint unsigned first_rsv;
  bit              started;
  int              skip;

  initial begin
    if (!$value$plusargs("idle_skip=%d", skip)) skip = 1000;
  end

  // per ID, the cycle of each step
  longint unsigned                   sent_at     [AXI_RD_IDS];
  longint unsigned                   handshake_at[AXI_RD_IDS];
  longint unsigned                   first_at    [AXI_RD_IDS];
  bit                                first_read  [AXI_RD_IDS];
  bit                                counted     [AXI_RD_IDS];
  bit              [`CHX_ARID_W-1:0] ar_order    [         $];

  // per write ID, and the AW and W beats in port order
  longint unsigned                   taken_at    [AXI_WR_IDS];
  longint unsigned                   aw_at       [AXI_WR_IDS];
  longint unsigned                   aw_hs_at    [AXI_WR_IDS];
  longint unsigned                   w_hs_at     [AXI_WR_IDS];
  bit                                wr_counted  [AXI_WR_IDS];
  bit              [`CHX_AWID_W-1:0] aw_order    [         $];
  bit              [  `CHX_AWID_W:0] w_order     [         $];

  // running sums and the copy kept at the last reservation
  typedef struct packed {
    longint unsigned cycles;
    longint unsigned used_sum;
    longint unsigned rsv_sum;
    int              held_max;
    longint unsigned reservations;
    longint unsigned rsv_used;
    longint unsigned first_reads;
    longint unsigned late_reads;
    longint unsigned to_handshake;
    longint unsigned to_first_beat;
    longint unsigned to_last_beat;
    longint unsigned late_life;
    longint unsigned closed;
    longint unsigned closed_late;
    longint unsigned short_id;
    longint unsigned short_ar;
    longint unsigned short_rdq;
    longint unsigned short_any;
    longint unsigned wid_sum;
    int              wid_max;
    longint unsigned wr_waiting;
    longint unsigned wr_no_id;
    longint unsigned writes;
    longint unsigned to_aw;
    longint unsigned to_aw_handshake;
    longint unsigned to_w_last;
    longint unsigned to_b;
  } sums_t;

  sums_t run;
  sums_t kept;

  wire   in_window = started && cycle >= first_rsv + longint'(skip);

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle   <= 0;
      started <= 1'b0;
      run     <= '{default: 0};
      kept    <= '{default: 0};
      ar_order.delete();
      aw_order.delete();
      w_order.delete();
    end else if (sweep_done) begin
      sums_t next;
      int held;
      bit [`CHX_ARID_W-1:0] popped;
      bit [`CHX_AWID_W-1:0] wid;
      bit [`CHX_AWID_W:0] beat;
      next = run;
      cycle <= cycle + 1;
      if (iss_rd_rsv && !started) begin
        started   <= 1'b1;
        first_rsv <= cycle;
      end

      // occupancy and the reasons stage I finds no room
      if (in_window) begin
        held = int'(rid_used_reg) + int'(rsv_count);
        next.cycles++;
        next.used_sum += longint'(rid_used_reg);
        next.rsv_sum += longint'(rsv_count);
        if (held > next.held_max) next.held_max = held;
        if (!spare_one) begin
          next.short_any++;
          if (int'(rid_spare) <= int'(rsv_count)) next.short_id++;
          if (int'(ar_credits) <= int'(rsv_count)) next.short_ar++;
          if (int'(rdq_free) <= int'(rsv_count)) next.short_rdq++;
        end
        if (iss_rd_rsv) next.reservations++;
        next.wid_sum += longint'($countones(wid_busy_reg));
        if ($countones(wid_busy_reg) > next.wid_max) next.wid_max = $countones(wid_busy_reg);
        if (trk_wr_valid && !wr_take) next.wr_waiting++;
        if (trk_wr_valid && !wid_any_free) next.wr_no_id++;
      end

      // writes: ID taken, AW sent, AW and W handshakes in port order, B
      if (wr_take) begin
        taken_at[wid_free]   <= cycle;
        wr_counted[wid_free] <= in_window;
      end
      if (aw_send) begin
        aw_at[wr_wid_reg] <= cycle;
        aw_order.push_back(wr_wid_reg);
      end
      if (w_send) w_order.push_back({wr_beat_reg, wr_wid_reg});
      if (aw_crd && aw_order.size() > 0) begin
        wid = aw_order.pop_front();
        aw_hs_at[wid] <= cycle;
      end
      if (w_crd && w_order.size() > 0) begin
        beat = w_order.pop_front();
        if (beat[`CHX_AWID_W]) w_hs_at[beat[`CHX_AWID_W-1:0]] <= cycle;
      end
      if (b_event && wr_counted[b_id]) begin
        next.writes++;
        next.to_aw += aw_at[b_id] - taken_at[b_id];
        next.to_aw_handshake += aw_hs_at[b_id] - aw_at[b_id];
        next.to_w_last += w_hs_at[b_id] - aw_hs_at[b_id];
        next.to_b += cycle - w_hs_at[b_id];
      end

      // AR from stage D or a late read, in port order
      if (ar_send) begin
        sent_at[rid_free] <= cycle;
        first_read[rid_free] <= d_ar_valid;
        counted[rid_free] <= in_window;
        ar_order.push_back(rid_free);
        if (in_window && d_ar_valid) next.rsv_used++;
        if (in_window && d_ar_valid) next.first_reads++;
        if (in_window && send_late) next.late_reads++;
      end
      if (ar_crd && ar_order.size() > 0) begin
        popped = ar_order.pop_front();
        handshake_at[popped] <= cycle;
      end

      // R beats, the ID is free in the core from the cycle after the last one
      if (r_event && !r_last) first_at[r_id] <= cycle;
      if (r_event && r_last && counted[r_id]) begin
        if (first_read[r_id]) begin
          next.closed++;
          next.to_handshake += handshake_at[r_id] - sent_at[r_id];
          next.to_first_beat += first_at[r_id] - handshake_at[r_id];
          next.to_last_beat += cycle - first_at[r_id];
        end else begin
          next.closed_late++;
          next.late_life += cycle + 1 - sent_at[r_id];
        end
      end

      run <= next;
      if (iss_rd_rsv && in_window) kept <= next;
    end
  end

  function automatic bit is_main();
    string path = where;
    for (int index = 0; index + 11 <= path.len(); index++) begin
      if (path.substr(index, index + 10) == "u_core_main") return 1;
    end
    return 0;
  endfunction

  string where;

  initial where = $sformatf("%m");

  function automatic real ratio(longint unsigned part, longint unsigned whole);
    return whole > 0 ? real'(part) / real'(whole) : 0.0;
  endfunction

  final begin
    if (is_main() && kept.cycles >= 1000) begin
      automatic real handshake = ratio(kept.to_handshake, kept.closed);
      automatic real first_beat = ratio(kept.to_first_beat, kept.closed);
      automatic real last_beat = ratio(kept.to_last_beat, kept.closed);
      $display("read IDs, %s, %0d cycles:", where, kept.cycles);
      $display("  in use (AR sent) avg %0.2f, reserved A to D avg %0.2f, both max %0d", ratio(
               kept.used_sum, kept.cycles), ratio(kept.rsv_sum, kept.cycles), kept.held_max);
      $display("  reservations %0d, used by a first read %0d (%0.3f), late reads %0d",
               kept.reservations, kept.rsv_used, ratio(kept.rsv_used, kept.reservations),
               kept.late_reads);
      $display("  first read lifetime over %0d reads:", kept.closed);
      $display("    stage I to D (reserved)        %6.2f", real'(STAGES));
      $display("    D to AR handshake at the port  %6.2f", handshake);
      $display("    AR handshake to first R beat   %6.2f", first_beat);
      $display("    first to last R beat           %6.2f", last_beat);
      $display("    last R beat to ID free         %6.2f", 1.0);
      $display("    total                          %6.2f",
               real'(STAGES) + handshake + first_beat + last_beat + 1.0);
      $display("  late read lifetime, AR to ID free, %0.2f over %0d reads", ratio(
               kept.late_life, kept.closed_late), kept.closed_late);
      $display("  no room at stage I %0d cycles: ID %0d, AR entry %0d, read-queue entry %0d",
               kept.short_any, kept.short_id, kept.short_ar, kept.short_rdq);
      $display("write IDs, %s: in use avg %0.2f, max %0d", where, ratio(kept.wid_sum, kept.cycles),
               kept.wid_max);
      $display("  a write waited for the engine %0d cycles, %0d of them with no write ID free",
               kept.wr_waiting, kept.wr_no_id);
      $display("  write lifetime over %0d writes:", kept.writes);
      $display("    ID taken to AW sent            %6.2f", ratio(kept.to_aw, kept.writes));
      $display("    AW sent to AW handshake        %6.2f", ratio(kept.to_aw_handshake, kept.writes
               ));
      $display("    AW handshake to last W beat    %6.2f", ratio(kept.to_w_last, kept.writes));
      $display("    last W beat to B               %6.2f", ratio(kept.to_b, kept.writes));
      $display("    B to ID free                   %6.2f", 1.0);
      $display("    total                          %6.2f", ratio(
               kept.to_aw + kept.to_aw_handshake + kept.to_w_last + kept.to_b, kept.writes) + 1.0);
    end
  end

endmodule

bind chx_axi_mgr chx_axi_rid_probe #(
    .AXI_RD_IDS(AXI_RD_IDS),
    .AXI_WR_IDS(AXI_WR_IDS),
    .RDQ_W     (RDQ_W)
) u_axi_rid_probe (
    .clk         (clk),
    .rst_n       (rst_n),
    .sweep_done  (sweep_done),
    .iss_rd_rsv  (iss_rd_rsv),
    .rsv_count   (rsv_count),
    .d_ar_valid  (d_ar_valid),
    .send_late   (send_late),
    .ar_send     (ar_send),
    .rid_free    (rid_free),
    .ar_crd      (ar_crd),
    .r_event     (r_event),
    .r_id        (r_id),
    .r_last      (r_last),
    .rid_used_reg(rid_used_reg),
    .ar_credits  (ar_credits),
    .rid_spare   (rid_spare),
    .rdq_free    (rdq_free),
    .spare_one   (spare_one),
    .trk_wr_valid(trk_wr_valid),
    .wr_take     (wr_take),
    .wid_free    (wid_free),
    .wid_any_free(wid_any_free),
    .wid_busy_reg(wid_busy_reg),
    .aw_send     (aw_send),
    .w_send      (w_send),
    .wr_beat_reg (wr_beat_reg),
    .wr_wid_reg  (wr_wid_reg),
    .aw_crd      (aw_crd),
    .w_crd       (w_crd),
    .b_event     (b_event),
    .b_id        (b_id)
);
