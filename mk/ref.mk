# Reference scoreboard self-test, runs without the RTL

REF_BUILD    := $(BUILD)/ref
REF_SOURCES  := dv/tb/chx_slice_if.sv dv/tb/chx_obs_if.sv dv/tb/chx_sb_if.sv dv/ref/chx_scoreboard.sv
REF_SELFTEST := dv/ref/selftest/chx_ref_selftest.sv

.PHONY: test-ref

TEST_TARGETS += test-ref

test-ref:
	@mkdir -p $(REF_BUILD)
	$(VERILATOR) $(VL_SIM) $(RTL_INC) -Idv/ref --top-module chx_ref_selftest \
	  --Mdir $(REF_BUILD)/selftest -o Vchx_ref_selftest $(REF_SOURCES) $(REF_SELFTEST)
	$(REF_BUILD)/selftest/Vchx_ref_selftest +verilator+rand+reset+2
