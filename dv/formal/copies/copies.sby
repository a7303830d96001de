[options]
mode bmc
# Reset holds for 4 cycles and the 4-set sweep ends by cycle 8. Credits then return one per cycle,
# a request can issue by cycle 12 and its first snoop or read leaves within 10 cycles, and the
# shadow follows 2 cycles later, so 30 steps cover the sweep, the pipeline and a first transaction.
depth 30
timeout 2400
# A counterexample stays an AIGER witness (engine_0/trace.aiw): replaying it through an SMT solver
# takes more than 8 GB at this size. yosys sim -r turns it into a waveform.
aigsmt none

[engines]
abc bmc3

[script]
read_slang -D FORMAL -I rtl -f rtl/chx_core.f fv_copies.sv --top fv_copies -G NUM_TRK=8 -G TRK_W=3 -G NUM_SETS=4 -G SET_W=2 -G RDQ_DEPTH=4 -G RDQ_W=2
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
