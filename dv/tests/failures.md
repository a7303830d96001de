# Top-level test failures

Each entry gives the test and seed, the cycle, what the specification expects and what the node did.

- First read or snoop leaves late under load. Every top-level test now checks every pass, with
  no pass left out while reads are open, ``ARREADY`` is low or ``m_snp`` credits are short.
  Expected: the first AR or snoop of a pass in cycle t+8, where t is its issue cycle (interface
  specification, pipeline and latency). Seen, in the scoreboard's cycle count:

  ====================  ====  =====  =====  =============  =========================================
  test                  seed  slice  issue  first out      case
  ====================  ====  =====  =====  =============  =========================================
  retry_general         1     0      1079   AR at +102     burst of misses, 44 late, up to +109
  retry_copyback        1     0      1079   AR at +102     same burst, 44 late
  latency_snp_full      1     2      5982   snoop at +12   m_snp credits short, 168 of 592 late, up to +52
  throughput_ref        1     0      1082   AR at +100     reference traffic, 295 of 5193 late
  ====================  ====  =====  =====  =============  =========================================

  An AR queued behind one that waits for ``ARREADY`` is due in the cycle after that one is taken.
  With that rule latency_arready_low, random_mix (seeds 1 and 2) and random_init pass.

  The specification holds such a pass in stage I until the first-snoop queue and the read queue
  can take it, so no accepted pass waits for ``ARREADY``, a read ID or an ``m_snp`` credit.

- Throughput below target. Tests throughput_ref, throughput_link2, throughput_link3,
  throughput_allread and throughput_owned, seed 1, slice 0, window of 8,000 cycles after a warm
  start. First acceptances per cycle are 0.781, 0.781, 0.752, 0.806 and 0.722 against 0.85. The
  request buffer is full all the time (the fabric never holds an unused ``s_req`` credit), about
  50 trackers are live on average (57 at most), all 32 read IDs are in use at peak, and the slice
  sends 550 to 760 RetryAck in the window.

- Divergence never lands on the grant's compare cycle. Test divergence_at_grant, seed 1, slice 0.
  A PCrdGrant of class 0 to cluster 1 is compared in cycle 4343 (port cycle 4344), and the
  shadow's ``s_req_valid`` is inverted at leads of 0 to 7 cycles before that cycle in eight
  rounds from reset. Expected: one round whose first divergent cycle is the grant's compare
  cycle, so that the fence of that cycle is seen to stop the grant (interface specification,
  safe state). Seen: the first divergent cycle falls 2 to 5 cycles after the force and lands 1
  to 5 cycles before or 3 cycles after the compare cycle (for example force 4340, divergence
  4342, grant compared 4343), and the grant's own compare cycle moves by a few cycles between
  rounds. In every round the outputs are low from the cycle after the divergence, the fault
  line rises in the next cycle and no PCrdGrant leaves the slice. This is a limit of the
  injection point, not a design fault.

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
- No force point for port-buffer and configuration parity errors. Tests fault_portbuf_parity,
  fault_cfg_parity and regs_cfg_parity, any seed. Expected: a testbench force that raises a
  parity or pointer error in one AXI port buffer of a chosen slice, and one that flips a stored
  bit of each configuration register (CTRL, SCRUB_INTERVAL, IRQ_ENABLE, INJ_ARRAY_SET,
  INJ_ARRAY, INJ_CMP, INJ_PIPE and the arm pulses), each named in the interface specification,
  section Observation points, so that the tests can check the safe state with causes 1 and 2.
  Seen: the specification lists no such signal, so the tests stop with an error at cycle 0
  after reset.

- No way to reach counter saturation. Test regs_counter_saturation, any seed. Expected: a
  specified way to preset a counter near 0xFFFFFFFF (a force point on the counter or a test
  write), so that saturation can be checked. Seen: counters can only be cleared, and 2^32
  events cannot be simulated.

Runs below are of this branch with the fault and register branches merged (no other change).

- Register injection and event ports unconnected in the merged slice. Every injection test and
  every fault_safe_random seed (1 to 6), for example inj_pipe_main_cycle, seed 3, slice 3, and
  divergence_at_grant_hit, seed 1, slice 0 (GRANT trigger armed, grant compare cycle 3978
  expected). Expected: the armed injection fires, the slice diverges and enters the safe state
  (interface specification, fault injection). Seen: no divergence within 1,000 to 3,000 cycles,
  and STATUS, IRQ_STATUS, the logs, the counters and the quarantine entries read non-zero values
  right after reset (for example STATUS 0x00000e21 and CE_COUNT 0x000005e0 on slice 1 in
  inj_array_single_write, seed 1, cycle 1516, where STATUS 0x00000101 and CE_COUNT 1 are
  expected). The build reports 38 unconnected pins on ``u_regs`` in the slice (the ``ev_*``,
  ``quar_*``, ``inj_*``, ``inj_fired``, ``cmp_test_seen`` and ``irq`` ports), so the
  register and injection results say nothing yet about either block on its own.

- Unmapped offsets answer without PSLVERR. Test regs_pslverr, seed 1, slice 0, cycle 1044:
  a write to offset 0x01C. Expected: PSLVERR high, read data zero and no change (interface
  specification, registers). Seen: PSLVERR low on every unmapped offset of every slice.

- Core checker fires after the safe state. Test fault_safe_force, seed 1, slice 0. The shadow
  input is forced, the divergence is at cycle 2524 and the fault line rises in 2525. Expected:
  the slice stays in the safe state until reset with every checker quiet. Seen:
  ``u_core_main.u_snoop.u_snoop_sva.a_rsp_credit_wrap`` fails in cycle 5145 and the simulation
  stops. Seed 2 passes with termination 105 cycles against a bound of 264.
- Exclusive tests not run against monitors. Tests excl_race, excl_intervening_write,
  excl_two_slices, excl_backinv and excl_silent_store, seed 1. The branch that builds the monitors
  in the tracker conflicts with the snoop-filter pipeline branch in ``chx_slice_core``, so the
  build of these tests has no monitors, and the specification says every exclusive store then
  fails. Expected: EXOK wherever the reference model's monitor holds (interface specification,
  exclusives). Seen: not run.

- Two texts of the exclusive rules disagree. The snoop-filter pipeline's and the tracker's
  versions of the interface specification, section Exclusives, differ in these cases, and the
  reference model follows the first until one text is chosen:

  ==========================================  =========================  ===========================
  case                                        snoop-filter pipeline      tracker
  ==========================================  =========================  ===========================
  status of home CompData for an exclusive    EXOK                       OK
  read
  failed exclusive CleanUnique                Comp EXFAIL, state E       Comp EXFAIL, state I,
                                              ignored, no CompAck        CompAck sent
  ReadShared granted E                        clears other monitors      no change
  exclusive CleanUnique, requester absent     passes as ReadUnique       fails
  own monitor after a passing store           not stated                 cleared
  ==========================================  =========================  ===========================

  The ReadShared row matters. With the tracker's text, an I/O agent reads X exclusively while no
  cluster holds it, cluster 1 reads X and is granted E, stores without telling the home, and the
  I/O agent's exclusive WriteUnique still passes and overwrites that store. This is the case of
  design review row 5 with a ReadShared in place of the exclusive read's own snoop. The message
  model finds it when the ReadShared rule is taken out of the monitor clearing (on a copy): the
  assertion that a passing exclusive store finds no later store of another agent fails after 15
  steps and 145,922 states (I/O exclusive ReadOnce from memory, cluster 0 ReadShared granted E,
  silent store, exclusive WriteUnique passes). The reference model takes the outcome of the
  absent-requester CleanUnique from the completion.

- Tag-error counters and logs do not follow the injections. Seed 1 on the merge of the
  snoop-filter pipeline, fault and register branches (interface specification, array test,
  counters, error logs). ce_writeback, slice 2, cycle 1216: after a row stored with one flipped
  bit is read, expected CE_COUNT 1 and CE_LOG set 90, seen CE_COUNT 0 and CE_LOG clear.
  ecc_latency, slice 1, cycle 2108: expected CE_COUNT 2 and UE_COUNT 2, seen 2096 and 0.
  ue_own_pass, slice 1, cycle 1214: expected UE_COUNT 1 and QUAR_COUNT 1, seen 0 and 2. Not yet
  settled whether the merge, the design or the register offsets in the test are at fault.
  ue_then_readunique, cycle 21603: no round of 16 showed a broadcast, so the error never hit the
  shared line's way, and no stale sharer was seen. ue_set_traffic and ue_two_sets not run.

- Protocol model with cluster exclusives runs past its limit. ``make model-protocol`` with
  exclusive pairs of cluster 0 as well as the I/O agent (constant CL_EXCL) passed about 820,000
  states without an error and was stopped by its 300-second time-out with about 67,000 states
  still queued. With the I/O agent's pairs alone it finishes: 1,007,175 states in 262 seconds, no
  error.
