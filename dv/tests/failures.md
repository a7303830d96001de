# Top-level test failures

Each entry gives the test and seed, the cycle, what the specification expects and what the node
or testbench did. Every failing test below is listed as known-fail in `dv/tests/tests.txt`.

- Throughput below target with the read queue. throughput_ref 0.766 and throughput_link3 0.781
  against 0.85 (interface specification, Pipeline and latency), seed 1, one run each on the
  testbench build of the read-queue design. Every pass with a first snoop or AR sent it 8 cycles
  after acceptance (5,085 in throughput_ref). The binding pool is the read IDs: 28.6 of 32 in use
  on average and 32 at most in throughput_ref, 31.8 when scaled to 0.85, and stage I found no spare
  read ID or AR entry in 13.2% of its cycles (table below). Before the read queue the figures were
  0.784 and 0.758. On the same build throughput_allread gave 0.769 (read IDs 30.2 on average, 33.4
  scaled to 0.85) and throughput_owned 0.703 (read IDs 29.8, write IDs 12.1 of 16), up from 0.762
  and 0.675. throughput_link2 was not rerun and keeps its earlier figure (0.784).
- rebuild_end_saturated (design review row 49), seed 1, on the integrated build, cycle 5120: "no
  rebuild end pass waited 32 cycles after the eighth answer". The end pass of a rebuild is a scrub
  pass, which shows at no port or probe, so the test places it from the rebuild tracker's release
  event (interface specification, Set rebuild). In this seed every end pass found a free issue
  slot within 32 cycles, so the run never reaches the case that the row is about, and the test
  fails rather than pass without it. Seed 2 reaches it and passes. An earlier build, in which the
  rebuild release went through the ordinary release arbiter, failed both seeds because the release
  came 9 to 43 cycles late; the release now goes ahead of every other.
- divergence_at_grant_hit, seed 1: "the 56th general request was not retried" (cycle 1470) and no
  progress from cycle 1733. The test fills the general trackers with ReadOnce misses waiting for
  memory, and with the read queue a miss leaves its tracker at the move. It needs trackers held by
  unanswered snoops instead. Not reworked yet.
- fault_portbuf_parity, seed 4, slice 0, W pointer fault forced in cycle 6273: in cycle 6274 the
  memory model sees WVALID fall or WDATA or WLAST change before WREADY. Expected (AXI in the safe
  state): a presented W beat stays valid and stable until its handshake, WSTRB alone may drop to
  zero.
- fault_portbuf_parity, seed 1, slice 1, AR pointer fault forced in cycle 6372: R beats in cycles
  6478 and 6479 for ARID 3, whose AR the scoreboard never saw at the port. Expected: no AR after the
  fence except one presented in cycle c.
- Cause of both fault_portbuf_parity cases: the hook is forced between two clock edges, and the
  port buffer's valid went through the entry's check combinationally, so a valid that the memory
  model had already taken in that cycle fell before the edge. The port buffers now decide their
  valids at the edge before and present a checked copy of the payload, and the shell's unit
  tests pass with it, but the two seeds have not been rerun at the top level, so they stay listed.

## Stage I issue slots

With the read queue, `throughput_ref`, seed 1, slice 0 (9,543 cycles, 213 RetryAcks sent beside
the issue pick):

| cause | cycles | share |
|---|---|---|
| new request issued | 6,971 | 0.730 |
| replay issued | 373 | 0.039 |
| buffer empty, no replay | 400 | 0.042 |
| only heads refused by class | 292 | 0.031 |
| snoop age hold | 0 | 0.000 |
| no spare `m_snp` credit | 242 | 0.025 |
| late-read age hold | 0 | 0.000 |
| no spare read ID or AR entry | 1,259 | 0.132 |
| blocked by bank or set | 6 | 0.001 |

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
