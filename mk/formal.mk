# SymbiYosys proofs at reduced sizes, and their concurrent twins run in Verilator

FORMAL_BUILD := $(BUILD)/formal
SBY          ?= sby

# Each proof is named <dir>:<task> or <dir> for a .sby file without tasks.
FORMAL_PROOFS      := ecc port_buf:aw port_buf:w port_buf:ar fence dir_row tracker:prove tracker:prove8 \
                      copies:twins copies:align line_map:prove dbuf:prove
FORMAL_LONG_PROOFS := tracker:pdr copies:bmc
FORMAL_SIMS        := ecc port_buf align line_map

FORMAL_TARGETS      := $(addprefix formal-,$(subst :,-,$(subst _,-,$(FORMAL_PROOFS))))
FORMAL_LONG_TARGETS := $(addprefix formal-,$(subst :,-,$(subst _,-,$(FORMAL_LONG_PROOFS))))
FORMAL_SIM_TARGETS  := $(addprefix formal-sva-,$(subst _,-,$(FORMAL_SIMS)))

.PHONY: formal formal-long $(FORMAL_TARGETS) $(FORMAL_LONG_TARGETS) $(FORMAL_SIM_TARGETS) \
        formal-sva-dir-row formal-sva-tracker formal-sva-fence

formal: $(FORMAL_TARGETS) $(FORMAL_SIM_TARGETS) formal-sva-dir-row formal-sva-fence formal-sva-tracker

formal-long: $(FORMAL_LONG_TARGETS)

# sby writes PASS, FAIL, UNKNOWN, TIMEOUT or ERROR to the status file of its work folder. Only
# PASS passes, so an undecided proof or a time-out fails like a counterexample. The outer timeout
# is a backstop behind the timeout option of each .sby file.
FORMAL_HARD_LIMIT ?= 7200

define formal_rule
formal-$(subst :,-,$(subst _,-,$(1))):
	@command -v $(SBY) >/dev/null || { echo "sby not found"; exit 1; }
	@mkdir -p $(FORMAL_BUILD)
	@rm -rf $(FORMAL_BUILD)/$(subst :,_,$(1))
	@echo "sby $(1)"
	@timeout $(FORMAL_HARD_LIMIT) $(SBY) -f -d $(FORMAL_BUILD)/$(subst :,_,$(1)) \
	  dv/formal/$(firstword $(subst :, ,$(1)))/$(firstword $(subst :, ,$(1))).sby \
	  $(word 2,$(subst :, ,$(1))) > $(FORMAL_BUILD)/$(subst :,_,$(1)).log 2>&1; \
	  grep -E 'summary: (engine|Elapsed clock|successful|.*failed)|DONE' $(FORMAL_BUILD)/$(subst :,_,$(1)).log; \
	  status=$$$$(cut -d' ' -f1 $(FORMAL_BUILD)/$(subst :,_,$(1))/status 2>/dev/null); \
	  echo "$(1): $$$${status:-no status}"; test "$$$$status" = PASS
endef

$(foreach proof,$(FORMAL_PROOFS) $(FORMAL_LONG_PROOFS),$(eval $(call formal_rule,$(proof))))

# Twins: each harness with its bound concurrent checker and a random-stimulus testbench. A run
# passes only with its closing line, so an assertion stop or a crash fails it.
# A bind or harness port that names a signal the design no longer has would otherwise become a
# silent implicit net, so those warnings stop the twin builds.
FORMAL_VL_STRICT := -Werror-IMPLICIT -Werror-PINNOTFOUND

FORMAL_SIM_CYCLES_LINE = ^fv_$(1): [0-9]+ cycles$$$$
FORMAL_SRC_ecc      := rtl/core/chx_ecc_enc.v rtl/core/chx_ecc_dec.v rtl/shell/chx_ecc72_enc.v \
                       rtl/shell/chx_ecc72_fold.v rtl/shell/chx_ecc72_dec.v
FORMAL_SRC_port_buf := rtl/shell/chx_port_buf.v
FORMAL_SRC_align    := rtl/shell/chx_lockstep_tap.v rtl/shell/chx_lockstep_cmp.v
FORMAL_SRC_line_map := rtl/core/chx_line_map.v
FORMAL_DIR_align    := copies

# A twin lives in dv/formal/<name> unless FORMAL_DIR_<name> names another folder.
formal_dir = dv/formal/$(or $(FORMAL_DIR_$(1)),$(1))

define formal_sim_rule
$(FORMAL_BUILD)/sim/$(1)/tb_fv_$(1): $(FORMAL_SRC_$(1)) $(wildcard $(call formal_dir,$(1))/*.sv) $(wildcard rtl/*.vh)
	@mkdir -p $$(@D)
	$(VERILATOR) $(VL_SIM) $(FORMAL_VL_STRICT) $(RTL_INC) --top-module tb_fv_$(1) -Mdir $$(@D) -o tb_fv_$(1) \
	  $(FORMAL_SRC_$(1)) $(call formal_dir,$(1))/fv_$(1).sv $(call formal_dir,$(1))/fv_$(1)_sva.sv \
	  $(call formal_dir,$(1))/tb_fv_$(1).sv > $$(@D)/build.log 2>&1 || { tail -40 $$(@D)/build.log; exit 1; }

formal-sva-$(subst _,-,$(1)): $(FORMAL_BUILD)/sim/$(1)/tb_fv_$(1)
	set -o pipefail; $(FORMAL_BUILD)/sim/$(1)/tb_fv_$(1) +verilator+rand+reset+2 +verilator+seed+1 \
	  | tee $(FORMAL_BUILD)/sim/$(1)/run.log
	@grep -Eq '$(call FORMAL_SIM_CYCLES_LINE,$(1))' $(FORMAL_BUILD)/sim/$(1)/run.log
endef

$(foreach sim,$(FORMAL_SIMS),$(eval $(call formal_sim_rule,$(sim))))

# The other twins are checkers bound into the unit testbenches, built here with the testbench's
# own sources. Each run must end on the testbench's count line with no failure. This file is read
# before the units' own, so the prerequisites below are spelled out rather than taken from them.
FORMAL_SVA_SEED ?= 1
FORMAL_UNIT_SVA := $(wildcard dv/sva/*.sv) rtl/chx_defines.vh

$(FORMAL_BUILD)/sim/dir_row/tb_sf_pipe: $(shell cat rtl/core/front.f) $(FORMAL_UNIT_SVA) \
    $(wildcard dv/unit/sf_pipe/*.sv dv/unit/sf_pipe/*.svh dv/formal/dir_row/*.sv)
	@mkdir -p $(@D)
	$(VERILATOR) $(VL_SIM) $(FORMAL_VL_STRICT) $(RTL_INC) -Idv/unit/sf_pipe --top-module tb_sf_pipe $(FRONT_REDUCED) \
	  -Mdir $(@D) -o tb_sf_pipe -f rtl/core/front.f dv/sva/chx_ingress_sva.sv \
	  dv/sva/chx_ingress_grant_sva.sv dv/sva/chx_sf_pipe_sva.sv \
	  dv/formal/dir_row/fv_dir_row_check.sv dv/formal/dir_row/fv_dir_row_bind.sv \
	  dv/unit/sf_pipe/tb_sf_pipe.sv > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

formal-sva-dir-row: $(FORMAL_BUILD)/sim/dir_row/tb_sf_pipe
	set -o pipefail; $< +verilator+rand+reset+2 +verilator+seed+$(FORMAL_SVA_SEED) +seed=$(FORMAL_SVA_SEED) \
	  | tee $(FORMAL_BUILD)/sim/dir_row/run.log
	@grep -Eq '^[0-9]+ passed, 0 failed$$' $(FORMAL_BUILD)/sim/dir_row/run.log

$(FORMAL_BUILD)/sim/tracker/Vtb_tracker: $(shell cat rtl/core/tracker.f) $(FORMAL_UNIT_SVA) \
    $(wildcard dv/unit/tracker/*.sv dv/unit/tracker/*.svh dv/formal/tracker/*.sv)
	@mkdir -p $(@D)
	$(VERILATOR) $(VL_SIM) $(FORMAL_VL_STRICT) $(RTL_INC) -Idv/unit/tracker $(TRACKER_CFG_small) --Mdir $(@D) -o Vtb_tracker \
	  --top-module tb_tracker -f rtl/core/tracker.f dv/sva/chx_tracker_sva.sv \
	  dv/formal/tracker/fv_tracker_check.sv dv/formal/tracker/fv_tracker_bind.sv $(TRACKER_TB) \
	  > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

formal-sva-tracker: $(FORMAL_BUILD)/sim/tracker/Vtb_tracker
	set -o pipefail; $< +verilator+rand+reset+2 +verilator+seed+$(FORMAL_SVA_SEED) +seed=$(FORMAL_SVA_SEED) \
	  | tee $(FORMAL_BUILD)/sim/tracker/run.log
	@grep -Eq '^[0-9]+ passed, 0 failed$$' $(FORMAL_BUILD)/sim/tracker/run.log

$(FORMAL_BUILD)/sim/fence/tb_lockstep: $(BUILD)/shell/stub.f $(wildcard rtl/shell/*.v rtl/ram/*.v rtl/sim/*.v) \
    dv/unit/lockstep/stub/chx_slice_core.v $(FORMAL_UNIT_SVA) dv/unit/lockstep/tb_lockstep.sv \
    dv/formal/fv_groups.svh dv/formal/fence/fv_fence_sva.sv
	@mkdir -p $(@D)
	$(VERILATOR) $(VL_SIM) $(FORMAL_VL_STRICT) $(RTL_INC) -Idv/formal --top-module tb_lockstep -Mdir $(@D) -o tb_lockstep \
	  -f $(BUILD)/shell/stub.f $(SHELL_SVA) dv/formal/fence/fv_fence_sva.sv dv/unit/lockstep/tb_lockstep.sv \
	  > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

formal-sva-fence: $(FORMAL_BUILD)/sim/fence/tb_lockstep
	set -o pipefail; $< +verilator+rand+reset+2 +verilator+seed+$(FORMAL_SVA_SEED) +chx_random_ports \
	  | tee $(FORMAL_BUILD)/sim/fence/run.log
	@grep -Eq '^[0-9]+ passed, 0 failed$$' $(FORMAL_BUILD)/sim/fence/run.log
