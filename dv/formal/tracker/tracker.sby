[tasks]
prove
prove8
pdr

[options]
prove: mode prove
prove: depth 3
prove8: mode prove
prove8: depth 3
pdr: mode prove
prove: timeout 600
prove8: timeout 1200
pdr: timeout 3600

[engines]
# k-induction with the harness's chain-shape invariants, at four trackers (two general entries and
# the rebuild entry) so that two requests still meet on a line with a third behind them, and the
# same at eight trackers, where yices leaves the induction step undecided after 20 minutes
prove: smtbmc yices
prove8: smtbmc bitwuzla
pdr: abc pdr

[script]
prove: read_slang -D FORMAL -I rtl -f rtl/core/tracker.f fv_tracker_check.sv fv_tracker.sv --top fv_tracker -G NUM_TRK=4 -G TRK_W=2 -G SET_W=2 -G NUM_WAYS=4 -G WAY_W=2
prove8: read_slang -D FORMAL -I rtl -f rtl/core/tracker.f fv_tracker_check.sv fv_tracker.sv --top fv_tracker -G NUM_TRK=8 -G TRK_W=3 -G SET_W=2 -G NUM_WAYS=4 -G WAY_W=2
pdr: read_slang -D FORMAL -I rtl -f rtl/core/tracker.f fv_tracker_check.sv fv_tracker.sv --top fv_tracker -G NUM_TRK=8 -G TRK_W=3 -G SET_W=2
prep -top fv_tracker
memory_map
flatten
pdr: techmap
opt -fast
# x bits left by out-of-range selects become free values, which the AIGER writer needs
pdr: setundef -anyseq

[files]
rtl
dv/formal/tracker/fv_tracker_check.sv
dv/formal/tracker/fv_tracker.sv
