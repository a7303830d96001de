[tasks]
aw
w
ar

[options]
mode prove
aw: timeout 300
w: timeout 300
ar: timeout 300
ar: depth 4

[engines]
aw: abc pdr
w: abc pdr
# PDR ran past 1,200 s at 16 entries. The assertions themselves are inductive at depth 4, so
# k-induction decides it in seconds.
ar: smtbmc yices

[script]
aw: read_slang -D FORMAL chx_port_buf.v fv_port_buf.sv --top fv_port_buf -G WIDTH=4 -G DEPTH=4 -G PTR_W=2
w: read_slang -D FORMAL chx_port_buf.v fv_port_buf.sv --top fv_port_buf -G WIDTH=4 -G DEPTH=8 -G PTR_W=3 -G PUSH_DELAY=4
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
