[options]
mode prove
depth 4
timeout 600

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I rtl chx_excl_mon.v chx_tracker_first.v chx_tracker_look.v mutant.v m80.sv --top equiv_m80
prep -top equiv_m80
memory_map
flatten
opt -fast

[files]
rtl
rtl/core/chx_excl_mon.v
rtl/core/chx_tracker_first.v
rtl/core/chx_tracker_look.v
build/mutant-equiv/m80/mutant.v
dv/mutants/equiv/m80.sv
