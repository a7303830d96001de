# Line-data buffer: lint and unit testbench

DBUF_BUILD := $(BUILD)/dbuf
DBUF_CODEC ?= rtl/shell/chx_ecc72_enc.v rtl/shell/chx_ecc72_fold.v rtl/shell/chx_ecc72_dec.v
DBUF_RTL   := $(DBUF_CODEC) rtl/ram/chx_ram_rf_128x64.v rtl/shell/chx_data_fold_word.v \
              rtl/shell/chx_data_fold.v rtl/shell/chx_data_check.v rtl/shell/chx_data_fifo_code.v \
              rtl/shell/chx_data_merge.v \
              rtl/shell/chx_data_events.v rtl/shell/chx_data_test.v rtl/shell/chx_data_sweep.v \
              rtl/shell/chx_data_read.v rtl/shell/chx_data_cmd.v \
              rtl/shell/chx_data_rows.v rtl/shell/chx_data_buf.v
DBUF_SIM   := $(DBUF_RTL) rtl/sim/fakeregfile_128x64.v
DBUF_SVA   := dv/sva/chx_data_buf_sva.sv
DBUF_TB    := dv/unit/dbuf/tb_data_buf.sv
DBUF_DEPS  := $(DBUF_SIM) $(DBUF_SVA) rtl/chx_defines.vh $(wildcard rtl/chx_hsiao72.vh) \
              $(wildcard dv/unit/dbuf/*.sv dv/unit/dbuf/*.svh)
DBUF_SEEDS ?= 1 2 3

LINT_TARGETS += lint-dbuf
TEST_TARGETS += test-dbuf

.PHONY: lint-dbuf test-dbuf

lint-dbuf:
	$(VERILATOR) --lint-only $(VL_WARN) $(RTL_INC) $(DBUF_SIM) --top-module chx_data_buf
	$(VERILATOR) --lint-only $(VL_WARN) $(RTL_INC) $(DBUF_SIM) $(DBUF_SVA) --top-module chx_data_buf
	$(SLANG) $(RTL_INC) $(DBUF_SIM) --top chx_data_buf
	$(SLANG) $(RTL_INC) $(DBUF_SIM) $(DBUF_SVA) --top chx_data_buf

$(DBUF_BUILD)/Vtb_data_buf: $(DBUF_DEPS)
	@mkdir -p $(DBUF_BUILD)
	$(VERILATOR) $(VL_SIM) $(RTL_INC) -Idv/unit/dbuf --Mdir $(DBUF_BUILD)/obj -o ../Vtb_data_buf \
	  --top-module tb_data_buf $(DBUF_SIM) $(DBUF_SVA) $(DBUF_TB) \
	  > $(DBUF_BUILD)/build.log 2>&1 || { tail -40 $(DBUF_BUILD)/build.log; exit 1; }

# Each seed must end on the PASS line; a crash, an assertion or a watchdog stops short of it.
test-dbuf: $(DBUF_BUILD)/Vtb_data_buf
	@set -e; for seed in $(DBUF_SEEDS); do \
	  echo "data buffer seed $$seed"; \
	  $(DBUF_BUILD)/Vtb_data_buf +verilator+rand+reset+2 +verilator+seed+$$seed \
	    > $(DBUF_BUILD)/seed$$seed.log 2>&1 || \
	    { grep -E '^(PASS|FAIL) ' $(DBUF_BUILD)/seed$$seed.log; tail -30 $(DBUF_BUILD)/seed$$seed.log; exit 1; }; \
	  grep -E '^(PASS|FAIL) ' $(DBUF_BUILD)/seed$$seed.log; \
	  grep -q '^PASS tb_data_buf' $(DBUF_BUILD)/seed$$seed.log || exit 1; \
	done
	@echo "data buffer R2 collision"
	@$(DBUF_BUILD)/Vtb_data_buf +verilator+rand+reset+2 +verilator+seed+1 +dbuf_allow_r2_collision \
	  > $(DBUF_BUILD)/r2.log 2>&1 || { tail -30 $(DBUF_BUILD)/r2.log; exit 1; }
	@grep -E '^(PASS|FAIL) ' $(DBUF_BUILD)/r2.log
	@grep -q '^PASS tb_data_buf' $(DBUF_BUILD)/r2.log
