[tasks]
bmc
pdr

[options]
bmc: mode bmc
bmc: depth 24
pdr: mode prove
timeout 3600

[engines]
bmc: smtbmc bitwuzla
pdr: abc pdr

[script]
read_slang -D FORMAL -I rtl -f rtl/core/tracker.f fv_tracker_check.sv fv_tracker.sv --top fv_tracker -G NUM_TRK=8 -G TRK_W=3 -G SET_W=2
prep -top fv_tracker
memory_map
flatten
techmap
opt -fast
# x bits left by out-of-range selects become free values, which the AIGER writer needs
setundef -anyseq

[files]
rtl
dv/formal/tracker/fv_tracker_check.sv
dv/formal/tracker/fv_tracker.sv
