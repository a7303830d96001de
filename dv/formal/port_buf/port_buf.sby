[tasks]
aw
w
ar

[options]
mode prove
aw: timeout 300
w: timeout 300
ar: timeout 3600

[engines]
abc pdr

[script]
aw: read_slang -D FORMAL chx_port_buf.v fv_port_buf.sv --top fv_port_buf -G WIDTH=4 -G DEPTH=4 -G PTR_W=2
w: read_slang -D FORMAL chx_port_buf.v fv_port_buf.sv --top fv_port_buf -G WIDTH=4 -G DEPTH=8 -G PTR_W=3
ar: read_slang -D FORMAL chx_port_buf.v fv_port_buf.sv --top fv_port_buf -G WIDTH=4 -G DEPTH=16 -G PTR_W=4
prep -top fv_port_buf
flatten
techmap
opt -fast
# x bits left by out-of-range selects become free values, which the AIGER writer needs
setundef -anyseq

[files]
rtl/shell/chx_port_buf.v
dv/formal/port_buf/fv_port_buf.sv
