# Deliberate one-line RTL faults of dv/mutants/mutants.tsv, each run on its own copy of the tree

MUTANT_JOBS ?= $(shell n=$$(nproc); echo $$(( n > 2 ? n / 2 : 1 )))

# binaries of each test command, built before the run so that a build error is no kill
MUTANT_BUILD_test-tracker    = $(foreach cfg,$(TRACKER_CFGS),$(TRACKER_BUILD)/$(cfg)/Vtb_tracker)
MUTANT_BUILD_test-snpaxi     = $(SNPAXI_BUILD)/tb_snpaxi
MUTANT_BUILD_test-sf-pipe    = $(FRONT_BUILD)/sf_pipe/Vtb_sf_pipe $(FRONT_BUILD)/sf_pipe_reduced/Vtb_sf_pipe
MUTANT_BUILD_test-lockstep   = $(SHELL_BUILD)/lockstep/tb_lockstep $(SHELL_BUILD)/tag_ram/tb_tag_ram
MUTANT_BUILD_test-fault-mgr  = $(SHELL_BUILD)/fault_mgr/tb_fault_mgr
MUTANT_BUILD_test-regs       = $(foreach w,$(REGS_WIDTHS),$(REGS_BUILD)/cnt$(w)/tb_regs)
MUTANT_BUILD_test-core-start = $(CORE_BUILD)/start/tb_slice_core
MUTANT_BUILD_test-dbuf       = $(DBUF_BUILD)/Vtb_data_buf

.PHONY: mutants mutants-record mutant-build mutants-equiv

mutants: mutants-equiv
	MUTANT_JOBS=$(MUTANT_JOBS) bash dv/mutants/run.sh

# Surviving rows shown equivalent, each by its own eqy or SymbiYosys proof against the unmutated unit
MUTANT_EQUIV_ROWS := m72 m80 m114 m124

mutants-equiv:
	bash dv/mutants/equiv.sh $(MUTANT_EQUIV_ROWS)

# writes every row's outcome into the table, to be reviewed and committed
mutants-record:
	MUTANT_JOBS=$(MUTANT_JOBS) bash dv/mutants/run.sh --record

mutant-build:
	@test -n "$(MUTANT_BUILD_$(MUTANT_TEST))" || { echo "no binaries known for $(MUTANT_TEST)"; exit 1; }
	$(MAKE) $(MUTANT_BUILD_$(MUTANT_TEST))
