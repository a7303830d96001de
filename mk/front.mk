# Ingress, snoop-filter pipeline and tag-array codec

FRONT_BUILD   := $(BUILD)/front
FRONT_TOPS    := chx_ingress chx_sf_pipe
FRONT_SEED    ?= 1
FRONT_REDUCED := -GNUM_TRK=16 -GTRK_W=4 -GNUM_SETS=64 -GSET_W=6
FRONT_SVA     := dv/sva/chx_ingress_sva.sv dv/sva/chx_ingress_grant_sva.sv dv/sva/chx_sf_pipe_sva.sv
FRONT_SOURCES := -f rtl/core/front.f $(FRONT_SVA) dv/unit/sf_pipe/tb_sf_pipe.sv
FRONT_DEPS    := rtl/core/front.f $(shell cat rtl/core/front.f) rtl/chx_defines.vh $(FRONT_SVA) \
                 $(wildcard dv/unit/sf_pipe/*.sv dv/unit/sf_pipe/*.svh)

.PHONY: lint-front test-sf-pipe

LINT_TARGETS += lint-front
TEST_TARGETS += test-sf-pipe

lint-front:
	@for top in $(FRONT_TOPS); do \
	  echo "verilator lint $$top"; \
	  $(VERILATOR) --lint-only $(VL_WARN) $(RTL_INC) -f rtl/core/front.f --top-module $$top || exit 1; \
	done
	$(SLANG) -q $(RTL_INC) -f rtl/core/front.f $(addprefix --top ,$(FRONT_TOPS))

# full size, and the reduced size used by the formal and mutation runs
$(FRONT_BUILD)/sf_pipe/Vtb_sf_pipe: $(FRONT_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VL_SIM) $(RTL_INC) -Idv/unit/sf_pipe --top-module tb_sf_pipe \
	  -Mdir $(@D) -o Vtb_sf_pipe $(FRONT_SOURCES)

$(FRONT_BUILD)/sf_pipe_reduced/Vtb_sf_pipe: $(FRONT_DEPS)
	@mkdir -p $(@D)
	$(VERILATOR) $(VL_SIM) $(RTL_INC) -Idv/unit/sf_pipe --top-module tb_sf_pipe $(FRONT_REDUCED) \
	  -Mdir $(@D) -o Vtb_sf_pipe $(FRONT_SOURCES)

test-sf-pipe: $(FRONT_BUILD)/sf_pipe/Vtb_sf_pipe $(FRONT_BUILD)/sf_pipe_reduced/Vtb_sf_pipe
	$(FRONT_BUILD)/sf_pipe/Vtb_sf_pipe +verilator+rand+reset+2 +verilator+seed+$(FRONT_SEED) \
	  +seed=$(FRONT_SEED)
	$(FRONT_BUILD)/sf_pipe_reduced/Vtb_sf_pipe +verilator+rand+reset+2 \
	  +verilator+seed+$(FRONT_SEED) +seed=$(FRONT_SEED)
