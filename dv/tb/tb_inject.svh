// Divergence injection: invert one bit of a shadow-core input for one cycle

  logic inject_bit_value;

`ifdef CHX_SHADOW_INPUT
  task automatic inject_shadow(input int slice);
    @(negedge clk);
    if (slice != 0) chx_log::error("divergence injection is wired for slice 0 only");
    inject_bit_value = u_dut.g_slice[0].u_slice.u_core_shadow.`CHX_SHADOW_INPUT;
    force u_dut.g_slice[0].u_slice.u_core_shadow.`CHX_SHADOW_INPUT = ~inject_bit_value;
    @(negedge clk);
    release u_dut.g_slice[0].u_slice.u_core_shadow.`CHX_SHADOW_INPUT;
  endtask
`else
  // The specification names no shadow-core input, so the injection cannot run and the test fails.
  task automatic inject_shadow(input int slice);
    chx_log::error("no shadow-core input is named for divergence injection (define CHX_SHADOW_INPUT)");
  endtask
`endif

// Test hooks: a register deposit lasts until the logic next assigns the register, and a port
// buffer force is held for one cycle and then released

`define CHX_HOOK_XOR(sig) `"sig`": u_dut.g_slice[k].u_slice.u_regs.sig = u_dut.g_slice[k].u_slice.u_regs.sig ^ chx_hook::value;
`define CHX_HOOK_SET(sig) `"sig`": u_dut.g_slice[k].u_slice.u_regs.u_logs.sig = chx_hook::value;
`define CHX_HOOK_FORCE(name, sig, expr) \
        name: begin \
          hook_hold = 32'(u_dut.g_slice[k].u_slice.u_lockstep.sig); \
          force u_dut.g_slice[k].u_slice.u_lockstep.sig = expr; \
          @(posedge clk); \
          chx_hook::applied = chx_log::cycle; \
          @(negedge clk); \
          release u_dut.g_slice[k].u_slice.u_lockstep.sig; \
        end

  for (genvar k = 0; k < 4; k++) begin : g_hook
    logic [31:0] hook_hold;

    `include "tb_data_hooks.svh"

    initial forever begin
      @(negedge clk);
      if (chx_hook::slice == k && chx_hook::name.substr(0, 4) == "data_") begin
        chx_hook::slice = -1;
        data_hook();
      end else if (chx_hook::slice == k) begin
        chx_hook::slice = -1;
        case (chx_hook::name)
          `CHX_HOOK_FORCE("ar_parity", u_ar_buf.parity_reg, ~hook_hold)
          `CHX_HOOK_FORCE("aw_parity", u_aw_buf.parity_reg, ~hook_hold)
          `CHX_HOOK_FORCE("w_parity", u_w_buf.parity_reg, ~hook_hold)
          `CHX_HOOK_FORCE("ar_pointer", u_ar_buf.wr_ptr_copy_reg, ~u_dut.g_slice[k].u_slice.u_lockstep.u_ar_buf.wr_ptr_reg)
          `CHX_HOOK_FORCE("aw_pointer", u_aw_buf.wr_ptr_copy_reg, ~u_dut.g_slice[k].u_slice.u_lockstep.u_aw_buf.wr_ptr_reg)
          `CHX_HOOK_FORCE("w_pointer", u_w_buf.wr_ptr_copy_reg, ~u_dut.g_slice[k].u_slice.u_lockstep.u_w_buf.wr_ptr_reg)
          default: begin
            case (chx_hook::name)
              `CHX_HOOK_XOR(scrub_en_reg)
              `CHX_HOOK_XOR(scrub_interval_reg)
              `CHX_HOOK_XOR(irq_enable_reg)
              `CHX_HOOK_XOR(inj_array_set_reg)
              `CHX_HOOK_XOR(inj_array_target_reg)
              `CHX_HOOK_XOR(inj_array_double_reg)
              `CHX_HOOK_XOR(inj_array_way_reg)
              `CHX_HOOK_XOR(inj_array_bit0_reg)
              `CHX_HOOK_XOR(inj_array_bit1_reg)
              `CHX_HOOK_XOR(inj_cmp_group_reg)
              `CHX_HOOK_XOR(inj_cmp_fence_reg)
              `CHX_HOOK_XOR(inj_pipe_bit_reg)
              `CHX_HOOK_XOR(inj_pipe_trigger_reg)
              `CHX_HOOK_XOR(inj_pipe_shadow_reg)
              `CHX_HOOK_XOR(inj_pipe_count_reg)
              `CHX_HOOK_XOR(scrub_en_par_reg)
              `CHX_HOOK_XOR(scrub_interval_par_reg)
              `CHX_HOOK_XOR(irq_enable_par_reg)
              `CHX_HOOK_XOR(inj_array_set_par_reg)
              `CHX_HOOK_XOR(inj_array_par_reg)
              `CHX_HOOK_XOR(inj_cmp_par_reg)
              `CHX_HOOK_XOR(inj_pipe_par_reg)
              `CHX_HOOK_XOR(inj_arm_reg)
              `CHX_HOOK_XOR(inj_arm_par_reg)
`ifndef CHX_NO_LINE_DATA
              `CHX_HOOK_XOR(inj_data_double_reg)
              `CHX_HOOK_XOR(inj_data_bit0_reg)
              `CHX_HOOK_XOR(inj_data_bit1_reg)
              `CHX_HOOK_XOR(inj_data_beat_reg)
              `CHX_HOOK_XOR(inj_data_par_reg)
              `CHX_HOOK_SET(dce_count_reg)
              `CHX_HOOK_SET(due_count_reg)
`endif
              `CHX_HOOK_SET(ce_count_reg)
              `CHX_HOOK_SET(ue_count_reg)
              `CHX_HOOK_SET(axi_count_reg)
              `CHX_HOOK_SET(proto_count_reg)
              `CHX_HOOK_SET(retry_count_reg)
              default: chx_log::error($sformatf("no test hook named %s", chx_hook::name));
            endcase
            @(posedge clk);
            chx_hook::applied = chx_log::cycle;
          end
        endcase
      end
    end
  end

`undef CHX_HOOK_XOR
`undef CHX_HOOK_SET
`undef CHX_HOOK_FORCE
