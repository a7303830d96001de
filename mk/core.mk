# Whole slice core: lint at full and at reduced sizes

CORE_REDUCED := -GNUM_TRK=16 -GTRK_W=4 -GNUM_SETS=64 -GSET_W=6

.PHONY: lint-core

LINT_TARGETS += lint-core

lint-core:
	$(VERILATOR) --lint-only $(VL_WARN) $(RTL_INC) -f rtl/chx_core.f --top-module chx_slice_core
	$(VERILATOR) --lint-only $(VL_WARN) $(RTL_INC) -f rtl/chx_core.f --top-module chx_slice_core \
	  $(CORE_REDUCED)
	$(SLANG) -q $(RTL_INC) -f rtl/chx_core.f --top chx_slice_core

# One core at full size: reset sweep, core_ready and the first credits, then I/O reads and writes
# with their line-data commands
CORE_BUILD := $(BUILD)/core
CORE_SVA   := $(addprefix dv/sva/,chx_axi_mgr_sva.sv chx_axi_rdq_sva.sv chx_axi_wbq_sva.sv \
                chx_ingress_sva.sv chx_ingress_grant_sva.sv chx_sf_pipe_sva.sv chx_snoop_sva.sv \
                chx_tracker_sva.sv)
CORE_DEPS  := rtl/chx_core.f rtl/core/front.f rtl/core/tracker.f rtl/core/snpaxi.f \
              $(wildcard rtl/core/*.v) rtl/chx_defines.vh $(CORE_SVA) dv/unit/core/tb_slice_core.sv

.PHONY: test-core-start

TEST_TARGETS += test-core-start

$(CORE_BUILD)/start/tb_slice_core: $(CORE_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VL_SIM) $(RTL_INC) --top-module tb_slice_core -Mdir $(@D)/obj -o ../tb_slice_core \
	  -f rtl/chx_core.f $(CORE_SVA) dv/unit/core/tb_slice_core.sv \
	  > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

# The closing line is required as well as the exit status, so a crash that skips it fails too.
test-core-start: $(CORE_BUILD)/start/tb_slice_core
	set -o pipefail; $(CORE_BUILD)/start/tb_slice_core +verilator+rand+reset+2 +verilator+seed+1 \
	  | tee $(CORE_BUILD)/start/test.log
	grep -Eq '^[0-9]+ passed, 0 failed$$' $(CORE_BUILD)/start/test.log
