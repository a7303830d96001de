# Layout of one slice at reduced size on the stock ASAP7 flow (not part of CI)

# The flow runs on a copy of rtl/ and syn/ so that edits made while it runs do not reach it.
PNR_BUILD  ?= $(BUILD)/pnr
PNR_PARAMS ?= NUM_TRK 16 TRK_W 4 NUM_SETS 64 SET_W 6
# Half the machine, to leave room for other builds
PNR_CORES  ?= 4
# Hierarchical synthesis lets ABC map each module on its own, which is far quicker than one flat
# mapping of the slice. Placement still sees a flat netlist.
PNR_HIER   ?= 1
PNR_FLOW    = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath $(PNR_BUILD))/tree/syn/config.mk \
  WORK_HOME=$(abspath $(PNR_BUILD))/orfs CHX_ROOT=$(abspath $(PNR_BUILD))/tree \
  CHX_TOP=chx_slice CHX_VARIANT=_pnr CHX_PARAMS="$(PNR_PARAMS)" NUM_CORES=$(PNR_CORES) SYNTH_HIERARCHICAL=$(PNR_HIER)

.PHONY: pnr pnr-report

pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	rm -rf $(PNR_BUILD)/tree
	mkdir -p $(PNR_BUILD)/tree
	cp -r rtl syn $(PNR_BUILD)/tree/
	$(PNR_FLOW) $(abspath $(PNR_BUILD))/orfs/logs/asap7/chx_slice_pnr/base/6_report.log \
	  $(abspath $(PNR_BUILD))/orfs/results/asap7/chx_slice_pnr/base/6_final.v

pnr-report:
	python3 syn/pnr_report.py $(PNR_BUILD)/orfs chx_slice_pnr
