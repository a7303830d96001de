// Fault-injection controller of one slice, for latent-fault tests armed over APB. The array test
// flips codeword bits of one way in the next compared row write to a set, or in the next read
// data of the set. The data array test has the line-data buffer write a pattern with flipped code
// bits into its spare line and read it back. The comparator test inverts one control bit of a
// quiet compare group for one cycle, and the pipeline test inverts one input bit of one copy in a
// chosen cycle. Each test is one-shot and pulses its fired bit in the cycle after it fired.

`include "chx_defines.vh"

module chx_fault_inject #(
    parameter SET_W  = `CHX_SET_W,
    parameter GROUPS = `CHX_CMP_GROUPS,
    parameter DBIT_W = $clog2(`CHX_DCODE_W)
) (
    input wire clk,
    input wire rst_n,
    input wire safe,
    input wire cmp_en,

    // array test controls
    input wire                      inj_array_arm,
    input wire [`CHX_INJ_TGT_W-1:0] inj_array_target,
    input wire [         SET_W-1:0] inj_array_set,
    input wire [               3:0] inj_array_way,
    input wire [               5:0] inj_array_bit0,
    input wire [               5:0] inj_array_bit1,
    input wire                      inj_array_double,

    // data array test controls
    input wire              inj_data_arm,
    input wire              inj_data_double,
    input wire [DBIT_W-1:0] inj_data_bit0,
    input wire [DBIT_W-1:0] inj_data_bit1,
    input wire              inj_data_beat,

    // comparator test controls
    input wire                        inj_cmp_arm,
    input wire [`CHX_CMP_GROUP_W-1:0] inj_cmp_group,
    input wire                        inj_cmp_fence,

    // pipeline test controls
    input wire                        inj_pipe_arm,
    input wire                        inj_pipe_shadow,
    input wire [ `CHX_PIPE_BIT_W-1:0] inj_pipe_bit,
    input wire [`CHX_PIPE_TRIG_W-1:0] inj_pipe_trigger,
    input wire [                15:0] inj_pipe_count,

    output wire [3:0] inj_fired,

    // data array test port of the line-data buffer
    output wire              test_start,
    output wire              test_double,
    output wire [DBIT_W-1:0] test_bit0,
    output wire [DBIT_W-1:0] test_bit1,
    output wire              test_beat,
    input  wire              test_busy,
    input  wire              test_done,

    // tag-RAM paths
    input  wire                    wr_en,
    input  wire [ `CHX_BANK_W-1:0] wr_bank,
    input  wire [`CHX_INDEX_W-1:0] wr_index,
    input  wire [  `CHX_RAM_W-1:0] wr_data_in,
    output wire [  `CHX_RAM_W-1:0] wr_data_out,
    input  wire                    rd_en,
    input  wire [ `CHX_BANK_W-1:0] rd_bank,
    input  wire [`CHX_INDEX_W-1:0] rd_index,
    input  wire [  `CHX_RAM_W-1:0] rd_data_in,
    output wire [  `CHX_RAM_W-1:0] rd_data_out,

    // comparator
    input  wire [GROUPS-1:0] group_quiet,
    output wire [GROUPS-1:0] cmp_invert,
    output wire              cmp_test_nofence,

    // main-copy outputs that trigger the pipeline test
    input  wire                       main_m_rsp_valid,
    input  wire [  `CHX_RSP_OP_W-1:0] main_m_rsp_opcode,
    input  wire                       main_m_snp_valid,
    input  wire                       main_acc_valid,
    output wire                       pipe_flip_main,
    output wire                       pipe_flip_shadow,
    output wire [`CHX_PIPE_BIT_W-1:0] pipe_flip_bit
);

  localparam RAM_BIT_W = 10;
  localparam [RAM_BIT_W-1:0] M1_START = 246;
  localparam [RAM_BIT_W-1:0] M2_START = 492;
  localparam [RAM_BIT_W-1:0] SET_GAP = `CHX_SET_W;
  localparam [5:0] LAST_CW_BIT = `CHX_CW_W - 1;

  // RAM bit of a codeword bit. Each macro word carries its set index above its share of the row.
  function [RAM_BIT_W:0] ram_bit;
    input [3:0] way;
    input [5:0] bit_num;
    reg [RAM_BIT_W-1:0] row_bit;
    begin
      row_bit = way * `CHX_CW_W + {4'd0, bit_num};
      if (row_bit >= M2_START) begin
        ram_bit = {bit_num <= LAST_CW_BIT, row_bit + SET_GAP + SET_GAP};
      end else if (row_bit >= M1_START) begin
        ram_bit = {bit_num <= LAST_CW_BIT, row_bit + SET_GAP};
      end else begin
        ram_bit = {bit_num <= LAST_CW_BIT, row_bit};
      end
    end
  endfunction

  // Array test
  reg array_armed_reg;
  reg [`CHX_INJ_TGT_W-1:0] array_target_reg;
  reg [SET_W-1:0] array_set_reg;
  reg [RAM_BIT_W:0] array_bit0_reg;
  reg [RAM_BIT_W:0] array_bit1_reg;
  reg array_double_reg;
  reg read_hit_reg;
  reg array_fired_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      array_target_reg <= {`CHX_INJ_TGT_W{1'b0}};
      array_set_reg    <= {SET_W{1'b0}};
      array_bit0_reg   <= {(RAM_BIT_W + 1) {1'b0}};
      array_bit1_reg   <= {(RAM_BIT_W + 1) {1'b0}};
      array_double_reg <= 1'b0;
    end else if (inj_array_arm) begin
      array_target_reg <= inj_array_target;
      array_set_reg    <= inj_array_set;
      array_bit0_reg   <= ram_bit(inj_array_way, inj_array_bit0);
      array_bit1_reg   <= ram_bit(inj_array_way, inj_array_bit1);
      array_double_reg <= inj_array_double;
    end
  end

  wire [`CHX_RAM_W-1:0] flip_mask =
      ({{(`CHX_RAM_W - 1) {1'b0}}, array_bit0_reg[RAM_BIT_W]} << array_bit0_reg[RAM_BIT_W-1:0]) |
      ({{(`CHX_RAM_W - 1) {1'b0}}, array_bit1_reg[RAM_BIT_W] && array_double_reg}
       << array_bit1_reg[RAM_BIT_W-1:0]);

  wire [SET_W-1:0] wr_set = {wr_index, wr_bank};
  wire [SET_W-1:0] rd_set = {rd_index, rd_bank};
  wire write_aim = array_armed_reg && !safe && (array_target_reg == `CHX_INJ_ARRAY_WRITE) &&
      (wr_set == array_set_reg);
  wire write_hit = write_aim && wr_en;
  wire read_hit = array_armed_reg && !safe && (array_target_reg == `CHX_INJ_ARRAY_READ) && rd_en &&
      (rd_set == array_set_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      array_armed_reg <= 1'b0;
      read_hit_reg    <= 1'b0;
      array_fired_reg <= 1'b0;
    end else begin
      array_armed_reg <= inj_array_arm || (array_armed_reg && !write_hit && !read_hit);
      read_hit_reg    <= read_hit && !inj_array_arm;
      array_fired_reg <= write_hit || read_hit_reg;
    end
  end

  // The flip leaves out the write enable, which carries the comparator's fence, so the fence
  // does not reach the macro's data pins. Data without a write is ignored by the macro.
  assign wr_data_out = wr_data_in ^ (write_aim ? flip_mask : {`CHX_RAM_W{1'b0}});
  assign rd_data_out = rd_data_in ^ (read_hit_reg ? flip_mask : {`CHX_RAM_W{1'b0}});

  // Data array test
  // The parameters of a test go to the buffer at its start and stay until it reports done. An arm
  // that comes while a test runs is kept and starts the next test after it.
  reg data_armed_reg;
  reg data_running_reg;
  reg data_double_reg;
  reg [DBIT_W-1:0] data_bit0_reg;
  reg [DBIT_W-1:0] data_bit1_reg;
  reg data_beat_reg;
  reg test_double_reg;
  reg [DBIT_W-1:0] test_bit0_reg;
  reg [DBIT_W-1:0] test_bit1_reg;
  reg test_beat_reg;
  reg data_fired_reg;

  wire data_start = data_armed_reg && !data_running_reg && !safe && !test_busy;

  always @(posedge clk) begin
    if (!rst_n) begin
      data_double_reg <= 1'b0;
      data_bit0_reg   <= {DBIT_W{1'b0}};
      data_bit1_reg   <= {DBIT_W{1'b0}};
      data_beat_reg   <= 1'b0;
    end else if (inj_data_arm) begin
      data_double_reg <= inj_data_double;
      data_bit0_reg   <= inj_data_bit0;
      data_bit1_reg   <= inj_data_bit1;
      data_beat_reg   <= inj_data_beat;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      test_double_reg <= 1'b0;
      test_bit0_reg   <= {DBIT_W{1'b0}};
      test_bit1_reg   <= {DBIT_W{1'b0}};
      test_beat_reg   <= 1'b0;
    end else if (data_start) begin
      test_double_reg <= data_double_reg;
      test_bit0_reg   <= data_bit0_reg;
      test_bit1_reg   <= data_bit1_reg;
      test_beat_reg   <= data_beat_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      data_armed_reg   <= 1'b0;
      data_running_reg <= 1'b0;
      data_fired_reg   <= 1'b0;
    end else begin
      data_armed_reg   <= inj_data_arm || (data_armed_reg && !data_start);
      data_running_reg <= data_start || (data_running_reg && !test_done);
      data_fired_reg   <= data_running_reg && test_done;
    end
  end

  // The start pulse comes a cycle ahead of the parameters it starts, so it is registered too.
  reg test_start_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      test_start_reg <= 1'b0;
    end else begin
      test_start_reg <= data_start;
    end
  end

  assign test_start  = test_start_reg;
  assign test_double = test_double_reg;
  assign test_bit0   = test_bit0_reg;
  assign test_bit1   = test_bit1_reg;
  assign test_beat   = test_beat_reg;

  // Comparator test
  reg cmp_armed_reg;
  reg [`CHX_CMP_GROUP_W-1:0] cmp_group_reg;
  reg cmp_fence_reg;
  reg cmp_fired_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cmp_group_reg <= {`CHX_CMP_GROUP_W{1'b0}};
      cmp_fence_reg <= 1'b0;
    end else begin
      if (inj_cmp_arm) begin
        cmp_group_reg <= inj_cmp_group;
        cmp_fence_reg <= inj_cmp_fence;
      end
    end
  end

  wire [GROUPS-1:0] cmp_select = {{(GROUPS - 1) {1'b0}}, cmp_armed_reg && !safe && cmp_en} <<
      cmp_group_reg;
  wire cmp_fire = |(cmp_select & group_quiet);

  always @(posedge clk) begin
    if (!rst_n) begin
      cmp_armed_reg <= 1'b0;
      cmp_fired_reg <= 1'b0;
    end else begin
      cmp_armed_reg <= inj_cmp_arm || (cmp_armed_reg && !cmp_fire);
      cmp_fired_reg <= cmp_fire;
    end
  end

  assign cmp_invert = cmp_select & group_quiet;
  assign cmp_test_nofence = !cmp_fence_reg;

  // Pipeline test
  reg pipe_armed_reg;
  reg pipe_counting_reg;
  reg [15:0] pipe_left_reg;
  reg pipe_shadow_reg;
  reg [`CHX_PIPE_BIT_W-1:0] pipe_bit_reg;
  reg [`CHX_PIPE_TRIG_W-1:0] pipe_trigger_reg;
  reg pipe_fired_reg;

  reg trigger_seen;

  always @(*) begin
    case (pipe_trigger_reg)
      `CHX_PIPE_TRIG_GRANT:
      trigger_seen = main_m_rsp_valid && (main_m_rsp_opcode == `CHX_RSP_PCRD_GRANT);
      `CHX_PIPE_TRIG_SNOOP: trigger_seen = main_m_snp_valid;
      `CHX_PIPE_TRIG_ACC: trigger_seen = main_acc_valid;
      default: trigger_seen = 1'b0;
    endcase
  end

  wire pipe_live = pipe_armed_reg && !safe;
  wire pipe_triggered = pipe_live && !pipe_counting_reg && trigger_seen;
  wire pipe_fire = pipe_live && (pipe_counting_reg || pipe_triggered) && (pipe_left_reg == 16'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_shadow_reg  <= 1'b0;
      pipe_bit_reg     <= {`CHX_PIPE_BIT_W{1'b0}};
      pipe_trigger_reg <= {`CHX_PIPE_TRIG_W{1'b0}};
    end else if (inj_pipe_arm) begin
      pipe_shadow_reg  <= inj_pipe_shadow;
      pipe_bit_reg     <= inj_pipe_bit;
      pipe_trigger_reg <= inj_pipe_trigger;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_armed_reg    <= 1'b0;
      pipe_counting_reg <= 1'b0;
      pipe_left_reg     <= 16'd0;
      pipe_fired_reg    <= 1'b0;
    end else begin
      pipe_fired_reg <= pipe_fire;
      if (inj_pipe_arm) begin
        pipe_armed_reg    <= 1'b1;
        pipe_counting_reg <= (inj_pipe_trigger == `CHX_PIPE_TRIG_CYCLE);
        pipe_left_reg     <= inj_pipe_count;
      end else if (pipe_fire) begin
        pipe_armed_reg    <= 1'b0;
        pipe_counting_reg <= 1'b0;
      end else if (pipe_live && (pipe_counting_reg || pipe_triggered)) begin
        pipe_counting_reg <= 1'b1;
        pipe_left_reg     <= pipe_left_reg - 16'd1;
      end
    end
  end

  assign pipe_flip_main   = pipe_fire && !pipe_shadow_reg;
  assign pipe_flip_shadow = pipe_fire && pipe_shadow_reg;
  assign pipe_flip_bit    = pipe_bit_reg;

  assign inj_fired = {data_fired_reg, pipe_fired_reg, cmp_fired_reg, array_fired_reg};

endmodule
