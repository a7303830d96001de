# Verible formatting and lint of the RTL and the testbench SystemVerilog

VERIBLE_FORMAT ?= verible-verilog-format
VERIBLE_LINT   ?= verible-verilog-lint
RTL_STYLE      := $(sort $(wildcard rtl/*.vh rtl/*/*.v))
DV_STYLE       := $(sort $(wildcard dv/*/*.sv dv/*/*.svh))

# These three use project macros where Verible's lint cannot expand them without the header, and
# the gate-level slice is the body of a generate loop, included where it stands, so only the
# formatter and the simulators' own lint read them.
DV_LINT := $(filter-out dv/tb/chx_coverage.svh dv/tb/chx_fabric.svh dv/tb/tb_inject.svh \
  dv/gates/chx_gates_slice.svh,$(DV_STYLE))

# Rules the testbench does without, beyond mk/verible.rules:
#   line-length: report strings are kept whole so that a log line can be searched for
#   plusarg-assignment: flags without a value are switches, which $test$plusargs reads
#   package-filename: each package sits in the file of the interface or model it serves
#   explicit-function-task-parameter-type: the formal helpers keep Verilog-2005 arguments
DV_RULES := -line-length,-plusarg-assignment,-package-filename,-explicit-function-task-parameter-type

.PHONY: lint-style format

LINT_TARGETS += lint-style

lint-style:
	@command -v $(VERIBLE_FORMAT) >/dev/null || { echo "missing tool: $(VERIBLE_FORMAT)"; exit 1; }
	@command -v $(VERIBLE_LINT) >/dev/null || { echo "missing tool: $(VERIBLE_LINT)"; exit 1; }
	@bad=0; for file in $(RTL_STYLE) $(DV_STYLE); do \
	  $(VERIBLE_FORMAT) --flagfile=mk/verible.flags --verify $$file >/dev/null 2>&1 || \
	    { echo "not formatted: $$file"; bad=1; }; \
	done; [ $$bad -eq 0 ]
	$(VERIBLE_LINT) --rules_config=mk/verible.rules $(RTL_STYLE)
	$(VERIBLE_LINT) --rules_config=mk/verible.rules --rules=$(DV_RULES) $(DV_LINT)

# rewrites every source in place with the project's flags
format:
	$(VERIBLE_FORMAT) --flagfile=mk/verible.flags --inplace $(RTL_STYLE) $(DV_STYLE)
