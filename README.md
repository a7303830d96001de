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
        |        input tap        |         |   port registers, fence, compare   |<-+
        +----+----------------+---+         +---^----------------------------^---+
             |                |                  |                            |
             |          2-cycle delay      2-cycle delay                      |
             v                v                  |                            |
      +-------------+   +-------------+          |                            |
      |  main core  |   | shadow core |----------+----------------------------+
      +-------------+   +-------------+
        ingress, SF pipeline, tag codec, tracker, snoop unit, AXI manager
             |  read address (undelayed)                compared row writes
             v                                                   |
      +----------------------------------------------------------v---+
      |   tag RAM: 4 banks x 3 fakeram7_256x256, set index per word   |
      +---------------------------------------------------------------+
```

The specification is `doc/interface.rst`, the design is described in `doc/architecture.rst` and
`doc/microarchitecture.rst`, the design review table is `doc/design_review.rst` and the test plan
is `doc/test_plan.rst`. Software sees the registers through `sw/chx_hn_regs.h`.

## Features that work now

- Full-size slice: 16-entry request buffer with per-agent order, issue choice with the bank ring
  and same-set rule, tracker classes with RetryAck and class-tagged PCrdGrant.
- Eight-stage directory pipeline with no stall after issue, 16 Hsiao (42,35) decoders with
  in-line correction, stored set-index check, PLRU parity, pending-row bypass of the deferred
  row writes, tree PLRU with a busy-way mask and back-invalidation of victims.
- Every request flow of the specification: forwarding reads, the Owned state, two-phase
  ReadUnique and CleanUnique, CleanUnique served as ReadUnique, WriteBack with cancelled data,
  Evict, WriteUnique (full, partial, ordered), error completions for wrong-slice requests and
  AXI read errors.
- 64-entry tracker with a line CAM, hazard chains (including a link in the cycle the tail ends),
  waits on outstanding memory writes and registered action ports.
- Snoop unit with first-snoop priority, two-lane response collection and data slots that merge
  snoop and requester bytes in either order. AXI manager with 32 read and 16 write IDs, an
  outstanding-write table and RREADY accounting.
- Lockstep shell: input tap, shadow reset delay, output delay, grouped comparator, fence in the
  divergent cycle and fault line in the next, comparator enable after reset, AXI port buffers
  with parity and duplicated pointers, deferred row writes, RREADY and BREADY held low until the
  compared `core_ready`.
- Fault manager: classification of the four fatal events, a ledger built from compared events
  and port inputs (tracker entries, a mirror of the request buffer, owed retries, port credits),
  and the safe state: error completions on `m_rsp` and `m_dat` side by side, owed PCrdGrants,
  credits on every inbound channel, AXI valids kept until their handshake, write bursts
  completed with WSTRB zero.
- Fault injection: array test (write or read target), comparator test (recorded or fencing) and
  pipeline test (count or GRANT, SNOOP, ACC trigger), verified in the shell unit test with the
  controls forced, because the registers do not drive them yet.
- APB registers (ID, CTRL, SCRUB_INTERVAL, STATUS, FAULT_CAUSE) with parity on configuration.

## Measured results

Figures below were measured in this checkout on one machine. Targets are the requirements'.

| figure | target | measured | make target (test) |
|---|---|---|---|
| acceptance to first snoop or AR, resource free | constant, at most 10 cycles | 8 cycles for every pass (160 of 160) | `test-top` (`latency_constant`) |
| same, under the reference mix | constant | 2,732 of 2,846 passes at 8 cycles, the rest 16 to 106 cycles (see known issues) | `test-top` (`throughput_ref`) |
| clean versus corrected-error lookup | zero variance | same decision in the same cycle | `test-sf-pipe` |
| divergence to fence | same cycle | same cycle | `test-top` (`divergence_fence`), `test-lockstep` |
| divergence to fault line | within 2 cycles | next cycle | `test-top` (`divergence_fence`), `test-lockstep` |
| divergence to the last final response of a request in flight at the divergence, at the agent | 64 cycles plus the memory bound | 41 to 44 cycles over seeds 1 to 5 (about 50 trackers live, 2-cycle links, no memory reads involved) | `test-fault-mgr` |
| same, for requests retried before the divergence (grant, resend, completion) | 64 cycles plus the memory bound | 314 to 327 cycles with about 100 retries owed | `test-fault-mgr` |
| divergence placed in the compare cycle of a PCrdGrant by the pipeline test | that cycle | that cycle in both GRANT rounds per seed | `test-lockstep` (`inject_pipe`) |
| requests per cycle per slice, reference mix, 2-cycle link | at least 0.85 | 0.42 | `test-top` (`throughput_ref`) |
| same, 3-cycle link | at least 0.85 | 0.36 | `test-top` (`throughput_link3`) |
| same, every miss a memory read | at least 0.85 | 0.46 | `test-top` (`throughput_allread`) |
| trackers, read IDs, write IDs in use (avg/max), reference mix | 64, 32, 16 available | 25.5/40, 14.7/28, 7.3/16 | `test-top` (`throughput_ref`) |
| Hsiao (42,35) H-matrix over GF(2) | single errors corrected, double detected | 992 checks passed | `test-ecc` |
| Murphi message model | no error | 1,007,175 states in 262 s, no error (I/O agent's exclusive pairs in) | `model` (`model-protocol`) |
| Murphi pipeline model | no error | 338,776 states, no error | `model` (`model-pipeline`) |
| stuck-at faults detected or unobservable (Kyupy) | at least 99% | not run | none yet |

Synthesis (`make synth`) and layout have not been run, so no timing figure exists yet.

## Known issues

Features not yet built:

- Exclusive monitors, the quarantine table with set rebuild (SnpCleanInvSet), the scrubber's
  background walk, syndrome logs and error counters. `irq` follows `fault` until
  recoverable-error interrupts exist.
- The injection registers and the compared error events are not connected to `chx_regs` yet:
  `chx_slice` ties the injection controls to zero and the new core event outputs
  (`ev_axi_err_id`, `ev_proto_err_*`, `ev_quar_overflow`, `quar_*`) to zero for both copies until
  those ports exist. FAULT_CAUSE shows three of the four cause bits (quarantine overflow is not
  readable).
- Coverage and formal targets, Kyupy fault simulation, synthesis and layout runs.
- The mutant run is not yet part of CI, because each of the 30 rows rebuilds its unit test and
  the whole run took over 30 minutes here. Rows m01 to m17 and m19 to m21 were run on this
  design and all were killed, but m08 and m16 ran while other builds were being stopped, so
  those two results are not trusted. Rows m18 and m22 to m30 have not run.

Failing tests and missed figures (all in `dv/tests/tests.txt` as known-fail, which CI reports
but does not fail on):

- Throughput is 0.36 to 0.46 requests per cycle per slice against 0.85. Once the general tracker
  reserve is reached, every new general request is retried while a retry is owed, so each
  request costs two `m_rsp` flits and the slice stays in retry mode. The testbench also starts
  the window cold and queues resends behind its backlog. One round of RTL fixes raised the
  figure from 0.29.
- In bursts of misses some first ARs leave 16 to 106 cycles after acceptance while reads wait for
  a read ID. The monitor counts the resource as free from a 16-cycle window, so it is not yet
  settled whether the design or the monitor is wrong (`retry_general`, `retry_copyback`,
  `throughput_*`). One first AR in `random_mix` seed 2 leaves at 9 cycles.
- `malformed_beat`: the design ends the write with Comp FAULT as specified, and the scoreboard
  still reports the malformed beat as an early release.
- The tracker unit test case in which a waiter that recorded no way of its own should take over
  the released head's way fails. It runs on its own as a listed known failure of
  `test-tracker`, and the other tracker cases run without it.
- `divergence_at_grant`: the forced divergence lands 1 to 5 cycles off the grant's compare
  cycle, so the corner case of a divergence in the grant's own cycle is not yet hit at the top
  level. Fence and fault timing hold in every round. The pipeline injection places it exactly in
  the shell unit test (`inject_pipe`).

Weaknesses found by reasoning, not by a failing test:

- A pass that finds an uncorrectable tag broadcasts its snoops but records no entry for the
  line, so until quarantine exists a later writer will not snoop that copy.
- A malformed requester beat can leave its good beat's bytes in a slot that also holds dirty
  snoop data, and those bytes reach memory. The tracker accepts any write opcode for any write.
- Requests that were retried before a divergence end only after a grant, a resend and an error
  completion, two `m_rsp` flits each, so with about 100 retries owed the last ends about 320
  cycles after the divergence in `test-fault-mgr`, against 64. Requests in flight end within
  44 cycles there. The top-level tests do not yet measure termination.
- A kept AXI valid keeps its payload even when a port-buffer parity error corrupted it, so a
  corrupt AR, AW or W beat that was presented in the fencing cycle still reaches memory.
- The ledger's mirror holds 20 requests. It relies on the ingress queueing at most two RetryAcks
  behind a freed buffer entry; a mirror overflow is only caught by an assertion.
- The fault manager's CompAck-expected marks are kept for the `drained` probe only; the
  fault manager takes and drops every inbound flit whatever the marks say.
- Both CompData beats carry FAULT only while memory interleaves at most seven read bursts.
- Flits whose TxnID names no tracker are dropped without a protocol-error event.
- Stage I, stage D and the comparator-to-port path are long for 400 MHz and have not been timed.
- The tracker unit test at full size builds slowly (about 190 MB of generated C++), which
  dominates CI time.

## Build and test

The test command is:

```
make lint test elab
```

`bash .ci/run` installs the Python packages it needs (galois, in a virtual environment under
`build/`) and runs the same targets, several side by side, ending with a `N passed, N failed` line. It needs
Verilator 5.052, slang, Yosys with `read_slang`, Python 3 and make on the PATH.

| target | what it runs |
|---|---|
| `lint` | Verilator `-Wall` and slang on each unit, the core at full and reduced size, and the whole node |
| `test` | unit testbenches (SF pipeline, tracker, snoop and AXI, lockstep shell with fault injection, fault manager, tag RAM), the reference-model self-test, the Hsiao check over GF(2) and the top-level test list `dv/tests/tests.txt` |
| `elab` | Yosys reads the whole node and fails on any latch, combinational loop, undriven or multiply driven net |
| `model` | the two Murphi models in `dv/model/` (needs `apt-get install rumur`, not in CI) |
| `mutants` | the deliberate one-line faults of `dv/mutants/mutants.tsv`, each on a copy of the tree (not yet in CI, see known issues) |
| `synth` | the ASAP7 flow with `syn/config.mk` (not in CI) |

## Layout

| folder | contents |
|---|---|
| `rtl/` | `chx_defines.vh`, `chx_hsiao.vh`, file lists, `core/` (one slice copy), `shell/` (lockstep shell, registers, slice, top), `ram/` (tag RAM and macro wrapper), `sim/` (simulation model of the macro) |
| `dv/` | `tb/` (class-based top-level testbench), `ref/` (directory model and scoreboard), `sva/` (bound checkers), `unit/` (unit testbenches), `model/` (Murphi), `ecc/` (H-matrix generator and check), `mutants/`, `tests/` |
| `doc/` | specification, architecture, design review, test plan |
| `syn/` | flow configuration and constraints |
| `sw/` | register header |
