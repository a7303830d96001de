# Snoop dispatcher and AXI manager: lint and unit test

SNPAXI_BUILD := $(BUILD)/snpaxi
SNPAXI_SVA   := dv/sva/chx_snoop_sva.sv dv/sva/chx_axi_mgr_sva.sv dv/sva/chx_axi_rdq_sva.sv \
               dv/sva/chx_axi_wbq_sva.sv
SNPAXI_SEED  ?= 1

.PHONY: lint-snpaxi test-snpaxi

LINT_TARGETS += lint-snpaxi
TEST_TARGETS += test-snpaxi

lint-snpaxi:
	$(VERILATOR) --lint-only $(VL_WARN) $(RTL_INC) -f rtl/core/snpaxi.f --top-module chx_snoop
	$(VERILATOR) --lint-only $(VL_WARN) $(RTL_INC) -f rtl/core/snpaxi.f --top-module chx_axi_mgr
	$(SLANG) $(RTL_INC) -f rtl/core/snpaxi.f --top chx_snoop --top chx_axi_mgr

$(SNPAXI_BUILD)/tb_snpaxi: rtl/chx_defines.vh $(shell cat rtl/core/snpaxi.f) $(SNPAXI_SVA) \
                           dv/unit/snpaxi/tb_snpaxi.sv
	@mkdir -p $(SNPAXI_BUILD)
	$(VERILATOR) $(VL_SIM) $(RTL_INC) --top-module tb_snpaxi -Mdir $(SNPAXI_BUILD)/obj \
	  -o ../tb_snpaxi -f rtl/core/snpaxi.f $(SNPAXI_SVA) dv/unit/snpaxi/tb_snpaxi.sv

# The closing line is required as well as the exit status, so a crash that skips it fails too.
test-snpaxi: $(SNPAXI_BUILD)/tb_snpaxi
	set -o pipefail; $(SNPAXI_BUILD)/tb_snpaxi +verilator+rand+reset+2 +seed=$(SNPAXI_SEED) \
	  | tee $(SNPAXI_BUILD)/test.log
	@grep -Eq '^[0-9]+ passed, 0 failed$$' $(SNPAXI_BUILD)/test.log
