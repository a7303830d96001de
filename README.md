# Chuxiong-HN

Chuxiong-HN is a lockstep directory home node for a safety-rated SoC. Four address-interleaved
slices each keep a 16,384-entry inclusive snoop filter (1,024 sets of 16 ways, Hsiao SECDED per
entry), 64 transaction trackers and one AXI4 256-bit manager, and serve 8 coherent CPU clusters
and 4 I/O-coherent agents. Each slice runs its ordering logic twice, the shadow copy two cycles
behind, and compares every output before it leaves the slice. Line data never enters the two
copies: it is held once in the shell under a Hsiao (72,64) code that also covers its place, and
the copies send compared commands that say where each beat is written and when it leaves.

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
        monitors, snoop unit, AXI manager with its read queue
             |  read address (undelayed)                compared row writes
             v                                                   |
      +----------------------------------------------------------v---+
      |   tag RAM: 4 banks x 3 fakeram7_256x256, set index per word   |
      +---------------------------------------------------------------+
      |   line-data buffer: 2 banks x 6 fakeregfile_128x64, read-data |
      |   FIFO, (72,64) codecs at s_dat, R, W and m_dat               |
      +---------------------------------------------------------------+
                     APB registers, logs, counters (one window per slice)
```

The specification is `doc/interface.rst`, the design is described in `doc/architecture.rst` and
`doc/microarchitecture.rst`, the design review table is `doc/design_review.rst` and the test plan
is `doc/test_plan.rst`. Software sees the registers through `sw/chx_hn_regs.h`.

## Features that work now

- Line data held once in the shell (`chx_data_buf`): one line of two beats for every tracker and
  every write-back queue entry and a spare line (113 lines on 12 fakeregfile_128x64 macros, with
  the row index stored in every macro word), and an 8-slot read-data FIFO in a ring with a
  duplicated push pointer. Every 64-bit word carries 8 check bits of a Hsiao (72,64) code with the
  line, beat, word and a 2-bit generation (FIFO: slot and 2-bit lap) folded in as unstored bits,
  so a word read from the wrong row or left from an earlier use fails as a mismatch. The cores
  keep byte masks, line indices and a generation per line, send buffer write commands (bytes to
  take, read-modify-write per word), W commands and CompData commands naming FIFO slots, all
  compared, and swap lines between tracker and write-back queue entry at the move. Merges are
  read, corrected, merged and re-encoded at a fixed latency, with the last two writes forwarded.
  A single-bit error is corrected and logged at W and m_dat; an uncorrectable or mismatched word
  on its way to memory or in a merge is fatal (W beat with WSTRB zero); an uncorrectable FIFO word
  gives CompData FAULT and the slice carries on. Rows are poisoned after reset. R and B are
  registered once per copy in the tap.

- Full-size slice: 16-entry request buffer with per-agent order, issue choice with the bank ring
  and same-set rule. Stage I reserves an `m_snp` credit, and for a request that may read memory
  a read ID, a read-queue entry and an AR port-buffer entry, before it accepts a request (a
  read-class head with no read ID free is skipped for another agent's), so every first snoop or
  first AR reaches its port 8 cycles after acceptance (an AR queued behind one that memory has
  not accepted follows in the cycle after that handshake). Deferred snoops and late reads take only
  spare resources, with 32-cycle age holds. RetryAck and PCrdGrant use their own picks beside
  the issue pick, each round-robin within a class. Each class has at most four retries out (owed
  or granted and not yet resent), one in builds with fewer than 32 trackers; a refused request
  beyond that is held in the request buffer and accepted once its class admits it, oldest first
  per agent. A candidate that has been passed
  over for 32 cycles in which it could have issued but for its bank, set or turn becomes the
  urgent request, one at a time: it is promised a tracker, goes first whenever it can issue, and
  keeps other passes off its bank and off the last credit or read reservation it needs, so every
  such wait is bounded. A general retry left owed through 16 grant slots makes the general
  grant due, and until it goes, copy-backs are admitted only at the general bound, requests that
  end with Comp FAULT only above it, and copy-back grants wait, so a stream of copy-backs cannot
  hold a general grant back (outside a set rebuild, which waits for copy-backs). A copy-back retry
  left owed through 16 grant slots makes the copy-back grant due in the same way: it goes ahead of
  a general grant that is not due, and requests that end with Comp FAULT leave it its tracker, so
  a stream of them cannot hold it back. Evictions never take a tracker
  promised to a resend or the urgent request. The
  fabric keeps a reserve of request credits (a general first send goes only with 3 in hand, a
  copy-back first send with 2, a resend with any), so held requests never take the whole buffer
  and copy-backs and resends always reach the slice. The first `s_req` credit after reset comes
  late enough that the first request issues as at an idle slice. The
  reset sweep lasts one cycle per set and at least the 128 rows of the line-data buffer, so a build
  with fewer sets opens its credits only once every row is poisoned.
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
  exclusive CleanUnique and WriteUnique with EXOK and EXFAIL. A WriteBack clears other agents'
  monitors only when its pass plans a memory write.
- Every request flow of the specification: forwarding reads, the Owned state, two-phase
  ReadUnique and CleanUnique, CleanUnique served as ReadUnique, WriteBack with cancelled data,
  Evict, WriteUnique (full, partial, ordered), error completions for wrong-slice requests and
  AXI read errors, malformed flits consumed as errors (write data checked against its request's
  opcode, snoop answers checked against the allowed states, and a response that a waiting tracker
  cannot take consumed as malformed) and protocol-error reports for every flit, unmatched ones
  included. Responses and data beats are matched by their sender, so a flit from an agent that owes
  the tracker nothing is dropped and leaves the tracker and its data slot untouched.
- 64-entry tracker with a line CAM, hazard chains (including a link in the cycle the tail ends),
  waits on outstanding memory writes and on queued reads, and registered action ports, split into
  pool, match, check and port modules.
- Read queue (48 entries) in the AXI manager. When a read's AR is sent, first or late, the
  transaction moves to the queue and its tracker is released. The entry keeps line, way,
  requester, TxnID and granted state, sends CompData (or CompData FAULT on SLVERR or DECERR)
  named by home ID 64 plus the entry, and holds the line for stage D until the CompAck. The ARID
  goes back at the last R beat. The move hands the line's hazard chain over, queued reads enter
  the busy-way mask and the rebuild's quiet count, and the move and the entry's end are compared
  core outputs.
- Snoop unit with first-snoop priority, two-lane response collection and data slots that merge
  snoop and requester bytes in either order. AXI manager with 32 read and 16 write IDs and
  RREADY accounting. A 48-entry write-back queue takes each write with its data as soon as the
  data is complete, so the tracker is released without waiting for a write ID. It sends writes in
  arrival order and holds the line for stage D until the B response, and its ways enter the
  busy-way mask and the rebuild's quiet count. RREADY and BREADY stay low until the sweep ends.
- Lockstep shell: input tap, shadow reset delay, output delay, twelve compare groups, fence in
  the divergent cycle and fault line in the next, comparator enable after reset, AXI port
  buffers (AR 16 entries) with parity and duplicated pointers, checked at the edge before an
  entry is presented, with registered valids and a checked copy of the presented payload,
  deferred row writes. A W beat is presented once its AW is at the port or accepted, and a
  presented W beat whose own or whose AW's check fails keeps its valid but loses its strobes. Every core
  checker stops at the fence and at a pipeline injection, and stays stopped until its own copy is
  in reset.
- Fault manager: classification of the four fatal events, a ledger built only from compared
  events and port inputs that follows each read from its tracker into the read queue, a request
  mirror of 24 entries (the 16 request credits and 8 retries out, so it cannot overflow), and the
  safe state (queued reads answered without waiting for memory): owed PCrdGrants first, then error completions on
  `m_rsp` and `m_dat` side by side (later arrivals in batches), credits on every inbound
  channel, AXI valids kept until their handshake, write bursts completed with WSTRB zero, R and
  B always accepted.
- Fault injection over APB: array test (one or two bits of a chosen set and way, on the next row
  write or read), line-data array test (a pattern with one or two chosen code bits flipped written
  to the spare line and read back through the decoders into the logs), comparator test (recorded, or fencing), pipeline test (one input bit of either
  copy, after a cycle count or on the next PCrdGrant, snoop or acceptance).
- APB window per slice: control, status, first and seen fatal causes, interrupt enable and
  status (write 1 to clear) with `irq`, corrected, uncorrectable, AXI and protocol error logs
  with overflow (every failed R beat or B response is one AXI error), five saturating counters
  (CE_COUNT and UE_COUNT count entries, and a corrected way beside an uncorrectable one is logged),
  the quarantine table, parity on every configuration register, PSLVERR on unmapped offsets.
  FAULT_CAUSE keeps collecting causes after the fence, including causes 4 and 5 of the line data,
  whose words are logged (port, line address, beat, word, syndrome, mismatch) and counted in
  DCE_COUNT and DUE_COUNT with IRQ bits 5 and 6. Test hooks for port-buffer and
  configuration parity and for counter presets are named in the specification.

## Measured results

Figures below were measured in this checkout on one machine, loaded by other builds while they
ran. Targets are the requirements'. Top-level figures come from one run of the whole test list
on the integrated design.

| figure | target | measured | make target (test) |
|---|---|---|---|
| acceptance to first snoop or AR at the port | constant, at most 10 cycles | every one of 100,726 passes with a first snoop or AR on time over the 161 runs of the list with the line-data buffer, 0 missed; 100,011 at 8 cycles, the rest ARs queued behind an AR that memory had not accepted, each presented the cycle after that handshake (9 to 34 cycles, see known issues) | `test-top` (every test) |
| same, with ARREADY low for stretches and nearly full `m_snp` buffers | constant | 8 cycles, except ARs queued behind an AR that memory has not accepted | `test-top` (`latency_arready_low`, `latency_snp_full`) |
| clean, corrected and uncorrectable lookups | zero variance | same decision cycle and same first-snoop cycle | `test-sf-pipe`, `test-top` (`ecc_latency`) |
| divergence to fence | same cycle | same cycle | `test-top` (`divergence_fence`, `fault_safe_*`), `test-lockstep`, `formal` (`formal-fence`) |
| divergence to fault line | within 2 cycles | next cycle | same, and `formal-fence` |
| divergence to the last final response, random traffic | 64 cycles plus the memory bound (264 with the reference memory, 272 in `fault_rdq_random`) | worst 122 cycles (`fault_rdq_random`, reads in the queue at the divergence), 120 (`fault_portbuf_parity`), 114 (`inj_pipe_shadow_event`), 111 (`fault_safe_random`) | `test-top` (`fault_*`, `inj_*`, `quar_overflow_safe_state`) |
| same, requests retried before the divergence | 64 cycles plus the memory bound | 54 cycles with four retries owed (`fault_retries_owed`); unit test worst 94 cycles (writes and copy-backs only), 82 (up to 43 reads queued), 101 (request mirror full) | `test-top` (`fault_retries_owed`), `test-fault-mgr` |
| divergence placed in the compare cycle of a PCrdGrant | that cycle | that cycle, with the pipeline injection, also with 55 general trackers held by unanswered snoops (`divergence_at_grant`, `divergence_at_grant_hit`, `test-lockstep`) | `test-top`, `test-lockstep` (`inject_pipe`) |
| reset released from X with the shadow's delay line holding X, ASAP7 netlist of the reduced slice in Icarus | no false divergence, no X on any output after reset | every input but the APB select and enable X during the 4 reset cycles, then every output known and `fault` low in all 1,200 cycles, first `s_req` credit 75 cycles after release (about 8 minutes, 7.7 GB), on the netlist synthesized before the stage I rework and before the reset sweep waited for the line-data buffer's 128 rows; the bench now expects the first credit no earlier than 128 cycles after release (139 on the reduced RTL in Icarus), and was not rerun on a new netlist | `gate-reset` |
| same, full-size RTL in Icarus | same | pass, first credit 1,035 cycles after release | `rtl-reset` |
| top-level tests with slice 0 as its ASAP7 netlist (reduced sizes, 8-entry write-back queue, 493,386 cells) beside three RTL slices | traffic, a divergence and an array injection pass | all 9 runs pass (`smoke`, `divergence_fence`, `reset_x_no_false_divergence`, `random_mix` seeds 1 and 2, `fault_safe_force` seeds 1 and 2, `inj_array_double_read`, `inj_pipe_shadow_cycle`), as in `gates-rtl`; synthesis 17.3 minutes and 2.2 GB, flattening 2.8 minutes and 5.4 GB, testbench build 9.2 minutes and 6.9 GB, `random_mix` 122 s against 7.8 s in RTL | `gates` |
| owed general PCrdGrant while other agents stream copy-backs | within the bound of Trackers and classes, independent of how long the stream lasts | WriteBacks at full size: grant 89 cycles and resend accepted 96 cycles after the RetryAck, while the stream went on (`fair_grant_starve`); Evicts at 16 trackers: 28 and 32 cycles (`fair_evict_starve`); unit bench, longest grant wait 28 cycles at full size and 83 at 16 trackers beside Evicts, 36 beside Comp FAULT requests; a set rebuild that waits for a copy-back ends while a general retry is owed past 16 grant slots (`rebuild_grant_hold`) | `test-top`, `test-top-reduced`, `test-sf-pipe` |
| owed copy-back PCrdGrant while other agents stream requests that end with Comp FAULT | within the bound of Trackers and classes, independent of how long the stream lasts | credits back 12 cycles after each flit: grant 24 to 30 cycles and resend accepted 28 to 37 cycles after the RetryAck on seeds 1 to 4 at both sizes, within the test's bound of 46 `m_rsp` flits derived from the specification, with the stream still running (`fair_fault_starve`; the design before the hold sent no grant in 4,000 cycles); with four general retries owed as well, grant 37 to 48 cycles; unit bench, longest copy-back grant wait 26 cycles with `m_rsp` ready one cycle in 2 and 120 with one in 20, both sizes; a set rebuild whose WriteBack waits behind its cluster's Comp FAULT request while the copy-back grant is due ends at both sizes (`rebuild_fault_hold`) | `test-top`, `test-top-reduced`, `test-sf-pipe` |
| requests per cycle per slice, reference mix, 2-cycle link, hit lines drawn as in Reference traffic (first line that fits, scanning a list from a random start) | at least 0.85 | missed with this draw: minimum 0.810, median 0.815 over seeds 1 to 5 (`throughput_ref` and `throughput_link2`, which run the same body) | `test-top` (`throughput_ref`, `throughput_link2`) |
| same, 3-cycle link | at least 0.85 | missed: minimum 0.774, median 0.777 | `test-top` (`throughput_link3`) |
| same, every miss a memory read | at least 0.85 | missed: minimum 0.772, median 0.775 | `test-top` (`throughput_allread`) |
| same, dirty holders raised | at least 0.85 | missed: minimum 0.816, median 0.820 | `test-top` (`throughput_owned`) |
| Hsiao (42,35) and (72,64) H-matrices over GF(2), the (72,64) one with its 12 folded columns and the reset poison | single errors corrected, double detected, one folded-bit difference a mismatch | tag code 992 checks, data code 3,888 checks, all passed | `test-ecc` |
| Hsiao encoders and decoders of both codes, any data word and place | single errors corrected, double flagged, folded-bit difference a mismatch | proved (abc pdr) | `formal` (`formal-ecc`) |
| Murphi message model with the read queue, the write-back queue and the buffer-line swap: retry bound, held requests, the credit reserve, I/O agent exclusive pairs | no error, each run under 5 minutes | 1,022,444 states, no error, 76 s | `model` (`model-protocol`) |
| same, set rebuild with parking and SnpCleanInvSet | no error | 1,135,807 states, no error, 137 s | `model` (`model-rebuild`) |
| same, cluster exclusive monitors | no error | 729,444 states, no error, 55 s | `model` (`model-cluster-excl`) |
| same, the urgent request before acceptance at three trackers: wait counts, the promised tracker, the hold of the choice, the urgent request first in the pick and its last read reservation kept | no error, every kind of urgency reached | 546,722 states, no error, 63 s | `model` (`model-urgent`) |
| same, the grant hold at two trackers: a general grant that falls due, copy-backs held at the general bound and copy-back grants held back, none during a rebuild | no error, each of the three reached | 492,820 states, no error, 57 s, all three reached | `model` (`model-grant-hold`) |
| same, rebuild with the credit reserve switched off | the hang of design review row 45 | deadlock found in 356,795 states | `model` (`model-rebuild-hang`) |
| same, rebuild with the grant hold left on | the hang of design review row 120 | deadlock found in 280,823 states | `model` (`model-rebuild-hold-hang`) |
| same, read-queue entries ending at CompData instead of CompAck | an error | error found in 406 states | `model` (`model-rdq-early-end`) |
| Murphi pipeline model with both queues | no error | 512,000 states, no error, 47 s | `model` (`model-pipeline`) |
| stuck-at faults in either copy detected or never reaching an output (Kyupy, reduced slice) | at least 99%, no escape | random sample on the netlist before the reset of the port payload registers: 99.65% (±0.07% at 95%) of 24,573 of 1,035,190 faults over 3,987 cycles of three tests (`inj_array_double_read`, `regs_logs_counters`, `random_mix`), 8 escapes (AR and AW address bits with the valid low), 25.89% detected alone, toggle coverage of the sequence 30.1% of cell outputs; on the current netlist every fault of both copies' AR and AW address paths and of the comparator's AR and AW delay flops (1,664 faults, the eight earlier escape sites among them): 964 detected, 700 never reaching an output, 0 escapes | `kyupy` (sample), `fault_sim.py --select` (address list) |
| code coverage per RTL file, line and branch | at least 90% each | every one of the 46 files with points at or above 90% line and branch on the design with the line-data buffer (lowest `chx_scrub.v` 94.4% line, `chx_sf_decide.v` 97.8% branch, every other file 100% branch), totals 95.3% line, 94.7% branch, 94.1% toggle (toggles from unit runs only); 4 uncovered lines or branch points and 22 of 373 cover bins missed, each listed with its reason in the test plan; 43 minutes | `coverage` |
| mutants (deliberate test bugs) | 30 rows, survivors get a test or a proof, at most two waived | 127 rows in nine draws, all run in CI: 99 killed by unit tests, 4 shown equivalent by proofs (m114 and m124 by eqy, m72 and m80 by SymbiYosys miters), 2 waived, 22 lines gone, no survivor without a test or proof. The ninth draw (m126, m127) is on the lines of the copy-back grant hold | `mutants`, `mutants-equiv` |
| CI wall time on a clean clone, 8 cores | about half an hour | 1,394 s for `bash .ci/run` on a clean clone with an empty HOME of the commit before this row was written, 23 targets, all passed: longest `test-top` (1,332 s, 168 passed, 25 known-fail lines), `mutants` (1,181 s, 127 passed), `formal` (810 s) and `test-top-reduced` (705 s, 14 passed) | `.ci/run` |

Pools in `throughput_ref` of `make test-top` (seed 1, slice 0, 0.853 requests per cycle, with the
line-data buffer and the earlier generator, whose requests never met on a line), from the testbench monitor's `POOL` lines. The occupancy at 0.85 scales the
average by 0.85 / 0.853. The monitor still ends a read reservation in stage D and frees a read ID
one cycle after its last R beat, so its read-ID line reads high by the early returns. Every
tracker and every write-back queue entry owns one line of the line-data buffer at all times, so
the buffer's lines in use are the trackers' and the queue's lines plus the spare.

| pool | size | average | maximum | lifetime (cycles) | at 0.85 |
|---|---|---|---|---|---|
| general trackers | 55 | 17.1 | 25 | 25.8 | 17.1 |
| copy-back trackers | 59 | 2.0 | 8 | 13.5 | 2.0 |
| eviction trackers | 63 | 0.0 | 0 | none in the window | 0.0 |
| read IDs (AR sent or reserved) | 32 | 29.8 | 33 | 139.3 | 29.7 |
| read-queue entries | 48 | 32.9 | 39 | 140.4 | 32.7 |
| AR port-buffer entries | 16 | 3.6 | 8 | 17.0 | 3.6 |
| AWIDs | 16 | 11.9 | 16 | 123.1 | 11.8 |
| write-back queue entries | 48 | 12.6 | 20 | 130.8 | 12.6 |
| `m_snp` credits | 8 | 6.8 | 9 | 14.9 | 6.7 |
| request buffer | 16 | 9.9 | 15 | 11.7 | 9.9 |

The requirements' figures bound both ID pools. 32 reads of at least 122 cycles each (120 cycles
of memory and two R beats) carry at most 32 / 122 = 0.262 reads per cycle, and the reference mix
reads memory for about 25% of its requests (70% reads, 36% of them misses), which is 0.214 reads
per cycle at 0.85. 16 writes of at least 121 cycles carry at most 16 / 121 = 0.132 writes per
cycle, and the 0.098 writes per cycle measured here (11.8 / 121.0) are 11.4% of the requests. In
`throughput_link3` and `throughput_allread` the read IDs are full often enough that stage I finds
no read-class head it can issue, and those two tests miss 0.85.

Formal proofs (SymbiYosys), each at the size given. An undecided proof or a time-out fails its
target.

| proof | size | depth | engine | result | make target |
|---|---|---|---|---|---|
| ECC: every single-bit error corrected, every double-bit error flagged | (42,35) code | complete | abc pdr | proved | `formal-ecc` |
| port buffer: a presented entry is held until its handshake, credits never exceed the depth | 4 and 8 entries | complete | abc pdr | proved | `formal-port-buf-aw`, `formal-port-buf-w` |
| same | 16 entries (AR) | k-induction, depth 4 | smtbmc yices | proved | `formal-port-buf-ar` |
| fence and fault line | shell and fault manager, 8 trackers, 4 sets, 4 read-queue entries | k-induction, depth 6 | smtbmc yices | proved | `formal-fence` |
| directory row through stage D | 16 ways, 4 sets | complete | smtbmc bitwuzla | proved | `formal-dir-row` |
| tracker: no two live entries of a line outside a chain, no double allocation | 4 trackers, 4 ways, 4 sets | k-induction, depth 3, with invariants on the shape of the CAM and its chains | smtbmc yices | proved | `formal-tracker-prove` |
| same | 8 trackers, 4 sets | k-induction, depth 3, same invariants | smtbmc bitwuzla | proved (234 s, on the core before its line-data ports) | `formal-tracker-prove8` |
| two copies of the core on the same inputs from equal arbitrary states agree on every register and output | 8 trackers, 4 sets, 4 read-queue entries | k-induction, depth 1 | smtbmc bitwuzla | proved (360 s, on the core before its line-data ports) | `formal-copies-twins` |
| the tap gives the shadow the main inputs and reset two cycles late, and the comparator compares the same cycle | tap and comparator | complete | smtbmc | proved (under 1 s) | `formal-copies-align` |
| the two copies agree from reset | 8 trackers, 4 sets, 4 read-queue entries | BMC steps 0 to 22 of 30 passed, then time-out at 2,400 s | abc bmc3 | undecided, a failure | `formal-copies-bmc` (long) |

`make formal` runs the proofs that finish within minutes and their concurrent twins in
Verilator, the tracker's bound into the tracker testbench. The copies proof assumes a memory that
answers only bursts the core sent and agents that return credits only when owed.

Synthesis and timing (ASAP7 slow corner, 2.5 ns clock). `make sta STA_PARAMS="NUM_TRK 16 TRK_W 4
NUM_SETS 64 SET_W 6"` synthesizes a whole slice at the tests' reduced size (16 trackers, 64 sets)
with the hierarchy kept and times it with OpenSTA, with `rst_n` timed as logic and only its tree of
inverters and buffers (794 cells at this size) ideal. On the final design the slice is 469,104
cells, the ingress 27,512 of them in the main core and 27,686 in the shadow. The unit table below
is from an earlier run, with `rst_n` left out of timing, before the stage I urgent request and
its timing rework. With the line data in the shell the slice was 454,350 cells, against 789,405
while both cores held it:

| unit | cells with line data in the cores | cells now | flip-flops now |
|---|---|---|---|
| main core | 354,413 | 169,356 | 25,209 |
| of it, AXI manager (read queue, write-back queue, read data) | 209,087 | 67,681 | 10,258 |
| of it, snoop unit | 70,743 | 19,827 | 2,471 |
| of it, tracker | 30,511 | 31,465 | 3,821 |
| of it, SF pipeline | 24,130 | 23,610 | 5,861 |
| of it, ingress | 19,917 | 20,283 | 2,014 |
| of it, line map (line indices and generations) | none | 6,490 | 784 |
| shadow core | 354,571 | 171,069 | 25,209 |
| lockstep shell (W port buffer 18,389) | 47,042 | 42,995 | 9,209 |
| line-data buffer with the read-data FIFO and its codecs | none | 35,676 and 12 macros | 5,989 |
| fault manager (ledger) | 18,522 | 18,700 | not counted |
| tag RAM | 5,988 and 12 macros | 5,998 and 12 macros | 2 |
| fault injection | 5,326 | 5,533 | 117 |
| registers | 2,694 | 4,167 | 715 |

That is about 1.82 million cells for four slices at that size. A slice carries 12 fakeram7_256x256
macros (33.25 by 84.0 um, 33,516 um2 in all) and 12 fakeregfile_128x64 macros (8.36 by 33.6 um,
3,371 um2 in all). The flip-flops left in a core are headers, masks, line indices, the tracker and
queue state and the SF pipeline's words, none of them line data. Flip-flops were counted from the
synthesized netlist by cell name. The run took 20 minutes and 2.1 GB.

The final design misses the clock at this size by 199.8 ps: WNS -199.8 ps, TNS -119,719 ps (`make
sta` with the reduced sizes, 21 minutes). Before the urgent request of stage I the same run gave
WNS -259.2 ps.

| path | slack (ps) |
|---|---|
| line-data buffer sweep register (`u_data_buf/u_sweep/sweep_reg`) to the write masks of the data macros | -199.8 (the ten worst) |
| shadow tracker free count (`u_pool/free_count_reg`) through the admission rooms and the issue pick to the line map's generation registers | -96.7 |
| W port buffer hold register (`u_w_buf/hold_reg`) to `m_axi_wstrb` | -92.3 |
| shadow read-queue count (`u_rdq/count`) to the line map | -70.1 |
| shadow grant promise register (`u_grant/promised_reg`) to the line map | -55.8 |
| main grant promise register and main tracker free count to the fault-injection arm register (`array_armed_reg`) | -12.8, -11.6 |

`m_axi_rid` no longer reaches core logic before a register: R and B are registered in the tap.
The full-size slice is covered in the known issues.

## Known issues

Targets missed and features not yet built:

- The full-size slice misses 2.5 ns. `make sta` (44 minutes) gives 759,354 cells (ingress 28,206
  in the main core), about 3.04 million for four slices, and WNS -198.6 ps, TNS -130,182 ps. The
  worst paths run from the line-data buffer's sweep register to the write masks of the data
  macros. The worst paths of stage I run from the main tracker free count (-117.5 ps), from the
  urgent entry (-79.1 ps) and from the main core's accepted-request register (-61.9 ps) to the line
  maps' generation registers. Before the urgent request the same run gave WNS -424.8 ps.
- `make sta` of the commit before this one, run on another machine, gave the same WNS at both
  sizes but other cells, TNS and stage I paths (470,199 cells and TNS -218,604 ps at the reduced
  size, with the tracker free count to `array_armed_reg` at -191.8 ps; 759,639 cells and TNS
  -162,177 ps at full size). This design differs from that commit only in the grant logic. The
  cause of the difference was not found, so the cells, TNS and stage I figures above hold for the
  runs given here only.
- A second stage I rework (admission margin a cycle ahead, reservation needs decoded on arrival,
  the free count kept as a register) passed its unit tests but was not merged, because the whole
  top-level list could not be run on it in this round; the figures above are without it.
- Kyupy was not run on the current design: the recorded stimulus of 19 tests toggles 45.94% of
  the two cores' cell outputs against the 90% asked for, and one pass over it would take about 8.5
  hours. The line-data buffer proof (`formal-dbuf-prove`) has no concurrent twin in Verilator.
- The line-data path was synthesized and timed (tables above) but not laid out, and the
  gate-level and Kyupy figures describe the design before it. Its single points are listed in the
  microarchitecture (Single points): a word exactly four generations stale, a lost second write of
  a beat, and fold differences of three or more bits pass undetected.
- The write ID hold grows by the buffer read and the B register (about 123 cycles measured in
  `throughput_ref`).
- The RAM block (`chx_ram_block`, the tag RAM and the line-data buffer as one unit) did not reach
  a routed layout. Its first attempt (`make pnr-chx_ram_block`, 42,558 cells after synthesis with
  24 macros on a 352 um square die) stopped in clock-tree synthesis, where hold repair reached
  the flow's buffer limit after 13,019 buffers with the worst hold slack still at -206 ps. The
  cause is the clock insertion delay against the SDC's input minimum. An input is launched 200 ps
  (8% of the cycle) after the ideal clock edge, while after clock-tree synthesis the block's
  registers see the edge 802 ps late at WC (589 ps at BC) and the macro clock pins 490 ps late.
  The register tree has 7,114 sinks, eight buffer levels, a 207 ps root buffer and 276 um of
  average sink wire. The Liberty adds 50 ps of hold at every macro pin and about 25 ps at a
  register. Every input that reaches a register or macro pin through little logic fails hold
  by this margin: before repair 3,520 endpoints failed, worst -571 ps at WC (`tag_rd_en` to the
  tag RAM's bank register) and -267 ps at a tag macro address pin. The tag-RAM write, which failed
  at -551 ps on the macro data pins in the earlier tag-RAM layout, is now captured on the falling
  edge in `chx_ram_block` (778 flops: bank, index and 768 data bits) and meets hold by +349 ps at
  WC. The line-data buffer's own input registers (`sdat_in_reg`, `r_in_data_reg`, `cmd_take_reg`
  and the command registers) now dominate. Capturing them on the falling edge as well was not
  built, because in the slice several of these inputs come through the comparator gate and it is
  not yet timed whether they arrive within half a cycle. The second attempt was not started.
  Setup is not met either. The read-data FIFO decodes the slot of a CompData command onto
  `md_data` and `md_ce` within the cycle, which leaves 500 ps between the two 40% port budgets,
  and those paths were at -658 ps before repair, so setup repair for this block stops at
  -1.7 ns as for the other units with such paths. A first start without that margin was stopped
  after two minutes of floorplan repair to add it. `make test-ram-block-gates` runs the tag-RAM
  and line-data unit tests on the routed netlist, so with no routed netlist it has not run. It
  was tried on the netlist written after the floorplan stage instead, where the tag RAM passed
  (15 passed, 0 failed) and the line-data buffer passed 14 tests on each of seeds 1 to 3. The
  line-data run leaves out the eight tests that force or deposit into the buffer's registers,
  because the netlist keeps them as single bits under other names, and the bound checkers.

- Throughput misses 0.85 under the reference traffic on every seed. For a hit the generator scans
  its list of the lines that the clusters missed on from a random start and takes the first line
  that fits (Reference traffic in the specification), so requests of different agents meet on a
  line, and it keeps every share and hit rate within a point of the reference table (seed 1 of
  `throughput_ref` has ReadUnique at 62.9% hits, just past the point, and fails that check too).
  The figures below and the miss of 0.85 hold for this draw. A uniform draw from the lines that
  fit sends fewer ReadShared requests to lines with another agent's request or CompAck in flight,
  and it was not measured here.
  Over seeds 1 to 5 (`make test-top`): `throughput_ref` and `throughput_link2` minimum 0.810,
  median 0.815; `throughput_owned` 0.816 and 0.820; `throughput_link3` 0.774 and 0.777;
  `throughput_allread` 0.772 and 0.775. The slice sets the rate: the fabric held unused `s_req`
  credits in every run. Stage I spends 7% to 10% of its slots on replays of requests that met on
  a line, and finds no spare read ID in 4% to 12% and no spare `m_snp` credit in 5% to 11% of the
  cycles. The copy-back grant hold left all 25 of these figures unchanged (runs of this design).
  The general grant hold moved single seeds by up to 0.011 either way, which lowered the
  minimum and median of `throughput_owned` and `throughput_allread` on seeds 1 to 5 by up to
  0.005, while the means over seeds 1 to 13 stayed within 0.0001 or rose (see
  `dv/tests/failures.md`). With the earlier generator, which kept hits off lines with requests in flight,
  the same tests gave 0.851 to 0.858 for the reference, 2-cycle link and owned variants. The
  per-seed table is in `dv/tests/failures.md`, and every one of the 25 lines is a known failure.
- Comp responses of accepted transactions have no stated bound or order on `m_rsp`. In
  `fair_fault_starve` (credits back 12 cycles after each flit) some requests that end with Comp
  FAULT, accepted within 2 cycles of arrival, get their Comp only after the stream stops, up to
  about 800 cycles later (8 such requests at 16 trackers, 56 at full size, seed 1), while later
  Comps leave first; the Comps of other transactions would seem to wait the same way under a lasting
  `m_rsp` backlog, which was not measured. This was found and is not mended.
- The grant bounds of Trackers and classes are tested for one waiting agent at a time: the per-agent
  bounds (12 waits for a general retry, 8 for a copy-back retry at full size) with several agents
  owed in turn are not run. The copy-back grant hold is not in the message model, which sends no
  request that ends with Comp FAULT. `rebuild_fault_hold` holds `available` at exactly 5, and the
  full-size case of a granted resend waiting behind its own agent's Comp FAULT request during a
  rebuild is argued in the specification but not built. In the unit bench's coverage build
  (seed 1) the covers of an urgent Comp FAULT request while the copy-back grant is due, of Comp
  FAULT refused by the copy-back hold during a rebuild, and, at 16 trackers, of a due copy-back
  grant beside a ready general one were not reached; the top-level runs were not measured for
  them.
- The bound on the wait before acceptance (Pipeline and latency) is checked by the ingress
  checker's `a_urgency_cycles` and `a_due_wait` in every unit and top-level run, and by
  `fair_stream_starve`, whose waiting ReadUnique is accepted 42 cycles after arrival. Some of the
  mechanism was never reached: no run had a waited scrub step pass the urgent request's bank
  hold, the longest urgency seen was 7 counted cycles, and most urgencies came from the reduced
  unit bench, where the due count is 4. The Murphi message model holds the mechanism, without the
  bank hold and the `m_snp` credits, and finds no error (`model-urgent`); it counts no cycles, so
  the bound is not checked there.
- No slice and no unit reached a clean layout in two attempts. A slice is 431,439 cells even at
  16 trackers and 64 sets (16 trackers is the floor, because the ingress keeps nine in reserve),
  far past what routes in 20 GB, so `make pnr` lays out unit by unit, on the RTL as it was at the
  start of the second attempt. Results (`make pnr-report`):
  `chx_regs` routed with no DRC violation and hold met at both corners, but setup WNS -42.4 ps
  (TNS -682 ps) at the slow corner on the APB address to read data path, which crosses the unit
  with the 40% port budgets on both sides (the read data has since been registered in the RTL
  and was not laid out again); `chx_fault_inject` routed with no DRC violation and hold met, but
  setup WNS -108.8 ps (TNS -42,596 ps) on input-to-output paths such as `safe` to `wr_data_out`,
  at 10% utilisation for its 3,210 pins; `chx_tag_ram` ran out of hold buffers at clock-tree
  synthesis at the macro data pins (-551 ps, -331 ps after 5,207 buffers), and with hold repair
  skipped, detailed routing needed over 16 GB with three threads and was killed for memory, then
  ran too slowly with one (20% of the first pass in 45 minutes) and was stopped; `chx_fault_mgr`
  reached detailed routing at 40% and at 10% utilisation with 9,000 to 11,600 violations in the
  first pass and 11 to 12.7 GB, and was stopped to free memory; `chx_axi_mgr` and `chx_ingress`
  were not run again (`chx_ingress` was still in detailed routing with violations after 108
  minutes in the first attempt). No routed netlist has run a top-level test.
- The reduced slice misses the 2.5 ns clock (`make sta`, WNS -199.8 ps in the timing table
  above). Its worst paths are in the line-data buffer's reset sweep, which was not reworked.
- The gate-level top-level tests (`make gates`) run at an 8-entry write-back queue, because at
  its full 48 entries the reduced netlist passed 12 GB in Verilator's front end within 30 s on
  every attempt. The netlist is simulated through the cells' Liberty functions, flattened by
  Yosys, not through the ASAP7 Verilog cell models (the two were compared on one unit only, 20,000
  random cycles without a difference), and it was synthesized before the stage I rework. With 8
  queue entries the 16 write IDs are never all in use. `make gate-reset` still uses the 48-entry
  netlist of `make sta` from before the stage I rework, and an edit of only the sizes copy may
  not make the flow synthesize again.
- An AR queued behind an AR that memory has not yet accepted can only be presented in the cycle
  after that handshake. The specification and the latency check count that cycle as on time, so
  the 8-cycle figure holds for ARs only while memory accepts them (729 such ARs in the last full
  run).
- The safe state meets 64 cycles plus the memory model's response bound only because that bound
  is at least 55 cycles (unit test worst 101 cycles with the request mirror full).
- The proof that the two copies agree passed BMC steps 0 to 22 of 30 and then timed out, and the
  tracker proof at 8 trackers passed BMC steps 0 to 14 and then timed out; both are undecided, so
  `make formal-long` fails on them. The copies proof's assumptions exclude a memory that answers
  a burst the core never sent. The fence proof's compare groups leave out the move, read-queue
  release and ECC count groups, which only the copies harness compares.
- Kyupy's random sample has not been run on the current design. Its last figure (99.65%, 8
  escapes, each an AR or AW address bit shown with the valid low before and just after the first
  reset edge) comes from the netlist before the reset of the port flit registers and of the port
  buffers' checked copies. On the current netlist only the AR and AW address paths were simulated
  (1,664 faults, no escape, the eight earlier sites now detected), from a fault list that a
  script outside the repository picked by driven nets and instance paths, and the AW side covers
  the write-back queue's output register and its input cell, not the queue's storage. 77 faults
  of the earlier sample reach their copy's outputs undetected, each in payload bits whose valid
  is low in both machines (`make kyupy-explain`). Only 30% of cell outputs toggle in the
  sequence (the write-back queues hold 182,000 of the 403,000 that never do), every fault would
  take about 130 CPU-hours, so the figure rests on a sample, and a run needs about 10 GB.
- `make coverage` misses 22 of 373 cover bins (listed in the test plan). No test yet reaches a
  merge that meets a corrected word, an address or a generation mismatch, an array-test row
  mismatch, or the read queue full with no CompAck held, and `data_rmw_w_wait` never had W
  commands in both the cycle before and the cycle after its merge, so nothing shows that W reads
  waited for it. The merge bins read the core's `dbw_merge` output, which the microarchitecture
  names but the interface does not list as an observation point. The top level has no toggle
  coverage.
- `chx_slice.v` (1,138 lines) was not split: it is wiring only, 290 net declarations and 706
  connections by name between seven instances, with five `assign` lines, and its instance names
  are fixed by the specification's test hooks and observation points. Other files past 600 lines
  (`chx_lockstep.v` 1,032, `chx_tracker.v` 952, `chx_slice_core.v` 738, `chx_regs.v` 704,
  `chx_fault_mgr_ledger.v` 658) are long because of one port or connection per line; none has
  more than 300 lines once declarations, connections, comments and blank lines are left out.

Failing tests (in `dv/tests/tests.txt` as known-fail, which CI reports but does not fail on, each
with its short case in `dv/tests/failures.md`):

- `throughput_ref`, `throughput_link2`, `throughput_owned`, `throughput_link3`,
  `throughput_allread`, seeds 1 to 5: below 0.85, as above.

Weaknesses found by reasoning or in runs, not by a failing test:

- A forwarder that sends CompData but answers SnpResp leaves its read-queue entry holding the line
  until reset. Read-queue entries end one per cycle, so after a burst of CompAcks a line can stay
  held up to 48 cycles longer.
- The credit reserve is a rule for the fabric and every agent: general first sends need 3
  credits in hand, copy-back first sends 2, and resends and copy-backs must be able to pass a
  waiting general request. The slice does not enforce it. The ingress checker asserts its bounds
  (`a_general_first_bound`, `a_first_send_bound`), and a fabric that breaks it can still hang a
  rebuild. A cluster that sends SnpRespFwded without forwarding leaves its requester waiting,
  which the home cannot detect.
- The message model checks the
  reserve at a three-entry buffer with one general tracker, where a one-level reserve also
  passes, so it does not show design review row 50; that row rests on `rebuild_copyback_reserve`.
  No model has credits on channels other than `s_req`.
- A port buffer's presented payload survives one upset in the entry or in its checked copy,
  not two. The copies add 40 (AR), 39 (AW) and 290 (W) flip-flops per slice, and the payload mux
  behind the copy's parity tree has not been timed at full size.
- One even-parity bit per configuration register misses an even number of flipped bits, and an
  upset that sets an INJ_ARM bit still sends its one-cycle pulse. `ecc_multi_way` checks the
  per-entry counts and logs with flips in check bits only, so its syndromes do not depend on the
  H-matrix.
- A scrub step that has waited 32 cycles goes ahead of new requests, so it can hold a request back
  by a cycle before acceptance (the latency after acceptance is unchanged).
- `rebuild_end_saturated` reaches design review row 49 with 12 `m_snp` credits at the agents, a
  1-cycle link and 16-cycle memory, because with the usual settings the snoop credits and the
  `m_dat` beats keep stage I below saturation. Every end pass in the last run issued 35 to 37
  cycles after the eighth answer, so the check that only replays take cycles from 42 cycles on
  never had a cycle to judge, and a waiting request's reservations cannot be seen at the ports.
- CompData beat 0 of a queued read waits for R beat 1 (design review row 67) only while the
  read-data FIFO has room. When memory interleaves eight or more reads so that the FIFO holds only
  first beats, a first beat leaves alone, so an error on R beat 1 alone shows on CompData beat 1
  only, as the specification states (Misses).
- The scoreboard accepts either behaviour after an array injection until a broadcast confirms the
  quarantine, does not check that the one forwarder of a broadcast held the line in E, O or M, and
  drops probe events of the last two cycles before a divergence. After a fence the testbench's
  data check accepts a line whose two beats come from different writes, which is looser than the
  specification's per-byte rule. The throughput tests check the accepted mix against the
  reference table (each share within one point), and an Evict counts as a hit by construction.
- Two mutant rows are waived (the table's limit). Rows m80 and m72 survive and are shown
  equivalent by SymbiYosys miters (`make mutants-equiv`), not by eqy or mcy as the requirements
  name, because eqy matches registers one to one and the changed reset value is itself a register
  that differs. The proof of m124 runs at four trackers, because eqy's SAT run on the 4,096-bit
  mask at full size ended in an error. Rows m122 and m123 were paired by the draw script with a
  testbench that does not build their file, and run against `test-snpaxi`, which does.
- Yosys's `read_slang` wired together the arguments of a function called in a loop in the ingress
  (multiply driven nets, then an internal assertion in synthesis), which Verilator and slang did
  not flag. The ingress uses plain assignments there, and `make elab` is what caught it.
- The lockstep unit test kills m95 mainly through the quarantine entries of its stub cores, which
  are never reset and so differ between the copies, and the rows that leave a port open (m100,
  m101, m103) fail within a few cycles of reset because Verilator fills the open net with random
  values. The start-up test of one slice core is not part of `make coverage`.
- A stray R beat for an ID with no read outstanding makes the core send CompData and an AXI
  error event, after which the two copies' payloads differ, so the slice fences rather than
  corrupt data. The specification does not say whether such a beat should be dropped.
- The payload copies of the port buffers and the write-back queue were not timed (see the timing
  table).

## Build and test

The test command is:

```
make lint test elab formal mutants
```

`bash .ci/run` installs what it needs (ccache with apt-get when it is missing, and galois in a
virtual environment under `build/`) and runs the same targets, several side by side, ending with
a `N passed, N failed` line. The top-level tests and the mutants start first and share the cores.
It needs Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with its solvers, Verible,
Python 3 and make on the PATH. Verilator
builds go through ccache when it is installed (cache in `build/ccache`, `OBJCACHE=` turns it off).

| target | what it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on each unit, the core at full and reduced size, the registers and the whole node; `lint-style` fails on any file that `verible-verilog-format --verify` would change (flags in `mk/verible.flags`) and runs Verible's lint (rules switched off in `mk/verible.rules` and `mk/verible.mk`, each with its reason) |
| `test` | unit testbenches (SF pipeline with quarantine, scrub and exclusive cases, tracker at 8 entries, snoop and AXI, the start-up of one slice core, lockstep shell with fault injection, fault manager, registers, tag RAM, line-data buffer), the reference-model self-test, the Hsiao check over GF(2), the top-level test list `dv/tests/tests.txt`, four tests side by side, and the short list `dv/tests/tests_reduced.txt` on the whole node built at 16 trackers and 64 sets (`test-top-reduced`) |
| `elab` | Yosys reads the whole node and fails on any latch, combinational loop, undriven or multiply driven net |
| `formal` | the SymbiYosys proofs that finish within minutes (ECC, port buffers, fence and fault line, directory row, tracker at 4 entries) and their concurrent twins in Verilator; `formal-long` runs the tracker at 8 entries and the two-copies proof (not in CI) |
| `mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv` that have a recorded outcome and a unit test, each on a copy of the tree, checked against that outcome after the equivalence proofs of `mutants-equiv` (`make mutants-record` records what is seen) |
| `model` | the two Murphi models in `dv/model/`, the message model in eight configurations (needs `apt-get install rumur`, not in CI) |
| `synth`, `synth-report` | the ASAP7 flow with `syn/config.mk` (`CHX_TOP` selects the top), and the slow-corner setup paths after synthesis (not in CI) |
| `sta`, `gate-reset`, `rtl-reset`, `gates`, `gates-rtl` | the whole slice synthesized with its hierarchy and timed with OpenSTA at the slow corner, with the inverters and buffers that fan `rst_n` out taken as ideal and every other path from it timed (`STA_PARAMS` sets a reduced size); the synthesized slice started from X in Icarus; the RTL of the full-size slice in the same reset bench; top-level tests with slice 0 as the reduced netlist, or the same bench all in RTL (not in CI) |
| `pnr`, `pnr-report` | each unit of `PNR_UNITS` through the stock flow to a routed layout, and a report of setup and hold at both corners, power, cells, area, utilisation and DRC count that fails on any missing figure or missed target (not in CI) |
| `test-ram-block-gates` | the tag-RAM and line-data unit testbenches on the routed RAM block, cells flattened into their Liberty functions and macros on the project's models (not in CI) |
| `coverage` | unit and top-level testbenches built with Verilator coverage, every run merged, line, branch and toggle per RTL file and every cover bin reported by `dv/cov/cov_report.py` (not in CI) |
| `kyupy`, `kyupy-toggles`, `kyupy-explain` | stuck-at fault simulation of a reduced slice's duplicated pipeline with Kyupy, the toggle coverage of its input sequence, and the listed faults simulated again with their first differences (not in CI; needs Python 3.12 or later for Kyupy) |
| `format` | rewrites every RTL and testbench source with Verible and the project's flags |

## Layout

| folder | contents |
|---|---|
| `rtl/` | `chx_defines.vh`, `chx_hsiao.vh`, file lists, `core/` (one slice copy), `shell/` (lockstep shell, fault manager, fault injection, registers, slice, top), `ram/` (RAM block, tag RAM and the two macro wrappers), `sim/` (simulation models of the two macros) |
| `dv/` | `tb/` (class-based top-level testbench), `ref/` (directory model and scoreboard), `sva/` (bound checkers), `unit/` (unit testbenches), `formal/` (proof harnesses), `model/` (Murphi), `ecc/` (H-matrix generator and check), `cov/` (coverage report), `kyupy/` (fault simulation), `mutants/`, `tests/` |
| `doc/` | specification, architecture, design review, test plan |
| `syn/` | flow configuration, constraints, the timing and layout report scripts and the gate-level reset bench |
| `sw/` | register header |
