# Whole slice core: lint at full and at reduced sizes

CORE_REDUCED := -GNUM_TRK=16 -GTRK_W=4 -GNUM_SETS=64 -GSET_W=6

.PHONY: lint-core

LINT_TARGETS += lint-core

lint-core:
	$(VERILATOR) --lint-only $(VL_WARN) $(RTL_INC) -f rtl/chx_core.f --top-module chx_slice_core
	$(VERILATOR) --lint-only $(VL_WARN) $(RTL_INC) -f rtl/chx_core.f --top-module chx_slice_core \
	  $(CORE_REDUCED)
	$(SLANG) -q $(RTL_INC) -f rtl/chx_core.f --top chx_slice_core
