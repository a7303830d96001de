# Top-level testbench: one Verilator build, then every test in dv/tests/tests.txt

TB_BUILD   := $(BUILD)/tb
# CHX_NO_LINE_DATA builds the testbench for a design without the line-data buffer, whose
# hooks then fail the tests that use them
TB_DEFINES ?=
TB_SOURCES := dv/tb/chx_slice_if.sv dv/tb/chx_obs_if.sv dv/tb/chx_sb_if.sv -f dv/ref/chx_ref.f \
              dv/tb/chx_tb_pkg.sv $(sort $(wildcard dv/sva/*.sv)) dv/tb/tb_top.sv
TB_DEPS    := $(wildcard dv/tb/*.sv dv/tb/*.svh dv/ref/*.sv dv/ref/*.svh dv/sva/*.sv rtl/*.vh rtl/*/*.v) \
              rtl/chx_hn_sim.f dv/ref/chx_ref.f mk/tb.mk

.PHONY: test-top

TEST_TARGETS += test-top

$(TB_BUILD)/obj/tb_top: $(TB_DEPS)
	@mkdir -p $(TB_BUILD)
	$(VERILATOR) $(VL_SIM) $(RTL_INC) -Wno-ASSIGNIN +define+CHX_SHADOW_INPUT=s_req_valid $(TB_DEFINES) --top-module tb_top --Mdir $(TB_BUILD)/obj -o tb_top \
	  -f rtl/chx_hn_sim.f $(TB_SOURCES)

# One list line per run_top.sh call, TOP_JOBS side by side. The closing lines are summed, and a
# part that exits non-zero or closes on no count line is counted as failed.
TOP_JOBS ?= $(JOBS)

test-top: $(TB_BUILD)/obj/tb_top
	@rm -rf $(TB_BUILD)/parts && mkdir -p $(TB_BUILD)/parts
	@grep -vE '^[[:space:]]*(#|$$)' dv/tests/tests.txt | split -l 1 -d -a 3 - $(TB_BUILD)/parts/line_
	@ls $(TB_BUILD)/parts/line_* | xargs -P $(TOP_JOBS) -I{} sh -c \
	  'dv/tests/run_top.sh $(TB_BUILD)/obj/tb_top {} $(TB_BUILD)/logs >{}.out 2>&1; echo $$? >{}.rc'
	@passed=0; failed=0; \
	for part in $(TB_BUILD)/parts/line_???; do \
	  grep -vE '^([0-9]+ passed, [0-9]+ failed|known-fail .*)$$' $$part.out; \
	  count=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $$part.out | tail -1); \
	  set -- $${count:-0 passed, 1 failed}; \
	  [ "$$(cat $$part.rc)" = 0 ] || [ "$$3" -gt 0 ] || set -- $$1 passed, 1 failed; \
	  passed=$$((passed + $$1)); failed=$$((failed + $$3)); \
	done; \
	cat $(TB_BUILD)/parts/line_???.out | grep -E '^known-fail '; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ] && [ $$passed -gt 0 ]
