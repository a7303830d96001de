# Top-level test failures

Each entry gives the test and seed, the cycle, what the specification expects and what the node
or testbench did. Every failing test below is listed as known-fail in `dv/tests/tests.txt`. The
results are from one run of the whole list on the final build (`make test-top`).

- Throughput below target. throughput_ref and throughput_link2 0.774, throughput_link3 0.741,
  throughput_allread 0.756, throughput_owned 0.671, against 0.85 (interface specification,
  Pipeline and latency). Every pass in these runs with a first snoop or AR sent it 8 cycles after
  acceptance. See the stage I table below. Before the fabric kept its credit reserve the figures
  were 0.759, 0.759, 0.717, 0.763 and 0.725. throughput_owned lost more than noise explains:
  seeds 2 and 3 gave 0.721 and 0.719 before and 0.680 and 0.701 with the reserve.

- rebuild_clean_unique seed 1, cycle 3621, slice 2, line 0x107e. Cluster 3's CleanUnique of the
  line waited at the fabric for credits, and the Evict of the line that cluster 3 sent for
  SnpCleanInvSet passed it (Evict at the port in 3616, CleanUnique in 3620, the Evict's Comp in
  3634). The interface specification allows this (Set rebuild, and the exception in Agent rules),
  and the node served the CleanUnique as ReadUnique with data from memory. The reference
  scoreboard reports AGENT_RULE, because it still treats the CleanUnique as a request sent while
  its agent's Evict of the line is open.

Protocol-error tests. These follow the interface specification, Malformed flits, which the RTL
does not yet implement for flits that name a live tracker:

- proto_unmatched_live_beat seed 1, slice 1, line 0x50a5. Agent 9 sends a NonCopyBackWrData
  pair (lane 1 set to 0xdead000000000001) to the DBID of agent 8's WriteUnique, whose own data is
  held back. Expected: both beats dropped and reported unmatched (REASON 5), Comp only after
  agent 8's beats, only agent 8's lane written. Seen: the beats are taken as the write data, Comp
  OK in cycle 1437 before agent 8 sent anything, memory gets agent 9's lane 1 and not agent 8's
  lane 0, and agent 8's own beats are then reported unmatched (PROTO_LOG 0x00052283, expected
  0x00051253). The first part, four stray beats to a ReadShared waiting for memory, passes.
- proto_snoop_answer_wrong_agent seed 1, slice 2, line 0x50aa. Cluster 2, which was not snooped,
  sends SnpResp I with the TXNID of the SnpSharedFwd held by cluster 0. Expected: dropped with
  REASON 5, the read waits for cluster 0's forward. Seen: taken as the answer, an AR in cycle 1215
  and CompData from the home in 1341 while cluster 0 still holds E (SWMR), and PROTO_ERR_COUNT 1
  instead of 2. Second part, line 0x50ae: cluster 2's second SnpResp to a WriteUnique's
  SnpInvalid is taken as cluster 3's answer, so Comp goes out in cycle 1597 before cluster 3
  answers and memory is written while cluster 3 holds S.
- proto_snoop_bad_state seed 1, slice 3, line 0x50b3. Cluster 4 answers SnpInvalid with SnpResp
  state S. Expected: REASON 1 in PROTO_LOG (0x00010041) and Comp FAULT once cluster 5 has
  answered. Seen: Comp OK in cycle 1313 and no protocol error. Line 0x50b7: cluster 6 forwards
  and answers SnpSharedFwd with SnpRespFwded state I. Expected: a REASON 1 report (PROTO_LOG
  0x00011063, PROTO_ERR_COUNT 2) and a normal end. Seen: the read ends normally but nothing is
  reported (PROTO_LOG 0 in cycle 1826).

## Stage I issue slots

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
