# SymbiYosys proofs at reduced sizes, and their concurrent twins run in Verilator

FORMAL_BUILD := $(BUILD)/formal
SBY          ?= sby

# Each proof is named <dir>:<task> or <dir> for a .sby file without tasks.
FORMAL_PROOFS      := ecc port_buf:aw port_buf:w
FORMAL_LONG_PROOFS := port_buf:ar
FORMAL_SIMS        := ecc port_buf

FORMAL_TARGETS      := $(addprefix formal-,$(subst :,-,$(subst _,-,$(FORMAL_PROOFS))))
FORMAL_LONG_TARGETS := $(addprefix formal-,$(subst :,-,$(subst _,-,$(FORMAL_LONG_PROOFS))))
FORMAL_SIM_TARGETS  := $(addprefix formal-sva-,$(subst _,-,$(FORMAL_SIMS)))

.PHONY: formal formal-long $(FORMAL_TARGETS) $(FORMAL_LONG_TARGETS) $(FORMAL_SIM_TARGETS)

formal: $(FORMAL_TARGETS) $(FORMAL_SIM_TARGETS)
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
FORMAL_SIM_CYCLES_LINE = ^fv_$(1): [0-9]+ cycles$$$$
FORMAL_SRC_ecc      := rtl/core/chx_ecc_enc.v rtl/core/chx_ecc_dec.v
FORMAL_SRC_port_buf := rtl/shell/chx_port_buf.v

define formal_sim_rule
$(FORMAL_BUILD)/sim/$(1)/tb_fv_$(1): $(FORMAL_SRC_$(1)) $(wildcard dv/formal/$(1)/*.sv) rtl/chx_defines.vh
	@mkdir -p $$(@D)
	$(VERILATOR) $(VL_SIM) $(RTL_INC) --top-module tb_fv_$(1) -Mdir $$(@D) -o tb_fv_$(1) \
	  $(FORMAL_SRC_$(1)) dv/formal/$(1)/fv_$(1).sv dv/formal/$(1)/fv_$(1)_sva.sv \
	  dv/formal/$(1)/tb_fv_$(1).sv > $$(@D)/build.log 2>&1 || { tail -40 $$(@D)/build.log; exit 1; }

formal-sva-$(subst _,-,$(1)): $(FORMAL_BUILD)/sim/$(1)/tb_fv_$(1)
	set -o pipefail; $(FORMAL_BUILD)/sim/$(1)/tb_fv_$(1) +verilator+rand+reset+2 +verilator+seed+1 \
	  | tee $(FORMAL_BUILD)/sim/$(1)/run.log
	@grep -Eq '$(call FORMAL_SIM_CYCLES_LINE,$(1))' $(FORMAL_BUILD)/sim/$(1)/run.log
endef

$(foreach sim,$(FORMAL_SIMS),$(eval $(call formal_sim_rule,$(sim))))
