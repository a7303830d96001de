# Gate netlist of one slice at reduced sizes in Icarus, started from X (not part of CI)

NETLIST_BUILD  := $(BUILD)/netlist
NETLIST_RESETS ?= 4 8
NETLIST_RAM    := rtl/ram/chx_ram_sp_256x256.v rtl/ram/chx_tag_ram.v rtl/sim/fakeram7_256x256.v \
                  rtl/sim/fakeregfile_128x64.v

.PHONY: netlist-sim

# The netlist is the one the fault simulation reads. Icarus keeps X in every flop until it is
# loaded, and the tag RAM runs on its own simulation model.
$(NETLIST_BUILD)/tb_netlist_reset: $(KYUPY_BUILD)/slice.v dv/kyupy/kyupy_prims.v \
    dv/kyupy/tb_netlist_reset.v $(NETLIST_RAM)
	@command -v iverilog >/dev/null || { echo "iverilog not found"; exit 1; }
	@mkdir -p $(NETLIST_BUILD)
	iverilog -g2005 $(RTL_INC) -s tb_netlist_reset -o $@ dv/kyupy/tb_netlist_reset.v $(KYUPY_BUILD)/slice.v \
	  dv/kyupy/kyupy_prims.v $(NETLIST_RAM)

netlist-sim: $(NETLIST_BUILD)/tb_netlist_reset
	for cycles in $(NETLIST_RESETS); do \
	  vvp -n $< +reset_cycles=$$cycles > $(NETLIST_BUILD)/reset_$$cycles.log 2>&1; \
	  grep -E '^(ERROR|PASS|FAIL)' $(NETLIST_BUILD)/reset_$$cycles.log | head -12; \
	  grep -q '^PASS netlist_reset_x' $(NETLIST_BUILD)/reset_$$cycles.log || exit 1; \
	done
