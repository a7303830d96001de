rtl/shell/chx_ecc72_enc.v
rtl/shell/chx_ecc72_fold.v
rtl/shell/chx_ecc72_dec.v
rtl/ram/chx_ram_rf_128x64.v
rtl/shell/chx_data_fold_word.v
rtl/shell/chx_data_fold.v
rtl/shell/chx_data_check.v
rtl/shell/chx_data_fifo_code.v
rtl/shell/chx_data_merge.v
rtl/shell/chx_data_events.v
rtl/shell/chx_data_test.v
rtl/shell/chx_data_sweep.v
rtl/shell/chx_data_read.v
rtl/shell/chx_data_cmd.v
rtl/shell/chx_data_rows.v
rtl/shell/chx_data_buf.v
