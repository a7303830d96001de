// Output delay of the main core and comparison with the shadow for one channel group. Control
// bits are compared in every cycle. Data bits are compared only while a delayed main control bit
// is set, because payload flops in the cores carry no reset and may differ between the copies
// until they are first loaded. The comparator test inverts the shadow's first control bit for
// one cycle, which it does only in a quiet cycle, so a real difference is never hidden.

module chx_lockstep_cmp #(
    parameter CTRL_W   = 1,
    parameter DATA_W   = 1,
    parameter HAS_DATA = 1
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

  reg [CTRL_W-1:0] ctrl_stage1_reg;
  reg [CTRL_W-1:0] ctrl_stage2_reg;
  reg [DATA_W-1:0] data_stage1_reg;
  reg [DATA_W-1:0] data_stage2_reg;

  // two-cycle delay, data only
  always @(posedge clk) begin
    ctrl_stage1_reg <= main_ctrl;
    ctrl_stage2_reg <= ctrl_stage1_reg;
    data_stage1_reg <= main_data;
    data_stage2_reg <= data_stage1_reg;
  end

  // XOR and OR trees
  wire [CTRL_W-1:0] shadow_tested = shadow_ctrl ^ {{(CTRL_W - 1) {1'b0}}, invert};
  wire ctrl_diff = |(ctrl_stage2_reg ^ shadow_tested);
  wire data_diff = |(data_stage2_reg ^ shadow_data);
  wire ctrl_idle = (HAS_DATA == 0) || !(|ctrl_stage2_reg);

  assign delayed_ctrl = ctrl_stage2_reg;
  assign delayed_data = data_stage2_reg;
  assign mismatch     = ctrl_diff | ((|ctrl_stage2_reg) & data_diff);
  assign quiet        = ctrl_idle && (ctrl_stage2_reg == shadow_ctrl);

endmodule
