-f rtl/chx_core.f
rtl/ram/chx_ram_sp_256x256.v
rtl/ram/chx_tag_ram.v
rtl/ram/chx_ram_rf_128x64.v
rtl/shell/chx_ecc72_enc.v
rtl/shell/chx_ecc72_fold.v
rtl/shell/chx_ecc72_dec.v
rtl/shell/chx_data_fold_word.v
rtl/shell/chx_data_fold.v
rtl/shell/chx_data_check.v
rtl/shell/chx_data_fifo_code.v
rtl/shell/chx_data_events.v
rtl/shell/chx_data_merge.v
rtl/shell/chx_data_read.v
rtl/shell/chx_data_sweep.v
rtl/shell/chx_data_test.v
rtl/shell/chx_data_cmd.v
rtl/shell/chx_data_rows.v
rtl/shell/chx_data_buf.v
rtl/ram/chx_ram_block.v
rtl/shell/chx_lockstep_tap.v
rtl/shell/chx_lockstep_tap_vector.v
rtl/shell/chx_lockstep_cmp.v
rtl/shell/chx_lockstep_events.v
rtl/shell/chx_port_buf.v
rtl/shell/chx_lockstep_wcheck.v
rtl/shell/chx_fault_mgr_ledger.v
rtl/shell/chx_fault_mgr.v
rtl/shell/chx_fault_inject.v
rtl/shell/chx_lockstep.v
rtl/shell/chx_regs_logs.v
rtl/shell/chx_regs_read.v
rtl/shell/chx_regs.v
rtl/shell/chx_slice.v
rtl/shell/chx_hn.v
