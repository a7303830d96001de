[options]
# Stage D and the harness hold no state, so one step covers every input.
mode bmc
depth 1
timeout 2400

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL chx_plru.v chx_sf_decide.v fv_dir_row_check.sv fv_dir_row.sv --top fv_dir_row -G TRK_W=3 -G SET_W=2
prep -top fv_dir_row
flatten
techmap
opt -fast
# x bits left by out-of-range selects become free values, which the AIGER writer needs
setundef -anyseq

[files]
rtl/chx_defines.vh
rtl/core/chx_plru.v
rtl/core/chx_sf_decide.v
dv/formal/dir_row/fv_dir_row_check.sv
dv/formal/dir_row/fv_dir_row.sv
