[tasks]
bmc
twins
align

[options]
bmc: mode bmc
# Reset holds for 4 cycles. The harness has no line-data buffer for the cores to wait for, so the
# 4-set sweep ends by cycle 8. Credits then return one per cycle, a request can issue by cycle 12
# and its first snoop or read leaves within 10 cycles, and the shadow follows 2 cycles later, so 30
# steps cover the sweep, the pipeline and a first transaction.
bmc: depth 30
bmc: timeout 2400
# A counterexample stays an AIGER witness (engine_0/trace.aiw): replaying it through an SMT solver
# takes more than 8 GB at this size. yosys sim -r turns it into a waveform.
bmc: aigsmt none
twins: mode prove
twins: depth 1
twins: timeout 1200
align: mode prove
align: depth 4
align: timeout 300

[engines]
bmc: abc bmc3
twins: smtbmc bitwuzla
align: smtbmc yices

[script]
bmc: read_slang -D FORMAL -I rtl -f rtl/chx_core.f fv_copies.sv --top fv_copies -G NUM_TRK=8 -G TRK_W=3 -G NUM_SETS=4 -G SET_W=2 -G RDQ_DEPTH=4 -G RDQ_W=2
bmc: prep -top fv_copies
twins: read_slang -D FORMAL -I rtl -f rtl/chx_core.f --top chx_slice_core -G NUM_TRK=8 -G TRK_W=3 -G NUM_SETS=4 -G SET_W=2 -G RDQ_DEPTH=4 -G RDQ_W=2
twins: prep -top chx_slice_core
align: read_slang -D FORMAL chx_lockstep_tap.v chx_lockstep_cmp.v fv_align.sv --top fv_align
align: prep -top fv_align
bmc: memory_map
bmc: flatten
bmc: techmap
bmc: opt -fast
# x bits left by out-of-range selects become free values, which the AIGER writer needs
bmc: setundef -anyseq
twins: memory_map
twins: flatten
twins: opt -fast
# A read past the end of a register array (the write-back queue's 48 entries under a 6-bit index,
# in states that no run reaches) is x, and so is a mux leaf that memory_map leaves undriven. Both
# copies are one netlist in silicon, so we tie these bits to zero once, before the core is copied.
# Left free, each copy would get its own value and the induction step fails on them.
twins: techmap t:$shiftx
twins: opt -fast
twins: setundef -undriven -zero
twins: expose -dff
twins: miter -equiv -flatten chx_slice_core chx_slice_core fv_twins_miter
twins: read_verilog -formal fv_twins.sv
twins: hierarchy -top fv_twins
twins: proc
twins: flatten
twins: setundef -undriven -anyseq
twins: opt -fast

[files]
rtl
dv/formal/copies/fv_copies.sv
dv/formal/fv_groups.svh
dv/formal/copies/fv_twins.sv
dv/formal/copies/fv_align.sv
rtl/shell/chx_lockstep_tap.v
rtl/shell/chx_lockstep_cmp.v
