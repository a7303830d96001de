// Error logs and saturating event counters of the register block, fed from a register stage on
// the compared events and the line-data checks so that the fence does not reach the counters

`include "chx_defines.vh"

module chx_regs_logs #(
    parameter SET_W = `CHX_SET_W,
    parameter WAY_W = 4,
    parameter CNT_W = 32,
    parameter ECC_LOG_W = 1 + WAY_W + `CHX_ECC_W + SET_W,
    parameter AXI_LOG_W = 1 + 2 + `CHX_ARID_W,
    parameter PROTO_LOG_W = `CHX_AGENT_W + `CHX_PCHAN_W + 3 + `CHX_PERR_W,
    parameter DATA_LOG_W = 2 + 1 + 2 + `CHX_DCHK_W + 1 + 32
) (
    input wire clk,
    input wire rst_n,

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

    // line-data words from the buffer's own decoders (m_dat, merge, array test)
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

    // clears from register writes
    input wire ce_clear,
    input wire ue_clear,
    input wire axi_clear,
    input wire proto_clear,
    input wire clear_ce_count,
    input wire clear_ue_count,
    input wire clear_axi_count,
    input wire clear_proto_count,
    input wire clear_retry_count,
    input wire dce_clear,
    input wire due_clear,
    input wire clear_dce_count,
    input wire clear_due_count,

    // registered events, for the interrupt status
    output wire ce_seen,
    output wire ue_seen,
    output wire axi_seen,
    output wire proto_seen,
    output wire dce_seen,
    output wire due_seen,

    // logs and counters
    output wire                   ce_log_valid,
    output wire                   ce_log_overflow,
    output wire [  ECC_LOG_W-1:0] ce_log_fields,
    output wire                   ue_log_valid,
    output wire                   ue_log_overflow,
    output wire [  ECC_LOG_W-1:0] ue_log_fields,
    output wire                   axi_log_valid,
    output wire                   axi_log_overflow,
    output wire [  AXI_LOG_W-1:0] axi_log_fields,
    output wire                   proto_log_valid,
    output wire                   proto_log_overflow,
    output wire [PROTO_LOG_W-1:0] proto_log_fields,
    output wire [      CNT_W-1:0] ce_count,
    output wire [      CNT_W-1:0] ue_count,
    output wire [      CNT_W-1:0] axi_count,
    output wire [      CNT_W-1:0] proto_count,
    output wire [      CNT_W-1:0] retry_count,
    output wire                   dce_log_valid,
    output wire                   dce_log_overflow,
    output wire [ DATA_LOG_W-1:0] dce_log_fields,
    output wire                   due_log_valid,
    output wire                   due_log_overflow,
    output wire [ DATA_LOG_W-1:0] due_log_fields,
    output wire [      CNT_W-1:0] dce_count,
    output wire [      CNT_W-1:0] due_count
);

  localparam [1:0] PORT_W = 2'd0;

  // Event stage
  reg ecc_ce_valid_reg;
  reg ecc_ue_valid_reg;
  reg ecc_index_err_reg;
  reg axi_err_valid_reg;
  reg proto_err_valid_reg;
  reg proto_err_more_reg;
  reg retry_valid_reg;

  reg [SET_W-1:0] ecc_set_reg;
  reg [WAY_W-1:0] ecc_way_reg;
  reg [`CHX_ECC_W-1:0] ecc_syndrome_reg;
  reg [WAY_W-1:0] ecc_ce_way_reg;
  reg [`CHX_ECC_W-1:0] ecc_ce_syndrome_reg;
  reg [WAY_W:0] ecc_ce_count_reg;
  reg [WAY_W:0] ecc_ue_count_reg;
  reg axi_err_write_reg;
  reg [`CHX_ARID_W-1:0] axi_err_id_reg;
  reg [1:0] axi_err_resp_reg;
  reg [`CHX_AGENT_W-1:0] proto_err_agent_reg;
  reg [`CHX_PCHAN_W-1:0] proto_err_chan_reg;
  reg [2:0] proto_err_opcode_reg;
  reg [`CHX_PERR_W-1:0] proto_err_reason_reg;

  reg d_ce_reg;
  reg d_ue_reg;
  reg w_ce_reg;
  reg w_ue_reg;
  reg [DATA_LOG_W-1:0] d_fields_reg;
  reg [DATA_LOG_W-1:0] w_fields_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ecc_ce_valid_reg    <= 1'b0;
      ecc_ue_valid_reg    <= 1'b0;
      ecc_index_err_reg   <= 1'b0;
      axi_err_valid_reg   <= 1'b0;
      proto_err_valid_reg <= 1'b0;
      proto_err_more_reg  <= 1'b0;
      retry_valid_reg     <= 1'b0;
      d_ce_reg            <= 1'b0;
      d_ue_reg            <= 1'b0;
      w_ce_reg            <= 1'b0;
      w_ue_reg            <= 1'b0;
    end else begin
      ecc_ce_valid_reg    <= ev_ecc_ce_valid;
      ecc_ue_valid_reg    <= ev_ecc_ue_valid;
      ecc_index_err_reg   <= ev_ecc_index_err;
      axi_err_valid_reg   <= ev_axi_err_valid;
      proto_err_valid_reg <= ev_proto_err_valid;
      proto_err_more_reg  <= ev_proto_err_more;
      retry_valid_reg     <= ev_retry_valid;
      d_ce_reg            <= ev_dce_valid;
      d_ue_reg            <= ev_due_valid;
      w_ce_reg            <= ev_wce_valid;
      w_ue_reg            <= ev_wue_valid;
    end
  end

  always @(posedge clk) begin
    ecc_set_reg <= ev_ecc_set;
    ecc_way_reg <= ev_ecc_way;
    ecc_syndrome_reg <= ev_ecc_syndrome;
    ecc_ce_way_reg <= ev_ecc_ce_way;
    ecc_ce_syndrome_reg <= ev_ecc_ce_syndrome;
    ecc_ce_count_reg <= ev_ecc_ce_count;
    ecc_ue_count_reg <= ev_ecc_ue_count;
    axi_err_write_reg <= ev_axi_err_write;
    axi_err_id_reg <= ev_axi_err_id;
    axi_err_resp_reg <= ev_axi_err_resp;
    proto_err_agent_reg <= ev_proto_err_agent;
    proto_err_chan_reg <= ev_proto_err_chan;
    proto_err_opcode_reg <= ev_proto_err_opcode;
    proto_err_reason_reg <= ev_proto_err_reason;
    d_fields_reg <= {
      ev_d_addr[`CHX_LINE_W-1:2], ev_d_mismatch, ev_d_syndrome, ev_d_word, ev_d_beat, ev_d_port
    };
    w_fields_reg <= {
      ev_w_addr[`CHX_LINE_W-1:2], ev_w_mismatch, ev_w_syndrome, ev_w_word, ev_w_beat, PORT_W
    };
  end

  wire unused_line_slice = ^{ev_d_addr[1:0], ev_w_addr[1:0]};

  // Event decode
  // A pass can report corrected and uncorrectable entries together. Each log takes the lowest way
  // of its own kind, and each counter adds the pass's entries of its kind.
  wire ue_event = ecc_ue_valid_reg || ecc_index_err_reg;
  wire [ECC_LOG_W-1:0] ue_fields = {ecc_set_reg, ecc_syndrome_reg, ecc_way_reg, ecc_index_err_reg};
  wire [ECC_LOG_W-1:0] ce_fields = {ecc_set_reg, ecc_ce_syndrome_reg, ecc_ce_way_reg, 1'b0};
  wire [AXI_LOG_W-1:0] axi_fields = {axi_err_id_reg, axi_err_resp_reg, axi_err_write_reg};
  wire [PROTO_LOG_W-1:0] proto_fields = {
    proto_err_reason_reg, proto_err_opcode_reg, proto_err_chan_reg, proto_err_agent_reg
  };

  // Error logs
  // Writing 1 to VALID clears VALID and OVERFLOW. An event in the same cycle is then
  // logged as the first one after the clear.
  reg ce_valid_reg;
  reg ce_overflow_reg;
  reg [ECC_LOG_W-1:0] ce_fields_reg;
  reg ue_valid_reg;
  reg ue_overflow_reg;
  reg [ECC_LOG_W-1:0] ue_fields_reg;
  reg axi_valid_reg;
  reg axi_overflow_reg;
  reg [AXI_LOG_W-1:0] axi_fields_reg;
  reg proto_valid_reg;
  reg proto_overflow_reg;
  reg [PROTO_LOG_W-1:0] proto_fields_reg;

  wire ce_held = ce_valid_reg && !ce_clear;
  wire ue_held = ue_valid_reg && !ue_clear;
  wire axi_held = axi_valid_reg && !axi_clear;
  wire proto_held = proto_valid_reg && !proto_clear;

  always @(posedge clk) begin
    if (!rst_n) begin
      ce_valid_reg       <= 1'b0;
      ce_overflow_reg    <= 1'b0;
      ce_fields_reg      <= {ECC_LOG_W{1'b0}};
      ue_valid_reg       <= 1'b0;
      ue_overflow_reg    <= 1'b0;
      ue_fields_reg      <= {ECC_LOG_W{1'b0}};
      axi_valid_reg      <= 1'b0;
      axi_overflow_reg   <= 1'b0;
      axi_fields_reg     <= {AXI_LOG_W{1'b0}};
      proto_valid_reg    <= 1'b0;
      proto_overflow_reg <= 1'b0;
      proto_fields_reg   <= {PROTO_LOG_W{1'b0}};
    end else begin
      ce_valid_reg    <= ce_held || ecc_ce_valid_reg;
      ce_overflow_reg <= (ce_overflow_reg && !ce_clear) || (ce_held && ecc_ce_valid_reg);
      if (ecc_ce_valid_reg) ce_fields_reg <= ce_fields;

      ue_valid_reg    <= ue_held || ue_event;
      ue_overflow_reg <= (ue_overflow_reg && !ue_clear) || (ue_held && ue_event);
      if (ue_event) ue_fields_reg <= ue_fields;

      axi_valid_reg    <= axi_held || axi_err_valid_reg;
      axi_overflow_reg <= (axi_overflow_reg && !axi_clear) || (axi_held && axi_err_valid_reg);
      if (axi_err_valid_reg) axi_fields_reg <= axi_fields;

      proto_valid_reg <= proto_held || proto_err_valid_reg;
      proto_overflow_reg <= (proto_overflow_reg && !proto_clear) ||
          (proto_err_valid_reg && (proto_held || proto_err_more_reg));
      if (proto_err_valid_reg) proto_fields_reg <= proto_fields;
    end
  end

  // Line-data logs
  // The W port and the buffer can report in one cycle. The log then takes the W beat and sets
  // OVERFLOW, and the counter adds both, as for two protocol errors. A corrected word never
  // carries the mismatch flag.
  reg dce_valid_reg;
  reg dce_overflow_reg;
  reg [DATA_LOG_W-1:0] dce_fields_reg;
  reg due_valid_reg;
  reg due_overflow_reg;
  reg [DATA_LOG_W-1:0] due_fields_reg;

  localparam MISMATCH_BIT = 5 + `CHX_DCHK_W;

  wire dce_event = d_ce_reg || w_ce_reg;
  wire due_event = d_ue_reg || w_ue_reg;
  wire dce_pair = d_ce_reg && w_ce_reg;
  wire due_pair = d_ue_reg && w_ue_reg;
  wire dce_held = dce_valid_reg && !dce_clear;
  wire due_held = due_valid_reg && !due_clear;

  reg [DATA_LOG_W-1:0] dce_fields;

  always @(*) begin
    dce_fields = w_ce_reg ? w_fields_reg : d_fields_reg;
    dce_fields[MISMATCH_BIT] = 1'b0;
  end

  wire [DATA_LOG_W-1:0] due_fields = w_ue_reg ? w_fields_reg : d_fields_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dce_valid_reg <= 1'b0;
      dce_overflow_reg  <= 1'b0;
      dce_fields_reg    <= {DATA_LOG_W{1'b0}};
      due_valid_reg <= 1'b0;
      due_overflow_reg  <= 1'b0;
      due_fields_reg    <= {DATA_LOG_W{1'b0}};
    end else begin
      dce_valid_reg <= dce_held || dce_event;
      dce_overflow_reg <= (dce_overflow_reg && !dce_clear) || (dce_event && (dce_held || dce_pair));
      if (dce_event) dce_fields_reg <= dce_fields;

      due_valid_reg <= due_held || due_event;
      due_overflow_reg <= (due_overflow_reg && !due_clear) || (due_event && (due_held || due_pair));
      if (due_event) due_fields_reg <= due_fields;
    end
  end

  // Saturating counters
  wire [CNT_W-1:0] ce_count_next;
  wire [CNT_W-1:0] ue_count_next;
  wire [CNT_W-1:0] axi_count_next;
  wire [CNT_W-1:0] proto_count_next;
  wire [CNT_W-1:0] retry_count_next;

  reg [CNT_W-1:0] ce_count_reg;
  reg [CNT_W-1:0] ue_count_reg;
  reg [CNT_W-1:0] axi_count_reg;
  reg [CNT_W-1:0] proto_count_reg;
  reg [CNT_W-1:0] retry_count_reg;
  reg [CNT_W-1:0] dce_count_reg;
  reg [CNT_W-1:0] due_count_reg;

  // A clear in the same cycle as an event counts the event from zero.
  wire [CNT_W-1:0] ce_base = clear_ce_count ? {CNT_W{1'b0}} : ce_count_reg;
  wire [CNT_W-1:0] ue_base = clear_ue_count ? {CNT_W{1'b0}} : ue_count_reg;
  wire [CNT_W-1:0] axi_base = clear_axi_count ? {CNT_W{1'b0}} : axi_count_reg;
  wire [CNT_W-1:0] proto_base = clear_proto_count ? {CNT_W{1'b0}} : proto_count_reg;
  wire [CNT_W-1:0] retry_base = clear_retry_count ? {CNT_W{1'b0}} : retry_count_reg;
  wire [CNT_W-1:0] dce_base = clear_dce_count ? {CNT_W{1'b0}} : dce_count_reg;
  wire [CNT_W-1:0] due_base = clear_due_count ? {CNT_W{1'b0}} : due_count_reg;

  wire [1:0] dce_increment = {1'b0, d_ce_reg} + {1'b0, w_ce_reg};
  wire [1:0] due_increment = {1'b0, d_ue_reg} + {1'b0, w_ue_reg};

  wire [1:0] proto_increment = {1'b0, proto_err_valid_reg} +
      {1'b0, proto_err_valid_reg && proto_err_more_reg};

  wire [WAY_W:0] ce_increment = ecc_ce_valid_reg ? ecc_ce_count_reg : {(WAY_W + 1) {1'b0}};
  wire [WAY_W:0] ue_increment = ue_event ? ecc_ue_count_reg : {(WAY_W + 1) {1'b0}};

  wire [CNT_W:0] ce_sum = {1'b0, ce_base} + {{(CNT_W - WAY_W) {1'b0}}, ce_increment};
  wire [CNT_W:0] ue_sum = {1'b0, ue_base} + {{(CNT_W - WAY_W) {1'b0}}, ue_increment};
  wire [CNT_W:0] axi_sum = {1'b0, axi_base} + {{CNT_W{1'b0}}, axi_err_valid_reg};
  wire [CNT_W:0] proto_sum = {1'b0, proto_base} + {{(CNT_W - 1) {1'b0}}, proto_increment};
  wire [CNT_W:0] retry_sum = {1'b0, retry_base} + {{CNT_W{1'b0}}, retry_valid_reg};
  wire [CNT_W:0] dce_sum = {1'b0, dce_base} + {{(CNT_W - 1) {1'b0}}, dce_increment};
  wire [CNT_W:0] due_sum = {1'b0, due_base} + {{(CNT_W - 1) {1'b0}}, due_increment};

  assign ce_count_next    = ce_sum[CNT_W] ? {CNT_W{1'b1}} : ce_sum[CNT_W-1:0];
  assign ue_count_next    = ue_sum[CNT_W] ? {CNT_W{1'b1}} : ue_sum[CNT_W-1:0];
  assign axi_count_next   = axi_sum[CNT_W] ? {CNT_W{1'b1}} : axi_sum[CNT_W-1:0];
  assign proto_count_next = proto_sum[CNT_W] ? {CNT_W{1'b1}} : proto_sum[CNT_W-1:0];
  assign retry_count_next = retry_sum[CNT_W] ? {CNT_W{1'b1}} : retry_sum[CNT_W-1:0];

  wire [CNT_W-1:0] dce_count_next = dce_sum[CNT_W] ? {CNT_W{1'b1}} : dce_sum[CNT_W-1:0];
  wire [CNT_W-1:0] due_count_next = due_sum[CNT_W] ? {CNT_W{1'b1}} : due_sum[CNT_W-1:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      ce_count_reg    <= {CNT_W{1'b0}};
      ue_count_reg    <= {CNT_W{1'b0}};
      axi_count_reg   <= {CNT_W{1'b0}};
      proto_count_reg <= {CNT_W{1'b0}};
      retry_count_reg <= {CNT_W{1'b0}};
      dce_count_reg   <= {CNT_W{1'b0}};
      due_count_reg   <= {CNT_W{1'b0}};
    end else begin
      ce_count_reg    <= ce_count_next;
      ue_count_reg    <= ue_count_next;
      axi_count_reg   <= axi_count_next;
      proto_count_reg <= proto_count_next;
      retry_count_reg <= retry_count_next;
      dce_count_reg   <= dce_count_next;
      due_count_reg   <= due_count_next;
    end
  end

  assign ce_seen = ecc_ce_valid_reg;
  assign ue_seen = ue_event;
  assign axi_seen = axi_err_valid_reg;
  assign proto_seen = proto_err_valid_reg;
  assign dce_seen = dce_event;
  assign due_seen = due_event;

  assign ce_log_valid = ce_valid_reg;
  assign ce_log_overflow = ce_overflow_reg;
  assign ce_log_fields = ce_fields_reg;
  assign ue_log_valid = ue_valid_reg;
  assign ue_log_overflow = ue_overflow_reg;
  assign ue_log_fields = ue_fields_reg;
  assign axi_log_valid = axi_valid_reg;
  assign axi_log_overflow = axi_overflow_reg;
  assign axi_log_fields = axi_fields_reg;
  assign proto_log_valid = proto_valid_reg;
  assign proto_log_overflow = proto_overflow_reg;
  assign proto_log_fields = proto_fields_reg;

  assign ce_count = ce_count_reg;
  assign ue_count = ue_count_reg;
  assign axi_count = axi_count_reg;
  assign proto_count = proto_count_reg;
  assign retry_count = retry_count_reg;

  assign dce_log_valid = dce_valid_reg;
  assign dce_log_overflow = dce_overflow_reg;
  assign dce_log_fields = dce_fields_reg;
  assign due_log_valid = due_valid_reg;
  assign due_log_overflow = due_overflow_reg;
  assign due_log_fields = due_fields_reg;
  assign dce_count = dce_count_reg;
  assign due_count = due_count_reg;

endmodule
