// Bound checker for the grant holds of chx_ingress_grant

`include "chx_defines.vh"

module chx_ingress_grant_sva #(
    parameter TRK_W      = 6,
    parameter HOLD_SLOTS = 16
) (
    input logic           clk,
    input logic           rst_n,
    input logic           sweep_done,
    input logic           reb_idle,
    input logic [TRK_W:0] trk_free_count,
    input logic           urgent_promise,
    input logic [    1:0] room,
    input logic           room_error,
    input logic [    2:0] spare_one,
    input logic [    2:0] spare_two,
    input logic           retry_go,
    input logic           retry_copyback,
    input logic           grant_fire,
    input logic           grant_class,
    input logic [    2:0] rsp_count_reg,
    input logic           general_due,
    input logic           hold,
    input logic           copyback_due,
    input int             promised_general,
    input int             promised_copyback
);

  localparam int BOUND_GENERAL = `CHX_RSV_COPYBACK + `CHX_RSV_EVICT + `CHX_RSV_SCRUB;
  localparam int BOUND_COPYBACK = `CHX_RSV_EVICT + `CHX_RSV_SCRUB;
  localparam int BOUND_ERROR = `CHX_RSV_SCRUB;

  // owed retries of each class, from the RetryAcks and PCrdGrants queued
  int owed[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= '{0, 0};
    end else begin
      for (int klass = 0; klass < 2; klass++) begin
        owed[klass] <= owed[klass] + int'(retry_go && retry_copyback == klass[0])
                     - int'(grant_fire && grant_class == klass[0]);
      end
    end
  end

  // available, and both after this cycle's grant
  int   available;
  int   available_after;
  int   owed_after;
  int   general_bound;
  logic slot;

  always_comb begin
    available = int'(trk_free_count) - promised_general - promised_copyback - int'(urgent_promise);
    available_after = available - int'(grant_fire);
    owed_after = owed[0] + owed[1] - int'(grant_fire);
    general_bound = BOUND_GENERAL + ((owed_after > 4) ? 4 : owed_after);
  end

  assign slot = sweep_done && rsp_count_reg != 3'd4;

  // reference count of the grant slots lost by the general class
  int lost;

  always_ff @(posedge clk) begin
    if (!rst_n || owed[0] == 0 || (grant_fire && !grant_class) || !reb_idle) lost <= 0;
    else if (slot && lost < HOLD_SLOTS) lost <= lost + 1;
  end

  a_due_after_slots :
  assert property (@(posedge clk) disable iff (!rst_n) general_due == (lost == HOLD_SLOTS));

  a_hold_outside_rebuild :
  assert property (@(posedge clk) disable iff (!rst_n) hold == (general_due && reb_idle));

  a_hold_owes_general :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> owed[0] != 0);

  a_hold_no_copyback_grant :
  assert property (@(posedge clk) disable iff (!rst_n) hold |-> !(grant_fire && grant_class));

  a_hold_copyback_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold |-> room[1] == room[0] && room[0] == (available_after > general_bound));

  a_hold_fault_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold |-> room_error == (available_after > BOUND_GENERAL + 1));

  a_hold_margins :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold |-> spare_one[1] == (available_after > general_bound + 1)
            && spare_two[1] == (available_after > general_bound + 2)
            && spare_one[2] == (available_after > BOUND_GENERAL + 2)
            && spare_two[2] == (available_after > BOUND_GENERAL + 3));

  a_hold_grant_goes :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold && slot && available > BOUND_GENERAL |-> grant_fire && !grant_class);

  c_hold :
  cover property (@(posedge clk) disable iff (!rst_n) hold);

  c_hold_grant :
  cover property (@(posedge clk) disable iff (!rst_n) hold && grant_fire);

  c_due_in_rebuild :
  cover property (@(posedge clk) disable iff (!rst_n) general_due && !reb_idle);

  // reference count of the grant slots lost by the copy-back class, which a rebuild does not stop
  int lost_copyback;

  always_ff @(posedge clk) begin
    if (!rst_n || owed[1] == 0 || (grant_fire && grant_class)) lost_copyback <= 0;
    else if (slot && lost_copyback < HOLD_SLOTS) lost_copyback <= lost_copyback + 1;
  end

  a_copyback_due_after_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      copyback_due == (lost_copyback == HOLD_SLOTS));

  a_copyback_due_owes :
  assert property (@(posedge clk) disable iff (!rst_n) copyback_due |-> owed[1] != 0);

  // Comp FAULT room and its margins for the urgent choice outside the general hold. While the
  // copy-back grant is due, the bound is one above that grant's, so the grant keeps its tracker
  // in a cycle without a grant.
  int fault_bound;

  assign fault_bound = copyback_due ? BOUND_COPYBACK + 1 : BOUND_ERROR;

  a_fault_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      !hold |-> room_error == (available_after > fault_bound));

  a_fault_margins :
  assert property (@(posedge clk) disable iff (!rst_n)
      !hold |-> spare_one[2] == (available_after > fault_bound + 1)
             && spare_two[2] == (available_after > fault_bound + 2));

  // Once due, the copy-back grant goes in the first slot with room, ahead of a general grant.
  a_copyback_grant_goes :
  assert property (@(posedge clk) disable iff (!rst_n)
      copyback_due && !hold && slot && available > BOUND_COPYBACK |-> grant_fire && grant_class);

  c_copyback_due :
  cover property (@(posedge clk) disable iff (!rst_n) copyback_due);

  c_copyback_due_grant :
  cover property (@(posedge clk) disable iff (!rst_n) copyback_due && grant_fire && grant_class);

  c_copyback_due_over_general :
  cover property (@(posedge clk) disable iff (!rst_n)
      copyback_due && !general_due && owed[0] != 0 && slot && available > BOUND_GENERAL);

  c_copyback_due_fault_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
      copyback_due && !hold && !room_error && available_after > BOUND_ERROR);

  c_copyback_due_fault_refused_in_rebuild :
  cover property (@(posedge clk) disable iff (!rst_n)
      copyback_due && !reb_idle && !room_error && available_after > BOUND_ERROR);

  c_both_due :
  cover property (@(posedge clk) disable iff (!rst_n) hold && copyback_due);

  c_copyback_due_in_rebuild :
  cover property (@(posedge clk) disable iff (!rst_n) copyback_due && !reb_idle);

endmodule

bind chx_ingress_grant chx_ingress_grant_sva #(
    .TRK_W(TRK_W)
) u_grant_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .sweep_done       (sweep_done),
    .reb_idle         (reb_idle),
    .trk_free_count   (trk_free_count),
    .urgent_promise   (urgent_promise),
    .room             (room),
    .room_error       (room_error),
    .spare_one        (spare_one),
    .spare_two        (spare_two),
    .retry_go         (retry_go),
    .retry_copyback   (retry_copyback),
    .grant_fire       (grant_fire),
    .grant_class      (grant_class),
    .rsp_count_reg    (rsp_count_reg),
    .general_due      (general_due),
    .hold             (hold),
    .copyback_due     (copyback_due),
    .promised_general (int'(promised_reg[0])),
    .promised_copyback(int'(promised_reg[1]))
);
