// Shadow input tap: two register stages on every core input and a two-cycle reset delay

module chx_lockstep_tap #(
    parameter WIDTH = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] main_in,
    output wire [WIDTH-1:0] shadow_in,
    output wire             shadow_rst_n
);

  reg [WIDTH-1:0] stage1_reg;
  reg [WIDTH-1:0] stage2_reg;
  reg             rst_stage1_reg;
  reg             rst_stage2_reg;

  // These flops carry data only and need no reset. The comparator stays off until they hold
  // inputs taken after reset.
  always @(posedge clk) begin
    stage1_reg <= main_in;
    stage2_reg <= stage1_reg;
  end

  // The shadow reset is rst_n two cycles late, so both copies see a reset of the same length.
  // These two flops carry the reset itself and therefore have none of their own.
  always @(posedge clk) begin
    rst_stage1_reg <= rst_n;
    rst_stage2_reg <= rst_stage1_reg;
  end

  assign shadow_in    = stage2_reg;
  assign shadow_rst_n = rst_stage2_reg;

endmodule
