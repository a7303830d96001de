// Alignment proof harness: the shadow tap and the comparator at small widths, against histories
// of the main side kept here

module fv_align #(
    parameter TAP_W  = 3,
    parameter CTRL_W = 2,
    parameter DATA_W = 3
) (
    input wire              clk,
    input wire              fv_rst,
    input wire              rst_n,
    input wire [ TAP_W-1:0] main_in,
    input wire [CTRL_W-1:0] main_ctrl,
    input wire [DATA_W-1:0] main_data,
    input wire [CTRL_W-1:0] shadow_ctrl,
    input wire [DATA_W-1:0] shadow_data,
    input wire              invert
);

  wire [ TAP_W-1:0] shadow_in;
  wire              shadow_rst_n;
  wire [CTRL_W-1:0] now_delayed_ctrl;
  wire [DATA_W-1:0] now_delayed_data;
  wire              now_mismatch;
  wire              now_quiet;
  wire [CTRL_W-1:0] late_delayed_ctrl;
  wire [DATA_W-1:0] late_delayed_data;
  wire              late_mismatch;
  wire              late_quiet;

  chx_lockstep_tap #(
      .WIDTH(TAP_W)
  ) u_tap (
      .clk         (clk),
      .rst_n       (rst_n),
      .main_in     (main_in),
      .shadow_in   (shadow_in),
      .shadow_rst_n(shadow_rst_n)
  );

  chx_lockstep_cmp #(
      .CTRL_W(CTRL_W),
      .DATA_W(DATA_W)
  ) u_cmp_now (
      .clk         (clk),
      .main_ctrl   (main_ctrl),
      .main_data   (main_data),
      .shadow_ctrl (shadow_ctrl),
      .shadow_data (shadow_data),
      .invert      (invert),
      .delayed_ctrl(now_delayed_ctrl),
      .delayed_data(now_delayed_data),
      .mismatch    (now_mismatch),
      .quiet       (now_quiet)
  );

  chx_lockstep_cmp #(
      .CTRL_W(CTRL_W),
      .DATA_W(DATA_W),
      .LATE  (1)
  ) u_cmp_late (
      .clk         (clk),
      .main_ctrl   (main_ctrl),
      .main_data   (main_data),
      .shadow_ctrl (shadow_ctrl),
      .shadow_data (shadow_data),
      .invert      (invert),
      .delayed_ctrl(late_delayed_ctrl),
      .delayed_data(late_delayed_data),
      .mismatch    (late_mismatch),
      .quiet       (late_quiet)
  );

  // main-side history, index 1 is last cycle
  reg [TAP_W-1:0] in_past1_reg;
  reg [TAP_W-1:0] in_past2_reg;
  reg rst_past1_reg;
  reg rst_past2_reg;
  reg [CTRL_W-1:0] ctrl_past1_reg;
  reg [CTRL_W-1:0] ctrl_past2_reg;
  reg [CTRL_W-1:0] ctrl_past3_reg;
  reg [DATA_W-1:0] data_past1_reg;
  reg [DATA_W-1:0] data_past2_reg;
  reg [DATA_W-1:0] data_past3_reg;
  reg [CTRL_W-1:0] shadow_ctrl_past1_reg;
  reg [DATA_W-1:0] shadow_data_past1_reg;
  reg [1:0] age_reg;

  always @(posedge clk) begin
    in_past1_reg <= main_in;
    in_past2_reg <= in_past1_reg;
    rst_past1_reg <= rst_n;
    rst_past2_reg <= rst_past1_reg;
    ctrl_past1_reg <= main_ctrl;
    ctrl_past2_reg <= ctrl_past1_reg;
    ctrl_past3_reg <= ctrl_past2_reg;
    data_past1_reg <= main_data;
    data_past2_reg <= data_past1_reg;
    data_past3_reg <= data_past2_reg;
    shadow_ctrl_past1_reg <= shadow_ctrl;
    shadow_data_past1_reg <= shadow_data;
    if (fv_rst) age_reg <= 2'd0;
    else if (age_reg != 2'd3) age_reg <= age_reg + 2'd1;
  end

  // expected comparator outputs
  wire [CTRL_W-1:0] invert_mask = {{(CTRL_W - 1) {1'b0}}, invert};
  wire now_expected = (ctrl_past2_reg != (shadow_ctrl ^ invert_mask))
      || (ctrl_past2_reg != {CTRL_W{1'b0}} && data_past2_reg != shadow_data);
  wire late_expected = (ctrl_past3_reg != (shadow_ctrl_past1_reg ^ invert_mask))
      || (ctrl_past3_reg != {CTRL_W{1'b0}} && data_past3_reg != shadow_data_past1_reg);

  // checks start once the histories are full
  wire warm2 = !fv_rst && age_reg >= 2'd2;
  wire warm3 = !fv_rst && age_reg == 2'd3;

  // a shadow that repeats the main side two cycles late
  wire shadow_follows = shadow_ctrl == ctrl_past2_reg && shadow_data == data_past2_reg;
  wire shadow_followed = shadow_ctrl_past1_reg == ctrl_past3_reg
      && shadow_data_past1_reg == data_past3_reg;

  wire tap_ok = !warm2 || (shadow_in == in_past2_reg && shadow_rst_n == rst_past2_reg);
  wire now_ok = !warm2 || (now_mismatch == now_expected
      && now_delayed_ctrl == ctrl_past2_reg && now_delayed_data == data_past2_reg
      && now_quiet == (ctrl_past2_reg == {CTRL_W{1'b0}} && shadow_ctrl == {CTRL_W{1'b0}}));
  wire late_ok = !warm3 || (late_mismatch == late_expected
      && late_delayed_ctrl == ctrl_past2_reg && late_delayed_data == data_past2_reg);
  wire now_silent = !warm2 || invert || !shadow_follows || !now_mismatch;
  wire late_silent = !warm3 || invert || !shadow_followed || !late_mismatch;

`ifdef FORMAL
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    started_reg <= 1'b1;
  end

  always @(*) begin
    assume (fv_rst == !started_reg);
    a_tap : assert (tap_ok);
    a_now : assert (now_ok);
    a_late : assert (late_ok);
    a_now_silent : assert (now_silent);
    a_late_silent : assert (late_silent);
  end
`endif

endmodule
