# Top-level test failures

Each entry gives the test and seed, the cycle, what the specification expects and what the node
or testbench did. Every failing test below is listed as known-fail in `dv/tests/tests.txt`.

- Throughput below target with the reference mix. Seed 1, one run each in `make test-top` on
  the read-queue RTL (no write-back queue) with the corrected generator, whose accepted mix in
  throughput_ref was ReadShared 45.0% (hit 64.0%), ReadUnique 10.0% (64.3%), CleanUnique 5.2%
  (100%), ReadOnce 15.0% (64.1%), WriteBack 4.0% (100%), Evict 14.8% (100%) and WriteUnique 6.0%
  (17.0%), 69.9% hits overall: throughput_ref and throughput_link2 0.844, throughput_link3 0.816,
  throughput_allread 0.778 and throughput_owned 0.847 against 0.85 (interface specification,
  Pipeline and latency). An earlier run of the same generator without the in-flight rule gave
  0.855 in throughput_owned. Read IDs are still the fullest pool (25.7 of 32 on average and 32 at
  most in throughput_ref). The earlier generator sent ReadOnce at 20.7% and WriteUnique at 8.4%
  of the requests, because it sent only when an agent had room, so the mix followed the
  round-robin service of the agents. Those runs gave 0.766, 0.784, 0.781, 0.769 and 0.703.
- axi_aw_waits_w, seeds 1 and 2: with a memory that holds AWREADY low until it
  sees WVALID, no write completes and the test stops with no progress from about cycle 1650 (48
  items outstanding), because the W port buffer presents a beat only after its AW handshake.
  Expected (interface specification, Ports of chx_hn, as changed with the shell's port buffers):
  a W beat is presented once its AW is at the port, so no deadlock. The port-buffer change that
  does this is not yet in the RTL.
- wbq_pool_full_empty, seed 1: with 16 writes holding the AWIDs, 38 more
  WriteBacks keep 38 trackers live instead of 6, because the RTL has no write-back queue yet.
  Expected (interface specification, Write-back queue): 48 entries take the writes, and only the
  writes offered after a full queue wait in their trackers.
- wbq_rebuild_queued, seed 1: SnpCleanInvSet in cycle 2602, before the B
  responses of the set's queued WriteBack (2714) and WriteUnique (2717). Expected (Set rebuild,
  step 3, with the write-back queue): the snoop waits until no queue entry holds a line of the
  set. The RTL has no write-back queue yet, and its rebuild does not wait for writes that wait
  for an AWID.
- rebuild_end_saturated (design review row 49), seed 1, on the integrated build, cycle 5120: "no
  rebuild end pass waited 32 cycles after the eighth answer". The end pass of a rebuild is a scrub
  pass, which shows at no port or probe, so the test places it from the rebuild tracker's release
  event (interface specification, Set rebuild). In this seed every end pass found a free issue
  slot within 32 cycles, so the run never reaches the case that the row is about, and the test
  fails rather than pass without it. Seed 2 reached it and passed with the earlier reference-mix
  generator. Neither seed has been rerun with the corrected generator. A version that saturated
  stage I with a burst of Evicts from every cluster was tried and failed both seeds: stage I still
  had a free slot every few cycles, so no end pass waited 32 cycles.
- fault_portbuf_parity, seed 4, slice 0, W pointer fault forced in cycle 6273: in cycle 6274 the
  memory model sees WVALID fall or WDATA or WLAST change before WREADY. Expected (AXI in the safe
  state): a presented W beat stays valid and stable until its handshake, WSTRB alone may drop to
  zero.
- fault_portbuf_parity, seed 1, slice 1, AR pointer fault forced in cycle 6372: R beats in cycles
  6478 and 6479 for ARID 3, whose AR the scoreboard never saw at the port. Expected: no AR after the
  fence except one presented in cycle c.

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
