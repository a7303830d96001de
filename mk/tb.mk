# Top-level testbench: one Verilator build, then every test in dv/tests/tests.txt

TB_BUILD   := $(BUILD)/tb
TB_SOURCES := dv/tb/chx_slice_if.sv dv/tb/chx_obs_if.sv dv/tb/chx_sb_if.sv -f dv/ref/chx_ref.f \
              dv/tb/chx_tb_pkg.sv $(sort $(wildcard dv/sva/*.sv)) dv/tb/tb_top.sv
TB_DEPS    := $(wildcard dv/tb/*.sv dv/tb/*.svh dv/ref/*.sv dv/ref/*.svh dv/sva/*.sv rtl/*.vh rtl/*/*.v) \
              rtl/chx_hn_sim.f dv/ref/chx_ref.f mk/tb.mk

.PHONY: test-top

TEST_TARGETS += test-top

$(TB_BUILD)/obj/tb_top: $(TB_DEPS)
	@mkdir -p $(TB_BUILD)
	$(VERILATOR) $(VL_SIM) $(RTL_INC) -Wno-ASSIGNIN +define+CHX_SHADOW_INPUT=s_req_valid --top-module tb_top --Mdir $(TB_BUILD)/obj -o tb_top \
	  -f rtl/chx_hn_sim.f $(TB_SOURCES)

test-top: $(TB_BUILD)/obj/tb_top
	dv/tests/run_top.sh $(TB_BUILD)/obj/tb_top dv/tests/tests.txt $(TB_BUILD)/logs
