# Line-data testbench on the routed RAM block. Tests that force or deposit into the buffer's own
# registers are left out, because the netlist keeps those registers as single bits under other
# names. The macro hooks move to the netlist's macro instances, and the spare line follows the
# block as laid out.

s/^localparam int DB_SPARE_LINE = 64;$/localparam int DB_SPARE_LINE = `CHX_NUM_TRK + `CHX_WBQ_DEPTH;/
s/u_dut\.u_bank\([01]\)_w\([0-5]\)\.u_macro\./u_dut.u_netlist.\\u_data_buf\/u_bank\1_w\2\/u_macro ./g

/^task automatic test_power_up_state();$/,/^endtask$/d
/^task automatic test_gen_force();$/,/^endtask$/d
/^task automatic test_write_row_force();$/,/^endtask$/d
/^task automatic test_fifo_upset(bit double, string name);$/,/^endtask$/d
/^task automatic test_fifo_ptr_force();$/,/^endtask$/d
/^task automatic test_fifo_lost_push();$/,/^endtask$/d
/^    if (fault == MERGE_GEN) force u_dut\.wr_fold_gen_reg = cmd\.gen ^ 2'b01;$/d
/^    if (fault == MERGE_GEN) release u_dut\.wr_fold_gen_reg;$/d

/^    test_power_up_state();$/d
/^    test_merge_fault(MERGE_GEN, "data_buf_gen_merge");$/d
/^    test_gen_force();$/d
/^    test_write_row_force();$/d
/^    test_fifo_upset(1'b[01], "data_buf_[cu]e_mdat");$/d
/^    test_fifo_ptr_force();$/d
/^    test_fifo_lost_push();$/d
