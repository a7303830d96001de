[tasks]
prove

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -D FORMAL -I rtl rtl/core/chx_line_map.v fv_line_map.sv --top fv_line_map
prep -top fv_line_map
memory_map
flatten
techmap
opt -fast
# x bits left by out-of-range selects become free values, which the AIGER writer needs
setundef -anyseq

[files]
rtl
dv/formal/line_map/fv_line_map.sv
