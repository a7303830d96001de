// Read ID lifetime probe: where the cycles of each read ID go, printed at the end of a run

`include "chx_defines.vh"

module chx_axi_rid_probe #(
    parameter AXI_RD_IDS = `CHX_AXI_RD_IDS,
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
    input logic                    spare_one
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

  // running sums and the copy kept at the last reservation
  typedef struct {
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
    end else if (sweep_done) begin
      sums_t next;
      int held;
      bit [`CHX_ARID_W-1:0] popped;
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

      // R beats, the ID is spare again in the cycle after the last one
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
      $display("    last R beat to spare again     %6.2f", 1.0);
      $display("    total                          %6.2f",
               real'(STAGES) + handshake + first_beat + last_beat + 1.0);
      $display("  late read lifetime, AR to spare again, %0.2f over %0d reads", ratio(
               kept.late_life, kept.closed_late), kept.closed_late);
      $display("  no room at stage I %0d cycles: ID %0d, AR entry %0d, read-queue entry %0d",
               kept.short_any, kept.short_id, kept.short_ar, kept.short_rdq);
    end
  end

endmodule

bind chx_axi_mgr chx_axi_rid_probe #(
    .AXI_RD_IDS(AXI_RD_IDS),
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
    .spare_one   (spare_one)
);
