# Transaction tracker: lint and unit testbench

TRACKER_BUILD := $(BUILD)/tracker
TRACKER_RTL   := $(shell cat rtl/core/tracker.f)
TRACKER_TB    := dv/unit/tracker/tb_tracker.sv
TRACKER_DEPS  := $(TRACKER_RTL) rtl/chx_defines.vh dv/sva/chx_tracker_sva.sv \
                 $(wildcard dv/unit/tracker/*.sv dv/unit/tracker/*.svh)
TRACKER_SEEDS ?= 1 2 3

# Full size builds slowly (about 190 MB of C++) and adds nothing the top-level tests, which run
# the full-size tracker, do not already exercise, so the default run uses the small pool.
TRACKER_CFG_full   := -GNUM_TRK=64 -GTRK_W=6
TRACKER_CFG_medium := -GNUM_TRK=16 -GTRK_W=4
TRACKER_CFG_small  := -GNUM_TRK=8 -GTRK_W=3

LINT_TARGETS += lint-tracker
TEST_TARGETS += test-tracker

.PHONY: lint-tracker test-tracker

lint-tracker:
	$(VERILATOR) --lint-only $(VL_WARN) $(RTL_INC) -f rtl/core/tracker.f --top-module chx_tracker
	$(VERILATOR) --lint-only $(VL_WARN) $(RTL_INC) -f rtl/core/tracker.f \
	  dv/sva/chx_tracker_sva.sv --top-module chx_tracker
	$(SLANG) $(RTL_INC) -f rtl/core/tracker.f --top chx_tracker

$(TRACKER_BUILD)/%/Vtb_tracker: $(TRACKER_DEPS)
	@mkdir -p $(TRACKER_BUILD)/$*
	$(VERILATOR) $(VL_SIM) $(RTL_INC) -Idv/unit/tracker $(TRACKER_CFG_$*) \
	  --Mdir $(TRACKER_BUILD)/$* -o Vtb_tracker --top-module tb_tracker \
	  -f rtl/core/tracker.f dv/sva/chx_tracker_sva.sv $(TRACKER_TB)

TRACKER_CFGS ?= small

test-tracker: $(foreach cfg,$(TRACKER_CFGS),$(TRACKER_BUILD)/$(cfg)/Vtb_tracker)
	@set -e; for cfg in $(TRACKER_CFGS); do for seed in $(TRACKER_SEEDS); do \
	  echo "tracker $$cfg seed $$seed"; \
	  $(TRACKER_BUILD)/$$cfg/Vtb_tracker +verilator+rand+reset+2 +verilator+seed+$$seed \
	    +seed=$$seed; \
	done; done
