[options]
mode bmc
depth 40
timeout 3600

[engines]
abc bmc3

[script]
read_slang -D FORMAL -I rtl -f rtl/chx_core.f fv_copies.sv --top fv_copies -G NUM_TRK=8 -G TRK_W=3 -G NUM_SETS=4 -G SET_W=2
prep -top fv_copies
memory_map
flatten
techmap
opt -fast
# x bits left by out-of-range selects become free values, which the AIGER writer needs
setundef -anyseq

[files]
rtl
dv/formal/copies/fv_copies.sv
dv/formal/fv_groups.svh
