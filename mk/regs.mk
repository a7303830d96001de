# Register block: lint and unit test at a reduced and the full counter width

REGS_BUILD := $(BUILD)/regs
REGS_RTL   := rtl/shell/chx_regs_logs.v rtl/shell/chx_regs_read.v rtl/shell/chx_regs.v
REGS_SVA   := dv/sva/chx_regs_sva.sv
REGS_TB    := dv/unit/regs/tb_regs.sv
REGS_SEED  ?= 1
REGS_WIDTHS := 4 32
INJ_RTL    := rtl/shell/chx_fault_inject.v
INJ_TB     := dv/unit/regs/tb_data_inject.sv

.PHONY: lint-regs test-regs

LINT_TARGETS += lint-regs
TEST_TARGETS += test-regs

lint-regs:
	$(VERILATOR) --lint-only $(VL_WARN) $(RTL_INC) $(REGS_RTL) --top-module chx_regs
	$(VERILATOR) --lint-only $(VL_WARN) $(RTL_INC) $(REGS_RTL) --top-module chx_regs -GCNT_W=4 -GSET_W=6
	$(SLANG) $(RTL_INC) $(REGS_RTL) --top chx_regs
	$(SLANG) $(RTL_INC) $(REGS_RTL) $(REGS_SVA) --top chx_regs

$(REGS_BUILD)/cnt%/tb_regs: rtl/chx_defines.vh rtl/chx_regs_map.vh $(REGS_RTL) $(REGS_SVA) $(REGS_TB)
	@mkdir -p $(@D)
	$(VERILATOR) $(VL_SIM) $(RTL_INC) --top-module tb_regs -GCNT_W=$* -Mdir $(@D)/obj \
	  -o ../tb_regs $(REGS_RTL) $(REGS_SVA) $(REGS_TB) \
	  > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

$(REGS_BUILD)/inject/tb_data_inject: rtl/chx_defines.vh $(INJ_RTL) $(INJ_TB)
	@mkdir -p $(@D)
	$(VERILATOR) $(VL_SIM) $(RTL_INC) --top-module tb_data_inject -Mdir $(@D)/obj \
	  -o ../tb_data_inject $(INJ_RTL) $(INJ_TB) \
	  > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

# The closing line is required as well as the exit status, so a crash that skips it fails too.
test-regs: $(foreach w,$(REGS_WIDTHS),$(REGS_BUILD)/cnt$(w)/tb_regs) $(REGS_BUILD)/inject/tb_data_inject
	set -o pipefail; for w in $(REGS_WIDTHS); do \
	  $(REGS_BUILD)/cnt$$w/tb_regs +verilator+rand+reset+2 +verilator+seed+$(REGS_SEED) \
	    | tee $(REGS_BUILD)/cnt$$w/test.log || exit 1; \
	  grep -Eq '^[0-9]+ passed, 0 failed$$' $(REGS_BUILD)/cnt$$w/test.log || exit 1; \
	done
	set -o pipefail; $(REGS_BUILD)/inject/tb_data_inject +verilator+rand+reset+2 \
	  +verilator+seed+$(REGS_SEED) | tee $(REGS_BUILD)/inject/test.log
	grep -Eq '^[0-9]+ passed, 0 failed$$' $(REGS_BUILD)/inject/test.log
