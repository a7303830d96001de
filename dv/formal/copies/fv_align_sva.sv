// Concurrent twins of the alignment proof, for simulation

module fv_align_sva #(
    parameter TAP_W  = 3,
    parameter CTRL_W = 2,
    parameter DATA_W = 3
) (
    input logic              clk,
    input logic              fv_rst,
    input logic [       1:0] age,
    input logic              rst_n,
    input logic [ TAP_W-1:0] main_in,
    input logic [ TAP_W-1:0] shadow_in,
    input logic              shadow_rst_n,
    input logic [CTRL_W-1:0] main_ctrl,
    input logic [DATA_W-1:0] main_data,
    input logic [CTRL_W-1:0] shadow_ctrl,
    input logic [DATA_W-1:0] shadow_data,
    input logic              invert,
    input logic [CTRL_W-1:0] now_delayed_ctrl,
    input logic [DATA_W-1:0] now_delayed_data,
    input logic              now_mismatch,
    input logic              now_quiet,
    input logic [CTRL_W-1:0] late_delayed_ctrl,
    input logic [DATA_W-1:0] late_delayed_data,
    input logic              late_mismatch
);

  wire [CTRL_W-1:0] invert_mask = {{(CTRL_W - 1) {1'b0}}, invert};

  a_tap :
  assert property (@(posedge clk) disable iff (fv_rst)
                   age >= 2'd2 |-> shadow_in == $past(main_in, 2)
                   && shadow_rst_n == $past(rst_n, 2));

  a_now :
  assert property (@(posedge clk) disable iff (fv_rst)
                   age >= 2'd2 |-> now_mismatch == ($past(main_ctrl, 2) != (shadow_ctrl ^ invert_mask)
                   || ($past(main_ctrl, 2) != '0 && $past(main_data, 2) != shadow_data))
                   && now_delayed_ctrl == $past(main_ctrl, 2)
                   && now_delayed_data == $past(main_data, 2)
                   && now_quiet == ($past(main_ctrl, 2) == '0 && shadow_ctrl == '0));

  a_late :
  assert property (@(posedge clk) disable iff (fv_rst)
                   age == 2'd3 |-> late_mismatch == ($past(main_ctrl, 3) != ($past(shadow_ctrl) ^ invert_mask)
                   || ($past(main_ctrl, 3) != '0 && $past(main_data, 3) != $past(shadow_data)))
                   && late_delayed_ctrl == $past(main_ctrl, 2)
                   && late_delayed_data == $past(main_data, 2));

  a_now_silent :
  assert property (@(posedge clk) disable iff (fv_rst)
                   age >= 2'd2 && !invert && shadow_ctrl == $past(main_ctrl, 2)
                   && shadow_data == $past(main_data, 2) |-> !now_mismatch);

  a_late_silent :
  assert property (@(posedge clk) disable iff (fv_rst)
                   age == 2'd3 && !invert && $past(shadow_ctrl) == $past(main_ctrl, 3)
                   && $past(shadow_data) == $past(main_data, 3) |-> !late_mismatch);

endmodule

bind fv_align fv_align_sva #(
    .TAP_W (TAP_W),
    .CTRL_W(CTRL_W),
    .DATA_W(DATA_W)
) u_fv_align_sva (
    .clk              (clk),
    .fv_rst           (fv_rst),
    .age              (age_reg),
    .rst_n            (rst_n),
    .main_in          (main_in),
    .shadow_in        (shadow_in),
    .shadow_rst_n     (shadow_rst_n),
    .main_ctrl        (main_ctrl),
    .main_data        (main_data),
    .shadow_ctrl      (shadow_ctrl),
    .shadow_data      (shadow_data),
    .invert           (invert),
    .now_delayed_ctrl (now_delayed_ctrl),
    .now_delayed_data (now_delayed_data),
    .now_mismatch     (now_mismatch),
    .now_quiet        (now_quiet),
    .late_delayed_ctrl(late_delayed_ctrl),
    .late_delayed_data(late_delayed_data),
    .late_mismatch    (late_mismatch)
);
