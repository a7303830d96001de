# Stuck-at fault simulation of one slice at reduced sizes with KyuPy (not part of CI)

KYUPY_BUILD  := $(BUILD)/kyupy
KYUPY_PYTHON ?= $(firstword $(shell command -v python3.13 python3.12))
KYUPY_SIZES  := NUM_TRK=16 TRK_W=4 NUM_SETS=64 SET_W=6
KYUPY_TRACES ?= inj_array_double_read-4:1200 regs_logs_counters-4:1787 random_mix-1:1000
KYUPY_FAULTS ?= 24573
KYUPY_SIMS   ?= 8192
KYUPY_PROCS  ?= 3

.PHONY: kyupy kyupy-toggles kyupy-explain

# KyuPy 0.0.6 needs Python 3.12 or 3.13, newer than the interpreter that runs the other checks,
# so it gets a virtual environment of its own.
$(KYUPY_BUILD)/venv/installed:
	@test -n "$(KYUPY_PYTHON)" || { echo "python3.13 or python3.12 not found"; exit 1; }
	@mkdir -p $(KYUPY_BUILD)
	$(KYUPY_PYTHON) -m venv $(KYUPY_BUILD)/venv
	$(KYUPY_BUILD)/venv/bin/pip install --quiet 'kyupy==0.0.6' 'numba>=0.61'
	touch $@

# The top-level testbench at the reduced sizes. Its copies of tb_top.sv and chx_defines.vh
# differ only in the sizes, and the probe writes slice 0's ports in every cycle.
KYUPY_TB_DEPS := $(wildcard dv/tb/*.sv dv/tb/*.svh dv/ref/*.sv dv/ref/*.svh dv/sva/*.sv rtl/*.vh rtl/*/*.v) \
                 rtl/chx_hn_sim.f dv/ref/chx_ref.f dv/kyupy/chx_kyupy_probe.sv mk/kyupy.mk

$(KYUPY_BUILD)/tb/obj/tb_top: $(KYUPY_TB_DEPS)
	@mkdir -p $(KYUPY_BUILD)/tb/inc
	sed -e 's/^`define CHX_NUM_TRK .*/`define CHX_NUM_TRK 16/' \
	  -e 's/^`define CHX_NUM_SETS .*/`define CHX_NUM_SETS 64/' rtl/chx_defines.vh > $(KYUPY_BUILD)/tb/inc/chx_defines.vh
	sed 's/^  chx_hn u_dut (/  chx_hn #(.NUM_TRK(16), .TRK_W(4), .NUM_SETS(64), .SET_W(6)) u_dut (/' \
	  dv/tb/tb_top.sv > $(KYUPY_BUILD)/tb/tb_top.sv
	grep -q 'NUM_TRK(16)' $(KYUPY_BUILD)/tb/tb_top.sv
	grep -q 'CHX_NUM_SETS 64' $(KYUPY_BUILD)/tb/inc/chx_defines.vh
	$(VERILATOR) $(VL_SIM) -I$(KYUPY_BUILD)/tb/inc $(RTL_INC) -Wno-ASSIGNIN +define+CHX_SHADOW_INPUT=s_req_valid \
	  --top-module tb_top --Mdir $(KYUPY_BUILD)/tb/obj -o tb_top -f rtl/chx_hn_sim.f \
	  $(filter-out dv/tb/tb_top.sv,$(TB_SOURCES)) dv/kyupy/chx_kyupy_probe.sv $(KYUPY_BUILD)/tb/tb_top.sv \
	  > $(KYUPY_BUILD)/tb/build.log 2>&1 || { tail -40 $(KYUPY_BUILD)/tb/build.log; exit 1; }

# One trace per test and seed (trace-TEST-SEED.txt). Every flop starts at zero, as in the fault
# simulation.
$(KYUPY_BUILD)/trace-%.txt: $(KYUPY_BUILD)/tb/obj/tb_top
	$(KYUPY_BUILD)/tb/obj/tb_top +test=$(word 1,$(subst -, ,$*)) +seed=$(word 2,$(subst -, ,$*)) \
	  +verilator+rand+reset+0 +kyupy_trace=$@.part > $(KYUPY_BUILD)/trace-$*.log 2>&1 \
	  || { tail -20 $(KYUPY_BUILD)/trace-$*.log; exit 1; }
	grep -q '^PASS $(word 1,$(subst -, ,$*))$$' $(KYUPY_BUILD)/trace-$*.log \
	  || { tail -20 $(KYUPY_BUILD)/trace-$*.log; exit 1; }
	mv $@.part $@

# Gate netlist in KyuPy's primitive cells. The hierarchy is kept through mapping so that every
# cell name still carries its instance path after flattening. The tag RAM and the line-data
# buffer's register files are cut out, and their ports become ports of the netlist. The core
# ports, the main copy's delayed outputs and the comparator result are exposed for observation.
KYUPY_YOSYS = read_verilog -lib rtl/sim/fakeram7_256x256.v rtl/sim/fakeregfile_128x64.v; \
  read_slang $(RTL_INC) -f rtl/chx_hn.f --top chx_slice $(addprefix -G ,$(KYUPY_SIZES)) \
    --keep-hierarchy --blackboxed-module chx_tag_ram --blackboxed-module chx_ram_rf_128x64; \
  hierarchy -check -top chx_slice; \
  synth -top chx_slice -noabc; \
  dffunmap; \
  abc -g AND,NAND,OR,NOR,XOR,XNOR,MUX,AOI3,OAI3,AOI4,OAI4; \
  opt_clean; \
  techmap -map dv/kyupy/kyupy_cells.v; \
  select -assert-none t:$$* %% t:$$scopeinfo %d; \
  expose w:main_* w:shadow_* w:divergence w:status_fence; \
  flatten; \
  expose w:u_lockstep.*_delayed; \
  expose -evert t:chx_tag_ram t:chx_ram_rf_128x64; \
  opt_clean -purge; \
  stat; \
  write_verilog -noattr -noexpr -norename $@.part

$(KYUPY_BUILD)/slice.v: $(wildcard rtl/*.vh rtl/*/*.v) rtl/chx_hn.f dv/kyupy/kyupy_cells.v mk/kyupy.mk
	@mkdir -p $(KYUPY_BUILD)
	$(YOSYS) -q -l $(KYUPY_BUILD)/synth.log -p '$(KYUPY_YOSYS)'
	mv $@.part $@

# The batches are shared out over KYUPY_PROCS processes, and the report is written from all of
# their results.
KYUPY_TRACE_FILES := $(foreach trace,$(KYUPY_TRACES),$(KYUPY_BUILD)/trace-$(firstword $(subst :, ,$(trace))).txt)
KYUPY_TRACE_ARGS  := $(foreach trace,$(KYUPY_TRACES),$(KYUPY_BUILD)/trace-$(if $(findstring :,$(trace)),$(subst :,.txt:,$(trace)),$(trace).txt))

kyupy: $(KYUPY_BUILD)/venv/installed $(KYUPY_BUILD)/slice.v $(KYUPY_TRACE_FILES)
	rm -f $(KYUPY_BUILD)/shard-*.pickle
	pids=; for shard in $$(seq 0 $$(($(KYUPY_PROCS) - 1))); do \
	  $(KYUPY_BUILD)/venv/bin/python -u dv/kyupy/fault_sim.py $(KYUPY_BUILD)/slice.v \
	    $(KYUPY_TRACE_ARGS) \
	    --core rtl/core/chx_slice_core.v --faults $(KYUPY_FAULTS) --sims $(KYUPY_SIMS) \
	    --shard $$shard/$(KYUPY_PROCS) --partial $(KYUPY_BUILD)/shard-$$shard.pickle \
	    > $(KYUPY_BUILD)/shard-$$shard.log 2>&1 & pids="$$pids $$!"; \
	done; \
	for pid in $$pids; do wait $$pid || failed=1; done; \
	tail -n 3 $(KYUPY_BUILD)/shard-*.log; test -z "$$failed"
	$(KYUPY_BUILD)/venv/bin/python dv/kyupy/fault_sim.py --report $(KYUPY_BUILD)/report.txt \
	  --merge $$(seq -f '$(KYUPY_BUILD)/shard-%g.pickle' 0 $$(($(KYUPY_PROCS) - 1)))

# The fault-free netlist alone over each whole trace, for the cycles each one can give before it
# leaves the netlist's reach (a deposit into RTL state or a fence of slice 0), and the toggle
# coverage after it
kyupy-toggles: $(KYUPY_BUILD)/venv/installed $(KYUPY_BUILD)/slice.v $(KYUPY_TRACE_FILES)
	$(KYUPY_BUILD)/venv/bin/python -u dv/kyupy/fault_sim.py $(KYUPY_BUILD)/slice.v $(KYUPY_TRACE_FILES) \
	  --core rtl/core/chx_slice_core.v --sims 8 --toggles | tee $(KYUPY_BUILD)/toggles.txt

# Every fault that the last report lists, simulated again on its own to show where it differs
kyupy-explain: $(KYUPY_BUILD)/venv/installed $(KYUPY_BUILD)/slice.v $(KYUPY_TRACE_FILES) $(KYUPY_BUILD)/report.txt
	$(KYUPY_BUILD)/venv/bin/python -u dv/kyupy/fault_sim.py $(KYUPY_BUILD)/slice.v $(KYUPY_TRACE_ARGS) \
	  --core rtl/core/chx_slice_core.v --sims 512 --select $(KYUPY_BUILD)/report.txt \
	  --partial $(KYUPY_BUILD)/explain.pickle > $(KYUPY_BUILD)/explain.txt; \
	  status=$$?; cat $(KYUPY_BUILD)/explain.txt; exit $$status
