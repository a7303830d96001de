# Top-level tests with slice 0 as its synthesized ASAP7 netlist beside three RTL slices (not part of CI)

GATES_BUILD    := $(BUILD)/gates
GATES_NUM_TRK  := 16
GATES_TRK_W    := 4
GATES_NUM_SETS := 64
GATES_SET_W    := 6
GATES_SIZES    := NUM_TRK $(GATES_NUM_TRK) TRK_W $(GATES_TRK_W) NUM_SETS $(GATES_NUM_SETS) SET_W $(GATES_SET_W)
GATES_DEFINES  := $(GATES_BUILD)/defines/chx_defines.vh
GATES_NETLIST  ?= $(BUILD)/shell/sta/orfs/results/asap7/chx_slice_hier_reduced/base/1_2_yosys.v
GATES_TESTS    ?= smoke divergence_fence random_mix fault_safe_force inj_pipe_shadow_cycle inj_array_double_read reset_x_no_false_divergence

GATES_TB_DEPS := $(wildcard dv/tb/*.sv dv/tb/*.svh dv/ref/*.sv dv/ref/*.svh dv/sva/*.sv rtl/*.vh rtl/*/*.v) \
                 rtl/chx_hn_sim.f dv/ref/chx_ref.f $(wildcard dv/gates/*.svh) mk/gates.mk

.PHONY: gates gates-rtl

# The testbench includes a copy of the defines at the reduced sizes. The netlist is the one of
# make sta at those sizes, whose slice takes them as parameters and passes them to every module.
$(GATES_DEFINES): rtl/chx_defines.vh mk/gates.mk
	@mkdir -p $(dir $@)
	sed -e 's/^`define CHX_NUM_TRK .*/`define CHX_NUM_TRK $(GATES_NUM_TRK)/' \
	  -e 's/^`define CHX_NUM_SETS .*/`define CHX_NUM_SETS $(GATES_NUM_SETS)/' \
	  rtl/chx_defines.vh > $@.part
	grep -q '^`define CHX_NUM_TRK $(GATES_NUM_TRK)$$' $@.part
	grep -q '^`define CHX_NUM_SETS $(GATES_NUM_SETS)$$' $@.part
	mv $@.part $@

# divergence_fence waits 20 cycles for the flipped shadow input to reach the comparator, and at
# the reduced sizes it took one cycle more. The specification bounds only what follows the first
# divergent cycle, so the gate runs wait longer.
GATES_FENCE_WINDOW := 100

# Testbench copies at the reduced sizes. chx_hn becomes chx_gates_hn, whose slices sit one level
# lower in chx_gates_slice, and the test hooks, which deposit into RTL registers, skip slice 0.
# Verilator resolves the netlist's observation nets even in the branch that GatesNetlist turns
# off, so the RTL build leaves them out with the preprocessor.
$(GATES_BUILD)/src/tb_top.sv: $(GATES_TB_DEPS) $(GATES_DEFINES)
	@mkdir -p $(GATES_BUILD)/src
	cp $(GATES_DEFINES) $(GATES_BUILD)/src/chx_defines.vh
	sed -e 's/^module chx_hn #(/module chx_gates_hn #(/' -e 's/^      chx_slice #($$/      chx_gates_slice #(/' \
	  rtl/shell/chx_hn.v > $(GATES_BUILD)/src/chx_gates_hn.v
	awk '/^module chx_slice #\($$/ { keep = 1 } keep { print } keep && /^\);$$/ { exit }' rtl/shell/chx_slice.v \
	  | sed 's/^module chx_slice #(/module chx_gates_slice #(/' > $(GATES_BUILD)/src/chx_gates_slice.sv
	echo '`include "chx_defines.vh"' | cat - $(GATES_BUILD)/src/chx_gates_slice.sv dv/gates/chx_gates_slice.svh \
	  > $(GATES_BUILD)/src/chx_gates_slice.sv.part
	mv $(GATES_BUILD)/src/chx_gates_slice.sv.part $(GATES_BUILD)/src/chx_gates_slice.sv
	sed -e 's/\.u_slice\./.u_slice.g_body.u_slice./g' -e 's/g_body\.u_slice\.u_core_shadow\.`CHX_SHADOW_INPUT/`CHX_GATES_SHADOW/g' \
	  -e 's/for (genvar k = 0; k < 4; k++) begin : g_hook/for (genvar k = 1; k < 4; k++) begin : g_hook/' \
	  dv/tb/tb_inject.svh > $(GATES_BUILD)/src/chx_gates_inject.svh
	sed 's/\.u_slice\./.u_slice.g_body.u_slice./g' dv/tb/tb_data_hooks.svh > $(GATES_BUILD)/src/tb_data_hooks.svh
	sed -e 's/^  chx_hn u_dut (/  chx_gates_hn #(.NUM_TRK($(GATES_NUM_TRK)), .TRK_W($(GATES_TRK_W)), .NUM_SETS($(GATES_NUM_SETS)), .SET_W($(GATES_SET_W))) u_dut (/' \
	  -e 's/\.u_slice\./.u_slice.g_body.u_slice./g' -e 's/`include "tb_inject.svh"/`include "chx_gates_inject.svh"/' \
	  dv/tb/tb_top.sv | awk '/^  import chx_tb_pkg::\*;$$/ { print; print "  localparam bit GatesNetlist = `CHX_GATES_NETLIST;"; next } \
	    /^    \/\/ observation points inside the slice$$/ { print; print "    if (k == 0 && GatesNetlist) begin : g_obs"; \
	      print "`ifndef CHX_GATES_RTL"; print "`include \"chx_gates_obs.svh\""; print "`endif"; \
	      print "    end else begin : g_obs"; next } \
	    /^    assign obs\[k\]\.divergence = / { print; print "    end"; next } { print }' > $@.part
	cp dv/gates/chx_gates_obs.svh $(GATES_BUILD)/src/
	sed '/^task t_divergence_fence();$$/,/^endtask$$/s/i < 20 \&\& fault_cycle == 0/i < $(GATES_FENCE_WINDOW) \&\& fault_cycle == 0/' \
	  dv/tb/chx_tests_system.svh > $(GATES_BUILD)/src/chx_tests_system.svh
	grep -q 'i < $(GATES_FENCE_WINDOW) && fault_cycle == 0' $(GATES_BUILD)/src/chx_tests_system.svh
	grep -q 'chx_gates_slice #($$' $(GATES_BUILD)/src/chx_gates_hn.v
	grep -q '^) (' $(GATES_BUILD)/src/chx_gates_slice.sv
	grep -q 'genvar k = 1; k < 4; k++) begin : g_hook' $(GATES_BUILD)/src/chx_gates_inject.svh
	grep -q 'g_slice\[k\]\.u_slice\.g_body\.u_slice\.u_data_buf' $(GATES_BUILD)/src/tb_data_hooks.svh
	grep -q 'chx_gates_hn #(.NUM_TRK' $@.part
	grep -q 'chx_gates_inject.svh' $@.part
	grep -q 'end else begin : g_obs' $@.part
	test "$$(grep -c CHX_GATES_SHADOW $(GATES_BUILD)/src/chx_gates_inject.svh)" = 3
	mv $@.part $@

# Verilator's front end needed about 20 KB for every cell instance of the ASAP7 models, so the
# netlist is flattened at build time into the cells' Liberty functions, which halved the memory
# and the time on a unit's netlist. The design's own modules keep their hierarchy and names, the
# cells' pin nets are hidden, and the macros stay black boxes for the project's models. The
# netlist's top takes a name of its own. Its submodules are named after their instance paths and
# do not clash with the RTL.
GATES_LIBS       = $(filter-out %FAKE.lib,$(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_SS_nldm_*.lib*))
GATES_MACRO_LIBS = $(addprefix $(FLOW_HOME)/platforms/asap7/lib/NLDM/,fakeram7_256x256.lib fakeregfile_128x64.lib)
GATES_FLATTEN    = $(foreach lib,$(GATES_LIBS),read_liberty -ignore_miss_func $(lib);) \
  $(foreach lib,$(GATES_MACRO_LIBS),read_liberty -lib $(lib);) \
  read_verilog $(GATES_NETLIST); \
  hierarchy -check -top chx_slice; \
  flatten; \
  rename -hide w:*.? w:*.?? w:*.???; \
  opt_clean; \
  stat; \
  write_verilog -noattr $@.part

$(GATES_BUILD)/src/netlist.v: $(GATES_NETLIST) mk/gates.mk
	@mkdir -p $(GATES_BUILD)/src
	@test "$(words $(GATES_LIBS))" = 5 || { echo "no ASAP7 RVT libraries under FLOW_HOME"; exit 1; }
	/usr/bin/time -f 'flatten %e s, largest process %M KB' -o $(GATES_BUILD)/flatten.time \
	  $(YOSYS) -q -l $(GATES_BUILD)/flatten.log -p '$(GATES_FLATTEN)'
	cat $(GATES_BUILD)/flatten.time
	sed -i 's/^module chx_slice(/module chx_gates_netlist(/' $@.part
	test "$$(grep -c '^module chx_gates_netlist(' $@.part)" = 1
	test "$$(grep -c '_ASAP7_75t_R ' $@.part)" = 0
	mv $@.part $@

# The build folder's copies come first on the include path so that they are found ahead of
# those in dv/tb, which each build checks in its dependency list.
GATES_VL = $(VERILATOR) -I$(GATES_BUILD)/src $(VL_SIM) $(RTL_INC) -Wno-ASSIGNIN \
  +define+CHX_SHADOW_INPUT=s_req_valid --top-module tb_top -o tb_top -f rtl/chx_hn_sim.f \
  $(GATES_BUILD)/src/chx_gates_hn.v $(GATES_BUILD)/src/chx_gates_slice.sv \
  $(filter-out dv/tb/tb_top.sv,$(TB_SOURCES)) $(GATES_BUILD)/src/tb_top.sv

# The netlist's C++ is compiled unoptimized, which took two thirds of the -O1 time on a unit's
# netlist. The build's wall time and its largest process are kept beside the log.
GATES_CFLAGS ?= -O0

$(GATES_BUILD)/obj/tb_top: $(GATES_BUILD)/src/tb_top.sv $(GATES_BUILD)/src/netlist.v
	/usr/bin/time -f 'build %e s, largest process %M KB' -o $(GATES_BUILD)/build.time \
	  $(GATES_VL) +define+CHX_GATES_NETLIST=1 +define+CHX_GATES_SHADOW=g_gates.u_slice.shadow_s_req_valid -CFLAGS $(GATES_CFLAGS) --Mdir $(GATES_BUILD)/obj $(GATES_BUILD)/src/netlist.v \
	  > $(GATES_BUILD)/build.log 2>&1 || { tail -40 $(GATES_BUILD)/build.log; exit 1; }
	grep -q '$(GATES_BUILD)/src/chx_tests_system.svh' $(GATES_BUILD)/obj/Vtb_top__ver.d
	grep -q '$(GATES_BUILD)/src/tb_data_hooks.svh' $(GATES_BUILD)/obj/Vtb_top__ver.d
	cat $(GATES_BUILD)/build.time

# The same testbench with slice 0 in RTL, to tell a netlist failure from one of the reduced sizes
$(GATES_BUILD)/rtl/tb_top: $(GATES_BUILD)/src/tb_top.sv
	/usr/bin/time -f 'build %e s, largest process %M KB' -o $(GATES_BUILD)/rtl.time \
	  $(GATES_VL) +define+CHX_GATES_RTL +define+CHX_GATES_NETLIST=0 +define+CHX_GATES_SHADOW=g_body.u_slice.u_core_shadow.s_req_valid --Mdir $(GATES_BUILD)/rtl \
	  > $(GATES_BUILD)/rtl.log 2>&1 || { tail -40 $(GATES_BUILD)/rtl.log; exit 1; }
	grep -q '$(GATES_BUILD)/src/chx_tests_system.svh' $(GATES_BUILD)/rtl/Vtb_top__ver.d
	cat $(GATES_BUILD)/rtl.time

# The listed tests run with the seeds and expectations of the top-level list.
GATES_EMPTY :=
GATES_SPACE := $(GATES_EMPTY) $(GATES_EMPTY)
GATES_RUN = grep -E '^($(subst $(GATES_SPACE),|,$(strip $(GATES_TESTS)))) ' dv/tests/tests.txt > $(GATES_BUILD)/$(1).txt; \
  test "$$(cut -d' ' -f1 $(GATES_BUILD)/$(1).txt | sort -u | wc -l)" = $(words $(GATES_TESTS)); \
  dv/tests/run_top.sh $(2) $(GATES_BUILD)/$(1).txt $(GATES_BUILD)/$(1)_logs

gates: $(GATES_BUILD)/obj/tb_top
	$(call GATES_RUN,netlist,$<)

gates-rtl: $(GATES_BUILD)/rtl/tb_top
	$(call GATES_RUN,rtl,$<)
