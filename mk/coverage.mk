# Code and functional coverage over the unit and top-level tests, per RTL file (not part of CI)

COV_BUILD := $(abspath $(BUILD))/cov
COV_DATA  := $(COV_BUILD)/data
COV_VLT   := $(COV_BUILD)/rtl_only.vlt

# Toggle coverage of the whole node makes the top-level build several times larger, so the top
# level counts lines, branches and covergroups, and toggles come from the unit testbenches.
COV_UNIT_FLAGS := --coverage-line --coverage-toggle --coverage-user $(COV_VLT)
COV_TOP_FLAGS  := --coverage-line --coverage-user +define+CHX_COVERAGE $(COV_VLT)

cov_make = $(MAKE) --no-print-directory BUILD=$(COV_BUILD) VL_SIM='$(VL_SIM) $(1)' $(2)

# The top level's coverage set-up is one function of some 30,000 calls, which gcc had not finished
# after 50 minutes at -O1, so the run-once code is compiled at -O0.
COV_TOP_SIM := $(subst -CFLAGS -O1,-MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0,$(VL_SIM))

COV_UNIT_BINS := $(COV_BUILD)/tracker/small/Vtb_tracker $(COV_BUILD)/front/sf_pipe/Vtb_sf_pipe \
                 $(COV_BUILD)/front/sf_pipe_reduced/Vtb_sf_pipe $(COV_BUILD)/snpaxi/tb_snpaxi \
                 $(COV_BUILD)/shell/lockstep/tb_lockstep $(COV_BUILD)/shell/tag_ram/tb_tag_ram \
                 $(COV_BUILD)/shell/fault_mgr/tb_fault_mgr $(COV_BUILD)/regs/cnt4/tb_regs \
                 $(COV_BUILD)/regs/cnt32/tb_regs $(COV_BUILD)/regs/inject/tb_data_inject \
                 $(COV_BUILD)/dbuf/Vtb_data_buf
# The whole core at full size is counted without toggles, as the top level is.
COV_CORE_BIN  := $(COV_BUILD)/core/start/tb_slice_core
COV_TOP_BIN   := $(COV_BUILD)/tb/obj/tb_top
COV_TOP_JOBS  ?= 3
COV_TOP_DIR   ?= $(COV_BUILD)/top

# name, binary, plusargs: one unit run with its own data file
cov_unit = $(2) +verilator+rand+reset+2 +verilator+coverage+file+$(COV_DATA)/$(1).dat $(3) \
  >$(COV_DATA)/$(1).log 2>&1 || echo "$(1)" >>$(COV_DATA)/failed;

.PHONY: coverage coverage-build-unit coverage-build-top coverage-unit coverage-top coverage-report

coverage: coverage-unit coverage-top
	$(MAKE) --no-print-directory coverage-report

$(COV_VLT):
	@mkdir -p $(@D)
	printf '`verilator_config\ncoverage_off -file "dv/*"\ncoverage_off -file "*verilated_std.sv"\n' >$@

coverage-build-unit: $(COV_VLT)
	$(call cov_make,$(COV_UNIT_FLAGS),$(COV_UNIT_BINS))
	$(MAKE) --no-print-directory BUILD=$(COV_BUILD) \
	  VL_SIM='$(COV_TOP_SIM) --coverage-line --coverage-user $(COV_VLT)' $(COV_CORE_BIN)

coverage-build-top: $(COV_VLT)
	$(MAKE) --no-print-directory BUILD=$(COV_BUILD) VL_SIM='$(COV_TOP_SIM) $(COV_TOP_FLAGS)' $(COV_TOP_BIN)

coverage-unit: coverage-build-unit
	@mkdir -p $(COV_DATA) && rm -f $(COV_DATA)/unit_* $(COV_DATA)/failed
	@$(foreach seed,1 2 3,$(call cov_unit,unit_tracker_$(seed),$(COV_BUILD)/tracker/small/Vtb_tracker,+verilator+seed+$(seed) +seed=$(seed)))
	@$(call cov_unit,unit_sf_pipe,$(COV_BUILD)/front/sf_pipe/Vtb_sf_pipe,+verilator+seed+1 +seed=1)
	@$(call cov_unit,unit_sf_pipe_reduced,$(COV_BUILD)/front/sf_pipe_reduced/Vtb_sf_pipe,+verilator+seed+1 +seed=1)
	@$(call cov_unit,unit_snpaxi,$(COV_BUILD)/snpaxi/tb_snpaxi,+seed=1)
	@$(call cov_unit,unit_tag_ram,$(COV_BUILD)/shell/tag_ram/tb_tag_ram,+verilator+seed+1)
	@$(foreach seed,1 2 3,$(call cov_unit,unit_lockstep_$(seed),$(COV_BUILD)/shell/lockstep/tb_lockstep,+verilator+seed+$(seed) +chx_random_ports))
	@$(foreach seed,1 2 3,$(call cov_unit,unit_fault_mgr_$(seed),$(COV_BUILD)/shell/fault_mgr/tb_fault_mgr,+verilator+seed+$(seed)))
	@$(foreach width,4 32,$(call cov_unit,unit_regs_$(width),$(COV_BUILD)/regs/cnt$(width)/tb_regs,+verilator+seed+1))
	@$(call cov_unit,unit_data_inject,$(COV_BUILD)/regs/inject/tb_data_inject,+verilator+seed+1)
	@$(foreach seed,1 2 3,$(call cov_unit,unit_dbuf_$(seed),$(COV_BUILD)/dbuf/Vtb_data_buf,+verilator+seed+$(seed)))
	@$(call cov_unit,unit_dbuf_r2,$(COV_BUILD)/dbuf/Vtb_data_buf,+verilator+seed+1 +dbuf_allow_r2_collision)
	@$(call cov_unit,unit_core_start,$(COV_CORE_BIN),+verilator+seed+1)
	@if [ -f $(COV_DATA)/failed ]; then echo "unit runs failed: $$(cat $(COV_DATA)/failed)"; exit 1; fi
	@echo "unit coverage runs passed"

# The top-level list as in test-top, each line in its own folder so that every run keeps its
# coverage.dat. Failing tests are reported, and a run that leaves no data fails the target.
coverage-top: coverage-build-top
	@rm -rf $(COV_TOP_DIR) && mkdir -p $(COV_TOP_DIR)
	@grep -vE '^[[:space:]]*(#|$$)' dv/tests/tests.txt | split -l 1 -d -a 3 - $(COV_TOP_DIR)/line_
	@ls $(COV_TOP_DIR)/line_* | xargs -P $(COV_TOP_JOBS) -I{} sh -c \
	  'mkdir -p {}.run && cd {}.run && $(CURDIR)/dv/tests/run_top.sh $(COV_TOP_BIN) {} {}.run >{}.out 2>&1'
	@cat $(COV_TOP_DIR)/line_???.out | grep -E '^(PASS|FAIL|known-fail) '
	@missing=0; for part in $(COV_TOP_DIR)/line_???; do \
	  [ -s $$part.run/coverage.dat ] || { echo "no coverage data: $$(head -1 $$part)"; missing=1; }; \
	done; [ $$missing -eq 0 ]

coverage-report:
	@echo "merging $(words $(wildcard $(COV_DATA)/*.dat $(COV_TOP_DIR)/line_*.run/coverage.dat)) data files"
	@verilator_coverage --write $(COV_BUILD)/merged.dat $(wildcard $(COV_DATA)/*.dat) \
	  $(wildcard $(COV_TOP_DIR)/line_*.run/coverage.dat)
	rm -rf $(COV_BUILD)/annotated
	verilator_coverage --annotate $(COV_BUILD)/annotated --annotate-min 1 $(COV_BUILD)/merged.dat
	python3 dv/cov/cov_report.py $(COV_BUILD)/merged.dat doc/test_plan.rst
