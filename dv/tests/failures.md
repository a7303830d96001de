# Top-level test failures

Each entry gives the test and seed, the cycle, what the specification expects and what the node
or testbench did. Every failing test below is listed as known-fail in `dv/tests/tests.txt`.

- Throughput below target in every throughput test, on every seed run. Seeds 1 to 5 of each, one
  run each by hand on one build of the integrated design, with hit lines drawn at random from the
  lines the clusters hold, so that requests of different agents meet on a line. Every share and hit
  rate of the accepted mix was within one point of the interface specification's Reference traffic
  table except ReadUnique in throughput_ref and throughput_link2 seed 1 (62.9% hits against 64%,
  just past the point, so that seed also fails the mix check). Requests per cycle against 0.85
  (interface specification, Pipeline and latency):

  | test | seed 1 | seed 2 | seed 3 | seed 4 | seed 5 | min | median |
  |---|---|---|---|---|---|---|---|
  | throughput_ref | 0.816 | 0.825 | 0.815 | 0.814 | 0.810 | 0.810 | 0.815 |
  | throughput_link2 | 0.816 | 0.825 | 0.815 | 0.814 | 0.810 | 0.810 | 0.815 |
  | throughput_owned | 0.820 | 0.824 | 0.819 | 0.816 | 0.823 | 0.816 | 0.820 |
  | throughput_link3 | 0.782 | 0.777 | 0.775 | 0.774 | 0.781 | 0.774 | 0.777 |
  | throughput_allread | 0.775 | 0.772 | 0.775 | 0.778 | 0.776 | 0.772 | 0.775 |

  Against the design before the general grant hold, these seeds moved by up to 0.011 either way
  (seed for seed before: throughput_ref 0.805, 0.825, 0.824, 0.818, 0.799; throughput_owned 0.821,
  0.823, 0.825, 0.821, 0.821; throughput_link3 0.777, 0.778, 0.772, 0.765, 0.785;
  throughput_allread 0.776, 0.778, 0.777, 0.775, 0.777), so the minimum and median of
  throughput_owned and throughput_allread are lower. Seeds 6 to 13, run by hand on both designs,
  give means of 0.818 against 0.819 (throughput_ref), 0.822 against 0.819 (throughput_owned) and
  0.777 against 0.776 (throughput_allread), so over seeds 1 to 13 no mean is lower by more than
  0.0001. A build with the hold but without the stage I timing rework gave the same figures as the
  final design on seeds 6 to 13 of these three tests.

  throughput_ref and throughput_link2 run the same test body (2-cycle link), so their figures
  match seed for seed. The slice sets the rate: the fabric held 1.8 `s_req` credits unused on
  average in every run, so a request was waiting whenever the credit reserve let one go. Stage I
  spent its slots as follows (seed ranges, shares of the cycles counted by the stage I monitor):

  | test | replays issued | no spare read ID | no spare `m_snp` credit | read IDs in use (probe, AR sent plus reserved) | `m_snp` credits avg |
  |---|---|---|---|---|---|
  | throughput_ref | 7.3% to 9.9% | 3.9% to 5.2% | 4.6% to 5.2% | 25.9 to 27.8 of 32 | 6.6 to 6.8 of 8 |
  | throughput_owned | 6.9% to 7.4% | 5.1% to 5.5% | 4.9% to 5.4% | 27.5 to 27.7 | 6.7 to 6.8 |
  | throughput_link3 | 7.1% to 8.0% | 2.2% to 3.4% | 10.1% to 11.0% | 25.0 to 26.2 | 7.2 to 7.3 |
  | throughput_allread | 4.4% to 5.3% | 11.0% to 11.7% | 5.9% to 6.4% | 28.7 to 29.5 | 6.6 to 6.7 |

  The probe found no spare read ID in 9% to 13% of the cycles of throughput_ref and 20% to 22% of
  throughput_allread, and never a shortage of AR entries or read-queue entries. The replays are
  the cost of requests meeting: a request that finds its line held by a transaction in flight waits
  in its tracker and issues a second time. In throughput_ref 23% to 29% of the ReadShared requests
  were sent while another agent had a request or CompAck of the line in flight, 12% to 15% in
  throughput_owned, whose dirty hits take only lines with nothing in flight. The caches start empty,
  so the hits were drawn from the 640 to 1,160 lines that the clusters held by the end of the run.
  The seed rows take about 10 seconds each on an existing build (`tb_top +test=<test> +seed=<n>
  +verilator+rand+reset+2 +verilator+seed+<n>`).

## Split read with an error on its first R beat

rdq_fault_interleaved, seed 1, fails on a design fault. In round 0, read 1 (agent 1, TxnID 104,
line 0000070cc) has SLVERR on R beat 0 and OKAY on R beat 1, with more than seven R beats of other
reads between them. Its CompData beat 0 leaves alone with FAULT in cycle 1232, before R beat 1 has
arrived, as it must. Beat 1 leaves in cycle 1263 with FAULT, where the interface specification
(Misses, the paragraph on the read-data FIFO ring) says "Its second beat leaves when it arrives,
also with only its own status", so beat 1 must be OK. The scoreboard follows that text and reports
UNEXPECTED_FAULT. The test's own check still expected FAULT on both beats, the rule of an earlier
version of the specification, and now expects beat 0 FAULT and beat 1 OK. The test stays
known-fail until the design is changed.

## Fault line of a late safe-state watch

data_addr_row, seed 1, reported the fault line of slice 1 in cycle 1653 after the fatal cycle
1650 of its first round, against the rise in `c+1` that the interface specification (Safe state)
requires. The design was right and the testbench was wrong. The safe-state watch took the fault
line's rise from its own first sample, but in the row-address rounds it starts only after
`wait_fault` has seen the fatal and the hook release has run, which took until cycle 1652, so its
first sample was 1653 although the line had risen in 1651. The row watch now records the rise of
each slice's fault line in every cycle, and a safe-state watch that finds the line already high
takes the recorded rise. The three rounds of seed 1 then show the fault line in `c+1` (1651, 3443
and 4737), and the test passes. A watch that starts after `c+1` still cannot check the outputs of
that cycle, which the other safe-state tests cover.

## W strobes at the handshake edge

fault_portbuf_parity, seed 1, failed with 13 scoreboard mismatches on line 00001000d of slice 1
after its first round, a W pointer fault in cycle 1429. The design was right and the memory model
was wrong. The hook forces the pointer copy at a falling edge, and the check drops `WSTRB` of the
presented beat without a register, so the strobes fell in the middle of cycle 1429. That beat
(beat 0 of AWID 5, strobes 00ff0000) was handshaken at the rising edge that ended the cycle. The
memory model, which samples at the falling edge, had already taken it with its strobes and wrote
8 bytes of the WriteUnique. The scoreboard, which samples at the rising edge, saw zero strobes as
the port gave them and kept the old line, so every later read of the line disagreed with it.

The interface specification allows this. Under Test hooks, `WSTRB` reads zero from cycle `c` on
and only the valids are said to hold between two edges, and under AXI in the safe state a W beat
loses its strobes "from the cycle of the failed check until the handshake". The memory model now
reads the strobes of a beat again at the rising edge of its handshake, and the Test hooks section
says in one sentence that `WSTRB` can drop between the force and the next edge.

## ID lifetimes

The bound probe `chx_axi_rid_probe` (in `dv/sva/`) follows every read and write ID of the main
core's AXI manager and prints where its cycles go at the end of a top-level run, over the same
window as the stage I monitor below. The figures are from `throughput_ref`, seed 1, slice 0, on
the final design. A read that stage I reserves for holds an ID as follows.

| step | cycles | added by the design |
|---|---|---|
| stage I to D, reserved | 4 | yes, kept for the constant 8 cycles |
| D to the AR handshake at the port | 4 | yes, O, the two delay stages and the port buffer |
| AR handshake to the first R beat | 120.4 | 0.4 of R channel queueing in the memory model |
| first to last R beat | 1 | no |
| last R beat to the ID free in the core | 1 | no longer seen by stage I, which counts the ID in the beat's cycle |
| total | 130.4 | 8 of them before the AR handshake |

Both stage I steps are needed, because the ID must be in hand when stage D sends the AR and the
AR leaves the port 8 cycles after acceptance in every case. Only the passes that do not read can
give theirs back sooner. Stage M now returns the reservation of a pass that hits a line held by
another agent (and of a CleanUnique whose requester still holds the line), so such a pass holds
it for 3 cycles instead of 4 (64% of the reservations in this run were not used by a first read).
Stage I also counts an ID as spare in the cycle of its last R beat. By the arithmetic under Pools,
the two take about 0.6 IDs off the pool at 0.85 requests per cycle. A read after a failed forward
holds its ID 126.5 cycles from its AR.

A write holds its AWID as follows.

| step | cycles | added by the design |
|---|---|---|
| ID taken to AW sent | 1 | yes, the write engine registers the take |
| AW sent to the AW handshake at the port | 4 | yes, the compare delay and the port buffer |
| AW handshake to the last W beat | 2 | 1, because a W beat waits for its AW's handshake |
| last W beat to B | 120 | no |
| B to the ID free in the core | 1 | yes, a B could free its ID for the next write in its own cycle |
| total | 128 | 8 |

Three of those cycles could go without touching the latency: the take and the AW in one cycle,
the W beat presented once its AW is presented, and the ID reused in the cycle of its B. None of
them is in the write path owned here.

## Pools

Measured in `throughput_ref`, seed 1, slice 0, on the final design at 0.825 requests per cycle.
Read and write IDs come from the probe, the other pools from the testbench monitor's `POOL`
lines. "At 0.85" scales the average by 0.85 over the measured rate.

| pool | size | average | maximum | lifetime (cycles) | at 0.85 |
|---|---|---|---|---|---|
| general trackers | 55 | 20.3 | 42 | 31.5 | 20.9 |
| copy-back trackers | 4 reserved, 59 at most | 6.8 | 20 | 30.0 | 7.0 |
| eviction trackers | 4 reserved, 63 at most | 0.0 | 0 | none in the window | 0.0 |
| read IDs (AR sent or reserved) | 32 | 28.6 | 32 | 130.4 | 29.4 |
| read-queue entries | 48 | 32.2 | 40 | 138.7 | 33.2 |
| AR port-buffer entries | 16 | 3.4 | 8 | 15.9 | 3.5 |
| AWIDs | 16 | 14.5 | 16 | 128 | 15.0 |
| write-back queue | not built | | | | |
| `m_snp` credits | 8 | 5.8 | 9 | 16.1 | 6.0 |
| request buffer | 16 | 10.1 | 15 | 12.3 | 10.5 |

The monitor still ends every read reservation in stage D and counts an ID free one cycle after
its last R beat, so its own read ID line reads 29.4 on average and 33 at most, which is above the
probe by the returns it does not see. Its `m_snp` maximum of 9 comes from the same kind of
accounting.

The bounds at 0.85 from the requirements' own figures (32 reads and 16 writes outstanding,
120-cycle memory):

- Read IDs. The reference mix reads memory for 25.2% of its requests (70% reads, 36% of them
  misses), so 0.85 requests per cycle bring 0.214 reads per cycle. At 130.4 cycles each they hold
  0.214 x 130.4 = 27.9 IDs, and the reservations that stage M returns hold another
  0.85 x 0.498 x 3 = 1.3, which is 29.2 of 32 (91%). The pool can carry at most
  32 / 130.4 = 0.245 reads per cycle, or 32 / 122 = 0.262 if the design added nothing. The
  generated traffic of this run made 2,240 memory reads for 7,871 completed requests (28.5%,
  warm-up included).
- AWIDs. The reference mix writes memory for about 14.6% of its requests, so 0.85 requests per
  cycle bring 0.124 writes per cycle. At 128 cycles each they hold 15.9 of 16 (99%). The pool can
  carry at most 16 / 128 = 0.125 writes per cycle, or 16 / 122 = 0.131 with nothing added. The
  same run made 1,125 memory writes (14.3%).
- Read-queue entries. Each read holds its entry from the move to its CompAck, about 139 cycles,
  so 0.214 x 139 = 29.7 of 48.

## Stage I issue slots

The monitor's resource check had named a stage I signal that no longer existed since the pick was
made for each value of the late rooms, so the read-queue table that stood here charged the slots
blocked by the bank or set rule to the read ID cause (1,259 cycles, 13.2%). The monitor now works
out each head's resources itself. Corrected, the same build gives the first table below, and the
final design the second. Both are `throughput_ref`, seed 1, slice 0.

| cause | read queue, before | share | final design | share |
|---|---|---|---|---|
| new request issued | 6,971 | 0.730 | 7,432 | 0.787 |
| replay issued | 373 | 0.039 | 464 | 0.049 |
| buffer empty, no replay | 400 | 0.042 | 236 | 0.025 |
| only heads refused by class | 292 | 0.031 | 16 | 0.002 |
| snoop age hold | 0 | 0.000 | 0 | 0.000 |
| no spare `m_snp` credit | 224 | 0.023 | 293 | 0.031 |
| late-read age hold | 0 | 0.000 | 0 | 0.000 |
| no spare read ID or AR entry | 1,063 | 0.111 | 822 | 0.087 |
| blocked by bank or set | 220 | 0.023 | 183 | 0.019 |
| cycles counted | 9,543 | | 9,446 | |
| RetryAcks beside the issue pick | 213 | | 15 | |

The probe finds no spare read ID in 1,985 of the final design's 9,445 cycles (21%), not counting
an ID whose last R beat arrives in that cycle, and never a shortage of AR entries or read-queue
entries. Stage I lost the slot in 822 cycles, because otherwise a head that needs no read ID was
waiting or a returning ID made the room. That head already goes in place
of the read-class heads of other agents, because the pick is made for each value of the read
room.

## Throughput over seeds

A change of one cycle anywhere changes the traffic of the whole run, so the figure of one seed
moves by up to 0.05 between seeds. The runs below were made by hand (`tb_top +test=<test>
+seed=<n>`), not by a make target, on one testbench build that holds the final design and, behind
switches of that experiment build only, the design before the reservation change and a W beat that
does not wait for its AW's handshake. Their seed 1 figures of the final design match `test-top`.

| test | before, seeds 1 to 5 | mean | final design | mean |
|---|---|---|---|---|
| throughput_ref | 0.766 0.809 0.786 0.799 0.804 | 0.793 | 0.825 0.777 0.810 0.817 0.824 | 0.811 |
| throughput_link3 | 0.781 0.780 0.788 0.779 0.793 | 0.784 | 0.760 0.790 0.797 0.787 0.787 | 0.784 |
| throughput_allread | 0.769 0.774 0.755 0.780 0.775 | 0.771 | 0.783 0.766 0.779 0.772 0.775 | 0.775 |
| throughput_owned | 0.703 0.703 0.731 0.727 0.733 | 0.719 | 0.740 0.733 0.730 0.749 0.741 | 0.739 |
| throughput_ref, W not waiting for AW | 0.798 0.811 0.782 0.786 0.792 | 0.794 | 0.806 0.790 0.818 0.810 0.807 | 0.806 |
| throughput_ref, generator pushing the reference shares | 0.800 0.787 0.817 0.806 0.792 | 0.800 | 0.795 0.804 0.815 0.824 0.822 | 0.812 |

The W beat's wait for its AW's handshake costs nothing measurable (0.793 against 0.794 before the
change, 0.811 against 0.806 after). The read-queue branch's 0.798 and the integrated 0.766 were
single runs of seed 1, and without the wait that seed gives exactly 0.798 again. The wait changed
that seed's traffic, and the mean over five seeds shows no loss from it.

The generated mix has 20.7% ReadOnce against the reference 15%. For the last row the experiment
build's generator first tries the request class that is furthest below its reference share and
falls back to the random pick when that class cannot issue. ReadShared rose to 43%, but ReadOnce
stayed at 21 to 22% and WriteBack fell to 2.2%, because most cluster attempts cannot issue (the
cluster is at its outstanding limit or its cache is full, and a full cache sends an uncounted
Evict instead), while the I/O agents can. So the excess ReadOnce comes from the clusters being
held back, and the generator alone could not bring the mix to the reference in this experiment.
The throughput moved by less than the seed spread (0.800 and 0.812 against 0.793 and 0.811).

The tables below are from the builds before the read queue.

The bound monitor `chx_ingress_idle_mon` (in `dv/sva/`) charges every cycle of the main core's
stage I to one cause and prints the table at the end of a top-level run. It starts counting 1,000
cycles after the first request reaches the slice and stops at the last cycle in which anything
was waiting, so the drain at the end of a test is left out. The figures below are from
`throughput_ref`, seed 1, slice 0, built with `make build/tb/obj/tb_top`.

Before the reservation change, with the first-snoop and first-read queues and a RetryAck that
took the issue slot (9,267 cycles):

| cause | cycles | share |
|---|---|---|
| new request issued | 3,972 | 0.429 |
| replay issued | 131 | 0.014 |
| buffer empty, no replay | 37 | 0.004 |
| RetryAck took the slot | 2,971 | 0.321 |
| queue or age hold | 0 | 0.000 |
| every head blocked by bank or set | 12 | 0.001 |
| head refused by class, RetryAck queue busy | 2,144 | 0.231 |

Trackers stayed at 25.5 on average (at most 40) in that run, so the retries did not come from a
full pool. Once one general retry was owed, every new general request was retried, each costing a
RetryAck, a PCrdGrant and a resend, and the owed count never drained. The other throughput tests
showed the same pattern (RetryAck 0.28 to 0.34 of the cycles, refused heads 0.18 to 0.34).

After the change, RetryAck and PCrdGrant no longer take the issue slot, and the monitor's causes
are those of the new stage I. The run below used the reservation design with the 16-entry AR
buffer, before owed retries were capped at four held trackers and before the eviction gate
(9,343 cycles, 3,163 RetryAcks sent beside the issue pick):

| cause | cycles | share |
|---|---|---|
| new request issued | 4,209 | 0.450 |
| replay issued | 170 | 0.018 |
| buffer empty, no replay | 98 | 0.010 |
| only heads refused by class | 4,319 | 0.462 |
| snoop or late-read age hold | 0 | 0.000 |
| no spare `m_snp` credit | 33 | 0.004 |
| no spare read ID or AR entry | 19 | 0.002 |
| blocked by bank or set | 495 | 0.053 |

Every one of the 3,197 passes that sent a first snoop or AR did so 8 cycles after acceptance. The
throughput was 0.449 (`throughput_ref` and `throughput_link2`), 0.364 (`throughput_link3`), 0.490
(`throughput_allread`) and 0.444 (`throughput_owned`), with trackers at 27.4 on average (at most
46) in `throughput_ref`. The slice still spent most slots with only refused heads, because every owed
retry counted as a taken tracker. A backlog of owed retries drains only as fast as `m_rsp` carries
RetryAck and PCrdGrant, so while it lasted every new request was refused and added to it. The
design now counts at most four owed retries as held. That version has passed the unit tests but has
not yet been measured at the top level.

The final design (owed retries capped, eviction gate, testbench agents that resend at once and a
warm window), built with `make build/tb/obj/tb_top`, gave these shares in `throughput_ref`, seed
1, slice 0 (9,279 cycles, 662 RetryAcks sent beside the issue pick):

| cause | cycles | share |
|---|---|---|
| new request issued | 6,743 | 0.727 |
| replay issued | 405 | 0.044 |
| buffer empty, no replay | 106 | 0.011 |
| only heads refused by class | 761 | 0.082 |
| snoop age hold | 0 | 0.000 |
| no spare `m_snp` credit | 222 | 0.024 |
| late-read age hold | 4 | 0.000 |
| no spare read ID or AR entry | 813 | 0.088 |
| blocked by bank or set | 225 | 0.024 |

All 5,037 passes with a first snoop or AR measured 8 cycles. First acceptances were 0.751 per
cycle, with 48.5 trackers live on average (at most 57), 24.6 read IDs (at most 32) and 13.6 write
IDs (at most 16). The two largest causes are structural: a request that may read memory reserves
a read ID and an AR entry, and 75% of the mix may read while about 25% does, and the general class
is near its limit of 55 trackers.
