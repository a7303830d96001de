// Read side of the slice APB window: register views, log words and quarantine entries, and the
// response registers that give every transfer its wait state

`include "chx_defines.vh"

module chx_regs_read #(
    parameter SET_W       = `CHX_SET_W,
    parameter WAY_W       = 4,
    parameter CNT_W       = 32,
    parameter IRQ_W       = 7,
    parameter INJ_KINDS   = 4,
    parameter ECC_LOG_W   = 1 + WAY_W + `CHX_ECC_W + SET_W,
    parameter AXI_LOG_W   = 1 + 2 + `CHX_ARID_W,
    parameter PROTO_LOG_W = `CHX_AGENT_W + `CHX_PCHAN_W + 3 + `CHX_PERR_W,
    parameter DATA_LOG_W  = 2 + 1 + 2 + `CHX_DCHK_W + 1 + 32
) (
    input wire clk,
    input wire rst_n,

    // APB transfer
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [11:0] word_addr,
    input  wire        slice_up,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,

    // status and quarantine table
    input wire                             status_ready,
    input wire                             status_fence,
    input wire                             status_fault,
    input wire [         `CHX_CAUSE_W-1:0] cause_seen,
    input wire [         `CHX_CAUSE_W-1:0] cause_first,
    input wire [            INJ_KINDS-1:0] inj_fired,
    input wire                             cmp_seen,
    input wire [      `CHX_QUAR_DEPTH-1:0] quar_valid,
    input wire [`CHX_QUAR_DEPTH*SET_W-1:0] quar_set,
    input wire [      `CHX_QUAR_DEPTH-1:0] quar_rebuild,

    // configuration, interrupt and injection views
    input wire             scrub_en,
    input wire [     15:0] scrub_interval,
    input wire [IRQ_W-1:0] irq_enable,
    input wire [IRQ_W-1:0] irq_status,
    input wire [     31:0] inj_array_set_word,
    input wire [     31:0] inj_array_word,
    input wire [     31:0] inj_cmp_word,
    input wire [     31:0] inj_pipe_word,
    input wire [     31:0] inj_data_word,

    // logs and counters
    input wire                   ce_log_valid,
    input wire                   ce_log_overflow,
    input wire [  ECC_LOG_W-1:0] ce_log_fields,
    input wire                   ue_log_valid,
    input wire                   ue_log_overflow,
    input wire [  ECC_LOG_W-1:0] ue_log_fields,
    input wire                   axi_log_valid,
    input wire                   axi_log_overflow,
    input wire [  AXI_LOG_W-1:0] axi_log_fields,
    input wire                   proto_log_valid,
    input wire                   proto_log_overflow,
    input wire [PROTO_LOG_W-1:0] proto_log_fields,
    input wire                   dce_log_valid,
    input wire                   dce_log_overflow,
    input wire [ DATA_LOG_W-1:0] dce_log_fields,
    input wire                   due_log_valid,
    input wire                   due_log_overflow,
    input wire [ DATA_LOG_W-1:0] due_log_fields,
    input wire [      CNT_W-1:0] ce_count,
    input wire [      CNT_W-1:0] ue_count,
    input wire [      CNT_W-1:0] axi_count,
    input wire [      CNT_W-1:0] proto_count,
    input wire [      CNT_W-1:0] retry_count,
    input wire [      CNT_W-1:0] dce_count,
    input wire [      CNT_W-1:0] due_count
);

  // Both sides of the window share the map, and each uses only part of it.
  /* verilator lint_off UNUSEDPARAM */
  `include "chx_regs_map.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [31:0] ID_VALUE = 32'h4348_0100;
  localparam DATA_TAG_W = DATA_LOG_W - 32;

  // Register fields
  localparam STATUS_READY = 0;
  localparam STATUS_FENCE = 1;
  localparam STATUS_FAULT = 2;
  localparam STATUS_QUAR_COUNT = 4;
  localparam STATUS_FIRED = 8;
  localparam STATUS_CMP_SEEN = 11;
  localparam STATUS_DATA_FIRED = 12;
  localparam CAUSE_SEEN = 0;
  localparam CAUSE_FIRST = 8;
  localparam ECC_INDEX = 2;
  localparam ECC_WAY = 4;
  localparam ECC_SYNDROME = 8;
  localparam ECC_SET = 16;
  localparam AXI_WRITE = 2;
  localparam AXI_RESP = 4;
  localparam AXI_ID = 8;
  localparam PROTO_AGENT = 4;
  localparam PROTO_CHAN = 8;
  localparam PROTO_OPCODE = 12;
  localparam PROTO_REASON = 16;
  localparam DLOG_PORT = 2;
  localparam DLOG_BEAT = 4;
  localparam DLOG_WORD = 5;
  localparam DLOG_MISMATCH = 7;
  localparam DLOG_SYNDROME = 8;
  localparam QUAR_VALID = 0;
  localparam QUAR_REBUILD = 1;
  localparam QUAR_SET = 16;

  localparam QUAR_ADDR_W = $clog2(`CHX_QUAR_DEPTH);
  localparam QUAR_COUNT_W = $clog2(`CHX_QUAR_DEPTH + 1);

  // Quarantine occupancy and entry read
  reg [QUAR_COUNT_W-1:0] quar_count;
  reg [SET_W-1:0] quar_read_set;
  integer count_entry;
  integer read_entry;

  wire quar_hit = (word_addr[11:QUAR_ADDR_W+2] == ADDR_QUAR_BASE[11:QUAR_ADDR_W+2]);
  wire [QUAR_ADDR_W-1:0] quar_index = word_addr[QUAR_ADDR_W+1:2];

  always @(*) begin
    quar_count = {QUAR_COUNT_W{1'b0}};
    for (count_entry = 0; count_entry < `CHX_QUAR_DEPTH; count_entry = count_entry + 1)
    quar_count = quar_count + {{(QUAR_COUNT_W - 1) {1'b0}}, quar_valid[count_entry]};
  end

  always @(*) begin
    quar_read_set = {SET_W{1'b0}};
    for (read_entry = 0; read_entry < `CHX_QUAR_DEPTH; read_entry = read_entry + 1)
    if (quar_index == read_entry[QUAR_ADDR_W-1:0])
      quar_read_set = quar_set[read_entry*SET_W+:SET_W];
  end

  // Log words
  function [31:0] ecc_log_word;
    input valid;
    input overflow;
    input [ECC_LOG_W-1:0] fields;
    begin
      ecc_log_word                           = 32'd0;
      ecc_log_word[LOG_VALID]                = valid;
      ecc_log_word[LOG_OVERFLOW]             = overflow;
      ecc_log_word[ECC_INDEX]                = fields[0];
      ecc_log_word[ECC_WAY+:WAY_W]           = fields[1+:WAY_W];
      ecc_log_word[ECC_SYNDROME+:`CHX_ECC_W] = fields[1+WAY_W+:`CHX_ECC_W];
      ecc_log_word[ECC_SET+:SET_W]           = fields[1+WAY_W+`CHX_ECC_W+:SET_W];
    end
  endfunction

  function [31:0] axi_log_word;
    input valid;
    input overflow;
    input [AXI_LOG_W-1:0] fields;
    begin
      axi_log_word                      = 32'd0;
      axi_log_word[LOG_VALID]           = valid;
      axi_log_word[LOG_OVERFLOW]        = overflow;
      axi_log_word[AXI_WRITE]           = fields[0];
      axi_log_word[AXI_RESP+:2]         = fields[2:1];
      axi_log_word[AXI_ID+:`CHX_ARID_W] = fields[3+:`CHX_ARID_W];
    end
  endfunction

  function [31:0] proto_log_word;
    input valid;
    input overflow;
    input [PROTO_LOG_W-1:0] fields;
    begin
      proto_log_word                            = 32'd0;
      proto_log_word[LOG_VALID]                 = valid;
      proto_log_word[LOG_OVERFLOW]              = overflow;
      proto_log_word[PROTO_AGENT+:`CHX_AGENT_W] = fields[0+:`CHX_AGENT_W];
      proto_log_word[PROTO_CHAN+:`CHX_PCHAN_W]  = fields[`CHX_AGENT_W+:`CHX_PCHAN_W];
      proto_log_word[PROTO_OPCODE+:3]           = fields[`CHX_AGENT_W+`CHX_PCHAN_W+:3];
      proto_log_word[PROTO_REASON+:`CHX_PERR_W] = fields[`CHX_AGENT_W+`CHX_PCHAN_W+3+:`CHX_PERR_W];
    end
  endfunction

  // Line-data log words. The stored fields are port, beat, word, syndrome and mismatch from the
  // bottom up, with the line address bits 33:2 above them.
  function [31:0] data_log_word;
    input valid;
    input overflow;
    input [DATA_TAG_W-1:0] fields;
    begin
      data_log_word                             = 32'd0;
      data_log_word[LOG_VALID]                  = valid;
      data_log_word[LOG_OVERFLOW]               = overflow;
      data_log_word[DLOG_PORT+:2]               = fields[1:0];
      data_log_word[DLOG_BEAT]                  = fields[2];
      data_log_word[DLOG_WORD+:2]               = fields[4:3];
      data_log_word[DLOG_SYNDROME+:`CHX_DCHK_W] = fields[5+:`CHX_DCHK_W];
      data_log_word[DLOG_MISMATCH]              = fields[5+`CHX_DCHK_W];
    end
  endfunction

  reg [31:0] read_data;
  reg        read_mapped;

  always @(*) begin
    read_data   = 32'd0;
    read_mapped = 1'b1;
    case (word_addr)
      ADDR_ID: read_data = ID_VALUE;
      ADDR_CTRL: read_data = {31'd0, scrub_en};
      ADDR_SCRUB_INTERVAL: read_data = {16'd0, scrub_interval};
      ADDR_STATUS: begin
        read_data[STATUS_READY]                    = status_ready;
        read_data[STATUS_FENCE]                    = status_fence;
        read_data[STATUS_FAULT]                    = status_fault;
        read_data[STATUS_QUAR_COUNT+:QUAR_COUNT_W] = quar_count;
        read_data[STATUS_FIRED+:3]                 = inj_fired[2:0];
        read_data[STATUS_CMP_SEEN]                 = cmp_seen;
        read_data[STATUS_DATA_FIRED]               = inj_fired[INJ_DATA];
      end
      ADDR_FAULT_CAUSE: begin
        read_data[CAUSE_SEEN+:`CHX_CAUSE_W]  = cause_seen;
        read_data[CAUSE_FIRST+:`CHX_CAUSE_W] = cause_first;
      end
      ADDR_IRQ_ENABLE: read_data[IRQ_W-1:0] = irq_enable;
      ADDR_IRQ_STATUS: read_data[IRQ_W-1:0] = irq_status;
      ADDR_INJ_ARRAY_SET: read_data = inj_array_set_word;
      ADDR_INJ_ARRAY: read_data = inj_array_word;
      ADDR_INJ_CMP: read_data = inj_cmp_word;
      ADDR_INJ_PIPE: read_data = inj_pipe_word;
      ADDR_INJ_ARM: read_data = 32'd0;
      ADDR_INJ_DATA: read_data = inj_data_word;
      ADDR_CE_LOG: read_data = ecc_log_word(ce_log_valid, ce_log_overflow, ce_log_fields);
      ADDR_UE_LOG: read_data = ecc_log_word(ue_log_valid, ue_log_overflow, ue_log_fields);
      ADDR_AXI_LOG: read_data = axi_log_word(axi_log_valid, axi_log_overflow, axi_log_fields);
      ADDR_PROTO_LOG: begin
        read_data = proto_log_word(proto_log_valid, proto_log_overflow, proto_log_fields);
      end
      ADDR_DCE_LOG:
      read_data = data_log_word(dce_log_valid, dce_log_overflow, dce_log_fields[DATA_TAG_W-1:0]);
      ADDR_DCE_ADDR: read_data = dce_log_fields[DATA_LOG_W-1-:32];
      ADDR_DUE_LOG:
      read_data = data_log_word(due_log_valid, due_log_overflow, due_log_fields[DATA_TAG_W-1:0]);
      ADDR_DUE_ADDR: read_data = due_log_fields[DATA_LOG_W-1-:32];
      ADDR_CE_COUNT: read_data[CNT_W-1:0] = ce_count;
      ADDR_UE_COUNT: read_data[CNT_W-1:0] = ue_count;
      ADDR_AXI_COUNT: read_data[CNT_W-1:0] = axi_count;
      ADDR_PROTO_COUNT: read_data[CNT_W-1:0] = proto_count;
      ADDR_RETRY_COUNT: read_data[CNT_W-1:0] = retry_count;
      ADDR_DCE_COUNT: read_data[CNT_W-1:0] = dce_count;
      ADDR_DUE_COUNT: read_data[CNT_W-1:0] = due_count;
      default: begin
        if (quar_hit) begin
          read_data[QUAR_VALID]      = quar_valid[quar_index];
          read_data[QUAR_REBUILD]    = quar_rebuild[quar_index];
          read_data[QUAR_SET+:SET_W] = quar_read_set;
        end else begin
          read_mapped = 1'b0;
        end
      end
    endcase
  end

  // Every transfer has one wait state. Read data and the error are taken in the first access
  // cycle and presented from registers with PREADY in the second.
  reg         pready_reg;
  reg  [31:0] prdata_reg;
  reg         pslverr_reg;

  wire        wait_cycle = psel && penable && !pready_reg && slice_up;

  always @(posedge clk) begin
    if (!rst_n) begin
      pready_reg  <= 1'b0;
      prdata_reg  <= 32'd0;
      pslverr_reg <= 1'b0;
    end else begin
      pready_reg  <= wait_cycle;
      prdata_reg  <= (wait_cycle && !pwrite) ? read_data : 32'd0;
      pslverr_reg <= wait_cycle && !read_mapped;
    end
  end

  // PREADY falls in the first cycle of reset, so no transfer completes into a reset.
  assign pready  = pready_reg && rst_n;
  assign prdata  = prdata_reg;
  assign pslverr = pslverr_reg && pready;

endmodule
