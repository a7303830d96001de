# Row m124 against the unmutated snoop slots, with four trackers. At full size the mask registers
# hold 4,096 bits each, and the SAT run on their partition (7.5 million variables) ends in an
# error. The changed line clears one tracker's 64 mask bits, which stay 64 at any tracker count.

[gold]
read_slang -I rtl -G NUM_TRK=4 -G TRK_W=2 rtl/core/chx_snoop_slots.v --top chx_snoop_slots
prep -top chx_snoop_slots

[gate]
read_slang -I rtl -G NUM_TRK=4 -G TRK_W=2 build/mutant-equiv/m124/mutant.v --top chx_snoop_slots_mutant
prep -top chx_snoop_slots_mutant
rename chx_snoop_slots_mutant chx_snoop_slots

[strategy sat]
use sat
depth 5
