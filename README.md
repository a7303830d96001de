# Chuxiong-HN

Chuxiong-HN is a lockstep directory home node for a safety-rated SoC. Four address-interleaved
slices each keep a 16,384-entry inclusive snoop filter (1,024 sets of 16 ways, Hsiao SECDED per
entry), 64 transaction trackers and one AXI4 256-bit manager, and serve 8 coherent CPU clusters
and 4 I/O-coherent agents. Each slice runs its ordering logic twice, the shadow copy two cycles
behind, and compares every output before it leaves the slice.

```
          s_req s_rsp(x2) s_dat                 m_snp m_rsp m_dat      AXI4 AR/AW/W  R/B
             |     |       |                      ^     ^     ^           ^          |
             v     v       v                      |     |     |     port buffers     |
        +-------------------------+         +------------------------------------+  |
        |  input tap, injection   |         | port registers, fence, compare     |<-+
        +----+----------------+---+         +---^----------------------------^---+
             |                |                  |        fault manager       |
             |          2-cycle delay      2-cycle delay  (ledger, safe state) |
             v                v                  |                            |
      +-------------+   +-------------+          |                            |
      |  main core  |   | shadow core |----------+----------------------------+
      +-------------+   +-------------+
        ingress, SF pipeline, quarantine, scrubber, tag codec, tracker, exclusive
        monitors, snoop unit, AXI manager
             |  read address (undelayed)                compared row writes
             v                                                   |
      +----------------------------------------------------------v---+
      |   tag RAM: 4 banks x 3 fakeram7_256x256, set index per word   |
      +---------------------------------------------------------------+
                     APB registers, logs, counters (one window per slice)
```

The specification is `doc/interface.rst`, the design is described in `doc/architecture.rst` and
`doc/microarchitecture.rst`, the design review table is `doc/design_review.rst` and the test plan
is `doc/test_plan.rst`. Software sees the registers through `sw/chx_hn_regs.h`.

## Features that work now

- Full-size slice: 16-entry request buffer with per-agent order, issue choice with the bank ring
  and same-set rule. Stage I reserves an `m_snp` credit, and for a request that may read memory
  a read ID and an AR port-buffer entry, before it accepts a request, so every first snoop or
  first AR reaches its port 8 cycles after acceptance (an AR queued behind one that memory has
  not accepted follows in the cycle after that handshake). Deferred snoops and late reads take only
  spare resources, with 32-cycle age holds. RetryAck and PCrdGrant use their own picks beside
  the issue pick. Each class has at most four retries out (owed or granted and not yet resent);
  a refused request beyond that is held in the request buffer and accepted as soon as its class
  admits it, oldest first per agent. Evictions never take a tracker promised to a resend. The
  fabric keeps a reserve of request credits (a general first send goes only with 3 in hand, a
  copy-back first send with 2, a resend with any), so held requests never take the whole buffer
  and copy-backs and resends always reach the slice. The first `s_req` credit after reset comes
  late enough that the first request issues as at an idle slice.
- Eight-stage directory pipeline with no stall after issue, 16 Hsiao (42,35) decoders with
  in-line correction, stored set-index check, PLRU parity, pending-row bypass of the deferred
  row writes, tree PLRU with a busy-way mask and back-invalidation of victims.
- Set quarantine and rebuild: a four-entry table per core. A set with an uncorrectable entry or a
  row-address mismatch enters it, and a miss in a quarantined set broadcasts to every cluster and
  never reads memory. The rebuild tracker empties one set at a time: general requests to the set
  park behind it, holding their tracker but not their line or a buffer entry, while copy-backs
  run. Once the set is quiet, SnpCleanInvSet goes to all eight clusters, and after their answers
  a scrub pass writes the set all-invalid and it leaves the table. A set that finds the table
  full is a fatal fault. With every general tracker parked behind a rebuild, the credit reserve
  still lets the clusters' copy-backs in, so the rebuild ends.
- Scrubber: walks all sets at SCRUB_INTERVAL in issue slots nothing else uses (a step that has
  waited 32 cycles goes ahead of new requests), writes corrected rows back and quarantines a set
  with an uncorrectable entry.
- Exclusive monitors (one per agent), exclusive reads that never leave another agent unique,
  exclusive CleanUnique and WriteUnique with EXOK and EXFAIL.
- Every request flow of the specification: forwarding reads, the Owned state, two-phase
  ReadUnique and CleanUnique, CleanUnique served as ReadUnique, WriteBack with cancelled data,
  Evict, WriteUnique (full, partial, ordered), error completions for wrong-slice requests and
  AXI read errors, malformed flits consumed as errors (write data checked against its request's
  opcode, snoop answers checked against the allowed states, and a response that a waiting tracker
  cannot take consumed as malformed) and protocol-error reports for every flit, unmatched ones
  included. Responses and data beats are matched by their sender, so a flit from an agent that owes
  the tracker nothing is dropped and leaves the tracker and its data slot untouched.
- 64-entry tracker with a line CAM, hazard chains (including a link in the cycle the tail ends),
  waits on outstanding memory writes and registered action ports.
- Snoop unit with first-snoop priority, two-lane response collection and data slots that merge
  snoop and requester bytes in either order. AXI manager with 32 read and 16 write IDs, an
  outstanding-write table and RREADY accounting. RREADY and BREADY stay low until the sweep ends.
- Lockstep shell: input tap, shadow reset delay, output delay, twelve compare groups, fence in
  the divergent cycle and fault line in the next, comparator enable after reset, AXI port
  buffers (AR 16 entries) with parity and duplicated pointers, checked before an entry is
  presented, deferred row writes.
- Fault manager: classification of the four fatal events, a ledger built only from compared
  events and port inputs, and the safe state: owed PCrdGrants first, then error completions on
  `m_rsp` and `m_dat` side by side (later arrivals in batches), credits on every inbound
  channel, AXI valids kept until their handshake, write bursts completed with WSTRB zero, R and
  B always accepted.
- Fault injection over APB: array test (one or two bits of a chosen set and way, on the next row
  write or read), comparator test (recorded, or fencing), pipeline test (one input bit of either
  copy, after a cycle count or on the next PCrdGrant, snoop or acceptance).
- APB window per slice: control, status, first and seen fatal causes, interrupt enable and
  status (write 1 to clear) with `irq`, corrected, uncorrectable, AXI and protocol error logs
  with overflow (every failed R beat or B response is one AXI error), five saturating counters,
  the quarantine table, parity on every configuration register, PSLVERR on unmapped offsets.
  FAULT_CAUSE keeps collecting causes after the fence. Test hooks for port-buffer and
  configuration parity and for counter presets are named in the specification.

## Measured results

Figures below were measured in this checkout on one machine. Targets are the requirements'.

| figure | target | measured | make target (test) |
|---|---|---|---|
| acceptance to first snoop or AR at the port | constant, at most 10 cycles | 8 cycles for 69,519 of the 70,021 passes with one, over the 102 runs of the list; the other 502 are ARs queued behind an AR that memory had not accepted, each presented the cycle after that handshake (9 to 46 cycles, see known issues) | `test-top` (every test) |
| same, with ARREADY low for stretches and nearly full `m_snp` buffers | constant | 8 cycles, except ARs queued behind an AR that memory has not accepted (see known issues) | `test-top` (`latency_arready_low`, `latency_snp_full`) |
| clean, corrected and uncorrectable lookups | zero variance | same decision cycle and same first-snoop cycle | `test-sf-pipe`, `test-top` (`ecc_latency`) |
| divergence to fence | same cycle | same cycle | `test-top` (`divergence_fence`, `fault_safe_*`), `test-lockstep` |
| divergence to fault line | within 2 cycles | next cycle | `test-top` (`divergence_fence`, `fault_safe_*`), `test-lockstep` |
| divergence to the last final response, random traffic | 64 cycles plus the memory bound (264 with the reference memory) | worst 121 cycles (`fault_portbuf_parity`), 120 (`inj_cmp_fence`), 114 (`inj_pipe_shadow_event`), 113 (`fault_safe_random`) | `test-top` (`fault_*`, `inj_*`, `quar_overflow_safe_state`) |
| same, requests retried before the divergence | 64 cycles plus the memory bound | 54 cycles with four retries owed at the divergence, the retried ones ended within 50 (`fault_retries_owed`); unit test worst 63 cycles (mixed traffic) and 86 (writes only) with the retries out at their limit | `test-top` (`fault_retries_owed`), `test-fault-mgr` |
| divergence placed in the compare cycle of a PCrdGrant | that cycle | that cycle, with the shadow-input force and with the pipeline injection | `test-top` (`divergence_at_grant`, `divergence_at_grant_hit`), `test-lockstep` (`inject_pipe`) |
| requests per cycle per slice, reference mix, 2-cycle link | at least 0.85 | 0.784 | `test-top` (`throughput_ref`) |
| same, 3-cycle link | at least 0.85 | 0.758 | `test-top` (`throughput_link3`) |
| same, every miss a memory read | at least 0.85 | 0.762 | `test-top` (`throughput_allread`) |
| same, dirty holders raised | at least 0.85 | 0.675 | `test-top` (`throughput_owned`) |
| trackers, read IDs, write IDs in use (avg/max), reference mix | 64, 32, 16 available | 48.7/58, 25.1/32, 13.5/16 | `test-top` (`throughput_ref`) |
| Hsiao (42,35) H-matrix over GF(2) | single errors corrected, double detected | 992 checks passed | `test-ecc` |
| Murphi message model: retry bound, held requests, request buffer with the credit reserve, I/O agent exclusive pairs | no error, each run under 5 minutes | 992,271 states, no error | `model` (`model-protocol`) |
| same, set rebuild with parking and SnpCleanInvSet | no error | 888,206 states, no error | `model` (`model-rebuild`) |
| same, cluster exclusive monitors | no error | 770,102 states, no error | `model` (`model-cluster-excl`) |
| same, rebuild with the credit reserve switched off | the hang of design review row 45 | deadlock found in 214,320 states (parked request, held requests fill the buffer, the Evict finds no credit) | `model` (`model-rebuild-hang`) |
| Murphi pipeline model | no error | 338,776 states, no error | `model` (`model-pipeline`) |
| stuck-at faults detected or unobservable (Kyupy) | at least 99% | not run | none yet |
| mutants (deliberate test bugs) | 30 rows, survivors get a test or a proof, at most two waived | 58 rows: 40 killed, 2 waived, 15 lines gone, 1 no longer builds | `mutants` |
| CI wall time on a clean clone, 8 cores | about 10 minutes for lint, test and elab, half an hour with mutants | 20 min 15 s for `bash .ci/run` on a clean clone with an empty HOME and a cold ccache, all 17 targets passing; the longest targets were `test-top` (1,187 s, of which 844 s building the testbench beside the mutants; 97 passed and the 5 throughput tests failing as known) and `mutants` (774 s, 58 rows as recorded), which run side by side. Lint, test and elab alone miss the ten-minute aim | `.ci/run` |

Timing after synthesis (ASAP7 slow corner, 2.5 ns clock), each unit synthesized alone at full size
with `make synth CHX_TOP=<unit>` and read with `syn/report.tcl` (`make synth-report`). A whole
core or slice did not finish (see known issues). Port-to-port paths of a unit carry the SDC's 40%
input and output budgets, so for in-core paths the register-to-register slack is the figure that
counts.

| unit | cells | WNS / TNS at the unit ports (ps) | worst register-to-register slack (ps) |
|---|---|---|---|
| `chx_ingress` before the stage I rework | 16,095 | -2212 / -852,585 | -519 |
| `chx_ingress` now | 18,122 | -1518 / -413,455 | +130 |
| `chx_sf_pipe` | 25,027 | -254 / -7,792 | +1310 |
| `chx_lockstep` | 42,201 | -122 / -122 | +1726 |
| `chx_tracker` before matching by sender | 79,193 | not recorded | +1241 |
| `chx_tracker` now | 98,062 | -547 / -11,793 | +1176 |

The stage I rework moved the slow inputs (tracker free count, snoop and read rooms, replay offer)
to a final select in front of the tag-RAM address register, so the logic from the tracker's free
count to the read address went from 2.66 ns to 1.85 ns and from the snoop room from 2.02 ns to
0.81 ns. The worst `chx_ingress` endpoints now are `iss_snp_rsv` (-1518 ps), `iss_rd_rsv`,
`iss_class[0]` and `iss_req[12]`, all outputs that end at registers of other units and are timed
here against the 1 ns output budget. The comparator reaches the RAM write enable with +1132 ps
register to register. Adding the shell's bank mux and the macro setup to the stage I path by hand
gives about 2.15 ns against 2.45 ns, which is an estimate, not a measurement.

## Known issues

Targets missed and features not yet built:

- Throughput is 0.784 requests per cycle per slice in `throughput_ref` and 0.758 with a
  3-cycle link, against 0.85, after three rounds of work on stage I and the testbench agents. A
  request that may read memory reserves a read ID and an AR entry before acceptance, 75% of the
  mix may read while about 25% does, and the general class is near its limit. The credit reserve
  raised the reference figure (0.759 before) but lowered `throughput_owned` from 0.725 to
  0.675, which design review row 55 did not predict. The stage I idle-cause table in
  `dv/tests/failures.md` was measured before the bound on retries out.
- `make synth` of a whole slice or core has not completed in two attempts. Yosys's SHARE pass ran
  without end on `chx_slice` (now `-noshare` in `syn/config.mk`), and ABC's technology mapping of
  a flat full-size `chx_slice_core` ran for over an hour on a loaded machine without finishing.
  Units synthesized alone at full size meet 400 MHz register to register (figures above), but
  paths that cross units, the shell's bank mux and the macro setup are not timed.
- An AR queued behind an AR that memory has not yet accepted can only be presented in the cycle
  after that handshake. The specification and the latency check count that cycle as on time, so
  the 8-cycle figure holds for ARs only while memory accepts them (502 such ARs in the last
  full run, 140 of them in `latency_arready_low`).
- The safe state meets 64 cycles plus the memory model's response bound only because that bound
  is at least 55 cycles. With writes only, the unit test's worst case is 98 cycles, so 64 cycles
  alone is not met.
- Design review row 49 (a scrub step that has waited 32 cycles goes ahead of new requests, so the
  pass that ends a rebuild cannot wait without bound under saturating traffic) has no test of its
  own yet.
- Coverage, formal and Kyupy fault-simulation targets and the layout run are not done.

Failing tests (in `dv/tests/tests.txt` as known-fail, which CI reports but does not fail on, each
with its short case in `dv/tests/failures.md`):

- `throughput_ref`, `throughput_link2`, `throughput_link3`, `throughput_allread`,
  `throughput_owned`: below 0.85, as above.

Weaknesses found by reasoning or in runs, not by a failing test:

- The credit reserve is a rule for the fabric and every agent: general first sends need 3
  credits in hand, copy-back first sends 2, and resends and copy-backs must be able to pass a
  waiting general request. The slice does not enforce it. The ingress checker asserts its bounds
  (`a_general_first_bound`, `a_first_send_bound`), and a fabric that breaks it can still hang a
  rebuild. A cluster that sends SnpRespFwded without forwarding leaves its requester waiting,
  which the home cannot detect.
- The Murphi message model checks the reserve at a three-entry buffer with one general tracker,
  where a one-level reserve also passes, so it does not show design review row 50; that row
  rests on `rebuild_copyback_reserve`. The rebuild run leaves out WriteUnique, exclusives and
  ordered writes, and no model has credits on channels other than `s_req` (row 52 rests on
  `rebuild_snoop_traffic`).
- A port-buffer entry upset while its valid already waits for a handshake can still reach memory
  once with the wrong payload. After a corrupted AW, W beats that ran ahead of it stay at memory
  without their AW until reset. The AXI valids now pass through the entry's parity check, a path
  from the parity trees to the port that has not been timed.
- Only the snoop unit's credit checkers and the ingress's agent-side checkers stop at the fence or
  at a pipeline injection. Other core checkers could still fire in a fenced slice, though none did
  in the runs listed here.
- The ledger's mirror holds 20 requests and relies on RetryAcks and grants sharing the core's
  four-entry response queue; an overflow is only caught by an assertion.
- One even-parity bit per configuration register misses an even number of flipped bits, and an
  upset that sets an INJ_ARM bit still sends its one-cycle pulse. CE_COUNT counts passes, not
  entries, and a corrected way beside an uncorrectable one is not logged.
- A scrub step that has waited 32 cycles goes ahead of new requests, so it can hold a request back
  by a cycle before acceptance (the latency after acceptance is unchanged).
- Both CompData beats carry FAULT only while memory interleaves at most seven read bursts.
- `a_hold_only_at_bound` fired once in `throughput_ref` on a build of an intermediate version and
  did not recur after it was rewritten per entry; its cause was not found.
- The scoreboard accepts either behaviour after an array injection until a broadcast confirms the
  quarantine, does not check that the one forwarder of a broadcast held the line in E, O or M, and
  drops probe events of the last two cycles before a divergence. Only `fault_safe_random` and
  `fault_portbuf_parity` among the fault tests fail on the directory model's reports. After a
  fence the testbench's data check accepts a line whose two beats come from different writes,
  which is looser than the specification's per-byte rule.
- Two clusters answering one snoop with dirty data would share the data slot's snoop byte mask.
  Agents that follow the rules cannot do this, and the tracker does not flag it.
- `chx_tracker.v` (about 1,300 lines), `chx_lockstep.v` and `chx_slice.v` are past the 600-line
  split that the house style asks for. The tracker's worst port path is new: from an inbound
  response's opcode (`ev_rsp_op`) through the matching by sender to the data slot's write enable
  (`slot_wr_valid`), about 1.0 ns inside the tracker between the SDC's input and output budgets.
  It runs from a register of the snoop unit to a register of the slots, and that whole path has
  not been timed.

## Build and test

The test command is:

```
make lint test elab mutants
```

`bash .ci/run` installs what it needs (ccache with apt-get when it is missing, and galois in a
virtual environment under `build/`) and runs the same targets, several side by side, ending with
a `N passed, N failed` line. The top-level tests and the mutants start first and share the cores.
It needs Verilator 5.052, slang, Yosys with `read_slang`, Python 3 and make on the PATH. Verilator
builds go through ccache when it is installed (cache in `build/ccache`, `OBJCACHE=` turns it off).

| target | what it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on each unit, the core at full and reduced size, the registers and the whole node |
| `test` | unit testbenches (SF pipeline with quarantine, scrub and exclusive cases, tracker at 8 entries, snoop and AXI, lockstep shell with fault injection, fault manager, registers, tag RAM), the reference-model self-test, the Hsiao check over GF(2) and the top-level test list `dv/tests/tests.txt`, four tests side by side |
| `elab` | Yosys reads the whole node and fails on any latch, combinational loop, undriven or multiply driven net |
| `mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv` that have a recorded outcome, each on a copy of the tree, checked against that outcome (`make mutants-record` records what is seen) |
| `model` | the two Murphi models in `dv/model/`, the message model in four configurations (needs `apt-get install rumur`, not in CI) |
| `synth`, `synth-report` | the ASAP7 flow with `syn/config.mk` (`CHX_TOP` selects the top), and the slow-corner setup paths after synthesis (not in CI) |

## Layout

| folder | contents |
|---|---|
| `rtl/` | `chx_defines.vh`, `chx_hsiao.vh`, file lists, `core/` (one slice copy), `shell/` (lockstep shell, fault manager, fault injection, registers, slice, top), `ram/` (tag RAM and macro wrapper), `sim/` (simulation model of the macro) |
| `dv/` | `tb/` (class-based top-level testbench), `ref/` (directory model and scoreboard), `sva/` (bound checkers), `unit/` (unit testbenches), `model/` (Murphi), `ecc/` (H-matrix generator and check), `mutants/`, `tests/` |
| `doc/` | specification, architecture, design review, test plan |
| `syn/` | flow configuration, constraints and the timing report script |
| `sw/` | register header |
