# Setup report of a synthesized netlist at the slow corner (after make synth, not part of CI)

.PHONY: synth-report

synth-report:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) \
	  WORK_HOME=$(abspath $(SHELL_BUILD)/orfs) CHX_ROOT=$(abspath .) \
	  RUN_SCRIPT=$(abspath syn/report.tcl) RUN_LOG_NAME_STEM=synth_report run
