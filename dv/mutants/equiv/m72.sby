[options]
mode prove
depth 4
timeout 600

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I rtl chx_axi_rdata.v mutant.v m72.sv --top equiv_m72
prep -top equiv_m72
memory_map
flatten
opt -fast

[files]
rtl
rtl/core/chx_axi_rdata.v
build/mutant-equiv/m72/mutant.v
dv/mutants/equiv/m72.sv
