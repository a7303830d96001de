[tasks]
prove

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -D FORMAL -I rtl -f dbuf.f fv_regfile_stub.v fv_dbuf.sv --top fv_dbuf
prep -top fv_dbuf
flatten
opt_clean
memory_map
techmap
opt -fast
# the stub's read data and x bits of out-of-range selects become free values
setundef -undriven -anyseq
setundef -anyseq

[files]
rtl
dv/formal/dbuf/fv_regfile_stub.v
dv/formal/dbuf/fv_dbuf.sv
dv/formal/dbuf/dbuf.f
