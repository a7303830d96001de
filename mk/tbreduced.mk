# Top-level testbench with the whole node at the reduced sizes, and its own short test list

TBR_BUILD    := $(BUILD)/tbreduced
TBR_NUM_TRK  := 16
TBR_TRK_W    := 4
TBR_NUM_SETS := 64
TBR_SET_W    := 6
TBR_LIST     := dv/tests/tests_reduced.txt

.PHONY: test-top-reduced

TEST_TARGETS += test-top-reduced

# The testbench finds the copied defines ahead of those in rtl/, and the DUT gets the same sizes
# as parameters. The checks make a sed that matched nothing fail the build.
$(TBR_BUILD)/src/tb_top.sv: dv/tb/tb_top.sv rtl/chx_defines.vh mk/tbreduced.mk
	@mkdir -p $(TBR_BUILD)/src
	sed -e 's/^`define CHX_NUM_TRK .*/`define CHX_NUM_TRK $(TBR_NUM_TRK)/' \
	  -e 's/^`define CHX_NUM_SETS .*/`define CHX_NUM_SETS $(TBR_NUM_SETS)/' \
	  rtl/chx_defines.vh > $(TBR_BUILD)/src/chx_defines.vh
	grep -q '^`define CHX_NUM_TRK $(TBR_NUM_TRK)$$' $(TBR_BUILD)/src/chx_defines.vh
	grep -q '^`define CHX_NUM_SETS $(TBR_NUM_SETS)$$' $(TBR_BUILD)/src/chx_defines.vh
	sed 's/^  chx_hn u_dut (/  chx_hn #(.NUM_TRK($(TBR_NUM_TRK)), .TRK_W($(TBR_TRK_W)), .NUM_SETS($(TBR_NUM_SETS)), .SET_W($(TBR_SET_W))) u_dut (/' \
	  dv/tb/tb_top.sv > $@.part
	grep -q '^  chx_hn #(.NUM_TRK($(TBR_NUM_TRK))' $@.part
	mv $@.part $@

# The build's warnings are those of the full-size build, so they go to a log.
$(TBR_BUILD)/obj/tb_top: $(TB_DEPS) $(TBR_BUILD)/src/tb_top.sv mk/tbreduced.mk
	@start=$$(date +%s); \
	$(VERILATOR) -I$(TBR_BUILD)/src $(VL_SIM) $(RTL_INC) -Wno-ASSIGNIN +define+CHX_SHADOW_INPUT=s_req_valid $(TB_DEFINES) \
	  --top-module tb_top --Mdir $(TBR_BUILD)/obj -o tb_top -f rtl/chx_hn_sim.f \
	  $(filter-out dv/tb/tb_top.sv,$(TB_SOURCES)) $(TBR_BUILD)/src/tb_top.sv \
	  > $(TBR_BUILD)/build.log 2>&1 || { tail -40 $(TBR_BUILD)/build.log; exit 1; }; \
	echo "reduced-size testbench built in $$(($$(date +%s) - start)) s"
	grep -q '$(TBR_BUILD)/src/chx_defines.vh' $(TBR_BUILD)/obj/Vtb_top__ver.d
	! grep -q 'rtl/chx_defines.vh' $(TBR_BUILD)/obj/Vtb_top__ver.d

# The list runs in one run_top.sh call, whose closing count line decides
test-top-reduced: $(TBR_BUILD)/obj/tb_top
	dv/tests/run_top.sh $< $(TBR_LIST) $(TBR_BUILD)/logs
