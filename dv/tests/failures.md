# Top-level test failures

Each entry gives the test and seed, the cycle, what the specification expects and what the node
or testbench did. Every test below is listed as known-fail in `dv/tests/tests.txt`. The results
are from one run of the whole list on the final build (`make test-top`).

- Throughput below target. throughput_ref and throughput_link2 0.751, throughput_link3 0.721,
  throughput_allread 0.763, throughput_owned 0.709, against 0.85 (interface specification,
  Pipeline and latency). Every pass in these runs measured 8 cycles. See the stage I table below.
- Core checkers after the safe state. fault_safe_force seed 1 (cycle 5135, slice 0),
  fault_safe_random seeds 1, 2, 3, 5 and 6 (cycles 7021 slice 0, 18185 slice 3, 9919 slice 0,
  12519 slice 3 and 3655 slice 3) and divergence_at_grant_hit seed 1 (cycle 7367, slice 0): `a_rsp_credit_wrap` or `a_dat_credit_wrap` of the main core's snoop
  unit fires some cycles after the divergence. The fenced cores keep running and their credit
  counters are no longer fed, so these checkers should be disabled once the slice is fenced.
  Expected: no checker fires. Seen: the simulation stops at the assertion.
- Shadow-input force off the grant cycle. divergence_at_grant seed 1, cycle 2417: outputs are
  active in cycle c+2. The corner case is hit by divergence_at_grant_hit with the pipeline
  injection, and by `inject_pipe` in `test-lockstep`.
- Register cases. regs_logs_counters, seed 1, cycle 1195, slice 1: AXI_LOG reads 0x21 where the
  register model expects 0x23. regs_pslverr, seed 1, cycle 1044, slice 0: a write to unmapped
  offset 0x01C completes without PSLVERR (the register unit test sees PSLVERR for the same
  offset, so the top-level path is to be checked). regs_write_strobe (cycle 3700), scrub_ce (cycle
  4201) and scrub_ue (cycle 4204): no progress for 3000 cycles with 2 items outstanding.
- No force point. fault_portbuf_parity, fault_cfg_parity and regs_cfg_parity need a force point
  for a port-buffer parity or pointer error and for a stored configuration bit, and
  regs_counter_saturation needs a way to preset a counter. The specification names none yet.
- Core checkers after the safe state. fault_safe_force seed 1 (cycle 5135, slice 0) and
  fault_safe_random seeds 5 and 6 (cycles 12519 and 3655, slice 3): `a_rsp_credit_wrap` or
  `a_dat_credit_wrap` of the main core's snoop unit fires some cycles after the divergence. The
  fenced cores keep running and their credit counters are no longer fed, so these checkers should
  be disabled once the slice is fenced.
  Expected: no checker fires. Seen: the simulation stops at the assertion.
- Acceptance seen twice around a divergence. fault_safe_random seeds 1, 2 and 3 (cycles 3463,
  4006 and 4914): the scoreboard sees a request accepted again on a second tracker near the
  divergence and reports ACCEPT. Not yet settled whether the probe or the scoreboard is wrong.
- Register cases. regs_logs_counters, seed 1, cycle 1196, slice 1: after one read whose two R beats
  both carry SLVERR, AXI_LOG reads 0x21 and AXI_ERR_COUNT 1, where every failing beat is one error,
  so the register model expects 0x23 (OVERFLOW set) and 2 (interface specification, Interrupts and
  Error logs). regs_irq, seed 2, cycle 2802, slice 2: AXI_ERR_COUNT reads 2 after two such reads,
  expected 4. The node takes one error per burst.
- First request after reset one cycle late. regs_first_cycle_after_reset, seed 3, slice 3: reset
  released in cycle 1849, the first `s_req` credit at the port in 2877, and the ReadShared of set
  11 (tag-RAM bank 3) at `s_req` in 2878. It issues in 2880 (acceptance probe in 2881). Expected: issue in 2879, as at an idle slice (interface specification, Reset). The same
  check passes in fault_reset_safe_state seed 3 with a request to bank 1, so the bank hold against
  the last sweep pass (set 1023, bank 3) is the likely cause. reset_mid_traffic, seed 1, slice 0
  shows the same: reset released in cycle 2549, the first `s_req` credit in 3577, and the
  ReadShared of set 7 (bank 3) at `s_req` in 3578 issues in 3580 instead of 3579.
- Memory read given to the wrong request. fault_safe_random, seed 3, cycle 4129, slice 1, line
  0x3001025 (no fault on that slice): agent 2's ReadShared (sent in 3987) and agent 0's (sent in
  3991) meet, and the scoreboard gives the AR to agent 0's, so it reports ORDER when agent 2 gets
  its CompData from memory. The rule that picks the owner of an AR (exactly 8 cycles first, then
  the first arrival among those due behind a held AR) is still wrong for this case. The run
  before the exact rule had no error here, but it failed ue_set_traffic and ue_rebuild_traffic
  seed 1 by giving the read to a parked request.
- Lockstep unit test `port_buffer_parity` (`make test-lockstep`, every seed): after an AR or W
  port-buffer entry is corrupted, no fault line rises. The case passed with an eight-entry AR
  buffer and fails since the AR buffer has sixteen entries. It runs as a listed known failure and
  the other cases run on every seed with `+skip_port_buffer_parity`.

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
