# Top-level test failures

Each entry gives the test and seed, the cycle, what the specification expects and what the node did.

- Malformed write beat hangs the transaction. Test malformed_beat, seed 1, slice 3. Agent 11
  sends WriteUnique to line 0x305f, gets DBIDResp and sends beat 1 with opcode CompData (4) at
  cycle 1062. Expected: the beat is consumed as a malformed match and the write ends with Comp,
  status FAULT, without writing its bytes (interface specification, malformed flits). Seen: no
  response at all, and the line stays locked, so a later WriteUnique and ReadShared to it never
  complete (watchdog at cycle 4061).

- First read leaves late with its resources free. Test throughput_ref, seed 1, slice 0. The pass
  of tracker 8 (line 0x109c28) is accepted in cycle 1056 and its AR first shows ARVALID in cycle
  1085, 29 cycles later. Trackers 4, 13, 18 and 23 show 11, 25, 21 and 17 cycles in the same burst.
  ARREADY is high in every cycle and fewer than 24 reads are outstanding. Expected: AR in cycle
  t+8 (interface specification, pipeline and latency; the read is held before acceptance if the
  read queue cannot take it). The same burst pattern appears in retry_general, retry_copyback and
  rready_credit_hold at cycles 1050 to 1071. In reset_mid_traffic, seed 1, the first request
  after the initial sweep (slice 2, tracker 4, line 0x1100e, accepted in cycle 1049) has its AR
  10 cycles after acceptance.

- Tracker checker a_evict_line_unheld fires. Test random_mix, seed 1, cycle 19881, slice 2, and
  seed 2, cycle 34439, slice 0 (u_tracker_sva). The simulation stops there.

- Throughput far below target. Tests throughput_ref, throughput_link2, throughput_link3,
  throughput_allread and throughput_owned, seed 1, slice 0. First acceptances per cycle are 0.28
  to 0.29 against 0.85, while the request buffer is full all the time (the fabric never holds an
  unused s_req credit) and at most 33 to 39 trackers and 19 to 23 read IDs are in use. Requests
  wait in the buffer from 1 to about 130 cycles between arrival and first acceptance (about half
  issue in the cycle after arrival), so the issue stage, not the tracker or read pools, limits
  the rate.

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
