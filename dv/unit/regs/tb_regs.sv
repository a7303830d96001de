// Unit test of chx_regs against a register model written from the register table

`include "chx_defines.vh"

interface regs_if #(
    parameter int SET_W = 10
) (
    input logic clk
);
  logic                             rst_n;
  logic                             psel;
  logic                             penable;
  logic                             pwrite;
  logic [                     11:0] paddr;
  logic [                     31:0] pwdata;
  logic [                      3:0] pstrb;
  logic [                     31:0] prdata;
  logic                             pready;
  logic                             pslverr;
  logic                             status_ready;
  logic                             status_fence;
  logic                             status_fault;
  logic [         `CHX_CAUSE_W-1:0] fault_cause;
  logic                             ecc_ce_valid;
  logic                             ecc_ue_valid;
  logic [                SET_W-1:0] ecc_set;
  logic [                      3:0] ecc_way;
  logic [           `CHX_ECC_W-1:0] ecc_syndrome;
  logic                             ecc_index_err;
  logic [                      3:0] ecc_ce_way;
  logic [           `CHX_ECC_W-1:0] ecc_ce_syndrome;
  logic [                      4:0] ecc_ce_count;
  logic [                      4:0] ecc_ue_count;
  logic                             axi_err_valid;
  logic                             axi_err_write;
  logic [          `CHX_ARID_W-1:0] axi_err_id;
  logic [                      1:0] axi_err_resp;
  logic                             proto_err_valid;
  logic                             proto_err_more;
  logic [         `CHX_AGENT_W-1:0] proto_err_agent;
  logic [         `CHX_PCHAN_W-1:0] proto_err_chan;
  logic [                      2:0] proto_err_opcode;
  logic [          `CHX_PERR_W-1:0] proto_err_reason;
  logic                             retry_valid;
  logic [      `CHX_QUAR_DEPTH-1:0] quar_valid;
  logic [`CHX_QUAR_DEPTH*SET_W-1:0] quar_set;
  logic [      `CHX_QUAR_DEPTH-1:0] quar_rebuild;
  logic                             inj_array_arm;
  logic [       `CHX_INJ_TGT_W-1:0] inj_array_target;
  logic [                SET_W-1:0] inj_array_set;
  logic [                      3:0] inj_array_way;
  logic [                      5:0] inj_array_bit0;
  logic [                      5:0] inj_array_bit1;
  logic                             inj_array_double;
  logic                             inj_cmp_arm;
  logic [     `CHX_CMP_GROUP_W-1:0] inj_cmp_group;
  logic                             inj_cmp_fence;
  logic                             inj_pipe_arm;
  logic                             inj_pipe_shadow;
  logic [      `CHX_PIPE_BIT_W-1:0] inj_pipe_bit;
  logic [     `CHX_PIPE_TRIG_W-1:0] inj_pipe_trigger;
  logic [                     15:0] inj_pipe_count;
  logic                             inj_data_arm;
  logic                             inj_data_double;
  logic [                      8:0] inj_data_bit0;
  logic [                      8:0] inj_data_bit1;
  logic                             inj_data_beat;
  logic [                      3:0] inj_fired;
  logic                             cmp_test_seen;
  logic                             dce_valid;
  logic                             due_valid;
  logic                             d_mismatch;
  logic [                      1:0] d_port;
  logic [          `CHX_LINE_W-1:0] d_addr;
  logic                             d_beat;
  logic [                      1:0] d_word;
  logic [          `CHX_DCHK_W-1:0] d_syndrome;
  logic                             wce_valid;
  logic                             wue_valid;
  logic                             w_mismatch;
  logic [          `CHX_LINE_W-1:0] w_addr;
  logic                             w_beat;
  logic [                      1:0] w_word;
  logic [          `CHX_DCHK_W-1:0] w_syndrome;
  logic                             cfg_scrub_en;
  logic [                     15:0] cfg_scrub_interval;
  logic                             cfg_parity_err;
  logic                             irq;
endinterface

package regs_tb_pkg;

  // Offsets and reset values, from the register table
  localparam bit [11:0] ID = 12'h000;
  localparam bit [11:0] CTRL = 12'h004;
  localparam bit [11:0] SCRUB_INTERVAL = 12'h008;
  localparam bit [11:0] STATUS = 12'h00C;
  localparam bit [11:0] FAULT_CAUSE = 12'h010;
  localparam bit [11:0] IRQ_ENABLE = 12'h014;
  localparam bit [11:0] IRQ_STATUS = 12'h018;
  localparam bit [11:0] INJ_ARRAY_SET = 12'h040;
  localparam bit [11:0] INJ_ARRAY = 12'h044;
  localparam bit [11:0] INJ_CMP = 12'h048;
  localparam bit [11:0] INJ_PIPE = 12'h04C;
  localparam bit [11:0] INJ_ARM = 12'h050;
  localparam bit [11:0] INJ_DATA = 12'h054;
  localparam bit [11:0] CE_LOG = 12'h080;
  localparam bit [11:0] UE_LOG = 12'h084;
  localparam bit [11:0] AXI_LOG = 12'h088;
  localparam bit [11:0] PROTO_LOG = 12'h08C;
  localparam bit [11:0] DCE_LOG = 12'h090;
  localparam bit [11:0] DCE_ADDR = 12'h094;
  localparam bit [11:0] DUE_LOG = 12'h098;
  localparam bit [11:0] DUE_ADDR = 12'h09C;
  localparam bit [11:0] CE_COUNT = 12'h0C0;
  localparam bit [11:0] UE_COUNT = 12'h0C4;
  localparam bit [11:0] AXI_ERR_COUNT = 12'h0C8;
  localparam bit [11:0] PROTO_ERR_COUNT = 12'h0CC;
  localparam bit [11:0] RETRY_COUNT = 12'h0D0;
  localparam bit [11:0] DCE_COUNT = 12'h0D4;
  localparam bit [11:0] DUE_COUNT = 12'h0D8;
  localparam bit [11:0] QUAR_ENTRY0 = 12'h100;
  localparam int QUAR_ENTRIES = 4;

  localparam bit [31:0] ID_VALUE = 32'h4348_0100;

  // Stored configuration registers, in parity-group order
  localparam int CFG_REGS = 8;
  localparam bit [11:0] CFG_OFFSET[CFG_REGS] = '{
      CTRL, SCRUB_INTERVAL, IRQ_ENABLE, INJ_ARRAY_SET, INJ_ARRAY, INJ_CMP, INJ_PIPE, INJ_DATA
  };
  localparam bit [31:0] CFG_RESET[CFG_REGS] = '{0, 32'h100, 0, 0, 0, 0, 0, 0};
  localparam int CFG_INJ_DATA = 7;

  // Logs and counters
  localparam int LOG_CE = 0;
  localparam int LOG_UE = 1;
  localparam int LOG_AXI = 2;
  localparam int LOG_PROTO = 3;
  localparam int LOG_DCE = 4;
  localparam int LOG_DUE = 5;
  localparam int LOGS = 6;
  localparam bit [11:0] LOG_OFFSET[LOGS] = '{CE_LOG, UE_LOG, AXI_LOG, PROTO_LOG, DCE_LOG, DUE_LOG};
  localparam bit [11:0] LOG_ADDR_OFFSET[2] = '{DCE_ADDR, DUE_ADDR};
  localparam int CNT_RETRY = 4;
  localparam int COUNTS = 7;
  localparam bit [11:0] COUNT_OFFSET[COUNTS] = '{
      CE_COUNT, UE_COUNT, AXI_ERR_COUNT, PROTO_ERR_COUNT, RETRY_COUNT, DCE_COUNT, DUE_COUNT
  };

  // Interrupt sources
  localparam int IRQ_CE = 0;
  localparam int IRQ_UE = 1;
  localparam int IRQ_AXI = 2;
  localparam int IRQ_PROTO = 3;
  localparam int IRQ_INJ = 4;
  localparam int IRQ_DCE = 5;
  localparam int IRQ_DUE = 6;
  localparam int IRQ_W = 7;
  localparam bit [31:0] IRQ_ALL = 32'h7F;

  // One cycle of inputs, as seen at a clock edge
  class regs_inputs;
    bit rst_n;
    bit select;
    bit access;
    bit write;
    bit write_dir;
    bit [11:0] addr;
    bit [31:0] wdata;
    bit [3:0] strb;
    bit ready;
    bit fence;
    bit fault;
    bit [`CHX_CAUSE_W-1:0] cause;
    bit ce;
    bit ue;
    bit index_err;
    bit [9:0] set;
    bit [3:0] way;
    bit [6:0] syndrome;
    bit [3:0] ce_way;
    bit [6:0] ce_syndrome;
    bit [4:0] ce_count;
    bit [4:0] ue_count;
    bit axi;
    bit axi_write;
    bit [`CHX_ARID_W-1:0] axi_id;
    bit [1:0] axi_resp;
    bit proto;
    bit proto_more;
    bit [3:0] proto_agent;
    bit [1:0] proto_chan;
    bit [2:0] proto_opcode;
    bit [2:0] proto_reason;
    bit retry;
    bit [3:0] quar_valid;
    bit [3:0] quar_rebuild;
    bit [9:0] quar_set[QUAR_ENTRIES];
    bit [3:0] fired;
    bit cmp_seen;
    // line-data words: the buffer's decoders (d) and the W port (w)
    bit dce;
    bit due;
    bit d_mismatch;
    bit [1:0] d_port;
    bit [33:0] d_addr;
    bit d_beat;
    bit [1:0] d_word;
    bit [7:0] d_syndrome;
    bit wce;
    bit wue;
    bit w_mismatch;
    bit [33:0] w_addr;
    bit w_beat;
    bit [1:0] w_word;
    bit [7:0] w_syndrome;
  endclass

  // Register model. It keeps the architectural state of the table and is stepped once per
  // clock edge with the inputs of that edge.
  class regs_model;
    int set_w;
    int cnt_w;

    bit [31:0] cfg[CFG_REGS];
    bit cfg_bad[CFG_REGS];
    bit [3:0] arm;
    bit [3:0] arm_flip;
    bit [3:0] fired;
    bit cmp_seen;
    bit [5:0] cause_seen;
    bit [5:0] cause_first;
    bit [IRQ_W-1:0] irq_status;
    bit irq;
    bit log_valid[LOGS];
    bit log_overflow[LOGS];
    bit [31:0] log_fields[LOGS];
    bit [31:0] log_addr[2];
    longint unsigned count[COUNTS];
    bit pready_reg;
    bit [31:0] prdata_reg;
    bit pslverr_reg;
    regs_inputs now;

    function new(int set_w, int cnt_w);
      this.set_w = set_w;
      this.cnt_w = cnt_w;
      now = new;
      reset();
    endfunction

    function void reset();
      for (int i = 0; i < CFG_REGS; i++) begin
        cfg[i] = CFG_RESET[i];
        cfg_bad[i] = 0;
      end
      arm = 0;
      fired = 0;
      cmp_seen = 0;
      cause_seen = 0;
      cause_first = 0;
      irq_status = 0;
      irq = 0;
      for (int i = 0; i < LOGS; i++) begin
        log_valid[i] = 0;
        log_overflow[i] = 0;
        log_fields[i] = 0;
      end
      log_addr[0] = 0;
      log_addr[1] = 0;
      for (int i = 0; i < COUNTS; i++) count[i] = 0;
    endfunction

    function longint unsigned count_max();
      return (longint'(1) << cnt_w) - 1;
    endfunction

    // Writable bits of each configuration register
    function bit [31:0] cfg_mask(int i);
      case (i)
        0: return 32'h1;
        1: return 32'hFFFF;
        2: return IRQ_ALL;
        3: return (32'h1 << set_w) - 1;
        4: return 32'h003F_3FF7;
        5: return 32'h1F;
        6: return 32'hFFFF_B3FF;
        default: return 32'h0017_FFFF;
      endcase
    endfunction

    function bit mapped(bit [11:0] addr);
      bit [11:0] word = {addr[11:2], 2'b00};
      foreach (CFG_OFFSET[i]) if (word == CFG_OFFSET[i]) return 1;
      foreach (LOG_OFFSET[i]) if (word == LOG_OFFSET[i]) return 1;
      foreach (COUNT_OFFSET[i]) if (word == COUNT_OFFSET[i]) return 1;
      foreach (LOG_ADDR_OFFSET[i]) if (word == LOG_ADDR_OFFSET[i]) return 1;
      if (word inside {ID, STATUS, FAULT_CAUSE, IRQ_STATUS, INJ_ARM}) return 1;
      return int'(word) >= int'(QUAR_ENTRY0) && int'(word) < int'(QUAR_ENTRY0) + 4 * QUAR_ENTRIES;
    endfunction

    // one wait state on every transfer
    function bit pready();
      return now.rst_n && pready_reg;
    endfunction

    function bit parity_err();
      bit err = |arm_flip;
      foreach (cfg_bad[i]) err |= cfg_bad[i];
      return err;
    endfunction

    function bit [31:0] log_word(int i);
      return log_fields[i] | {30'd0, log_overflow[i], log_valid[i]};
    endfunction

    // Read value of a register, from the state and the live inputs
    function bit [31:0] read(bit [11:0] addr);
      bit [11:0] word = {addr[11:2], 2'b00};
      bit [31:0] value = 0;
      int quar_count = 0;
      foreach (CFG_OFFSET[i]) if (word == CFG_OFFSET[i]) return cfg[i];
      foreach (LOG_OFFSET[i]) if (word == LOG_OFFSET[i]) return log_word(i);
      foreach (COUNT_OFFSET[i]) if (word == COUNT_OFFSET[i]) return 32'(count[i]);
      foreach (LOG_ADDR_OFFSET[i]) if (word == LOG_ADDR_OFFSET[i]) return log_addr[i];
      case (word)
        ID: value = ID_VALUE;
        STATUS: begin
          for (int k = 0; k < QUAR_ENTRIES; k++) quar_count += now.quar_valid[k];
          value = {19'd0, fired[3], cmp_seen, fired[2:0], 1'b0, 3'(quar_count), 1'b0, now.fault,
                   now.fence, now.ready};
        end
        FAULT_CAUSE: value = {18'd0, cause_first, 2'd0, cause_seen};
        IRQ_STATUS: value = {25'd0, irq_status};
        default: begin
          if (int'(word) >= int'(QUAR_ENTRY0) && int'(word) < int'(QUAR_ENTRY0) + 4 * QUAR_ENTRIES) begin
            int k = (int'(word) - int'(QUAR_ENTRY0)) / 4;
            value = {6'd0, now.quar_set[k], 14'd0, now.quar_rebuild[k], now.quar_valid[k]};
          end
        end
      endcase
      return value;
    endfunction

    function bit [31:0] ecc_word(regs_inputs in);
      bit [31:0] word = 0;
      word[2] = in.index_err;
      word[7:4] = in.way;
      word[14:8] = in.syndrome;
      word[25:16] = in.set;
      return word;
    endfunction

    // the CE log takes the lowest corrected way, also beside an uncorrectable one
    function bit [31:0] ce_word(regs_inputs in);
      bit [31:0] word = 0;
      word[7:4] = in.ce_way;
      word[14:8] = in.ce_syndrome;
      word[25:16] = in.set;
      return word;
    endfunction

    function bit [31:0] axi_word(regs_inputs in);
      bit [31:0] word = 0;
      word[2] = in.axi_write;
      word[5:4] = in.axi_resp;
      word[12:8] = in.axi_id;
      return word;
    endfunction

    function bit [31:0] proto_word(regs_inputs in);
      bit [31:0] word = 0;
      word[7:4] = in.proto_agent;
      word[9:8] = in.proto_chan;
      word[14:12] = in.proto_opcode;
      word[18:16] = in.proto_reason;
      return word;
    endfunction

    // line-data log word of one source, with MISMATCH only for the uncorrectable log
    function bit [31:0] data_word(bit w_port, bit mismatch, regs_inputs in);
      bit [31:0] word = 0;
      word[3:2] = w_port ? 2'd0 : in.d_port;
      word[4] = w_port ? in.w_beat : in.d_beat;
      word[6:5] = w_port ? in.w_word : in.d_word;
      word[7] = mismatch && (w_port ? in.w_mismatch : in.d_mismatch);
      word[15:8] = w_port ? in.w_syndrome : in.d_syndrome;
      return word;
    endfunction

    function void log_event(int i, bit valid, bit force_overflow, bit [31:0] fields);
      if (!valid) return;
      if (log_valid[i] || force_overflow) log_overflow[i] = 1;
      log_valid[i] = 1;
      log_fields[i] = fields;
    endfunction

    function void count_event(int i, bit clear, int increment);
      if (clear) count[i] = 0;
      count[i] += longint'(increment);
      if (count[i] > count_max()) count[i] = count_max();
    endfunction

    // One clock edge
    function void step(regs_inputs in);
      bit [31:0] byte_mask;
      bit [31:0] ones;
      bit [11:0] word;
      bit [IRQ_W-1:0] events;
      bit [3:0] arm_next;
      bit [5:0] old_seen;
      bit wait_cycle;
      now = in;
      if (!in.rst_n) begin
        reset();
        pready_reg = 0;
        prdata_reg = 0;
        pslverr_reg = 0;
        return;
      end
      word = {in.addr[11:2], 2'b00};

      // APB wait state, read data and error from the state before this edge
      wait_cycle = in.select && !pready_reg && (in.ready || in.fence);
      prdata_reg = (wait_cycle && !in.write_dir) ? read(in.addr) : 0;
      pslverr_reg = wait_cycle && !mapped(in.addr);
      pready_reg = wait_cycle;
      byte_mask = {{8{in.strb[3]}}, {8{in.strb[2]}}, {8{in.strb[1]}}, {8{in.strb[0]}}};
      ones = in.write ? in.wdata & byte_mask : 0;

      // configuration
      foreach (CFG_OFFSET[i]) begin
        if (in.write && word == CFG_OFFSET[i]) begin
          cfg[i] = (cfg[i] & ~(byte_mask & cfg_mask(i))) | (in.wdata & byte_mask & cfg_mask(i));
          cfg_bad[i] = 0;
        end
      end
      arm_next = (in.write && word == INJ_ARM) ? ones[3:0] : 4'd0;

      // injection flags
      fired = (fired & ~arm_next) | in.fired;
      cmp_seen = (cmp_seen & ~arm_next[1]) | in.cmp_seen;
      arm = arm_next;

      // fault cause
      old_seen = cause_seen;
      if (old_seen == 0) cause_first = in.cause;
      cause_seen |= in.cause;

      // logs
      for (int i = 0; i < LOGS; i++) begin
        if (in.write && word == LOG_OFFSET[i] && ones[0]) begin
          log_valid[i] = 0;
          log_overflow[i] = 0;
        end
      end
      log_event(LOG_CE, in.ce, 0, ce_word(in));
      log_event(LOG_UE, in.ue || in.index_err, 0, ecc_word(in));
      log_event(LOG_AXI, in.axi, 0, axi_word(in));
      log_event(LOG_PROTO, in.proto, in.proto_more, proto_word(in));
      // the W port's word wins when both sources report one of a kind in a cycle
      log_event(LOG_DCE, in.dce || in.wce, in.dce && in.wce, data_word(in.wce, 0, in));
      log_event(LOG_DUE, in.due || in.wue, in.due && in.wue, data_word(in.wue, 1, in));
      if (in.dce || in.wce) log_addr[0] = in.wce ? in.w_addr[33:2] : in.d_addr[33:2];
      if (in.due || in.wue) log_addr[1] = in.wue ? in.w_addr[33:2] : in.d_addr[33:2];

      // counters
      for (int i = 0; i < COUNTS; i++) begin
        bit clear = in.write && word == COUNT_OFFSET[i] && in.strb != 0;
        int increment;
        case (i)
          LOG_CE: increment = in.ce ? int'(in.ce_count) : 0;
          LOG_UE: increment = (in.ue || in.index_err) ? int'(in.ue_count) : 0;
          LOG_AXI: increment = int'(in.axi);
          LOG_PROTO: increment = in.proto ? 1 + in.proto_more : 0;
          5: increment = int'(in.dce) + int'(in.wce);
          6: increment = int'(in.due) + int'(in.wue);
          default: increment = int'(in.retry);
        endcase
        count_event(i, clear, increment);
      end

      // interrupts
      events[IRQ_CE] = in.ce;
      events[IRQ_UE] = in.ue || in.index_err;
      events[IRQ_AXI] = in.axi;
      events[IRQ_PROTO] = in.proto;
      events[IRQ_INJ] = |in.fired || in.cmp_seen;
      events[IRQ_DCE] = in.dce || in.wce;
      events[IRQ_DUE] = in.due || in.wue;
      if (in.write && word == IRQ_STATUS) irq_status &= ~ones[IRQ_W-1:0];
      irq_status |= events;
      irq = |(irq_status & cfg[2][IRQ_W-1:0]);
    endfunction
  endclass

  // Scoreboard counters shared by the checks
  class regs_report;
    int passed;
    int failed;
    int errors;
    string test;

    function void error(string message);
      errors++;
      if (errors <= 20) $display("ERROR [%s] %0t: %s", test, $time, message);
    endfunction

    function void begin_test(string name);
      test = name;
      errors = 0;
    endfunction

    function void end_test();
      if (errors == 0) begin
        passed++;
        $display("PASS %s", test);
      end else begin
        failed++;
        $display("FAIL %s (%0d errors)", test, errors);
      end
    endfunction
  endclass

endpackage

module tb_regs;
  import regs_tb_pkg::*;

  parameter int CNT_W = 4;
  localparam int SetW = `CHX_SET_W;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  regs_if #(.SET_W(SetW)) vif (.clk(clk));

  chx_regs #(
      .SET_W(SetW),
      .WAY_W(4),
      .CNT_W(CNT_W)
  ) dut (
      .clk                (clk),
      .rst_n              (vif.rst_n),
      .s_apb_psel         (vif.psel),
      .s_apb_penable      (vif.penable),
      .s_apb_pwrite       (vif.pwrite),
      .s_apb_paddr        (vif.paddr),
      .s_apb_pwdata       (vif.pwdata),
      .s_apb_pstrb        (vif.pstrb),
      .s_apb_prdata       (vif.prdata),
      .s_apb_pready       (vif.pready),
      .s_apb_pslverr      (vif.pslverr),
      .status_ready       (vif.status_ready),
      .status_fence       (vif.status_fence),
      .status_fault       (vif.status_fault),
      .fault_cause        (vif.fault_cause),
      .ev_ecc_ce_valid    (vif.ecc_ce_valid),
      .ev_ecc_ue_valid    (vif.ecc_ue_valid),
      .ev_ecc_set         (vif.ecc_set),
      .ev_ecc_way         (vif.ecc_way),
      .ev_ecc_syndrome    (vif.ecc_syndrome),
      .ev_ecc_index_err   (vif.ecc_index_err),
      .ev_ecc_ce_way      (vif.ecc_ce_way),
      .ev_ecc_ce_syndrome (vif.ecc_ce_syndrome),
      .ev_ecc_ce_count    (vif.ecc_ce_count),
      .ev_ecc_ue_count    (vif.ecc_ue_count),
      .ev_axi_err_valid   (vif.axi_err_valid),
      .ev_axi_err_write   (vif.axi_err_write),
      .ev_axi_err_id      (vif.axi_err_id),
      .ev_axi_err_resp    (vif.axi_err_resp),
      .ev_proto_err_valid (vif.proto_err_valid),
      .ev_proto_err_more  (vif.proto_err_more),
      .ev_proto_err_agent (vif.proto_err_agent),
      .ev_proto_err_chan  (vif.proto_err_chan),
      .ev_proto_err_opcode(vif.proto_err_opcode),
      .ev_proto_err_reason(vif.proto_err_reason),
      .ev_retry_valid     (vif.retry_valid),
      .ev_dce_valid       (vif.dce_valid),
      .ev_due_valid       (vif.due_valid),
      .ev_d_mismatch      (vif.d_mismatch),
      .ev_d_port          (vif.d_port),
      .ev_d_addr          (vif.d_addr),
      .ev_d_beat          (vif.d_beat),
      .ev_d_word          (vif.d_word),
      .ev_d_syndrome      (vif.d_syndrome),
      .ev_wce_valid       (vif.wce_valid),
      .ev_wue_valid       (vif.wue_valid),
      .ev_w_mismatch      (vif.w_mismatch),
      .ev_w_addr          (vif.w_addr),
      .ev_w_beat          (vif.w_beat),
      .ev_w_word          (vif.w_word),
      .ev_w_syndrome      (vif.w_syndrome),
      .quar_valid         (vif.quar_valid),
      .quar_set           (vif.quar_set),
      .quar_rebuild       (vif.quar_rebuild),
      .inj_array_arm      (vif.inj_array_arm),
      .inj_array_target   (vif.inj_array_target),
      .inj_array_set      (vif.inj_array_set),
      .inj_array_way      (vif.inj_array_way),
      .inj_array_bit0     (vif.inj_array_bit0),
      .inj_array_bit1     (vif.inj_array_bit1),
      .inj_array_double   (vif.inj_array_double),
      .inj_cmp_arm        (vif.inj_cmp_arm),
      .inj_cmp_group      (vif.inj_cmp_group),
      .inj_cmp_fence      (vif.inj_cmp_fence),
      .inj_pipe_arm       (vif.inj_pipe_arm),
      .inj_pipe_shadow    (vif.inj_pipe_shadow),
      .inj_pipe_bit       (vif.inj_pipe_bit),
      .inj_pipe_trigger   (vif.inj_pipe_trigger),
      .inj_pipe_count     (vif.inj_pipe_count),
      .inj_data_arm       (vif.inj_data_arm),
      .inj_data_double    (vif.inj_data_double),
      .inj_data_bit0      (vif.inj_data_bit0),
      .inj_data_bit1      (vif.inj_data_bit1),
      .inj_data_beat      (vif.inj_data_beat),
      .inj_fired          (vif.inj_fired),
      .cmp_test_seen      (vif.cmp_test_seen),
      .cfg_scrub_en       (vif.cfg_scrub_en),
      .cfg_scrub_interval (vif.cfg_scrub_interval),
      .cfg_parity_err     (vif.cfg_parity_err),
      .irq                (vif.irq)
  );

  // APB requester. Inputs change one time unit after the rising edge, and the transfer's
  // result is taken at the falling edge before the completing rising edge.
  class apb_master;
    virtual regs_if #(.SET_W(SetW)) vif;
    int timeout = 5000;
    bit last_slverr;
    int last_wait;

    function new(virtual regs_if #(.SET_W(SetW)) vif);
      this.vif = vif;
    endfunction

    task transfer(bit write, bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb,
                  output bit [31:0] rdata);
      int waited = 0;
      vif.psel    = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite  = write;
      vif.paddr   = addr;
      vif.pwdata  = wdata;
      vif.pstrb   = write ? strb : 4'd0;
      @(posedge vif.clk);
      #1;
      vif.penable = 1'b1;
      forever begin
        @(negedge vif.clk);
        if (vif.pready === 1'b1) break;
        if (++waited > timeout) break;
      end
      rdata = vif.prdata;
      last_slverr = vif.pslverr;
      last_wait = waited;
      @(posedge vif.clk);
      #1;
      vif.psel    = 1'b0;
      vif.penable = 1'b0;
      vif.pwrite  = 1'b0;
      vif.pstrb   = 4'd0;
      vif.paddr   = 12'($urandom);
      vif.pwdata  = $urandom;
    endtask

    task read(bit [11:0] addr, output bit [31:0] rdata);
      transfer(1'b0, addr, 32'd0, 4'd0, rdata);
    endtask

    task write(bit [11:0] addr, bit [31:0] wdata, bit [3:0] strb = 4'hF);
      bit [31:0] unused;
      transfer(1'b1, addr, wdata, strb, unused);
    endtask
  endclass

  regs_model  model;
  regs_report report;
  apb_master  apb;
  int         cycle;

  // Model step at every rising edge, from the inputs as they stand at the edge
  function automatic regs_inputs sample();
    regs_inputs in = new;
    in.rst_n = vif.rst_n;
    in.ready = vif.status_ready;
    in.fence = vif.status_fence;
    in.fault = vif.status_fault;
    in.cause = vif.fault_cause;
    in.select = vif.psel && vif.penable;
    in.access = in.select && vif.rst_n && model.pready_reg;
    in.write = in.access && vif.pwrite;
    in.write_dir = vif.pwrite;
    in.addr = vif.paddr;
    in.wdata = vif.pwdata;
    in.strb = vif.pstrb;
    in.ce = vif.ecc_ce_valid;
    in.ue = vif.ecc_ue_valid;
    in.index_err = vif.ecc_index_err;
    in.set = 10'(vif.ecc_set);
    in.way = vif.ecc_way;
    in.syndrome = vif.ecc_syndrome;
    in.ce_way = vif.ecc_ce_way;
    in.ce_syndrome = vif.ecc_ce_syndrome;
    in.ce_count = vif.ecc_ce_count;
    in.ue_count = vif.ecc_ue_count;
    in.axi = vif.axi_err_valid;
    in.axi_write = vif.axi_err_write;
    in.axi_id = vif.axi_err_id;
    in.axi_resp = vif.axi_err_resp;
    in.proto = vif.proto_err_valid;
    in.proto_more = vif.proto_err_more;
    in.proto_agent = vif.proto_err_agent;
    in.proto_chan = vif.proto_err_chan;
    in.proto_opcode = vif.proto_err_opcode;
    in.proto_reason = vif.proto_err_reason;
    in.retry = vif.retry_valid;
    in.quar_valid = vif.quar_valid;
    in.quar_rebuild = vif.quar_rebuild;
    for (int k = 0; k < QUAR_ENTRIES; k++) in.quar_set[k] = 10'(vif.quar_set[k*SetW+:SetW]);
    in.fired = vif.inj_fired;
    in.cmp_seen = vif.cmp_test_seen;
    in.dce = vif.dce_valid;
    in.due = vif.due_valid;
    in.d_mismatch = vif.d_mismatch;
    in.d_port = vif.d_port;
    in.d_addr = vif.d_addr;
    in.d_beat = vif.d_beat;
    in.d_word = vif.d_word;
    in.d_syndrome = vif.d_syndrome;
    in.wce = vif.wce_valid;
    in.wue = vif.wue_valid;
    in.w_mismatch = vif.w_mismatch;
    in.w_addr = vif.w_addr;
    in.w_beat = vif.w_beat;
    in.w_word = vif.w_word;
    in.w_syndrome = vif.w_syndrome;
    return in;
  endfunction

  // The block registers the compared events before its logs, counters and interrupt status, so
  // the model takes each edge's events at the next edge.
  regs_inputs last_events;

  function automatic regs_inputs delay_events(regs_inputs in);
    regs_inputs out = new in;
    bit live;
    if (last_events == null) last_events = new;
    live = last_events.rst_n;
    out.ce = last_events.ce && live;
    out.ue = last_events.ue && live;
    out.index_err = last_events.index_err && live;
    out.set = last_events.set;
    out.way = last_events.way;
    out.syndrome = last_events.syndrome;
    out.ce_way = last_events.ce_way;
    out.ce_syndrome = last_events.ce_syndrome;
    out.ce_count = last_events.ce_count;
    out.ue_count = last_events.ue_count;
    out.axi = last_events.axi && live;
    out.axi_write = last_events.axi_write;
    out.axi_id = last_events.axi_id;
    out.axi_resp = last_events.axi_resp;
    out.proto = last_events.proto && live;
    out.proto_more = last_events.proto_more && live;
    out.proto_agent = last_events.proto_agent;
    out.proto_chan = last_events.proto_chan;
    out.proto_opcode = last_events.proto_opcode;
    out.proto_reason = last_events.proto_reason;
    out.retry = last_events.retry && live;
    out.dce = last_events.dce && live;
    out.due = last_events.due && live;
    out.wce = last_events.wce && live;
    out.wue = last_events.wue && live;
    out.d_mismatch = last_events.d_mismatch;
    out.d_port = last_events.d_port;
    out.d_addr = last_events.d_addr;
    out.d_beat = last_events.d_beat;
    out.d_word = last_events.d_word;
    out.d_syndrome = last_events.d_syndrome;
    out.w_mismatch = last_events.w_mismatch;
    out.w_addr = last_events.w_addr;
    out.w_beat = last_events.w_beat;
    out.w_word = last_events.w_word;
    out.w_syndrome = last_events.w_syndrome;
    last_events = in;
    return out;
  endfunction

  always @(posedge clk) begin
    if (model != null) model.step(delay_events(sample()));
    cycle++;
  end

  // Outputs against the model at every falling edge
  always @(negedge clk) begin
    if (model != null) begin
      regs_inputs in;
      bit [31:0] array_word;
      bit [31:0] pipe_word;
      bit [31:0] data_word;
      in = sample();
      model.now = in;
      array_word = model.cfg[4];
      pipe_word = model.cfg[6];
      data_word = model.cfg[CFG_INJ_DATA];
      if (vif.pready !== model.pready()) report.error($sformatf("PREADY %b", vif.pready));
      if (vif.pslverr !== (in.access && !model.mapped(in.addr)))
        report.error($sformatf("PSLVERR %b at %h", vif.pslverr, in.addr));
      if (vif.prdata !== model.prdata_reg)
        report.error($sformatf("PRDATA %h at %h, model %h", vif.prdata, vif.paddr,
                               model.prdata_reg));
      if (vif.irq !== model.irq) report.error($sformatf("irq %b", vif.irq));
      if (vif.cfg_parity_err !== model.parity_err())
        report.error($sformatf("cfg_parity_err %b", vif.cfg_parity_err));
      if (vif.cfg_scrub_en !== model.cfg[0][0] || vif.cfg_scrub_interval !== model.cfg[1][15:0])
        report.error("scrub configuration outputs");
      if ({vif.inj_data_arm, vif.inj_pipe_arm, vif.inj_cmp_arm, vif.inj_array_arm} !==
          (model.arm ^ model.arm_flip))
        report.error("arm pulses");
      if (vif.inj_data_double !== data_word[0] || vif.inj_data_bit0 !== data_word[9:1] ||
          vif.inj_data_bit1 !== data_word[18:10] || vif.inj_data_beat !== data_word[20])
        report.error("data array test outputs");
      if (32'(vif.inj_array_set) !== model.cfg[3] || vif.inj_array_target !== array_word[1:0] ||
          vif.inj_array_double !== array_word[2] || vif.inj_array_way !== array_word[7:4] ||
          vif.inj_array_bit0 !== array_word[13:8] || vif.inj_array_bit1 !== array_word[21:16])
        report.error("array injection outputs");
      if (vif.inj_cmp_group !== model.cfg[5][3:0] || vif.inj_cmp_fence !== model.cfg[5][4])
        report.error("comparator injection outputs");
      if (vif.inj_pipe_bit !== pipe_word[9:0] || vif.inj_pipe_trigger !== pipe_word[13:12] ||
          vif.inj_pipe_shadow !== pipe_word[15] || vif.inj_pipe_count !== pipe_word[31:16])
        report.error("pipeline injection outputs");
    end
  end

  // Directed and random stimulus
  task automatic idle_events();
    vif.ecc_ce_valid = 0;
    vif.ecc_ue_valid = 0;
    vif.ecc_index_err = 0;
    vif.axi_err_valid = 0;
    vif.proto_err_valid = 0;
    vif.proto_err_more = 0;
    vif.retry_valid = 0;
    vif.inj_fired = 0;
    vif.cmp_test_seen = 0;
    vif.dce_valid = 0;
    vif.due_valid = 0;
    vif.wce_valid = 0;
    vif.wue_valid = 0;
  endtask

  task automatic random_fields();
    vif.ecc_set = SetW'($urandom);
    vif.ecc_way = 4'($urandom);
    vif.ecc_syndrome = 7'($urandom);
    vif.ecc_ce_way = 4'($urandom);
    vif.ecc_ce_syndrome = 7'($urandom);
    vif.ecc_ce_count = 5'(1 + $urandom % 16);
    vif.ecc_ue_count = 5'(1 + $urandom % 16);
    vif.axi_err_write = 1'($urandom);
    vif.axi_err_id = 5'($urandom);
    vif.axi_err_resp = 2'($urandom);
    vif.proto_err_agent = 4'($urandom);
    vif.proto_err_chan = 2'($urandom);
    vif.proto_err_opcode = 3'($urandom);
    vif.proto_err_reason = 3'($urandom);
    vif.d_mismatch = 1'($urandom);
    vif.d_port = 2'($urandom);
    vif.d_addr = {2'($urandom), $urandom};
    vif.d_beat = 1'($urandom);
    vif.d_word = 2'($urandom);
    vif.d_syndrome = 8'($urandom);
    vif.w_mismatch = 1'($urandom);
    vif.w_addr = {2'($urandom), $urandom};
    vif.w_beat = 1'($urandom);
    vif.w_word = 2'($urandom);
    vif.w_syndrome = 8'($urandom);
  endtask

  // One cycle of events with probability percent each
  task automatic random_events(int percent);
    random_fields();
    // a pass may report corrected and uncorrectable entries together, a row-address mismatch
    // counts once and reports no corrected entry
    vif.ecc_ce_valid = ($urandom % 100) < percent;
    vif.ecc_ue_valid = ($urandom % 100) < percent;
    vif.ecc_index_err = !vif.ecc_ce_valid && ($urandom % 100) < percent;
    if (vif.ecc_index_err) vif.ecc_ue_count = 1;
    vif.axi_err_valid = ($urandom % 100) < percent;
    vif.proto_err_valid = ($urandom % 100) < percent;
    vif.proto_err_more = vif.proto_err_valid && ($urandom % 3 == 0);
    vif.retry_valid = ($urandom % 100) < percent;
    vif.inj_fired = 4'(($urandom % 100) < percent ? $urandom : 0);
    vif.cmp_test_seen = ($urandom % 100) < percent;
    vif.dce_valid = ($urandom % 100) < percent;
    vif.due_valid = ($urandom % 100) < percent;
    vif.wce_valid = ($urandom % 100) < percent;
    vif.wue_valid = ($urandom % 100) < percent;
  endtask

  task automatic next_cycle(int n = 1);
    repeat (n) begin
      @(posedge clk);
      #1;
    end
  endtask

  // Pulse one event for one cycle: 0 ce, 1 ue, 2 index, 3 axi, 4 proto, 5 proto with more,
  // 6 retry, 7 injection fired, 8 comparator test seen, 9 corrected line-data word from the
  // buffer, 10 uncorrectable one, 11 and 12 the same from the W port, 13 and 14 one from each
  // source in the same cycle
  task automatic pulse_event(int kind);
    random_fields();
    vif.ecc_ce_count = 1;
    vif.ecc_ue_count = 1;
    case (kind)
      0: vif.ecc_ce_valid = 1;
      1: vif.ecc_ue_valid = 1;
      2: begin
        vif.ecc_ue_valid  = 1'($urandom);
        vif.ecc_index_err = 1;
      end
      3: vif.axi_err_valid = 1;
      4: vif.proto_err_valid = 1;
      5: begin
        vif.proto_err_valid = 1;
        vif.proto_err_more  = 1;
      end
      6: vif.retry_valid = 1;
      7: vif.inj_fired = 4'(1 << ($urandom % 4));
      9: vif.dce_valid = 1;
      10: vif.due_valid = 1;
      11: vif.wce_valid = 1;
      12: vif.wue_valid = 1;
      13: begin
        vif.dce_valid = 1;
        vif.wce_valid = 1;
      end
      14: begin
        vif.due_valid = 1;
        vif.wue_valid = 1;
      end
      default: vif.cmp_test_seen = 1;
    endcase
    next_cycle();
    idle_events();
    next_cycle();
  endtask

  // The shell's status inputs are registers with the same reset, so they still show the old
  // state in the first cycle of reset.
  task automatic do_reset(int length = 4);
    vif.rst_n = 0;
    next_cycle();
    vif.status_ready = 0;
    vif.status_fence = 0;
    vif.status_fault = 0;
    vif.fault_cause = 0;
    next_cycle(length);
    vif.rst_n = 1;
    next_cycle(3);
    vif.status_ready = 1;
    next_cycle();
  endtask

  task automatic check_read(bit [11:0] addr, bit [31:0] expected, string what);
    bit [31:0] data;
    apb.read(addr, data);
    if (data !== expected) report.error($sformatf("%s reads %h, table gives %h", what, data, expected));
  endtask

  // Every mapped register against the model
  task automatic read_all();
    bit [31:0] data;
    for (int a = 0; a < 12'h120; a += 4) begin
      apb.read(12'(a), data);
    end
    apb.read(12'hFFC, data);
  endtask

  // Tests

  task automatic test_reset_values();
    report.begin_test("reset_values");
    check_read(ID, ID_VALUE, "ID");
    check_read(CTRL, 0, "CTRL");
    check_read(SCRUB_INTERVAL, 32'h100, "SCRUB_INTERVAL");
    check_read(STATUS, 32'h1, "STATUS");
    check_read(FAULT_CAUSE, 0, "FAULT_CAUSE");
    check_read(IRQ_ENABLE, 0, "IRQ_ENABLE");
    check_read(IRQ_STATUS, 0, "IRQ_STATUS");
    for (int a = int'(INJ_ARRAY_SET); a <= INJ_DATA; a += 4) check_read(12'(a), 0, "injection");
    for (int a = int'(CE_LOG); a <= DUE_ADDR; a += 4) check_read(12'(a), 0, "log");
    for (int a = int'(CE_COUNT); a <= DUE_COUNT; a += 4) check_read(12'(a), 0, "counter");
    for (int k = 0; k < QUAR_ENTRIES; k++) check_read(12'(QUAR_ENTRY0 + 4 * k), 0, "quarantine");
    if (vif.irq !== 0 || vif.cfg_parity_err !== 0) report.error("irq or parity after reset");
    report.end_test();
  endtask

  task automatic test_pready_reset();
    bit [31:0] data;
    report.begin_test("pready_reset_sweep");
    // a transfer started in reset waits through reset and the sweep
    fork
      begin
        vif.rst_n = 0;
        vif.status_ready = 0;
        next_cycle(6);
        vif.rst_n = 1;
        next_cycle(20);
        vif.status_ready = 1;
      end
      begin
        next_cycle(2);
        apb.read(ID, data);
        if (data !== ID_VALUE) report.error("ID after waiting through reset");
        if (apb.last_wait < 20) report.error($sformatf("PREADY after %0d cycles", apb.last_wait));
      end
    join
    // a transfer pending when reset starts waits, although the shell still shows ready
    fork
      apb.read(ID, data);
      begin
        next_cycle();
        vif.rst_n = 0;
        #1;
        if (vif.pready !== 1'b0) report.error("PREADY in the first cycle of reset");
        next_cycle(3);
        vif.status_ready = 0;
        next_cycle(3);
        vif.rst_n = 1;
        next_cycle(10);
        vif.status_ready = 1;
      end
    join
    if (apb.last_wait < 10) report.error("transfer completed in reset");
    // an access in the first cycle after reset
    vif.rst_n = 0;
    vif.status_ready = 0;
    next_cycle(4);
    vif.rst_n = 1;
    fork
      begin
        next_cycle(30);
        vif.status_ready = 1;
      end
      begin
        apb.write(SCRUB_INTERVAL, 32'h0000_0042, 4'b0001);
        if (apb.last_wait < 25) report.error("write completed during the sweep");
      end
    join
    check_read(SCRUB_INTERVAL, 32'h0142, "SCRUB_INTERVAL written in the first cycle after reset");
    // a fenced slice answers with the sweep unfinished
    vif.status_ready = 0;
    vif.status_fence = 1;
    check_read(ID, ID_VALUE, "ID while fenced");
    if (apb.last_wait != 1) report.error("more than one wait state while fenced");
    vif.status_fence = 0;
    vif.status_ready = 1;
    report.end_test();
  endtask

  task automatic test_write_read_pstrb();
    bit [31:0] data;
    report.begin_test("write_read_pstrb");
    for (int n = 0; n < 400; n++) begin
      int i = $urandom % CFG_REGS;
      apb.write(CFG_OFFSET[i], $urandom, 4'($urandom));
      apb.read(CFG_OFFSET[$urandom%CFG_REGS], data);
    end
    // read-only registers ignore writes
    apb.write(ID, 32'hFFFF_FFFF);
    apb.write(STATUS, 32'hFFFF_FFFF);
    apb.write(FAULT_CAUSE, 32'hFFFF_FFFF);
    for (int k = 0; k < QUAR_ENTRIES; k++) apb.write(12'(QUAR_ENTRY0 + 4 * k), 32'hFFFF_FFFF);
    read_all();
    report.end_test();
  endtask

  task automatic test_unmapped();
    bit [31:0] data;
    int errors_seen = 0;
    report.begin_test("unmapped_pslverr");
    for (int n = 0; n < 300; n++) begin
      bit [11:0] addr = 12'($urandom);
      if (n < 40) addr = 12'(12'h110 + 4 * n);
      apb.transfer(1'($urandom % 2), addr, $urandom, 4'hF, data);
      if (apb.last_slverr !== !model.mapped(addr))
        report.error($sformatf("PSLVERR %b at %h", apb.last_slverr, addr));
      errors_seen += apb.last_slverr;
    end
    if (errors_seen == 0) report.error("no unmapped offset was tried");
    read_all();
    report.end_test();
  endtask

  task automatic test_irq_sources();
    bit [31:0] data;
    report.begin_test("irq_each_source");
    apb.write(IRQ_STATUS, IRQ_ALL);
    for (int source = 0; source < IRQ_W; source++) begin
      int kinds[$];
      case (source)
        IRQ_CE: kinds = '{0};
        IRQ_UE: kinds = '{1, 2};
        IRQ_AXI: kinds = '{3};
        IRQ_PROTO: kinds = '{4, 5};
        IRQ_DCE: kinds = '{9, 11};
        IRQ_DUE: kinds = '{10, 12};
        default: kinds = '{7, 8};
      endcase
      foreach (kinds[k]) begin
        // disabled: status only
        apb.write(IRQ_ENABLE, IRQ_ALL & ~(32'h1 << source));
        pulse_event(kinds[k]);
        next_cycle();
        if (vif.irq !== 0) report.error($sformatf("irq from disabled source %0d", source));
        check_read(IRQ_STATUS, 32'h1 << source, "IRQ_STATUS of a disabled source");
        // enabling a pending source raises irq
        apb.write(IRQ_ENABLE, 32'h1 << source);
        if (vif.irq !== 1) report.error($sformatf("irq on enabling source %0d", source));
        // write 1 clears, write 0 does not
        apb.write(IRQ_STATUS, ~(32'h1 << source));
        if (vif.irq !== 1) report.error("irq cleared by a 0 write");
        apb.write(IRQ_STATUS, 32'h1 << source);
        if (vif.irq !== 0) report.error("irq after write 1 to clear");
        // enabled: irq rises with the event
        pulse_event(kinds[k]);
        if (vif.irq !== 1) report.error($sformatf("irq from source %0d", source));
        apb.write(IRQ_STATUS, 32'h1 << source, 4'b0010);
        if (vif.irq !== 1) report.error("irq cleared without its PSTRB");
        apb.write(IRQ_STATUS, IRQ_ALL);
      end
    end
    // an event in the cycle of its clear keeps the bit set
    apb.write(IRQ_ENABLE, IRQ_ALL);
    fork
      apb.write(IRQ_STATUS, IRQ_ALL);
      begin
        next_cycle(1);
        pulse_event(3);
      end
    join
    check_read(IRQ_STATUS, 32'h1 << IRQ_AXI, "IRQ_STATUS after a clear and an event together");
    apb.write(IRQ_STATUS, IRQ_ALL);
    apb.write(IRQ_ENABLE, 32'h0);
    report.end_test();
  endtask

  task automatic test_logs();
    bit [31:0] data;
    int kinds[LOGS] = '{0, 1, 3, 4, 9, 12};
    report.begin_test("log_first_last_overflow");
    for (int i = 0; i < LOGS; i++) begin
      apb.write(LOG_OFFSET[i], 32'h1);
      pulse_event(kinds[i]);
      apb.read(LOG_OFFSET[i], data);
      if (data[1:0] !== 2'b01) report.error($sformatf("first capture of log %0d: %h", i, data));
      pulse_event(kinds[i]);
      pulse_event(kinds[i]);
      apb.read(LOG_OFFSET[i], data);
      if (data[1:0] !== 2'b11) report.error($sformatf("overflow of log %0d: %h", i, data));
      // a write without bit 0, or without PSTRB[0], clears nothing
      apb.write(LOG_OFFSET[i], 32'hFFFF_FFFE);
      apb.write(LOG_OFFSET[i], 32'h1, 4'b1110);
      apb.read(LOG_OFFSET[i], data);
      if (data[1:0] !== 2'b11) report.error("log cleared without write 1 to VALID");
      apb.write(LOG_OFFSET[i], 32'h1);
      apb.read(LOG_OFFSET[i], data);
      if (data[1:0] !== 2'b00) report.error("log not cleared");
      // an error in the cycle of the clear is the first after it
      pulse_event(kinds[i]);
      pulse_event(kinds[i]);
      fork
        apb.write(LOG_OFFSET[i], 32'h1);
        begin
          next_cycle(1);
          pulse_event(kinds[i]);
        end
      join
      apb.read(LOG_OFFSET[i], data);
      if (data[1:0] !== 2'b01) report.error($sformatf("clear with an error together: %h", data));
    end
    // two protocol errors in one cycle
    apb.write(PROTO_LOG, 32'h1);
    pulse_event(5);
    apb.read(PROTO_LOG, data);
    if (data[1:0] !== 2'b11) report.error("second protocol error of a cycle");
    // row-address mismatch
    apb.write(UE_LOG, 32'h1);
    pulse_event(2);
    apb.read(UE_LOG, data);
    if (data[2] !== 1'b1) report.error("INDEX flag");
    report.end_test();

    // One pass with three corrected entries beside two uncorrectable ones: each log takes its own
    // lowest way and each counter adds the entries of its kind
    report.begin_test("log_corrected_beside_uncorrectable");
    apb.write(CE_LOG, 32'h1);
    apb.write(UE_LOG, 32'h1);
    apb.write(CE_COUNT, 0);
    apb.write(UE_COUNT, 0);
    random_fields();
    vif.ecc_set = SetW'(5);
    vif.ecc_way = 4'd9;
    vif.ecc_syndrome = 7'h31;
    vif.ecc_ce_way = 4'd2;
    vif.ecc_ce_syndrome = 7'h0B;
    vif.ecc_ce_count = 5'd3;
    vif.ecc_ue_count = 5'd2;
    vif.ecc_ce_valid = 1;
    vif.ecc_ue_valid = 1;
    next_cycle();
    idle_events();
    check_read(CE_LOG, 32'h0005_0B21, "CE_LOG");
    check_read(UE_LOG, 32'h0005_3191, "UE_LOG");
    check_read(CE_COUNT, 3, "CE_COUNT after three corrected entries");
    check_read(UE_COUNT, 2, "UE_COUNT after two uncorrectable entries");
    report.end_test();

    // Line-data logs, field by field
    report.begin_test("data_log_fields");
    apb.write(DCE_LOG, 32'h1);
    apb.write(DUE_LOG, 32'h1);
    apb.write(DCE_COUNT, 0);
    apb.write(DUE_COUNT, 0);
    // corrected word on m_dat: line 0x2_1234_5678 beat 1 word 2 syndrome 0x8C
    random_fields();
    vif.d_port = 2'd1;
    vif.d_addr = 34'h2_1234_5678;
    vif.d_beat = 1;
    vif.d_word = 2'd2;
    vif.d_syndrome = 8'h8C;
    vif.d_mismatch = 1;
    vif.dce_valid = 1;
    next_cycle();
    idle_events();
    next_cycle();
    check_read(DCE_LOG, 32'h0000_8C55, "DCE_LOG of a corrected m_dat word");
    check_read(DCE_ADDR, 32'h848D_159E, "DCE_ADDR");
    apb.read(DUE_LOG, data);
    if (data[1:0] !== 2'b00) report.error("DUE_LOG valid after a corrected word");
    // mismatch met by a merge: MISMATCH set, PORT 2
    random_fields();
    vif.d_port = 2'd2;
    vif.d_addr = 34'h0_0000_0104;
    vif.d_beat = 0;
    vif.d_word = 2'd3;
    vif.d_syndrome = 8'h0B;
    vif.d_mismatch = 1;
    vif.due_valid = 1;
    next_cycle();
    idle_events();
    next_cycle();
    check_read(DUE_LOG, 32'h0000_0BE9, "DUE_LOG of a merge mismatch");
    check_read(DUE_ADDR, 32'h0000_0041, "DUE_ADDR");
    // array test with a double bit: PORT 3, address 0, no MISMATCH
    apb.write(DUE_LOG, 32'h1);
    random_fields();
    vif.d_port = 2'd3;
    vif.d_addr = 0;
    vif.d_beat = 1;
    vif.d_word = 2'd0;
    vif.d_syndrome = 8'h03;
    vif.d_mismatch = 0;
    vif.due_valid = 1;
    next_cycle();
    idle_events();
    next_cycle();
    check_read(DUE_LOG, 32'h0000_031D, "DUE_LOG of the array test");
    check_read(DUE_ADDR, 0, "DUE_ADDR of the array test");
    // W port and buffer in one cycle: the W word is logged with OVERFLOW and both are counted
    apb.write(DCE_LOG, 32'h1);
    apb.write(DCE_COUNT, 0);
    random_fields();
    vif.w_addr = 34'h3_FFFF_FFFC;
    vif.w_beat = 0;
    vif.w_word = 2'd1;
    vif.w_syndrome = 8'h40;
    vif.w_mismatch = 1;
    vif.dce_valid = 1;
    vif.wce_valid = 1;
    next_cycle();
    idle_events();
    next_cycle();
    check_read(DCE_LOG, 32'h0000_4023, "DCE_LOG with the W port and the buffer together");
    check_read(DCE_ADDR, 32'hFFFF_FFFF, "DCE_ADDR of the W port word");
    check_read(DCE_COUNT, 2, "DCE_COUNT after two words in one cycle");
    check_read(DUE_COUNT, 2, "DUE_COUNT after two words in two cycles");
    report.end_test();
  endtask

  task automatic test_counters();
    bit [31:0] data;
    int kinds[COUNTS] = '{0, 1, 3, 4, 6, 11, 10};
    report.begin_test($sformatf("counter_saturation_%0d_bits", CNT_W));
    for (int i = 0; i < COUNTS; i++) begin
      apb.write(COUNT_OFFSET[i], 0);
      if (CNT_W <= 8) begin
        repeat ((1 << CNT_W) + 2) pulse_event(kinds[i]);
      end else begin
        // start near the top, since 2**32 events cannot be simulated
        case (i)
          0: dut.u_logs.ce_count_reg = '1 - CNT_W'(2);
          1: dut.u_logs.ue_count_reg = '1 - CNT_W'(2);
          2: dut.u_logs.axi_count_reg = '1 - CNT_W'(2);
          3: dut.u_logs.proto_count_reg = '1 - CNT_W'(2);
          4: dut.u_logs.retry_count_reg = '1 - CNT_W'(2);
          5: dut.u_logs.dce_count_reg = '1 - CNT_W'(2);
          default: dut.u_logs.due_count_reg = '1 - CNT_W'(2);
        endcase
        model.count[i] = model.count_max() - 2;
        repeat (4) pulse_event(kinds[i]);
      end
      apb.read(COUNT_OFFSET[i], data);
      if (longint'(data) != model.count_max())
        report.error($sformatf("counter %0d reads %h, not saturated", i, data));
      // a write with no strobe does not clear
      apb.write(COUNT_OFFSET[i], 0, 4'b0000);
      apb.read(COUNT_OFFSET[i], data);
      if (longint'(data) != model.count_max()) report.error("counter cleared with no strobe");
      apb.write(COUNT_OFFSET[i], 32'hFFFF_FFFF, 4'b0100);
      apb.read(COUNT_OFFSET[i], data);
      if (data !== 0) report.error("counter not cleared");
      // clear and event together
      fork
        apb.write(COUNT_OFFSET[i], 0);
        begin
          next_cycle(1);
          pulse_event(kinds[i]);
        end
      join
      apb.read(COUNT_OFFSET[i], data);
      if (data !== 1) report.error($sformatf("clear with an event together reads %0d", data));
    end
    // two protocol errors in one cycle count twice
    apb.write(PROTO_ERR_COUNT, 0);
    pulse_event(5);
    check_read(PROTO_ERR_COUNT, 2, "PROTO_ERR_COUNT after two errors in one cycle");
    // a line-data word from each source in one cycle counts twice, also at the top
    apb.write(DUE_COUNT, 0);
    pulse_event(14);
    check_read(DUE_COUNT, 2, "DUE_COUNT after two words in one cycle");
    dut.u_logs.dce_count_reg = '1 - CNT_W'(1);
    model.count[5] = model.count_max() - 1;
    pulse_event(13);
    check_read(DCE_COUNT, 32'(model.count_max()), "DCE_COUNT after two words one below the top");
    report.end_test();
  endtask

  // Flip one stored bit of a configuration register, as an upset would
  task automatic corrupt(int i, int bit_index);
    case (i)
      0: begin
        dut.scrub_en_reg = ~dut.scrub_en_reg;
        model.cfg[0][0] ^= 1'b1;
      end
      1: begin
        dut.scrub_interval_reg = dut.scrub_interval_reg ^ 16'(1 << (bit_index % 16));
        model.cfg[1] ^= 32'(1 << (bit_index % 16));
      end
      2: begin
        dut.irq_enable_reg = dut.irq_enable_reg ^ 7'(1 << (bit_index % 7));
        model.cfg[2] ^= 32'(1 << (bit_index % 7));
      end
      3: begin
        dut.inj_array_set_reg = dut.inj_array_set_reg ^ SetW'(1 << (bit_index % SetW));
        model.cfg[3] ^= 32'(1 << (bit_index % SetW));
      end
      4: begin
        dut.inj_array_way_reg = dut.inj_array_way_reg ^ 4'(1 << (bit_index % 4));
        model.cfg[4] ^= 32'(1 << (4 + bit_index % 4));
      end
      5: begin
        dut.inj_cmp_fence_reg = ~dut.inj_cmp_fence_reg;
        model.cfg[5] ^= 32'h10;
      end
      6: begin
        dut.inj_pipe_count_reg = dut.inj_pipe_count_reg ^ 16'(1 << (bit_index % 16));
        model.cfg[6] ^= 32'(1 << (16 + bit_index % 16));
      end
      default: begin
        case (bit_index % 4)
          0: begin
            dut.inj_data_double_reg = ~dut.inj_data_double_reg;
            model.cfg[7] ^= 32'h1;
          end
          1: begin
            dut.inj_data_bit0_reg = dut.inj_data_bit0_reg ^ 9'(1 << (bit_index % 9));
            model.cfg[7] ^= 32'(1 << (1 + bit_index % 9));
          end
          2: begin
            dut.inj_data_bit1_reg = dut.inj_data_bit1_reg ^ 9'(1 << (bit_index % 9));
            model.cfg[7] ^= 32'(1 << (10 + bit_index % 9));
          end
          default: begin
            dut.inj_data_beat_reg = ~dut.inj_data_beat_reg;
            model.cfg[7] ^= 32'h10_0000;
          end
        endcase
      end
    endcase
    model.cfg_bad[i] = 1;
  endtask

  task automatic test_parity();
    bit [31:0] data;
    report.begin_test("config_parity");
    for (int i = 0; i < CFG_REGS; i++) begin
      apb.write(CFG_OFFSET[i], $urandom);
      apb.write(IRQ_STATUS, IRQ_ALL);
      next_cycle();
      corrupt(i, $urandom % 32);
      #1;
      if (vif.cfg_parity_err !== 1'b1) report.error($sformatf("no parity error for register %0d", i));
      next_cycle(3);
      if (vif.cfg_parity_err !== 1'b1) report.error("parity error did not persist");
      apb.read(CFG_OFFSET[i], data);
      // rewriting the register stores fresh parity
      apb.write(CFG_OFFSET[i], $urandom, 4'($urandom));
      if (vif.cfg_parity_err !== 1'b0) report.error("parity error after a rewrite");
    end
    // the arm pulse register
    dut.inj_arm_reg = 4'b0010;
    model.arm_flip = 4'b0010;
    #1;
    if (vif.cfg_parity_err !== 1'b1) report.error("no parity error for the arm pulse");
    next_cycle();
    model.arm_flip = 0;
    next_cycle();
    if (vif.cfg_parity_err !== 1'b0) report.error("arm parity error persists");
    apb.write(IRQ_STATUS, IRQ_ALL);
    report.end_test();
  endtask

  task automatic test_injection();
    bit [31:0] data;
    report.begin_test("injection_arm_and_fired");
    for (int n = 0; n < 30; n++) begin
      apb.write(INJ_ARRAY_SET, $urandom);
      apb.write(INJ_ARRAY, $urandom);
      apb.write(INJ_CMP, $urandom);
      apb.write(INJ_PIPE, $urandom);
      apb.write(INJ_DATA, $urandom);
      for (int k = 0; k < 4; k++) begin
        int pulses = 0;
        fork
          apb.write(INJ_ARM, 32'(1 << k));
          repeat (4) begin
            @(negedge clk);
            pulses += {vif.inj_array_arm, vif.inj_cmp_arm, vif.inj_pipe_arm, vif.inj_data_arm} != 0;
          end
        join
        if (pulses != 1) report.error($sformatf("arm %0d gave %0d pulse cycles", k, pulses));
        vif.inj_fired = 4'(1 << k);
        vif.cmp_test_seen = (k == 1);
        next_cycle();
        idle_events();
        apb.read(STATUS, data);
        if (data[k == 3 ? 12 : 8+k] !== 1'b1) report.error("fired flag");
      end
      apb.read(INJ_ARM, data);
      apb.write(INJ_ARM, 32'hF, 4'b0000);
      apb.write(INJ_ARM, 32'hF);
      apb.read(STATUS, data);
      if (data[12:8] !== 0) report.error("fired flags not cleared by arming");
    end
    report.end_test();
  endtask

  task automatic test_fault_cause();
    report.begin_test("fault_cause_first_and_seen");
    for (int n = 0; n < 8; n++) begin
      bit [5:0] first = 6'($urandom);
      if (first == 0) first = 6'b01_0000;
      do_reset();
      check_read(FAULT_CAUSE, 0, "FAULT_CAUSE after reset");
      vif.fault_cause = first;
      vif.status_fault = 1;
      vif.status_fence = 1;
      next_cycle();
      vif.fault_cause = 6'($urandom);
      next_cycle(2);
      vif.fault_cause = 6'($urandom);
      read_all();
      vif.fault_cause = 0;
      read_all();
    end
    vif.status_fault = 0;
    vif.status_fence = 0;
    do_reset();
    report.end_test();
  endtask

  task automatic test_quarantine();
    bit [31:0] data;
    report.begin_test("quarantine_table");
    for (int n = 0; n < 40; n++) begin
      vif.quar_valid = 4'($urandom);
      vif.quar_rebuild = 4'($urandom);
      vif.quar_set = {(`CHX_QUAR_DEPTH * SetW) {1'b0}};
      for (int k = 0; k < QUAR_ENTRIES; k++) vif.quar_set[k*SetW+:SetW] = SetW'($urandom);
      for (int k = 0; k < QUAR_ENTRIES; k++) apb.read(12'(QUAR_ENTRY0 + 4 * k), data);
      apb.read(STATUS, data);
    end
    vif.quar_valid = 0;
    report.end_test();
  endtask

  task automatic test_random();
    bit [31:0] data;
    report.begin_test("random_events_and_accesses");
    apb.write(IRQ_ENABLE, IRQ_ALL);
    fork
      begin
        for (int n = 0; n < 3000; n++) begin
          random_events(5 + n % 30);
          next_cycle();
        end
        idle_events();
      end
      begin
        // one reset in mid-traffic, with the shell's ready following one cycle late
        next_cycle(1500);
        vif.rst_n = 0;
        next_cycle();
        vif.status_ready = 0;
        next_cycle(4);
        vif.rst_n = 1;
        next_cycle(25);
        vif.status_ready = 1;
      end
      begin
        for (int n = 0; n < 900; n++) begin
          bit [11:0] addr;
          case ($urandom % 5)
            0: addr = CFG_OFFSET[$urandom%CFG_REGS];
            1: addr = LOG_OFFSET[$urandom%LOGS];
            2: addr = COUNT_OFFSET[$urandom%COUNTS];
            3: addr = IRQ_STATUS;
            default: addr = 12'($urandom % 12'h120);
          endcase
          if (addr == INJ_ARM && ($urandom % 2 == 1)) addr = IRQ_STATUS;
          apb.transfer(1'($urandom % 2), addr, $urandom, 4'($urandom), data);
        end
      end
    join
    read_all();
    report.end_test();
  endtask

  initial begin
    report = new;
    apb = new(vif);
    vif.psel = 0;
    vif.penable = 0;
    vif.pwrite = 0;
    vif.paddr = 0;
    vif.pwdata = 0;
    vif.pstrb = 0;
    vif.quar_valid = 0;
    vif.quar_rebuild = 0;
    vif.quar_set = 0;
    idle_events();
    random_fields();
    vif.rst_n = 0;
    vif.status_ready = 0;
    vif.status_fence = 0;
    vif.status_fault = 0;
    vif.fault_cause = 0;
    next_cycle(2);
    model = new(SetW, CNT_W);
    report.begin_test("setup");
    do_reset();

    test_reset_values();
    test_pready_reset();
    test_write_read_pstrb();
    test_unmapped();
    test_irq_sources();
    test_logs();
    test_counters();
    test_parity();
    test_injection();
    test_fault_cause();
    test_quarantine();
    test_random();

    $display("%0d passed, %0d failed", report.passed, report.failed);
    $finish;
  end

  initial begin
    #20_000_000;
    $display("timeout");
    $display("%0d passed, %0d failed", report.passed, report.failed + 1);
    $finish;
  end

endmodule
