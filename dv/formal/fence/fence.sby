[options]
mode prove
depth 6
timeout 1800

[engines]
smtbmc yices

[script]
read_slang -D FORMAL chx_lockstep.v chx_lockstep_cmp.v chx_lockstep_events.v chx_lockstep_tap.v chx_lockstep_tap_vector.v chx_port_buf.v chx_lockstep_wcheck.v chx_data_fold_word.v chx_data_fold.v chx_data_check.v chx_ecc72_enc.v chx_ecc72_dec.v chx_ecc72_fold.v chx_fault_mgr.v chx_fault_mgr_ledger.v fv_fence.sv --top fv_fence -G NUM_TRK=8 -G TRK_W=3 -G SET_W=2
prep -top fv_fence
memory_map
flatten
techmap
opt -fast
# x bits left by out-of-range selects become free values, which the AIGER writer needs
setundef -anyseq

[files]
rtl/chx_defines.vh
rtl/chx_hsiao72.vh
rtl/shell/chx_lockstep.v
rtl/shell/chx_lockstep_cmp.v
rtl/shell/chx_lockstep_events.v
rtl/shell/chx_lockstep_tap.v
rtl/shell/chx_lockstep_tap_vector.v
rtl/shell/chx_port_buf.v
rtl/shell/chx_lockstep_wcheck.v
rtl/shell/chx_data_fold_word.v
rtl/shell/chx_data_fold.v
rtl/shell/chx_data_check.v
rtl/shell/chx_ecc72_enc.v
rtl/shell/chx_ecc72_dec.v
rtl/shell/chx_ecc72_fold.v
rtl/shell/chx_fault_mgr.v
rtl/shell/chx_fault_mgr_ledger.v
dv/formal/fv_groups.svh
dv/formal/fence/fv_fence.sv
