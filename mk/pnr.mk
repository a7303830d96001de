# Layout on the stock ASAP7 flow, unit by unit (not part of CI)

# A whole slice is about 378,000 cells even with 16 trackers and 64 sets, far past what routes
# here, so each unit is laid out on its own, at full size when it is under 40,000 cells.
PNR_UNITS ?= chx_tag_ram chx_ingress chx_sf_pipe chx_axi_mgr chx_tracker chx_snoop chx_lockstep \
  chx_fault_mgr chx_fault_inject chx_regs
PNR_PARAMS_chx_tracker  = NUM_TRK 16 TRK_W 4 NUM_SETS 64 SET_W 6
PNR_PARAMS_chx_snoop    = NUM_TRK 8 TRK_W 3
PNR_PARAMS_chx_lockstep = TRK_W 4 SET_W 6

# The slice's RAM block (tag RAM and line-data buffer) has a target of its own but stays out of
# PNR_UNITS until its RTL is in the file list
PNR_RAM_BLOCK = chx_ram_block

# The flow runs on a copy of rtl/ and syn/ so that edits made while it runs do not reach it.
PNR_BUILD ?= $(BUILD)/pnr
# Half the machine, to leave room for other builds
PNR_CORES ?= 4
# Hierarchical synthesis lets ABC map each module on its own, which is far quicker than one flat
# mapping. Placement still sees a flat netlist.
PNR_HIER  ?= 1
PNR_WORK   = $(abspath $(PNR_BUILD))/orfs
pnr_flow   = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath $(PNR_BUILD))/tree/syn/config.mk \
  WORK_HOME=$(PNR_WORK) CHX_ROOT=$(abspath $(PNR_BUILD))/tree CHX_TOP=$(1) CHX_VARIANT=_pnr \
  CHX_PARAMS="$(PNR_PARAMS_$(1))" NUM_CORES=$(PNR_CORES) SYNTH_HIERARCHICAL=$(PNR_HIER) \
  $(PNR_WORK)/logs/asap7/$(1)_pnr/base/6_report.log $(PNR_WORK)/results/asap7/$(1)_pnr/base/6_final.v

.PHONY: pnr pnr-tree pnr-report $(addprefix pnr-,$(PNR_UNITS) $(PNR_RAM_BLOCK))

# One unit at a time, because the router needs several gigabytes
.NOTPARALLEL: pnr
pnr: $(addprefix pnr-,$(PNR_UNITS))

pnr-tree:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	rm -rf $(PNR_BUILD)/tree
	mkdir -p $(PNR_BUILD)/tree
	cp -rp rtl syn $(PNR_BUILD)/tree/

$(addprefix pnr-,$(PNR_UNITS) $(PNR_RAM_BLOCK)): pnr-%: pnr-tree
	$(call pnr_flow,$*)

pnr-report:
	python3 syn/pnr_report.py $(PNR_BUILD)/orfs $(addsuffix _pnr,$(PNR_UNITS))
