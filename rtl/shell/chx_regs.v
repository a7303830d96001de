// APB4 register block of one slice. Configuration and injection controls keep one parity bit
// per register, checked in every cycle, and a mismatch is reported to the shell as a fatal
// fault. The compared core events and the line-data checks of the shell fill the error logs, the
// saturating counters and the interrupt status. Every transfer takes one wait state, and transfers
// wait with PREADY low until the reset sweep is done or the slice is fenced. Unmapped offsets
// answer PSLVERR.

`include "chx_defines.vh"

module chx_regs #(
    parameter SET_W  = `CHX_SET_W,
    parameter WAY_W  = 4,
    parameter CNT_W  = 32,
    parameter DBIT_W = $clog2(`CHX_DCODE_W)
) (
    input wire clk,
    input wire rst_n,

    // APB4 subordinate, one 4 KiB window
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [               11:0] s_apb_paddr,
    input  wire [`CHX_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    output wire [`CHX_APB_DATA_W-1:0] s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,

    // slice status
    input wire                    status_ready,
    input wire                    status_fence,
    input wire                    status_fault,
    input wire [`CHX_CAUSE_W-1:0] fault_cause,

    // compared tag errors
    input wire                  ev_ecc_ce_valid,
    input wire                  ev_ecc_ue_valid,
    input wire [     SET_W-1:0] ev_ecc_set,
    input wire [     WAY_W-1:0] ev_ecc_way,
    input wire [`CHX_ECC_W-1:0] ev_ecc_syndrome,
    input wire                  ev_ecc_index_err,
    input wire [     WAY_W-1:0] ev_ecc_ce_way,
    input wire [`CHX_ECC_W-1:0] ev_ecc_ce_syndrome,
    input wire [       WAY_W:0] ev_ecc_ce_count,
    input wire [       WAY_W:0] ev_ecc_ue_count,

    // compared AXI errors
    input wire                   ev_axi_err_valid,
    input wire                   ev_axi_err_write,
    input wire [`CHX_ARID_W-1:0] ev_axi_err_id,
    input wire [            1:0] ev_axi_err_resp,

    // compared protocol errors
    input wire                    ev_proto_err_valid,
    input wire                    ev_proto_err_more,
    input wire [`CHX_AGENT_W-1:0] ev_proto_err_agent,
    input wire [`CHX_PCHAN_W-1:0] ev_proto_err_chan,
    input wire [             2:0] ev_proto_err_opcode,
    input wire [ `CHX_PERR_W-1:0] ev_proto_err_reason,

    // RetryAcks sent
    input wire ev_retry_valid,

    // line-data words from the buffer's decoders (m_dat, merge, array test)
    input wire                   ev_dce_valid,
    input wire                   ev_due_valid,
    input wire                   ev_d_mismatch,
    input wire [            1:0] ev_d_port,
    input wire [`CHX_LINE_W-1:0] ev_d_addr,
    input wire                   ev_d_beat,
    input wire [            1:0] ev_d_word,
    input wire [`CHX_DCHK_W-1:0] ev_d_syndrome,

    // line-data words checked at the W port
    input wire                   ev_wce_valid,
    input wire                   ev_wue_valid,
    input wire                   ev_w_mismatch,
    input wire [`CHX_LINE_W-1:0] ev_w_addr,
    input wire                   ev_w_beat,
    input wire [            1:0] ev_w_word,
    input wire [`CHX_DCHK_W-1:0] ev_w_syndrome,

    // quarantine table
    input wire [      `CHX_QUAR_DEPTH-1:0] quar_valid,
    input wire [`CHX_QUAR_DEPTH*SET_W-1:0] quar_set,
    input wire [      `CHX_QUAR_DEPTH-1:0] quar_rebuild,

    // fault injection
    output wire                        inj_array_arm,
    output wire [  `CHX_INJ_TGT_W-1:0] inj_array_target,
    output wire [           SET_W-1:0] inj_array_set,
    output wire [                 3:0] inj_array_way,
    output wire [                 5:0] inj_array_bit0,
    output wire [                 5:0] inj_array_bit1,
    output wire                        inj_array_double,
    output wire                        inj_cmp_arm,
    output wire [`CHX_CMP_GROUP_W-1:0] inj_cmp_group,
    output wire                        inj_cmp_fence,
    output wire                        inj_pipe_arm,
    output wire                        inj_pipe_shadow,
    output wire [ `CHX_PIPE_BIT_W-1:0] inj_pipe_bit,
    output wire [`CHX_PIPE_TRIG_W-1:0] inj_pipe_trigger,
    output wire [                15:0] inj_pipe_count,
    output wire                        inj_data_arm,
    output wire                        inj_data_double,
    output wire [          DBIT_W-1:0] inj_data_bit0,
    output wire [          DBIT_W-1:0] inj_data_bit1,
    output wire                        inj_data_beat,
    input  wire [                 3:0] inj_fired,
    input  wire                        cmp_test_seen,

    // configuration
    output wire        cfg_scrub_en,
    output wire [15:0] cfg_scrub_interval,
    output wire        cfg_parity_err,

    // interrupt
    output wire irq
);

  // Both sides of the window share the map, and each uses only part of it.
  /* verilator lint_off UNUSEDPARAM */
  `include "chx_regs_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [15:0] SCRUB_INTERVAL_RESET = 16'h0100;
  localparam IRQ_W = 7;
  localparam INJ_KINDS = 4;

  // Log widths
  localparam ECC_LOG_W = 1 + WAY_W + `CHX_ECC_W + SET_W;
  localparam AXI_LOG_W = 1 + 2 + `CHX_ARID_W;
  localparam PROTO_LOG_W = `CHX_AGENT_W + `CHX_PCHAN_W + 3 + `CHX_PERR_W;
  localparam DATA_TAG_W = 2 + 1 + 2 + `CHX_DCHK_W + 1;
  localparam DATA_LOG_W = DATA_TAG_W + 32;

  // Register fields
  localparam ARRAY_TARGET = 0;
  localparam ARRAY_DOUBLE = 2;
  localparam ARRAY_WAY = 4;
  localparam ARRAY_BIT0 = 8;
  localparam ARRAY_BIT1 = 16;
  localparam CODE_BIT_W = 6;
  localparam INJ_WAY_W = 4;
  localparam CMP_GROUP = 0;
  localparam CMP_FENCE = 4;
  localparam PIPE_BIT = 0;
  localparam PIPE_TRIGGER = 12;
  localparam PIPE_SHADOW = 15;
  localparam PIPE_COUNT = 16;
  localparam PIPE_COUNT_W = 16;
  localparam DATA_DOUBLE = 0;
  localparam DATA_BIT0 = 1;
  localparam DATA_BIT1 = 10;
  localparam DATA_BEAT = 20;

  wire unused_apb = ^{s_apb_paddr[1:0]};

  // Access decode
  wire [11:0] word_addr = {s_apb_paddr[11:2], 2'b00};
  wire access = s_apb_psel && s_apb_penable && s_apb_pready;
  wire slice_up = status_ready || status_fence;
  wire write = access && s_apb_pwrite;
  wire write_ctrl = write && (word_addr == ADDR_CTRL);
  wire write_interval = write && (word_addr == ADDR_SCRUB_INTERVAL);
  wire write_irq_enable = write && (word_addr == ADDR_IRQ_ENABLE);
  wire write_irq_status = write && (word_addr == ADDR_IRQ_STATUS);
  wire write_inj_array_set = write && (word_addr == ADDR_INJ_ARRAY_SET);
  wire write_inj_array = write && (word_addr == ADDR_INJ_ARRAY);
  wire write_inj_cmp = write && (word_addr == ADDR_INJ_CMP);
  wire write_inj_pipe = write && (word_addr == ADDR_INJ_PIPE);
  wire write_inj_arm = write && (word_addr == ADDR_INJ_ARM);
  wire write_inj_data = write && (word_addr == ADDR_INJ_DATA);
  wire write_ce_log = write && (word_addr == ADDR_CE_LOG);
  wire write_ue_log = write && (word_addr == ADDR_UE_LOG);
  wire write_axi_log = write && (word_addr == ADDR_AXI_LOG);
  wire write_proto_log = write && (word_addr == ADDR_PROTO_LOG);
  wire write_dce_log = write && (word_addr == ADDR_DCE_LOG);
  wire write_due_log = write && (word_addr == ADDR_DUE_LOG);
  wire write_any_strobe = |s_apb_pstrb;
  wire clear_ce_count = write && write_any_strobe && (word_addr == ADDR_CE_COUNT);
  wire clear_ue_count = write && write_any_strobe && (word_addr == ADDR_UE_COUNT);
  wire clear_axi_count = write && write_any_strobe && (word_addr == ADDR_AXI_COUNT);
  wire clear_proto_count = write && write_any_strobe && (word_addr == ADDR_PROTO_COUNT);
  wire clear_retry_count = write && write_any_strobe && (word_addr == ADDR_RETRY_COUNT);
  wire clear_dce_count = write && write_any_strobe && (word_addr == ADDR_DCE_COUNT);
  wire clear_due_count = write && write_any_strobe && (word_addr == ADDR_DUE_COUNT);

  // byte-merged write data
  wire [31:0] write_mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };
  wire [31:0] write_ones = s_apb_pwdata & write_mask;

  // Configuration with parity
  reg scrub_en_reg;
  reg scrub_en_par_reg;
  reg [15:0] scrub_interval_reg;
  reg scrub_interval_par_reg;
  reg [IRQ_W-1:0] irq_enable_reg;
  reg irq_enable_par_reg;

  wire scrub_en_next = s_apb_pstrb[0] ? s_apb_pwdata[0] : scrub_en_reg;
  wire [15:0] scrub_interval_next = (s_apb_pwdata[15:0] & write_mask[15:0]) |
      (scrub_interval_reg & ~write_mask[15:0]);
  wire [IRQ_W-1:0] irq_enable_next = s_apb_pstrb[0] ? s_apb_pwdata[IRQ_W-1:0] : irq_enable_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      scrub_en_reg           <= 1'b0;
      scrub_en_par_reg       <= 1'b0;
      scrub_interval_reg     <= SCRUB_INTERVAL_RESET;
      scrub_interval_par_reg <= ^SCRUB_INTERVAL_RESET;
      irq_enable_reg         <= {IRQ_W{1'b0}};
      irq_enable_par_reg     <= 1'b0;
    end else begin
      if (write_ctrl) begin
        scrub_en_reg     <= scrub_en_next;
        scrub_en_par_reg <= scrub_en_next;
      end
      if (write_interval) begin
        scrub_interval_reg     <= scrub_interval_next;
        scrub_interval_par_reg <= ^scrub_interval_next;
      end
      if (write_irq_enable) begin
        irq_enable_reg     <= irq_enable_next;
        irq_enable_par_reg <= ^irq_enable_next;
      end
    end
  end

  // Injection controls with parity
  reg [           SET_W-1:0] inj_array_set_reg;
  reg                        inj_array_set_par_reg;
  reg [  `CHX_INJ_TGT_W-1:0] inj_array_target_reg;
  reg                        inj_array_double_reg;
  reg [       INJ_WAY_W-1:0] inj_array_way_reg;
  reg [      CODE_BIT_W-1:0] inj_array_bit0_reg;
  reg [      CODE_BIT_W-1:0] inj_array_bit1_reg;
  reg                        inj_array_par_reg;
  reg [`CHX_CMP_GROUP_W-1:0] inj_cmp_group_reg;
  reg                        inj_cmp_fence_reg;
  reg                        inj_cmp_par_reg;
  reg [ `CHX_PIPE_BIT_W-1:0] inj_pipe_bit_reg;
  reg [`CHX_PIPE_TRIG_W-1:0] inj_pipe_trigger_reg;
  reg                        inj_pipe_shadow_reg;
  reg [    PIPE_COUNT_W-1:0] inj_pipe_count_reg;
  reg                        inj_pipe_par_reg;
  reg                        inj_data_double_reg;
  reg [          DBIT_W-1:0] inj_data_bit0_reg;
  reg [          DBIT_W-1:0] inj_data_bit1_reg;
  reg                        inj_data_beat_reg;
  reg                        inj_data_par_reg;
  reg [       INJ_KINDS-1:0] inj_arm_reg;
  reg                        inj_arm_par_reg;

  // register views
  reg [                31:0] inj_array_set_word;
  reg [                31:0] inj_array_word;
  reg [                31:0] inj_cmp_word;
  reg [                31:0] inj_pipe_word;
  reg [                31:0] inj_data_word;

  always @(*) begin
    inj_array_set_word                            = 32'd0;
    inj_array_set_word[SET_W-1:0]                 = inj_array_set_reg;

    inj_array_word                                = 32'd0;
    inj_array_word[ARRAY_TARGET+:`CHX_INJ_TGT_W]  = inj_array_target_reg;
    inj_array_word[ARRAY_DOUBLE]                  = inj_array_double_reg;
    inj_array_word[ARRAY_WAY+:INJ_WAY_W]          = inj_array_way_reg;
    inj_array_word[ARRAY_BIT0+:CODE_BIT_W]        = inj_array_bit0_reg;
    inj_array_word[ARRAY_BIT1+:CODE_BIT_W]        = inj_array_bit1_reg;

    inj_cmp_word                                  = 32'd0;
    inj_cmp_word[CMP_GROUP+:`CHX_CMP_GROUP_W]     = inj_cmp_group_reg;
    inj_cmp_word[CMP_FENCE]                       = inj_cmp_fence_reg;

    inj_pipe_word                                 = 32'd0;
    inj_pipe_word[PIPE_BIT+:`CHX_PIPE_BIT_W]      = inj_pipe_bit_reg;
    inj_pipe_word[PIPE_TRIGGER+:`CHX_PIPE_TRIG_W] = inj_pipe_trigger_reg;
    inj_pipe_word[PIPE_SHADOW]                    = inj_pipe_shadow_reg;
    inj_pipe_word[PIPE_COUNT+:PIPE_COUNT_W]       = inj_pipe_count_reg;

    inj_data_word                                 = 32'd0;
    inj_data_word[DATA_DOUBLE]                    = inj_data_double_reg;
    inj_data_word[DATA_BIT0+:DBIT_W]              = inj_data_bit0_reg;
    inj_data_word[DATA_BIT1+:DBIT_W]              = inj_data_bit1_reg;
    inj_data_word[DATA_BEAT]                      = inj_data_beat_reg;
  end

  // byte-merged writes
  wire [31:0] inj_array_set_next = write_ones | (inj_array_set_word & ~write_mask);
  wire [31:0] inj_array_next = write_ones | (inj_array_word & ~write_mask);
  wire [31:0] inj_cmp_next = write_ones | (inj_cmp_word & ~write_mask);
  wire [31:0] inj_pipe_next = write_ones | (inj_pipe_word & ~write_mask);
  wire [31:0] inj_data_next = write_ones | (inj_data_word & ~write_mask);
  wire [INJ_KINDS-1:0] inj_arm_next = (write_inj_arm && s_apb_pstrb[0]) ?
      s_apb_pwdata[INJ_KINDS-1:0] : {INJ_KINDS{1'b0}};

  // reserved bits are not stored
  wire unused_reserved = ^{
    inj_array_set_next, inj_array_next, inj_cmp_next, inj_pipe_next, inj_data_next
  };

  wire [SET_W-1:0] array_set_next = inj_array_set_next[SET_W-1:0];
  wire [`CHX_INJ_TGT_W-1:0] array_target_next = inj_array_next[ARRAY_TARGET+:`CHX_INJ_TGT_W];
  wire array_double_next = inj_array_next[ARRAY_DOUBLE];
  wire [INJ_WAY_W-1:0] array_way_next = inj_array_next[ARRAY_WAY+:INJ_WAY_W];
  wire [CODE_BIT_W-1:0] array_bit0_next = inj_array_next[ARRAY_BIT0+:CODE_BIT_W];
  wire [CODE_BIT_W-1:0] array_bit1_next = inj_array_next[ARRAY_BIT1+:CODE_BIT_W];
  wire [`CHX_CMP_GROUP_W-1:0] cmp_group_next = inj_cmp_next[CMP_GROUP+:`CHX_CMP_GROUP_W];
  wire cmp_fence_next = inj_cmp_next[CMP_FENCE];
  wire [`CHX_PIPE_BIT_W-1:0] pipe_bit_next = inj_pipe_next[PIPE_BIT+:`CHX_PIPE_BIT_W];
  wire [`CHX_PIPE_TRIG_W-1:0] pipe_trigger_next = inj_pipe_next[PIPE_TRIGGER+:`CHX_PIPE_TRIG_W];
  wire pipe_shadow_next = inj_pipe_next[PIPE_SHADOW];
  wire [PIPE_COUNT_W-1:0] pipe_count_next = inj_pipe_next[PIPE_COUNT+:PIPE_COUNT_W];
  wire data_double_next = inj_data_next[DATA_DOUBLE];
  wire [DBIT_W-1:0] data_bit0_next = inj_data_next[DATA_BIT0+:DBIT_W];
  wire [DBIT_W-1:0] data_bit1_next = inj_data_next[DATA_BIT1+:DBIT_W];
  wire data_beat_next = inj_data_next[DATA_BEAT];

  always @(posedge clk) begin
    if (!rst_n) begin
      inj_array_set_reg     <= {SET_W{1'b0}};
      inj_array_set_par_reg <= 1'b0;
      inj_array_target_reg  <= {`CHX_INJ_TGT_W{1'b0}};
      inj_array_double_reg  <= 1'b0;
      inj_array_way_reg     <= {INJ_WAY_W{1'b0}};
      inj_array_bit0_reg    <= {CODE_BIT_W{1'b0}};
      inj_array_bit1_reg    <= {CODE_BIT_W{1'b0}};
      inj_array_par_reg     <= 1'b0;
      inj_cmp_group_reg     <= {`CHX_CMP_GROUP_W{1'b0}};
      inj_cmp_fence_reg     <= 1'b0;
      inj_cmp_par_reg       <= 1'b0;
      inj_pipe_bit_reg      <= {`CHX_PIPE_BIT_W{1'b0}};
      inj_pipe_trigger_reg  <= {`CHX_PIPE_TRIG_W{1'b0}};
      inj_pipe_shadow_reg   <= 1'b0;
      inj_pipe_count_reg    <= {PIPE_COUNT_W{1'b0}};
      inj_pipe_par_reg      <= 1'b0;
      inj_data_double_reg   <= 1'b0;
      inj_data_bit0_reg     <= {DBIT_W{1'b0}};
      inj_data_bit1_reg     <= {DBIT_W{1'b0}};
      inj_data_beat_reg     <= 1'b0;
      inj_data_par_reg      <= 1'b0;
      inj_arm_reg           <= {INJ_KINDS{1'b0}};
      inj_arm_par_reg       <= 1'b0;
    end else begin
      if (write_inj_array_set) begin
        inj_array_set_reg     <= array_set_next;
        inj_array_set_par_reg <= ^array_set_next;
      end
      if (write_inj_array) begin
        inj_array_target_reg <= array_target_next;
        inj_array_double_reg <= array_double_next;
        inj_array_way_reg <= array_way_next;
        inj_array_bit0_reg <= array_bit0_next;
        inj_array_bit1_reg <= array_bit1_next;
        inj_array_par_reg <= ^{
          array_target_next, array_double_next, array_way_next, array_bit0_next, array_bit1_next
        };
      end
      if (write_inj_cmp) begin
        inj_cmp_group_reg <= cmp_group_next;
        inj_cmp_fence_reg <= cmp_fence_next;
        inj_cmp_par_reg   <= ^{cmp_group_next, cmp_fence_next};
      end
      if (write_inj_pipe) begin
        inj_pipe_bit_reg <= pipe_bit_next;
        inj_pipe_trigger_reg <= pipe_trigger_next;
        inj_pipe_shadow_reg <= pipe_shadow_next;
        inj_pipe_count_reg <= pipe_count_next;
        inj_pipe_par_reg <= ^{pipe_bit_next, pipe_trigger_next, pipe_shadow_next, pipe_count_next};
      end
      if (write_inj_data) begin
        inj_data_double_reg <= data_double_next;
        inj_data_bit0_reg   <= data_bit0_next;
        inj_data_bit1_reg   <= data_bit1_next;
        inj_data_beat_reg   <= data_beat_next;
        inj_data_par_reg    <= ^{data_double_next, data_bit0_next, data_bit1_next, data_beat_next};
      end
      inj_arm_reg     <= inj_arm_next;
      inj_arm_par_reg <= ^inj_arm_next;
    end
  end

  // Parity check
  wire [8:0] parity_fail;

  assign parity_fail[0]     = scrub_en_reg ^ scrub_en_par_reg;
  assign parity_fail[1]     = ^{scrub_interval_reg, scrub_interval_par_reg};
  assign parity_fail[2]     = ^{irq_enable_reg, irq_enable_par_reg};
  assign parity_fail[3]     = ^{inj_array_set_word, inj_array_set_par_reg};
  assign parity_fail[4]     = ^{inj_array_word, inj_array_par_reg};
  assign parity_fail[5]     = ^{inj_cmp_word, inj_cmp_par_reg};
  assign parity_fail[6]     = ^{inj_pipe_word, inj_pipe_par_reg};
  assign parity_fail[7]     = ^{inj_arm_reg, inj_arm_par_reg};
  assign parity_fail[8]     = ^{inj_data_word, inj_data_par_reg};

  assign cfg_parity_err     = |parity_fail;

  assign cfg_scrub_en       = scrub_en_reg;
  assign cfg_scrub_interval = scrub_interval_reg;

  assign inj_array_arm      = inj_arm_reg[INJ_ARRAY];
  assign inj_array_target   = inj_array_target_reg;
  assign inj_array_set      = inj_array_set_reg;
  assign inj_array_way      = inj_array_way_reg;
  assign inj_array_bit0     = inj_array_bit0_reg;
  assign inj_array_bit1     = inj_array_bit1_reg;
  assign inj_array_double   = inj_array_double_reg;
  assign inj_cmp_arm        = inj_arm_reg[INJ_CMP];
  assign inj_cmp_group      = inj_cmp_group_reg;
  assign inj_cmp_fence      = inj_cmp_fence_reg;
  assign inj_pipe_arm       = inj_arm_reg[INJ_PIPE];
  assign inj_pipe_shadow    = inj_pipe_shadow_reg;
  assign inj_pipe_bit       = inj_pipe_bit_reg;
  assign inj_pipe_trigger   = inj_pipe_trigger_reg;
  assign inj_pipe_count     = inj_pipe_count_reg;
  assign inj_data_arm       = inj_arm_reg[INJ_DATA];
  assign inj_data_double    = inj_data_double_reg;
  assign inj_data_bit0      = inj_data_bit0_reg;
  assign inj_data_bit1      = inj_data_bit1_reg;
  assign inj_data_beat      = inj_data_beat_reg;

  // Injection results
  // A flag is set by its pulse and cleared when the same injection is armed again.
  reg [INJ_KINDS-1:0] inj_fired_reg;
  reg                 cmp_seen_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      inj_fired_reg <= {INJ_KINDS{1'b0}};
      cmp_seen_reg  <= 1'b0;
    end else begin
      inj_fired_reg <= (inj_fired_reg & ~inj_arm_next) | inj_fired;
      cmp_seen_reg  <= (cmp_seen_reg & ~inj_arm_next[INJ_CMP]) | cmp_test_seen;
    end
  end

  // Fault cause
  reg [`CHX_CAUSE_W-1:0] cause_seen_reg;
  reg [`CHX_CAUSE_W-1:0] cause_first_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cause_seen_reg  <= {`CHX_CAUSE_W{1'b0}};
      cause_first_reg <= {`CHX_CAUSE_W{1'b0}};
    end else begin
      cause_seen_reg <= cause_seen_reg | fault_cause;
      if (cause_seen_reg == {`CHX_CAUSE_W{1'b0}}) cause_first_reg <= fault_cause;
    end
  end

  // Error logs and counters
  wire ce_clear = write_ce_log && s_apb_pstrb[0] && s_apb_pwdata[LOG_VALID];
  wire ue_clear = write_ue_log && s_apb_pstrb[0] && s_apb_pwdata[LOG_VALID];
  wire axi_clear = write_axi_log && s_apb_pstrb[0] && s_apb_pwdata[LOG_VALID];
  wire proto_clear = write_proto_log && s_apb_pstrb[0] && s_apb_pwdata[LOG_VALID];
  wire dce_clear = write_dce_log && s_apb_pstrb[0] && s_apb_pwdata[LOG_VALID];
  wire due_clear = write_due_log && s_apb_pstrb[0] && s_apb_pwdata[LOG_VALID];

  wire ce_seen;
  wire ue_seen;
  wire axi_seen;
  wire proto_seen;
  wire ce_log_valid;
  wire ce_log_overflow;
  wire [ECC_LOG_W-1:0] ce_log_fields;
  wire ue_log_valid;
  wire ue_log_overflow;
  wire [ECC_LOG_W-1:0] ue_log_fields;
  wire axi_log_valid;
  wire axi_log_overflow;
  wire [AXI_LOG_W-1:0] axi_log_fields;
  wire proto_log_valid;
  wire proto_log_overflow;
  wire [PROTO_LOG_W-1:0] proto_log_fields;
  wire [CNT_W-1:0] ce_count;
  wire [CNT_W-1:0] ue_count;
  wire [CNT_W-1:0] axi_count;
  wire [CNT_W-1:0] proto_count;
  wire [CNT_W-1:0] retry_count;
  wire dce_seen;
  wire due_seen;
  wire dce_log_valid;
  wire dce_log_overflow;
  wire [DATA_LOG_W-1:0] dce_log_fields;
  wire due_log_valid;
  wire due_log_overflow;
  wire [DATA_LOG_W-1:0] due_log_fields;
  wire [CNT_W-1:0] dce_count;
  wire [CNT_W-1:0] due_count;

  chx_regs_logs #(
      .SET_W      (SET_W),
      .WAY_W      (WAY_W),
      .CNT_W      (CNT_W),
      .ECC_LOG_W  (ECC_LOG_W),
      .AXI_LOG_W  (AXI_LOG_W),
      .PROTO_LOG_W(PROTO_LOG_W),
      .DATA_LOG_W (DATA_LOG_W)
  ) u_logs (
      .clk                (clk),
      .rst_n              (rst_n),
      .ev_ecc_ce_valid    (ev_ecc_ce_valid),
      .ev_ecc_ue_valid    (ev_ecc_ue_valid),
      .ev_ecc_set         (ev_ecc_set),
      .ev_ecc_way         (ev_ecc_way),
      .ev_ecc_syndrome    (ev_ecc_syndrome),
      .ev_ecc_index_err   (ev_ecc_index_err),
      .ev_ecc_ce_way      (ev_ecc_ce_way),
      .ev_ecc_ce_syndrome (ev_ecc_ce_syndrome),
      .ev_ecc_ce_count    (ev_ecc_ce_count),
      .ev_ecc_ue_count    (ev_ecc_ue_count),
      .ev_axi_err_valid   (ev_axi_err_valid),
      .ev_axi_err_write   (ev_axi_err_write),
      .ev_axi_err_id      (ev_axi_err_id),
      .ev_axi_err_resp    (ev_axi_err_resp),
      .ev_proto_err_valid (ev_proto_err_valid),
      .ev_proto_err_more  (ev_proto_err_more),
      .ev_proto_err_agent (ev_proto_err_agent),
      .ev_proto_err_chan  (ev_proto_err_chan),
      .ev_proto_err_opcode(ev_proto_err_opcode),
      .ev_proto_err_reason(ev_proto_err_reason),
      .ev_retry_valid     (ev_retry_valid),
      .ev_dce_valid       (ev_dce_valid),
      .ev_due_valid       (ev_due_valid),
      .ev_d_mismatch      (ev_d_mismatch),
      .ev_d_port          (ev_d_port),
      .ev_d_addr          (ev_d_addr),
      .ev_d_beat          (ev_d_beat),
      .ev_d_word          (ev_d_word),
      .ev_d_syndrome      (ev_d_syndrome),
      .ev_wce_valid       (ev_wce_valid),
      .ev_wue_valid       (ev_wue_valid),
      .ev_w_mismatch      (ev_w_mismatch),
      .ev_w_addr          (ev_w_addr),
      .ev_w_beat          (ev_w_beat),
      .ev_w_word          (ev_w_word),
      .ev_w_syndrome      (ev_w_syndrome),
      .ce_clear           (ce_clear),
      .ue_clear           (ue_clear),
      .axi_clear          (axi_clear),
      .proto_clear        (proto_clear),
      .clear_ce_count     (clear_ce_count),
      .clear_ue_count     (clear_ue_count),
      .clear_axi_count    (clear_axi_count),
      .clear_proto_count  (clear_proto_count),
      .clear_retry_count  (clear_retry_count),
      .dce_clear          (dce_clear),
      .due_clear          (due_clear),
      .clear_dce_count    (clear_dce_count),
      .clear_due_count    (clear_due_count),
      .ce_seen            (ce_seen),
      .ue_seen            (ue_seen),
      .axi_seen           (axi_seen),
      .proto_seen         (proto_seen),
      .dce_seen           (dce_seen),
      .due_seen           (due_seen),
      .ce_log_valid       (ce_log_valid),
      .ce_log_overflow    (ce_log_overflow),
      .ce_log_fields      (ce_log_fields),
      .ue_log_valid       (ue_log_valid),
      .ue_log_overflow    (ue_log_overflow),
      .ue_log_fields      (ue_log_fields),
      .axi_log_valid      (axi_log_valid),
      .axi_log_overflow   (axi_log_overflow),
      .axi_log_fields     (axi_log_fields),
      .proto_log_valid    (proto_log_valid),
      .proto_log_overflow (proto_log_overflow),
      .proto_log_fields   (proto_log_fields),
      .ce_count           (ce_count),
      .ue_count           (ue_count),
      .axi_count          (axi_count),
      .proto_count        (proto_count),
      .retry_count        (retry_count),
      .dce_log_valid      (dce_log_valid),
      .dce_log_overflow   (dce_log_overflow),
      .dce_log_fields     (dce_log_fields),
      .due_log_valid      (due_log_valid),
      .due_log_overflow   (due_log_overflow),
      .due_log_fields     (due_log_fields),
      .dce_count          (dce_count),
      .due_count          (due_count)
  );

  // Interrupt status
  wire [IRQ_W-1:0] irq_events;
  reg  [IRQ_W-1:0] irq_status_reg;
  reg              irq_reg;

  assign irq_events[IRQ_CE]    = ce_seen;
  assign irq_events[IRQ_UE]    = ue_seen;
  assign irq_events[IRQ_AXI]   = axi_seen;
  assign irq_events[IRQ_PROTO] = proto_seen;
  assign irq_events[IRQ_INJ]   = (|inj_fired) || cmp_test_seen;
  assign irq_events[IRQ_DCE]   = dce_seen;
  assign irq_events[IRQ_DUE]   = due_seen;

  wire [IRQ_W-1:0] irq_clear = write_irq_status ? write_ones[IRQ_W-1:0] : {IRQ_W{1'b0}};
  wire [IRQ_W-1:0] irq_status_next = (irq_status_reg & ~irq_clear) | irq_events;
  wire [IRQ_W-1:0] irq_enable_now = write_irq_enable ? irq_enable_next : irq_enable_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg <= {IRQ_W{1'b0}};
      irq_reg        <= 1'b0;
    end else begin
      irq_status_reg <= irq_status_next;
      irq_reg        <= |(irq_status_next & irq_enable_now);
    end
  end

  assign irq = irq_reg;

  // Read data and response
  chx_regs_read #(
      .SET_W      (SET_W),
      .WAY_W      (WAY_W),
      .CNT_W      (CNT_W),
      .IRQ_W      (IRQ_W),
      .INJ_KINDS  (INJ_KINDS),
      .ECC_LOG_W  (ECC_LOG_W),
      .AXI_LOG_W  (AXI_LOG_W),
      .PROTO_LOG_W(PROTO_LOG_W),
      .DATA_LOG_W (DATA_LOG_W)
  ) u_read (
      .clk               (clk),
      .rst_n             (rst_n),
      .psel              (s_apb_psel),
      .penable           (s_apb_penable),
      .pwrite            (s_apb_pwrite),
      .word_addr         (word_addr),
      .slice_up          (slice_up),
      .prdata            (s_apb_prdata),
      .pready            (s_apb_pready),
      .pslverr           (s_apb_pslverr),
      .status_ready      (status_ready),
      .status_fence      (status_fence),
      .status_fault      (status_fault),
      .cause_seen        (cause_seen_reg),
      .cause_first       (cause_first_reg),
      .inj_fired         (inj_fired_reg),
      .cmp_seen          (cmp_seen_reg),
      .quar_valid        (quar_valid),
      .quar_set          (quar_set),
      .quar_rebuild      (quar_rebuild),
      .scrub_en          (scrub_en_reg),
      .scrub_interval    (scrub_interval_reg),
      .irq_enable        (irq_enable_reg),
      .irq_status        (irq_status_reg),
      .inj_array_set_word(inj_array_set_word),
      .inj_array_word    (inj_array_word),
      .inj_cmp_word      (inj_cmp_word),
      .inj_pipe_word     (inj_pipe_word),
      .inj_data_word     (inj_data_word),
      .ce_log_valid      (ce_log_valid),
      .ce_log_overflow   (ce_log_overflow),
      .ce_log_fields     (ce_log_fields),
      .ue_log_valid      (ue_log_valid),
      .ue_log_overflow   (ue_log_overflow),
      .ue_log_fields     (ue_log_fields),
      .axi_log_valid     (axi_log_valid),
      .axi_log_overflow  (axi_log_overflow),
      .axi_log_fields    (axi_log_fields),
      .proto_log_valid   (proto_log_valid),
      .proto_log_overflow(proto_log_overflow),
      .proto_log_fields  (proto_log_fields),
      .dce_log_valid     (dce_log_valid),
      .dce_log_overflow  (dce_log_overflow),
      .dce_log_fields    (dce_log_fields),
      .due_log_valid     (due_log_valid),
      .due_log_overflow  (due_log_overflow),
      .due_log_fields    (due_log_fields),
      .ce_count          (ce_count),
      .ue_count          (ue_count),
      .axi_count         (axi_count),
      .proto_count       (proto_count),
      .retry_count       (retry_count),
      .dce_count         (dce_count),
      .due_count         (due_count)
  );

endmodule
