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
