// Output delay of the main core and comparison with the shadow for one channel group. Control
// bits are compared in every cycle. Data bits are compared only while a delayed main control bit
// is set, because payload flops in the cores carry no reset and may differ between the copies
// until they are first loaded. The comparator test inverts the shadow's first control bit for
// one cycle, which it does only in a quiet cycle, so a real difference is never hidden. With
// LATE set, both sides pass one more register first and the group compares a cycle later.

module chx_lockstep_cmp #(
    parameter CTRL_W   = 1,
    parameter DATA_W   = 1,
    parameter HAS_DATA = 1,
    parameter LATE     = 0
) (
    input  wire              clk,
    input  wire [CTRL_W-1:0] main_ctrl,
    input  wire [DATA_W-1:0] main_data,
    input  wire [CTRL_W-1:0] shadow_ctrl,
    input  wire [DATA_W-1:0] shadow_data,
    input  wire              invert,
    output wire [CTRL_W-1:0] delayed_ctrl,
    output wire [DATA_W-1:0] delayed_data,
    output wire              mismatch,
    output wire              quiet
);

  reg  [CTRL_W-1:0] ctrl_stage1_reg;
  reg  [CTRL_W-1:0] ctrl_stage2_reg;
  reg  [DATA_W-1:0] data_stage1_reg;
  reg  [DATA_W-1:0] data_stage2_reg;

  wire [CTRL_W-1:0] main_ctrl_cmp;
  wire [DATA_W-1:0] main_data_cmp;
  wire [CTRL_W-1:0] shadow_ctrl_cmp;
  wire [DATA_W-1:0] shadow_data_cmp;

  // two-cycle delay, data only
  always @(posedge clk) begin
    ctrl_stage1_reg <= main_ctrl;
    ctrl_stage2_reg <= ctrl_stage1_reg;
    data_stage1_reg <= main_data;
    data_stage2_reg <= data_stage1_reg;
  end

  // optional third stage on the main side and one on the shadow side
  generate
    if (LATE != 0) begin : g_late
      reg [CTRL_W-1:0] main_ctrl_late_reg;
      reg [DATA_W-1:0] main_data_late_reg;
      reg [CTRL_W-1:0] shadow_ctrl_late_reg;
      reg [DATA_W-1:0] shadow_data_late_reg;

      always @(posedge clk) begin
        main_ctrl_late_reg   <= ctrl_stage2_reg;
        main_data_late_reg   <= data_stage2_reg;
        shadow_ctrl_late_reg <= shadow_ctrl;
        shadow_data_late_reg <= shadow_data;
      end

      assign main_ctrl_cmp   = main_ctrl_late_reg;
      assign main_data_cmp   = main_data_late_reg;
      assign shadow_ctrl_cmp = shadow_ctrl_late_reg;
      assign shadow_data_cmp = shadow_data_late_reg;
    end else begin : g_now
      assign main_ctrl_cmp   = ctrl_stage2_reg;
      assign main_data_cmp   = data_stage2_reg;
      assign shadow_ctrl_cmp = shadow_ctrl;
      assign shadow_data_cmp = shadow_data;
    end
  endgenerate

  // XOR and OR trees
  wire [CTRL_W-1:0] shadow_tested = shadow_ctrl_cmp ^ {{(CTRL_W - 1) {1'b0}}, invert};
  wire ctrl_diff = |(main_ctrl_cmp ^ shadow_tested);
  wire data_diff = |(main_data_cmp ^ shadow_data_cmp);
  wire ctrl_idle = (HAS_DATA == 0) || !(|main_ctrl_cmp);

  assign delayed_ctrl = ctrl_stage2_reg;
  assign delayed_data = data_stage2_reg;
  assign mismatch     = ctrl_diff | ((|main_ctrl_cmp) & data_diff);
  assign quiet        = ctrl_idle && (main_ctrl_cmp == shadow_ctrl_cmp);

endmodule
