Chuxiong-HN architecture
========================

Chuxiong-HN is the coherent home node of an automotive SoC. It is built as four identical slices
(``chx_slice``) under one top level (``chx_hn``). A slice owns one quarter of the line addresses
(PA[7:6]), holds the snoop filter for them, orders every request to them and talks to memory
through its own AXI4 manager. The slices share nothing but the APB port, so the top level is four
slice instances, an APB decoder and the per-slice fault and interrupt lines.

Inside a slice, everything that makes an ordering decision runs twice. The main copy of the
slice core sees the inputs at once and the shadow copy sees them two cycles later. Every output
of the main copy is delayed two cycles and compared with the shadow's output of the same cycle
before it reaches a port, the tag array or the registers. Storage that is too large to
duplicate is held once in the shell and protected by ECC: the tag array, and the line data that
passes through the slice. The cores decide everything about that data, where each beat is stored
and when it leaves, but never hold its bytes.

The ports, flits, agent rules and every outcome that a test can see are specified in the
interface specification. This document explains how the slice produces them. The contracts and
cycle-exact timing between the six core units are in the core microarchitecture note.

Slice organization
------------------

.. code-block:: text

                s_req s_rsp s_dat             m_snp m_rsp m_dat  m_axi
                  |     |     |                 ^     ^     ^      ^
                  v     v     v                 |     |     |  AXI port buffers
              +---------+-----------+      +----+-----+-----+------+---+
              |      input tap      |      |   comparator and fence    |<-- fault manager
              +-----+-----------+---+      +---^-----------------^-----+
                    |           |              |                 |
                    |      2-cycle delay  2-cycle delay          |
                    v           v              |                 |
             +-------------+  +-------------+  |                 |
             | main core   |  | shadow core |--+-----------------+
             +-------------+  +-------------+
                    |  read address (undelayed)           compared row writes
                    v                                              |
             +-----------------------------------------------------v---+
             |  tag RAM: 4 banks x 3 fakeram7_256x256, single port     |
             +---------------------------------------------------------+
             +---------------------------------------------------------+
             |  line-data buffer: 2 banks x 5 fakeregfile_128x64, and  |
             |  read-data FIFO: s_dat and R payloads in, W and m_dat   |
             |  payloads out, SECDED per 64-bit word, driven only by   |
             |  compared commands                                      |
             +---------------------------------------------------------+

==============================  ================  ========  ========================================
unit                            module            copies    job
==============================  ================  ========  ========================================
request ingress                 chx_ingress       per core  request buffer, issue choice, credits,
                                                            RetryAck and PCrdGrant, reset sweep and
                                                            scrub insertion
snoop-filter pipeline           chx_sf_pipe       per core  stages A to D, pending-row bypass, tag
                                                            match, PLRU, victim, directory decision
tag-array codec                 chx_tag_array     per core  SECDED decoders and encoders, set-index
                                                            and PLRU parity checks, inside
                                                            chx_sf_pipe
transaction tracker             chx_tracker       per core  64 entries, line CAM, hazard chains,
                                                            plan execution, replays, releases
snoop dispatcher and collector  chx_snoop         per core  ``m_snp``, ``m_rsp`` and ``m_dat``,
                                                            response collection, byte masks and
                                                            buffer write commands for data and
                                                            merge
AXI4 memory manager             chx_axi_mgr       per core  read and write queues, ID pools,
                                                            write-back queue, FIFO slots and W
                                                            commands for the R and W payloads
lockstep shell                  chx_lockstep      once      input tap, delay lines, comparator,
                                                            fence, AXI port buffers, W payload
                                                            checks
line-data buffer                chx_data_buf      once      line data of writes and snoops,
                                                            read-data FIFO, SECDED codecs,
                                                            merges, ``m_dat`` payload checks
tag RAM                         chx_tag_ram       once      four banks of three macros behind a RAM
                                                            wrapper
registers                       chx_regs          once      APB registers with parity
fault manager                   chx_fault_mgr     once      fatal-fault classification, fault
                                                            line, transaction ledger, safe-state
                                                            answers and AXI quiescing
fault injection                 chx_fault_inject  once      array, comparator and pipeline
                                                            injection
==============================  ================  ========  ========================================

``chx_slice_core`` contains the six core units and is instantiated twice (``u_core_main`` and
``u_core_shadow``). Neither copy holds line data (see `Line data`_). Configuration from the
registers enters both cores like any other input, so the shadow sees it two cycles late. Error
events, acceptance and release events leave the cores like any other output and are compared before
anything acts on them.

Directory pipeline
------------------

Every request, replay, reset-sweep step and scrub step is one pass through a single in-order
pipeline that issues at most one pass per cycle.

=====  =====  ================================================================================
stage  cycle  work
=====  =====  ================================================================================
I      0      pick a pass, allocate its tracker or answer RetryAck, drive the tag-RAM address
A      1      tag-RAM read of one whole set row
E      2      16 SECDED decoders with in-line correction, set-index and PLRU parity checks
M      3      merge of pending row writes, 16-way tag match, quarantine lookup
D      4      hazard checks, busy-way mask, victim, new row, directory transition, plan
O      5      first snoop or first read registered as a core output, row write issued
delay  6, 7   output delay line, comparison in cycle 7, row write reaches the RAM
port   8      first snoop at ``m_snp`` or first read at the AR port buffer output
=====  =====  ================================================================================

Nothing stalls after stage I. A corrected error costs no cycle, because correction is in line for
every pass, and an uncorrectable one does not stall either. The first snoop or read of a pass is
therefore at the port exactly 8 cycles after acceptance, against the specification's limit of 10.
Every condition that could delay it is settled in stage I, before the request is accepted: the
bank and set checks below, and a reservation of what the first snoop or read could use. A request
that arrives at an idle slice issues in the next cycle and leaves 9 cycles after arrival.

Stage I looks at the replay queue and at the oldest waiting request of each agent. Replays go
first, and agents take turns round-robin. Requests of one agent issue in arrival order, which the
16-entry request buffer keeps with an age matrix.

**Reservations.** A read-type request (ReadShared, ReadUnique, CleanUnique, ReadOnce) can start
with a snoop or with a memory read, and a WriteUnique with a snoop, but which one is known only
in stage D. Stage I therefore reserves an ``m_snp`` credit for every pass that could snoop, and a
read ID and an AR port-buffer entry for every pass that could read, before it issues the pass.
The snoop unit and the AXI manager each keep a four-bit shift register of the reservations held
by the passes in stages A to D. A pass may reserve when the credits (or free IDs and buffer
entries) in hand exceed that count. In stage D the pass either spends its reservation, because its
first snoop or read is loaded into the output register, or drops it. A request that cannot reserve
simply waits in the buffer, and a WriteBack or Evict behind another agent's head is not held up.

Deferred traffic (second-phase snoops, back-invalidations and reads after a failed forward) takes
only what no pass holds. It needs two spare credits, because stage I may reserve the last one in
the same cycle, or one spare while its age hold is set. The age hold is raised once a deferred
snoop or read has waited 32 cycles, and it stops stage I from reserving that resource until the
deferred one has gone. Within four cycles stage D carries no more first snoops or reads, so the
next returned credit or ID is the deferred one's.

**Retries beside the issue.** Beside the issue choice, a second round-robin choice looks at the
heads whose class has no tracker for them and moves one a cycle out of the buffer with RetryAck. A
grant engine sends at most one PCrdGrant a cycle. Both feed a four-entry queue towards ``m_rsp``,
so neither ever takes the issue slot. Owed retries count as taken trackers when a new request asks
for one (see `Transaction tracker`_). A class has at most four retries out (owed, or granted and
not yet resent), and one in builds with fewer than 32 trackers. Beyond that, a refused head stays
in the buffer as a held request, and so does any later request of the same agent and class, while
the agent's requests of the other class can pass. A held request is admitted like a head as soon as
its class has room, or gets RetryAck once the class is below that limit again. The buffer then
fills and the fabric runs out of request credits, which is the intended back-pressure. Counting the
promised trackers in the limit matters: with owed retries alone limited, 55 promised trackers can
hold available at 9 with the buffer full of held requests, and nothing moves again.

Held requests must never take the whole buffer, because some trackers free only after a request
arrives. The clearest case is a set rebuild with every general tracker parked: the rebuild waits
for the clusters' WriteBacks and Evicts, and a retried copy-back waits for its resend. We keep
that path open at the fabric rather than in the slice. The fabric sends a general first send only
with 3 request credits in hand and a copy-back first send only with 2, while a resend may use the
last one. At most 14 entries can then hold general first sends and 15 first sends of either class,
and the fabric lets copy-backs and resends pass general requests that wait for credits. The
ingress checker asserts both bounds. A retry beyond the bound for requests of the set under
rebuild was the other option, but the number of such retries out has no bound, and the safe state
would have to grant every one of them.

**Tag RAM.** A set row is 16 entries of 42 bits (35 data, 7 check) plus 15 PLRU bits and a PLRU
parity bit, 688 bits in all. The rows live in four banks selected by PA[9:8]. Each bank is three
``fakeram7_256x256`` macros side by side, so one 768-bit word holds a row. Each macro word also
stores the 10-bit set index of its row.

=====  ==============  ================  ==============================
macro  row bits held   word bits of row  word bits of the set index
=====  ==============  ================  ==============================
0      row[245:0]      245:0             255:246
1      row[491:246]    501:256           511:502
2      row[687:492]    707:512           717:708 (718 to 767 are spare)
=====  ==============  ================  ==============================

An entry holds the 22-bit tag (bits 21:0), the presence vector of the eight clusters (29:22), the
owner (32:30) and the state (34:33), followed by the 7 check bits (41:35). The I/O agents are
never snooped and are not in the presence vector.

Stage E checks all three stored set indices against the set being read. A mismatch means that a
macro delivered the wrong row (an address-decoder fault), and it makes the whole row
uncorrectable. The set index is stored rather than folded into the check bits, because folding
ten address bits into seven check bits maps some multi-bit address faults to a zero syndrome.

The macros are single-port with no write mask, so every write is a whole row. Each pass reads its
bank at the end of cycle 0 and its compared row write reaches the same bank at the end of cycle
7. Stage I therefore never issues a pass to the bank of the pass issued seven cycles earlier. A
pass always writes its row back, which also writes back any entry it corrected, so correction
needs no extra cycle or port.

**Deferred writes and bypass.** A row write reaches the RAM six cycles after it is decided, so a
pass can read a row that older passes have already changed. Each core keeps the rows decided
by its last six passes with their set index, and in stage M a pass replaces the RAM row with the
youngest pending row of the same set. The main and shadow copies hold the same pending rows two
cycles apart, so they merge identically. The tightest case is a read two cycles after a write to
the same set, where the RAM still holds the old row and the bypass supplies the new one. Stage I
never issues two passes to one set in consecutive cycles, because the younger pass would reach M
before the older one's decision is registered.

**ECC.** Each entry uses a Hsiao (42,35) code. Its 35 data columns are exactly the 35 weight-3
columns of seven rows, so every check bit is the XOR of 15 data bits and every syndrome bit the
XOR of 16 bits. A syndrome of weight 3 names the data bit to flip and weight 1 names a check
bit. Any other nonzero syndrome (even weight, or weight 5 or 7) is uncorrectable.
``dv/ecc/gen_hsiao.py`` generates the table and ``dv/ecc/check_hsiao.py`` checks it over GF(2)
with galois.

The encoder, the syndrome trees and the comparator's reduction are built from the binary-field
results of the reference thesis on finite-field arithmetic architectures ("Design of
finite-field arithmetic architectures in VHDL with applications in elliptic-curve
cryptography", in Spanish). Its section on addition
in binary fields gives addition as XOR with no carry, so each check and syndrome bit is a balanced
tree of two-input XORs, four levels deep for 15 or 16 inputs. Its chapter on the 192-bit
polynomial multiplier (the section on the design of the multiplier) shows that partial results
that do not overlap can be concatenated instead of added, which cuts an adder tree of n squared
rows to 2n-1. We use the same regrouping in the comparator: the per-channel mismatch groups cover
disjoint bits and are concatenated, so only the final OR reduction is a tree. The thesis' elliptic
curve and FPGA material binds nothing here.

**Set quarantine.** A pass that finds an uncorrectable entry or a set-index mismatch writes the
bad ways as invalid in its new row, so no later pass can read a bad entry as good through the
bypass or the RAM. In the same cycle, stage D puts the set into a small quarantine table in each
core (``chx_sf_quar``, 4 sets). Once a way has been dropped, a miss in that set proves nothing,
because the line may have been in the dropped way. So while a set is quarantined, any request
that misses its valid ways is treated as held by every cluster. It broadcasts its snoop to every
cluster but the requester, never reads memory on the strength of the miss, and records no entry.
The pass that found the error does the same for its own lookup. Hits are served as usual.

Stage M looks the set up in the table and registers the answer for D. A set entered at the end
of cycle 4 of one pass is visible to the pass in M one cycle later, which is the pass issued two
cycles behind it. That pass takes the row from the pending writes, with the bad way already
invalid and no error flag, so the table is what tells it that the set is quarantined. Passes to
one set are never issued in consecutive cycles, so no younger pass needs a bypass of the table.
A set that must enter a full table raises ``ev_quar_overflow``, which is fatal in the shell.

**Set rebuild.** The highest tracker is kept for the rebuild and is never allocated to anything
else. When it is idle, ``chx_sf_quar`` starts the rebuild of the oldest waiting entry. From then on
D parks every general pass of that set: the request keeps its tracker but gives up its line in the
CAM and records no way, so a copy-back of one of its lines is never chained behind it. A parked
chain head hands its line to its successor, which replays and parks in turn. Copy-backs are never
parked. Once only copy-backs are active in the set, SnpCleanInvSet goes to all eight clusters, and
each one writes back or evicts every line it holds in the set with ordinary WriteBack and Evict
requests before it answers. After the eighth answer the scrubber asks for the clear pass, which
writes the row all-invalid with good check bits. The rebuild tracker is then released, the set
leaves the table and every parked request replays.

**Decision stage.** Stage D is where passes are serialized. A tracker is allocated in I, but its
line enters the tracker's line CAM only in D, and D compares against the CAM as it stands after
the previous cycle. A pass whose line is already active joins the tail of that line's hazard chain
and ends without touching the row. When the transaction at the tail is released in the same cycle,
the release logic sees the new link and moves the waiter to the replay queue at once.

Exclusives are decided here as well. An exclusive CleanUnique or WriteUnique asks the tracker
whether the requester's monitor still holds the line (``excl_hold``, from registered monitor
state). If it does not, the pass changes nothing and its plan only answers EXFAIL. The plan also
tells the tracker when to set the requester's monitor (an exclusive read) and when to clear other
agents' monitors (a write or a unique grant). An exclusive read of a line listed as unique uses
SnpSharedFwd, so no other agent is left unique.

D also asks the AXI manager whether a write to the line is in flight. Such a pass enters the CAM
as head and waits for that write's B response before it replays, because neither a read nor a
second write may pass it. Victims are chosen by tree PLRU among the ways that no active
transaction uses (the busy-way mask), after any invalid way. An evicted line gets its own
eviction tracker, registered in the CAM in the same cycle, so a later pass for that line waits
behind the back-invalidation. If every way is busy, or no eviction tracker is free, the pass ends
and the request replays.

**Reset sweep and scrubber.** After reset the pipeline writes every row as all-invalid with good
check bits, one pass per cycle, before any credit is returned. Consecutive sets fall in
different banks, so the sweep takes 1,024 cycles and a few more for the pipeline to drain. In
normal operation the scrubber (``chx_scrub``), enabled by a register, asks stage I for a pass to
the next set once SCRUB_INTERVAL cycles have passed since its previous one, and walks all sets in
order. Stage I takes the request in a cycle where nothing else issues, and puts a scrub step that has
waited 32 cycles ahead of new requests (never of replays), so the clear pass of a rebuild has a
bound under saturating traffic. A scrub pass carries no tracker and makes no decision. It reads its row,
corrects it, and writes it back, so a single-bit error is removed from the array and the next
read finds the row clean. An uncorrectable entry found by a scrub pass quarantines its set like
any other pass, before a request reads the set again.

Transaction tracker
-------------------

The 64 entries are one pool with reserves. General requests (ReadShared, ReadUnique,
CleanUnique, ReadOnce, WriteUnique) leave 9 entries free, copy-backs (WriteBack, Evict) leave 5,
evictions leave 1 and the rebuild of a quarantined set may take the last. So copy-backs can always
drain while every general entry waits on snoops, evictions can always start, and a rebuild can
always run. Ingress counts the retries owed per class, and up to four of them hold trackers: a new
request of a class is admitted only while the pool has room for it beyond the held ones (a general
request also leaves room for the owed copy-backs). A long list of owed retries drains at the rate
``m_rsp`` can carry grants, without refusing every new request meanwhile. Otherwise it gets
RetryAck, or is held while its class is at its limit of retries out, and a retry is counted
for that agent and class. PCrdGrants go out round-robin per class whenever an
entry of the class is free, each one reserving an entry for the resend. Once enough entries are
free, new requests are admitted directly again, so a slice does not stay in retry mode.

Each entry records the requester, TxnID, opcode, line, set and way, chain link, the plan that
stage D wrote, expected snoop responses and the AXI state. The tracker executes the plan: it
sends second-phase snoops, completions and late reads, and queues memory writes. It releases the
entry when every due item is done, which frees the entry, drops its CAM entry and moves its chain
successor to the replay queue. An ordered WriteUnique keeps its hazard until both its data is in
the write-back queue and its CompAck has arrived. A chained ordered write gets its DBIDResp only on its
replay pass, when it heads its chain, and its agent sends the next ordered write only after that
DBIDResp, so ordered writes of two agents cannot wait on each other.

Snoops and data
---------------

The dispatcher sends at most one snoop flit per cycle. The first snoop of a pass (stage O) has
absolute priority on ``m_snp`` and a credit reserved in stage I, so its latency is fixed.
Second-phase snoops and back-invalidations use the cycles and credits it leaves free. When one of
them has waited 32 cycles, stage I reserves no more ``m_snp`` credits until it has gone. The hold
acts before acceptance, so it changes no pass's latency.

The collector takes two response flits per cycle and one data beat. Each tracker keeps a vector of
the clusters that still owe it an answer and one of those whose snoop data has started, so an answer
or beat is matched by its sender, and a flit from any other agent is dropped and reported. A data
beat's header is matched by the tracker in the cycle after it arrives, and the snoop unit then sends
the beat's buffer write command, or none for a beat whose bytes are not kept. Every response that
can carry data has buffer space before its snoop is sent, and write data has it before DBIDResp is
sent, because every tracker owns a buffer line from the start, so ``s_rsp`` and ``s_dat`` never
block. Each tracker keeps two byte masks for its line, the bytes written by the requester and the
bytes written by snoop data, and the write commands follow from them, so partial write data and
dirty snoop data merge in either order, the requester's bytes winning (see `Line data`_).

Under the Owned state, a dirty holder hit by ReadShared keeps its line in O and forwards a clean
copy, and the snoop filter records the line as Owned. Memory is written only when dirty data
leaves the caches, by a WriteBack or by SnpRespData to an invalidating snoop. This removes the
memory write that a dirty downgrade would otherwise cost, which the write budget below needs.

Memory side
-----------

Each slice drives one AXI4 256-bit manager. A line is one INCR burst of two beats. Reads take
ARIDs from a pool of 32 and writes AWIDs from a pool of 16, so every outstanding transaction has
its own ID and no ordering between IDs is assumed. An ID is taken when its request enters the
port buffer and returned with the last R beat or the B response. A partial write with no dirty
copy is sent with WSTRB and needs no read.

We keep memory latency out of the trackers. A read miss that held its tracker through the
120-cycle round trip made the tracker pool the limit on throughput (48.5 of 64 live at 0.75
requests per cycle), so every memory read now moves to the AXI manager's read queue when its AR
is sent, and its tracker is released. The queue has 48 entries, numbered apart from the 32 ARIDs.
An entry keeps the line, its set and way, the requester, its TxnID, the granted state and
whether a CompAck is due. It sends CompData from the R beats (CompData FAULT after SLVERR or
DECERR) and holds the line until the CompAck, or for a ReadOnce until its CompData has left.
CompData names the entry by a home ID above the trackers' (64 to 111), so a CompAck that comes
after the ARID has been reused still finds its own entry, which cannot be given away before that
CompAck. Stage I reserves an entry with the read ID and AR buffer entry, so a first read never
waits for one, and ``RREADY`` needs only FIFO room because every R beat already has its entry.

Stage D checks the read queue as it checks the tracker CAM and the write-back queue. A
pass whose line has a queued read waits for that entry to end and then replays, and the set and
way of every entry enter the busy-way mask, so a victim is never chosen under a read in flight.
The move hands the hazard chain over: a pass that chained behind the read's tracker, up to and
including the cycle of the move, waits on the read-queue entry once that tracker is released.
The rebuild's quiet-set condition counts queued reads of the set.

The move is a compared core output carrying the tracker, the entry, the requester, its TxnID and
whether a CompAck is due, and the end of each entry is one too. The fault manager's ledger uses
them to follow a read from tracker to read queue to its end, and it is sized for 64 trackers,
48 read-queue entries and a 24-entry mirror of the requests not yet accepted.

Every memory write goes through the AXI manager's write-back queue, which has 48 entries. A
write enters it as soon as its data is complete, without waiting for an AWID, and its tracker is
released once nothing else is due. An ordered WriteUnique still waits for its CompAck, and an
unordered one for its Comp to leave. The queue takes AWIDs in arrival order and holds the line
from entry to the B response. Stage D waits on a queue entry as on a queued read, the entry's
way is busy for victim choice, and the rebuild's quiet-set condition counts queued writes. The
write pool, not the queue or the trackers, limits writes.

Read data goes to ``m_dat`` through the 8-slot read-data FIFO in the shell (see `Line data`_).
The core keeps the headers of the FIFO's beats, not their data, and asserts RREADY only while the
free slots from the push pointer on cover every beat that the RREADY cycles still on their way
could bring.

Line data
---------

Line data decides nothing, so it does not need to run twice. Before this change each core kept 64
line slots and the write-back queue's 48 lines in flip-flops, which were most of its cells, and
both copies held the same bytes. Now the bytes are held once in the shell, and the cores keep only
what they decide with: byte masks, buffer line numbers and flit headers. A beat goes from its
input port into the line-data buffer or the read-data FIFO, and from there to its output port,
without passing through either core and under ECC the whole way, as tag entries are.

**Commands.** The input tap gives the cores every ``s_dat`` flit without its DATA field (61 bits)
and the header of every R beat, but no data. For every ``s_dat`` beat whose bytes are to be kept,
the core sends a buffer write command with the line, the beat, the line's generation, the bytes to
take from the arriving beat and the words that need a read-modify-write. For every W beat it sends a
W command with the line, beat, generation and strobes. Every ``m_dat`` flit names the FIFO slot
whose beat it carries, with the lap count the slot was filled in. These are compared core outputs
like any flit (the write commands in a compare group of their own), so the buffer only ever acts on
what both copies agreed. The command for the ``s_dat`` beat at the port in cycle ``p`` leaves the
main core in cycle ``p+2`` and is compared in ``p+4``, and the beat's payload waits for it in a
short delay line.

**Line-data buffer.** ``chx_data_buf`` holds a line of two beats for every tracker, one for every
write-back queue entry and one spare line for the array test, 64 + 48 + 1 = 113 lines at full
size. Each beat is 288 bits (four words of 64 data and 8 check bits), and each bank (beat 0, beat
1) is six ``fakeregfile_128x64`` macros side by side, with the line as the row, 12 macros per
slice. Each macro word holds 48 code bits and the 7-bit row index it was written at. These macros
have one read and one write port and a bit write mask, so one beat can be written and another read
in every cycle. After reset the buffer writes every row with a poison beat, which is uncorrectable
against any generation, before the first command can arrive.

Every tracker and every write-back queue entry owns exactly one line at all times. After reset
tracker ``t`` owns line ``t`` and queue entry ``q`` owns line ``NUM_TRK + q``. The spare line is
owned by nobody. When a write moves from tracker ``t`` into queue entry ``q``, the two swap lines
in the same cycle, so the data stays where it is and is never copied, and no request ever waits
for buffer space. The entry's old line is free by then, because the entry is reused only after
its B response, long after its last W beat was read.

**Code and fold.** Each 64-bit word carries a Hsiao (72,64) code, generated at the input port and
checked at the output port. Its 64 data columns are the 56 weight-3 columns of eight rows and 8
weight-5 columns, so every row has 26 data ones and every check bit is the XOR of 26 data bits.
The code also covers where the word belongs. The line, the beat, the word's place in the beat and
a 2-bit generation are folded in as 12 unstored data bits with their own odd columns, added into
the check bits by the writer and again by the reader. A word read from the wrong row, or a word
that a lost write left from the line's previous use, then fails its check although its stored
bits are intact. The generation of a line is kept in each core as a 2-bit Gray count, starts at
00 and advances whenever the tracker that owns the line is allocated, so a word one or three uses
old is a mismatch and one two uses old is uncorrectable. The read-data FIFO folds in its slot and
the 2-bit lap count of its push pointer the same way.

A word spans two macros, so a read row address that is wrong in one macro only would give a word
whose data comes partly from another row while its check bits, and the fold in them, come from
the right one. Every macro word therefore also stores its row index, as the tag RAM does, and a
read compares the index of all six macros with the row it meant. Folding 12 bits into 8 check
bits makes any one-bit difference a mismatch and any two-bit difference uncorrectable. One stuck
address, generation, slot or lap bit gives a one-bit difference, which is the case we design for. A
difference in three or more bits has no guaranteed outcome, and the slice core microarchitecture
lists it with the other single points. The H-matrix is generated into a table of constants and
checked over GF(2) like the tag code, and its trees follow the same regrouping as the tag code's
(the ECC paragraph of `Directory pipeline`_).

**Writes after comparison.** A buffer write is applied only once its command has been compared,
as row writes are. The payload is encoded at the input, without the fold, and waits in the
delay line. The compared command adds the fold of its line, beat and generation, and the write
pipeline writes the beat a fixed 3 cycles after the compare. A merge goes through the same
pipeline: it reads the stored beat in the cycle after the compare, corrects the merge words,
takes the new bytes over them, re-encodes and writes. Every write has the same latency, so writes
stay in order and never collide on the write port. Merges are rare (a partial write meeting a
dirty holder), so a merge takes the read port ahead of W reads, and the core sends no W command
in a cycle whose write command merges. Neither an arriving beat nor a merge ever waits.

A W read of a beat is compared at least 3 cycles after the last write command of its line, so
the macro already holds the write and W reads need no bypass. The core keeps this gap itself with
a ready time per write-back queue entry, whatever order the line's beats arrived in. A merge
cannot keep that gap, because the requester's beat and the snooper's beat of one line can arrive
on consecutive cycles. The write pipeline therefore hands the words it wrote in the last two
cycles to a merge of the same line, beat and generation. At most one snoop data transfer is stored
per transaction, so a beat is written at most twice per use and at most one earlier write can
match.

**Read data from memory.** R beats go into the read-data FIFO, 8 slots of 288 bits in flip-flops
in the shell, single copy and under the same code with the slot and the lap count folded in. The
FIFO is a ring. Every R beat taken at the port goes into the slot at the shell's push pointer,
which is kept twice and compared, and the core keeps the beat's header in its entry of the same
number. The pointer's 2-bit lap count (Gray, 00 01 11 10) advances each time it wraps to slot 0.
Beats leave out of order, because a first beat waits for its second, so a slot behind the pointer
can be free while the one at the pointer is not. ``RREADY`` reaches the port three cycles after it
leaves the core, and the core learns of an R handshake one cycle after the port, so the core
asserts ``RREADY`` only while the free run of slots from the push pointer on covers every beat
that the ``RREADY`` cycles already on their way could bring.

The ring can stop with a first beat at the push pointer whose second beat cannot be taken. This
happens when memory sends seven R beats of other reads between the two beats of one read. When
the free run is empty and no entry may leave, the oldest entry, which is that first beat, leaves
alone with its own status, and its second beat follows later alone. The requester sees the two
CompData beats apart and treats FAULT on either one as a failed read.

R and B reach the two cores through separate input registers, one for the main copy and one as
the first stage of the shadow's delay line, each fed from the port pins, so an upset in either
shows as a divergence instead of reaching both copies alike.

**Payloads at the ports.** A W beat or CompData beat has two parts: the core's compared command
(header, strobes, line and beat) and the payload read from the buffer or the FIFO. The W port
buffer keeps each beat as code, with the fold it expects, and checks every word with a strobe as
the beat leaves. A single-bit error is corrected on the way out and logged. An uncorrectable word,
or an address or generation mismatch, on its way to memory is fatal: the beat leaves with WSTRB
zero over the whole beat and the slice enters the safe state. The buffer held the line's only good
copy, and memory would otherwise keep stale bytes and hand them out later as good data. A merge
that reads an uncorrectable word is fatal in the same way and never re-encodes it. An
uncorrectable word on its way to ``m_dat`` only turns that beat into CompData FAULT, which the
requester handles like an AXI read error. It is logged with the line address, counted and raises
the interrupt, and the slice carries on, because the read's data is still in memory. A mismatch
on ``m_dat`` is fatal, because it means a fault in the single-copy path rather than in one word.
A fault in the FIFO's read select can show either way, depending on the lap count of the slot it
picks. Every uncorrectable or mismatched word is logged, counted and raises the interrupt, fatal or
not.

**Failed WriteUnique.** Once dirty snoop data is in a WriteUnique's line, the line is always
written to memory: the dirty bytes, plus the requester's bytes from its well-formed beats. The
requester still gets Comp FAULT. Otherwise one faulty I/O agent could destroy a cluster's only
copy of its dirty line.

**Single points.** The buffer, the FIFO, their codecs and the payload path are single copy by
design and covered by the code from port to port. A few places remain where one fault could still
change a payload without detection, such as a merge byte select or the input register ahead of
the encoder. The slice core microarchitecture lists each (Single points) with its coverage or
the reason it stands. They lie
outside the duplicated pipeline, so they are not part of the stuck-at target.

Lockstep shell
--------------

The input tap sends every slice input (port flits, credit returns, AXI handshake events, tag-RAM
read data, configuration) to the main core at once and to the shadow through two register
stages. The DATA bits of ``s_dat`` and the R data go to the line-data buffer instead, and the R
and B inputs pass a register of their own for each copy, both loaded from the port pins, so the
main core sees them one cycle after the port and the shadow's delay line is one stage longer for
them. Reset reaches the shadow two cycles late as well. The main core's outputs pass through two
register stages and are compared bit by bit, in groups per channel, with the shadow's outputs of
the same cycle. In the first cycle with any difference the comparator blocks every outbound
valid, credit return and row write in that same cycle, the fence holds them blocked from then on,
and the fault line rises in the next cycle. The comparator is enabled only when both copies have
left reset and both delay lines hold values from after reset, so a delay line that starts with
unknown contents cannot raise a false divergence.

The tag-RAM read address comes from the main core without delay, because a read has no side effect.
It is compared three cycles later, one cycle after the other groups, from registered copies of both
sides, which is still well before anything built from the row can leave. Row writes reach the RAM
only after comparison, which is why the cores bypass their own deferred writes. AXI needs AR, AW and
W valid to stay stable until ready, which a core two cycles away cannot do, so each of these
channels ends in a small port buffer after the comparator (16, 4 and 8 entries). The core sees each
buffer as credits, and every handshake at the port returns a credit through the input tap. The port
buffers carry parity per entry and duplicated pointers, and an error in either is fatal. The W
buffer keeps each beat as its 288 code bits with the fold it expects, outside the parity, and checks
the code of the presented beat (see `Line data`_). An entry is presented at the port only when its
parity and both pointer copies check good in that cycle. Every outbound port signal is registered
after the fence. An AR credit takes about five cycles to come back to the core, and stage I holds
one more for every pass in stages A to D that could read, so about ten AR entries carry one read per
cycle in a burst of misses. The AR buffer has sixteen, because the buffer's pointers wrap at a power
of two.

Faults
------

============================================  ===========  =========================================
event                                         class        reaction
============================================  ===========  =========================================
corrected tag error                           correctable  corrected in line, row rewritten
uncorrectable tag or set-index mismatch       recoverable  bad ways written invalid, set
                                                           quarantined
AXI read error                                recoverable  CompData with status FAULT
AXI write error                               recoverable  none seen by agents
protocol error by an agent                    recoverable  matching flit consumed as an error and
                                                           the transaction ends with Comp FAULT, or
                                                           unmatched flit dropped
lockstep divergence                           fatal        safe state
port-buffer parity or pointer error           fatal        safe state
configuration-register parity error           fatal        safe state
quarantine table overflow                     fatal        safe state
corrected line-data word                      correctable  corrected at the port or in the merge,
                                                           logged, counted
uncorrectable read-FIFO word on its way to    recoverable  CompData FAULT on that beat, logged with
``m_dat``                                                  the line, counted, interrupt
uncorrectable line-data word on its way to    fatal        W beat with WSTRB zero, safe state
memory or met by a merge
line-data address, beat, generation, slot,    fatal        W beat with WSTRB zero, safe state
lap or row-index mismatch, or push-pointer
copies that disagree
============================================  ===========  =========================================

Recoverable events are handled inside the cores, where the transaction whose result became unsafe
ends with FAULT and touches no other transaction, and they leave the cores as compared events for
the registers to log and count. The fault manager takes every event from the comparator, never
from a core directly, except the line-data events, which come from the shell's own single-copy
decoders. It classifies the six fatal events, holds the fence and the fault line and records the
cause.

**Ledger.** While the slice runs normally the fault manager follows what every agent has seen. It
keeps one entry per live tracker (requester, TxnID, opcode class, and the marks final response
sent, first data beat sent, forwarding snoop outstanding per target, CompAck expected), built from
compared acceptance and release events and compared outbound flits, and it follows snoop answers
and CompAcks at the inbound ports. It also keeps one item per read-queue entry, which the
compared move creates and the compared entry release clears, and the move marks the tracker's
entry as answered. A 24-entry mirror (16 request credits and 8 retries out) holds every request
that arrived and was neither accepted nor retried, keyed by agent and TxnID. Owed retries per
agent and class come from the compared RetryAck and PCrdGrant flits, and its own credit counters
follow every channel at the ports. Nothing in the ledger depends on a core's state, so it stays
right after the cores diverge.

**Safe state.** In cycle ``c`` the comparator blocks every output, and the fence keeps them
blocked. The fault line rises in ``c+1``, and from ``c+2`` the fault manager drives the ports.
Entries whose final response left get nothing and their CompAck is dropped. An entry with a
forwarding snoop outstanding waits for its answers and gets an error completion only if nothing
was forwarded. Every other entry, every mirrored request and every new request gets one error
completion, and so does every queued read whose CompData has not left. A CompData cut by the
fence between its beats is finished with beat 1 carrying FAULT, so the requester neither hangs
nor sees a second completion. The ledger knows that beat 0 has left from the compared ``m_dat``
flits. Two pickers run side by
side over the ledger items and the mirror: ``m_rsp`` sends Comp
FAULT, preferring items that only Comp can answer (copy-backs and writes), and ``m_dat`` sends two
CompData FAULT beats to a pending read. The owed PCrdGrants go first. Trackers, the requests
buffered at the fence and the resends of granted requests follow, and requests that arrive later
are answered in batches, so none waits behind more than one batch. The interface specification
(Safe state) gives the worst count with 48 queued reads and the cycles it takes.
Inbound flits are taken and dropped and their credits returned.

On AXI the port buffers keep any valid that was up in cycle ``c`` until its handshake and send
nothing new. A W beat waits until its AW is at the port, so every W beat that left belongs to
an AW that is at the port or accepted, and that AW stays until its handshake. The fault manager
completes every such AW with W beats of WSTRB zero, so no further byte of memory changes, and
holds RREADY and BREADY high. The slice stays in the safe state until reset.

**Fault injection.** The injection controller sits between the shell and the tag RAM and at the
comparator and tap inputs. The array test flips one or two codeword bits of one way on the next
compared row write to a set, or on the next read of the set. The comparator test inverts one
control bit of a quiet compare group for one cycle, either only recorded or fencing the slice.
The pipeline test flips one input bit of one copy for one cycle, at a count after arming or after
a trigger seen at the main copy's outputs (a PCrdGrant, a snoop, an acceptance), so a divergence
can be placed in a chosen compare cycle. The data array test writes a fixed pattern with one or two
chosen code bits flipped into the spare line of the line-data buffer, in a cycle no compared write
uses, and reads it back through the decoders in a cycle no compared read uses. The result goes to
the logs and counters, and nothing reaches a port.

Budgets
-------

The budgets below assume the reference traffic of the interface specification at 0.85 requests
per cycle per slice: 70% snoop-filter hits overall, 120 cycles of memory latency for reads and
writes, a 2-cycle fabric link, snoop answers within 16 cycles and CompAck within 8 cycles of the
data. Shares are of requests. Times are cycles from acceptance.

The tracker figure adds the share of each request times the time it holds a tracker.

=============================  =====  =========  ======================================
request kind                   share  held for   entries at 0.85 per cycle
=============================  =====  =========  ======================================
ReadShared or ReadUnique hit   0.352  about 38   11.4
ReadOnce hit                   0.096  about 29   2.4
ReadShared or ReadUnique miss  0.198  about 6    1.0
ReadOnce miss                  0.054  about 6    0.3
CleanUnique                    0.05   about 32   1.4
Evict                          0.15   about 8    1.0
WriteBack                      0.04   about 20   0.7
WriteUnique                    0.06   about 22   1.1
total                                            about 19 of 64
=============================  =====  =========  ======================================

A read miss holds its tracker from acceptance to the move in cycle 4 and its release one or two
cycles later. Before the read queue it held it for about 146 cycles (134 for ReadOnce), and the
total was about 49 of 64, of which 47 were general against 55. The measured figure at 0.75
requests per cycle was 48.5.

The read queue holds each miss from the move to its end:

============================  =========================================================  ======
read                          move to end                                                cycles
============================  =========================================================  ======
ReadShared or ReadUnique      4 to the port, 120 memory, 2 beats, about 6 from R to      142
                              ``m_dat``, 2 link, 4.5 CompAck, 2 link, 2 into the core
ReadOnce                      4 to the port, 120 memory, 2 beats, about 3 to the         129
                              second CompData beat leaving the core
============================  =========================================================  ======

At 0.85 requests per cycle that is 0.198 x 0.85 x 142 + 0.054 x 0.85 x 129, about 30 entries in
use on average. The size follows from the ID pool rather than from the average. At most 32 reads
have an ID, and a read leaves its ID at the last R beat but keeps its entry for at most about 20
more cycles (6 to ``m_dat``, 2 link, 8 CompAck, 2 link, 2 into the core). With the ID pool as the
only limit, reads finish at most 32 / 131 = 0.244 per cycle, so about 0.244 x 20 = 4.9 entries
wait for CompAck, and up to 4 more are reserved by passes in stages A to D. 32 + 5 + 4 = 41, and
we take 48 to leave room for CompData held back by ``m_dat`` credits.

The memory write budget is the one that changed. Writes come from WriteBack (4% of requests),
WriteUnique (6%, each one write even when it merges dirty snoop data) and CleanUnique requests
that invalidate a dirty O holder (at most 5%). Back-invalidations of dirty victims are rare,
because Evict and WriteBack (19%) balance the allocating misses (about 20%) and the filter, sized
at twice the cached lines, stays about half full, so an allocation nearly always finds an invalid
way. Without the Owned rule every ReadShared hit on an M holder also wrote memory. If half of the
ReadShared hits found M, that added 14% of requests, and 16 write IDs held about 123 cycles each
could carry only 0.53 requests per cycle.

=================================  ==========================  =====================================
budget                             figure                      basis
=================================  ==========================  =====================================
acceptance to first snoop or AR    8 cycles, constant          stage table
trackers                           about 19 of 64              table above
AXI read IDs                       about 29.5 of 32            0.214 misses per cycle, each ID held
                                                               about 131 cycles from its
                                                               reservation at stage I to the last R
                                                               beat, plus about 1.5 held by read
                                                               hits from I to D
read-queue entries                 about 30 of 48              table above
AXI writes outstanding             11.0 to 16.5 of 16, past    0.085 to 0.128 writes per cycle (10%
                                   the pool at the upper end   to 15% of requests), about 129 cycles
                                                               each
``s_req`` credits                  16                          loop of about 6 cycles plus two
                                                               links, 10 cycles with a 2-cycle link
                                                               (12 with 3), about 9 in flight
``s_rsp`` load                     about 1.0 flit per cycle    0.56 snoop answers and 0.60 CompAcks
                                                               per request, hence two lanes
``s_dat`` load                     at most 0.27 beats per      WriteBack, WriteUnique and
                                   cycle                       SnpRespData to invalidating snoops
``m_snp`` load                     about 0.42 flits per cycle  one first snoop per snooping pass,
                                                               few second phases
``m_rsp`` load                     about 0.31 flits per cycle  Comp, DBIDResp, CompDBIDResp and
                                                               retries
``m_dat`` load                     about 0.43 beats per cycle  two CompData beats per read miss
tag-RAM bank use                   about 0.45 per bank         one read and one write per pass,
                                                               about 0.9 passes per cycle over four
                                                               banks
line-data buffer ports             about 0.25 beats per cycle  writes and dirty snoop data, two
                                   written and read            beats a line, on one write and one
                                                               read port
read-data FIFO                     about 0.43 beats per cycle  every R beat once in and once out
line data in a core                none                        the cores hold byte masks, buffer
                                                               line numbers and flit headers only
buffer lines                       113 of 128 rows, on 12      NUM_TRK + WBQ_DEPTH + 1, two banks of
                                   ``fakeregfile_128x64``      six macros, 288 code and 42 index bits
                                                               of 384 per row
=================================  ==========================  =====================================

Reading each W payload from the line-data buffer after the compare, and registering B at the
input, add about three cycles to every AWID's hold, from about 126 to about 129 cycles (the
interface specification's Sizing). The pool then carries at most 16 / 129 = 0.124 writes per
cycle, 14.6% of requests at 0.85, so the upper end of the write budget lies past the pool and the
reference traffic's 14.6% sits exactly at it. The throughput tests measure the hold and the
acceptance rate, and a rate below 0.85 is listed as a known issue.

With the read queue in place, ``throughput_ref`` of ``make test-top`` (seed 1) measured 0.798
requests per cycle, with 20.0 general trackers live on average (39 at most), 31.9 read-queue
entries (39 at most, each held 139 cycles), 29.1 read IDs (32 at most, each held 138 cycles from
its reservation) and 14.0 AWIDs. Stage I found no spare read ID in 13% of its cycles, so the read
ID pool, not the trackers, now limits throughput.

The AXI read pool is the tightest budget. It is why a read hit never goes to memory. With 32
reads of about 123 cycles, no slice can exceed 0.26 read misses per cycle whatever the pipeline
does, so a mix in which every miss is a read (30% of requests) sits at the limit. The throughput
tests report that figure as well, and a result below 0.85 for it is listed as a known issue. The
write pool reaches its limit only if every CleanUnique meets a dirty holder, and the dirty-line
variant of the throughput test reports its peak occupancy.

Parameters
----------

Every size above (trackers, sets, ways, agents, request-buffer depth, ID pools, queue depths,
data-buffer lines) is a parameter with the full-size design as the default, so that formal proofs,
mutation runs and the fault-simulation netlist can use reduced sizes. The defaults are in
``rtl/chx_defines.vh``.
