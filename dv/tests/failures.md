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
