Test plan
=========

The top-level testbench (``dv/tb``) instantiates ``chx_hn`` with a fabric model, eight cluster
agents, four I/O agents, an AXI memory model per slice and an APB driver. The fabric model holds the
credits and adds the link latency on every channel, and a test can delay every credit return by a
further number of cycles. It drops the Comp FAULT that answers a SRCID above 11. It sends requests
under the credit reserve of the interface specification (Credits and buffers), taking for each slice
the oldest request that the credits in hand allow, so resends and copy-backs pass general first
sends that wait for credits. It counts its first sends from the cycle they take a credit until their
acceptance event or their RetryAck is seen, and fails the test when a slice has more general first
sends, or more first sends in all, than the buffer may hold. A RetryAck can be seen a few cycles
after the slice has returned the credit, so the count can only run ahead of the buffer. Each cluster
model keeps an I, S, E, O, M cache and a write-back buffer and answers snoops by the rules of the
interface specification. The memory model has a configurable latency with jitter, completes writes
out of order, and can return SLVERR or DECERR on a chosen beat. A test can also hold any ready
signal or every B response low, make AWREADY wait for WVALID, and interleave the R beats of all due
reads, first beats first. The testbench drives and samples the ports at the falling edge, but the
memory model reads the strobes of a W beat again at the rising edge of its handshake, because a
port-buffer hook forced between two edges can drop ``WSTRB`` before that edge. Everything runs from
random initial state on fixed seeds, with the bound SystemVerilog checkers enabled.

The scoreboard checks every flit that leaves the node against a transaction-level model of the
directory, written from the interface specification alone. The model orders the transactions to
one line by their last acceptance at the probe, so it needs no cycle timing. The probe is an
output of the main core, which a pipeline injection can corrupt, so the scoreboard uses a probe
event only two cycles later, once the event has passed the comparator, and drops every event
still waiting when ``u_lockstep.divergence`` rises.

An AR names no tracker, but every memory read first moves its transaction from the tracker to
the read queue, and the probe's move event names the requester, its TxnID, the tracker and the
read-queue entry. The AR port buffer is a queue, so the scoreboard gives each AR to the oldest
move not yet matched. The AR must show 3 cycles after its move event, or in the cycle after the
handshake of an AR ahead of it that waited for ``ARREADY``. From the move on, the scoreboard
expects CompData from memory to carry the entry's home ID (64 plus the entry) as DBID, and the
CompAck to name that ID. It checks that a move takes the lowest free entry (with one cycle of
slack for an entry that ended in the cycle of the move), that no entry is named by a second move
before its end event, that an entry ends only after its CompAck reached the slice (or, for
ReadOnce, with its second CompData beat), that the read's tracker is released after its move,
and that no later pass of the line runs before the entry has ended. For example, agent 3's
ReadShared of X issues in cycle 1062 and its move shows in 1067. Its tracker is released in
1068 and taken by another request, its CompData carries DBID 64 plus the entry, and a ReadUnique
of X from agent 5 runs only after agent 3's CompAck to that entry.

The tag-error tests wait until QUAR_COUNT reads 0 in every slice and the scoreboard owes nothing
before their end checks. Every test but those that raise a fault checks these, whatever it does:

* Every read returns the value of the latest write in serialization order, and at the end every
  cache and memory agree with the model.
* One writer or many readers per line, and every cached line has a snoop-filter entry in the
  model.
* Every request gets exactly one final response and every TxnID is completed once.
* Every pass that sends a first snoop or read reaches the port exactly 8 cycles after its
  acceptance, with no pass left out for load, credits or ``ARREADY``. The only other cycle allowed
  is AXI's: an AR queued behind one that waited for ``ARREADY`` shows in the cycle after that one
  was taken.
* The agent rules and the credit, AXI and APB handshake rules hold at the ports (assertions).
* ``fault`` stays low unless the test injects a fault.

Of the fault tests, two also judge the scoreboard (see `Fault and register tests`_).

A test marked "not yet written" does not exist yet, in most cases because its feature is not yet
built, and it stands in the known-issues list until it exists. This plan says what each test must check, not whether it
passes.

Tests
-----

===========================  ======================================  ===================================
test                         what it does                            cover points
===========================  ======================================  ===================================
smoke                        One read and one write per slice after  ports open after the sweep, one
                             reset.                                  pass of each slice
read_miss                    ReadShared, ReadUnique and ReadOnce of  CompData E and I from memory, AR at
                             lines no agent holds.                   cycle 8, CompAck
read_hit_fwd                 ReadShared and ReadOnce of lines held   SnpSharedFwd and SnpOnceFwd,
                             S and E by other clusters.              forwarder choice by owner field and
                                                                     lowest agent
read_hit_owned               ReadShared of a line held M, then a     M to O with a clean forward and no
                             second ReadShared and a WriteBack from  memory write, Owned entry, write on
                             O.                                      the WriteBack
read_unique_two_phase        ReadUnique of a line shared by three    SnpInvalid to all but the
                             clusters with slow invalidation         forwarder, SnpUniqueFwd only after
                             answers.                                every answer, forwarded state E and
                                                                     M
clean_unique                 CleanUnique from S and from O, with     Comp at once, Comp after SnpInvalid
                             and without other holders, one holder   answers, SnpRespData written, O to
                             dirty.                                  M
clean_unique_as_read_unique  A CleanUnique whose copy another        requester absent at its pass,
                             ReadUnique invalidates first.           CompData answer to CleanUnique
write_back                   WriteBack from M and from O with other  CompDBIDResp, full-line write,
                             sharers.                                owner handed to the lowest
                                                                     remaining holder
write_back_cancel            A snoop that invalidates a line whose   answer from the write-back buffer,
                             WriteBack is in flight.                 CopyBackWrDataCancel, no memory
                                                                     write
evict                        Evict of S and E lines, and of a line   Comp, presence and owner update,
                             already removed by a snoop.             Evict of an absent requester
write_unique_full            Full-line WriteUnique on a miss and on  DBIDResp before Comp, Comp after
                             a hit with a dirty holder.              every answer and both beats, merged
                                                                     write
write_unique_partial         Partial WriteUniques with random byte   WSTRB from byte enables, merge in
                             enables, with and without dirty snoop   both arrival orders, requester
                             data.                                   bytes win
ordered_litmus_two_slice     Agent 8 writes data on slice 0 and a    in-order CompAck, hazard held to
                             flag on slice 1, both ordered, with a   CompAck, no stale data after the
                             delayed invalidation answer, while      new flag
                             clusters read flag then data.
ordered_cross_deadlock       Agents 8 and 9 write crossing lines     second ordered write sent only
                             with ordered WriteUniques, each one's   after DBIDResp, chained DBIDResp on
                             lines held by the other's first write.  the replay pass, no hang
retry_general                Fills the general pool with requests    RetryAck class 0 at the 56th live
                             whose snoops are held unanswered, then  general request, PCrdGrant
                             sends more.                             round-robin, resend accepted
retry_copyback               As retry_general with copy-backs on     copy-backs accepted up to 59 live
                             top of a full general pool.             trackers, RetryAck class 1 beyond,
                                                                     grant of class 1
retry_class_rebuild          Retries of both classes from one        grant used only for its class,
                             agent, then the same during a set       first sends retried while retries
                             rebuild.                                are owed, and the rebuild part, not
                                                                     yet written
error_wrong_slice            Requests to another slice, reserved     Comp FAULT at once, no state
                             opcodes, opcodes from the wrong kind    change, no CompAck
                             of agent.
error_slverr                 SLVERR and DECERR on one or both R      CompData FAULT on both beats,
                             beats of a read miss.                   CompAck still sent, later snoop of
                                                                     the listed requester answered I
malformed_beat               A malformed second WriteUnique beat.    consumed as the expected beat, Comp
                             Bad answer states and unmatched flits   FAULT, requester bytes not written
                             are in the proto tests.
excl_silent_store            Exclusive ReadOnce racing a silent      see `Exclusives and tag errors`_
                             E-to-M store, then an exclusive
                             WriteUnique.
chain_link_end               Lands a CompAck in the cycle that a     link and release in one cycle,
                             same-line pass links behind it, at      waiter replays, no hang
                             every offset from two cycles before to
                             two after.
litmus_mp_two_phase          Message-passing litmus (data X, flag    no reader sees the new flag and
                             Y) with slow invalidation answers.      then old data
wb_then_wu_ooo               WriteBack then WriteUnique to one       pass waits for B, second write
                             line, with a memory model that          issued after the first completes,
                             completes writes out of order.          final memory value
evict_retry_refetch          A cluster's Evict is retried while the  port assertion of the agent rule,
                             cluster wants the line again.           resent Evict before any new
                                                                     request, entry present after the
                                                                     refetch
snoop_starvation             Continuous snooping reads on one slice  deferred snoop aged 32 cycles,
                             while second phases and                 skipped issue slot, deferred snoop
                             back-invalidations are pending.         sent, acceptance latency unchanged
fair_stream_starve           Agents 8 to 11 stream snooping          accepted within 200 cycles of
                             ReadOnce hits, one tag-RAM bank each,   becoming a candidate, two-phase
                             while cluster 0 sends ReadUnique of a   snoops, CompAck within 120 cycles,
                             line that clusters 1 to 3 share, in     no RetryAck
                             bank 3, then in each other bank.
fair_retry_starve            Cluster 7 holds the snoops of a         at most 11 general RetryAcks to
                             ReadOnce stream from agents 8 to 11     other agents while it waits,
                             and the test answers one at a time,     RetryAck or acceptance within 2,000
                             while clusters 1 to 6 stream            cycles
                             WriteBacks in bursts. Cluster 0 then
                             sends ReadShared.
fair_grant_starve            Clusters 1 to 7 keep 110 WriteBacks     RetryAck class 0, general grant
                             beyond the B responses, so the          and accepted resend within 200
                             write-back queue stays full, and        cycles of the RetryAck, with no
                             cluster 0 then sends ReadShared of a    copy-back accepted in the wait and
                             line no agent holds.                    copy-backs accepted again after
fair_evict_starve            At 16 trackers three clusters stream    general grant and accepted resend
                             Evicts with three m_rsp entries at      within 120 cycles of the RetryAck,
                             the agents, and another cluster sends   the Evict stream still running
                             ReadShared.
fair_fault_starve            Cluster 1 holds 8 lines of slice 0 in   RetryAck class 1, copy-back grant
                             M. With every credit back 12 cycles     within 46 m_rsp flits of the
                             after its flit, agents 8 to 11 each     RetryAck (104 with the ReadShared
                             keep two requests waiting that end      requests), resend accepted within
                             with Comp FAULT (a cluster or reserved  226 cycles of reaching the slice,
                             opcode, a line of another slice or      Comp FAULTs still answered after
                             SRCID 12 to 15), and cluster 1 then     the grant, every request ended
                             writes one line back. A variant has
                             clusters 2 to 5 keep ReadShared
                             requests outstanding beside it. Both
                             sizes.
rebuild_grant_hold           Design review row 120: at 16 trackers   copy-back accepted with no RetryAck,
                             seven general requests park on a set    rebuild released, every request
                             under rebuild, an eighth is retried     done, the eighth resent once
                             and owed past 16 grant slots, then
                             the copy-back SnpCleanInvSet waits
                             for arrives.
rebuild_fault_hold           Unanswered snoops and held WriteBack    Comp FAULT request issued only after
                             data leave 5 trackers available, and a  a tracker frees, WriteBack accepted
                             copy-back retry is owed past 16 grant   or retried and granted, no copy-back
                             slots. The cluster whose WriteBack a    grant and no rebuild end while
                             rebuild waits for sends a request that  nothing frees, rebuild released
                             ends with Comp FAULT just before it.    after the WriteBack, every request
                             The holds are released one at a time    done, at 16 trackers and full size
                             after 200 cycles.
deferred_write_read2         Passes to one set from different        pending-row bypass at distances 2
                             agents issued back to back and two      to 6, same-set hold of one cycle
                             cycles apart.
ram_index_fault              Tag-RAM model returns the row of        set-index mismatch in each macro,
                             another set index in one macro, for     whole row uncorrectable, bad ways
                             each of the three macros.               written invalid
ue_then_readunique           Double-bit error in a shared line's     see `Exclusives and tag errors`_
                             way, then a ReadUnique of that line
                             two cycles later.
ue_own_pass                  Double-bit error in the way of the      see `Exclusives and tag errors`_
                             line that the same pass looks up, the
                             line held M by a cluster.
rebuild_queue                Design review row 7: cluster 3's        no parked request done before the
                             ReadShared of a set under rebuild       answers, the WriteBack issues and
                             parked ahead of the WriteBack that      its counter is read back from
                             SnpCleanInvSet then asks it for, with   memory, the ReadShared ends after
                             sixteen more requests of the set        the release with a memory read,
                             parked beside it.                       rebuild ends
backinv_writeback_race       Allocation into a full set whose        SnpRespData from the write-back
                             victim line has a WriteBack or Evict    buffer written, cancelled data not
                             in flight, in both orders.              written, busy way never chosen
victim_corrected_error       Single-bit error injected by backdoor   corrected presence used for the
                             into the way that PLRU will choose as   back-invalidation, row rewritten
                             the victim.                             corrected, latency 8 (unit level
                                                                     in test-sf-pipe)
rready_credit_hold           Read misses return while the testbench  RREADY low with beats in the delay
                             withholds m_dat credits.                line, read-data FIFO never
                                                                     overflows
latency_constant             Reads, stores and ReadOnces on idle     latency exactly 8 for every pass,
                             and busy slices, with clean and         clean and corrected lookups alike,
                             backdoor-corrected tag entries.         9 from arrival at an idle slice
latency_arready_low          As latency_constant, then bursts of     first AR in cycle 8, or in the cycle
                             misses and snooped ReadOnces from       after the AR ahead was taken
                             every agent, with ARREADY low in
                             stretches of 10 to 60 cycles.
latency_snp_full             As latency_arready_low with ARREADY     latency exactly 8 for every pass
                             high, and m_snp buffers of 3 entries    while m_snp credits run out
                             that drain in 15% of the cycles.
throughput_ref               Reference traffic on one slice at full  at least 0.85 requests per cycle,
                             offered load, hit lines drawn as in     mix and hit rates within one
                             Reference traffic, so requests of       point of the table, tracker, read
                             different agents meet on a line.        and write ID occupancy, retries
throughput_link2             Reference traffic with a 2-cycle        credits in flight, requests per
                             fabric link, reporting s_req credit     cycle
                             occupancy.
throughput_link3             Reference traffic with a 3-cycle        requests per cycle with a longer
                             fabric link.                            credit loop
throughput_allread           Reference traffic with every miss a     read ID occupancy at the pool
                             memory read: WriteBack and WriteUnique  limit, figure reported
                             left out, the other shares scaled up,
                             hit rates kept.
throughput_owned             Reference traffic with dirty lines      no memory write on a dirty
                             raised: a hit takes a line held in O    downgrade, peak write ID occupancy
                             or M with nothing in flight wherever
                             one fits, and a CleanUnique a line
                             some cluster holds in O.
divergence_fence             Flips one shadow input bit for one      no divergent output at a port,
                             cycle under traffic.                    outputs idle from c+1, fault by
                                                                     c+2, other slices unaffected,
                                                                     STATUS and FAULT_CAUSE
divergence_at_grant          Measures the compare cycle of a         first divergent cycle equal to the
                             PCrdGrant in a calibration round. Each  grant's compare cycle in one round,
                             later round starts from reset and       that grant never at m_rsp, the
                             forces the shadow's ``s_req_valid`` 0   owed retry granted by the fault
                             to 12 cycles before that cycle,         manager, resent and answered with
                             because the lag from the force to the   an error, safe-state rules
                             first difference is not specified.
ledger_phases                Divergence in each phase of a           exactly one completion per TxnID,
                             forwarded read and after CompData.      checked at random divergence
                                                                     cycles by test-fault-mgr and
                                                                     fault_safe_random, the phases not
                                                                     placed one by one
reset_x_no_false_divergence  Starts from random register state with  comparator enable after both delay
                             X on the inputs and releases reset.     lines hold post-reset values, fault
                                                                     stays low
reset_mid_traffic            Resets the node in mid-traffic and      idle outputs during reset, credits
                             starts an APB read and requests in the  one per cycle after the sweep,
                             first cycle after reset.                PREADY low during the sweep, first
                                                                     request behaves as at an idle slice
reset_first_write            In each of 8 rounds, a 4-cycle reset,   request at the port in the cycle
                             then agent 8's WriteUnique (whole line  after the third credit and issued
                             and partial in turn) at ``s_req`` in    in the next, Comp OK, one memory
                             the cycle after the third credit, data  write with the written bytes and
                             sent as soon as DBIDResp arrives.       the others unchanged, no fault
reset_first_read             In each of 20 rounds, a 4-cycle reset,  request timing as above, CompData
                             then cluster 0's ReadShared of a line   status OK with memory's data, no
                             no one holds in the cycle after the     fault
                             third credit, memory answering the AR
                             after 2 to 40 cycles.
reset_after_fence            In each of 4 rounds, random traffic, a  no assertion, first request as
                             pipeline test on the shadow's           above with status OK, eight more
                             ``s_req_valid`` that fences a slice,    reads of the slice with status OK,
                             3,000 cycles of traffic into the        no error completion after reset
                             fenced slice, a 4-cycle reset, a first
                             request, then traffic again.
apb_registers                Reads and writes every register with    reset values, read-only fields,
                             every PSTRB pattern, then forces a      unmapped addresses, PSLVERR low,
                             configuration parity error.             parity error fatal with FAULT_CAUSE
                                                                     bit 2 (test-lockstep)
port_buffer_parity           Forces a parity error and a pointer     fence, FAULT_CAUSE bit 1
                             mismatch in an AXI port buffer.         (test-lockstep, known failure)
random_mix                   Constrained-random traffic from all     every home decision and meeting
                             agents on fixed seeds, with             below, victims, retries
                             backpressure on every channel, AXI
                             jitter and out-of-order completion,
                             and many lines in one set.
random_init                  As random_mix from random initial       no reliance on initial values
                             state.
rdq_ack_after_arid_reuse     Design review row 16: cluster 0 holds   the ARID is reused while the entry
                             the CompAck of its read of X while 40   lives, X stays held until the
                             more reads take and return ARIDs, then  CompAck, the ReadUnique gets
                             cluster 2 stores to X.                  cluster 0's data by forward
rdq_all_entries_wait_ack     Design review row 16: every cluster     exactly 48 reads get data while the
                             holds its CompAcks while 56 reads miss  CompAcks are held, ``rdq_count``
                             on slice 2.                             peaks at 48, R beats keep flowing,
                                                                     every read ends after the release
rdq_ordered_litmus           Design review row 17: an ordered        the new F is never seen with the
                             WriteUnique of D held behind cluster    old D, the writes complete in order
                             2's queued read of D, then one of F on
                             slice 1, whose B returns early.
fault_rdq_random             Design review row 18: divergence at a   one error completion per open
                             random cycle under read-heavy traffic   transaction, reads in the queue
                             with 120-cycle memory, once in every    before and after CompData
                             slice, on several seeds.                answered, worst termination
                                                                     reported against the bound
rdq_chain_handover           Design review row 19: cluster 1's       the second request ends after the
                             ReadShared or ReadUnique of X follows   first's CompAck, sees its stored
                             cluster 0's read miss of X by 0 to 12   counter, one memory read
                             cycles.
rdq_hazard_read              A ReadShared and a ReadUnique of a      both wait for the entry, then
                             line whose ReadUnique is in the read    read the counter stored by the
                             queue, before its CompData and after    queued read's requester
                             it with the CompAck held.
rdq_ack_last_beat            The CompAck of a queued read reaches    the entry ends, so a later
                             the slice in the cycle that the second  ReadUnique of the line completes
                             CompData beat is at ``m_dat``, and one
                             cycle later.
rdq_victim_busy              Every way of a set holds a line whose   no back-invalidation while every
                             read is queued, and a further miss      way is busy, then exactly the line
                             allocates there. One cluster's          whose entry ended is evicted
                             CompAck is then let go.
rdq_read_error               SLVERR on a ReadShared and DECERR on a  CompData FAULT on both beats from
                             ReadOnce, each followed by a            the entry, CompAck to the entry,
                             ReadUnique of the line.                 the line is free again
rdq_rebuild_queued           A set is quarantined while two queued   no SnpCleanInvSet until the
                             reads of it hold their CompAcks and a   entries end, the set is empty
                             WriteBack of it is on its way to        after the rebuild
                             memory.
rdq_fault_interleaved        Memory interleaves the R beats of       the oldest read gets beat 0 OK and
                             twelve read misses, every first beat    beat 1 FAULT, the next beat 0
                             before any second and oldest first,     FAULT and beat 1 OK, each with
                             with SLVERR on the second beat of the   other CompData between its beats,
                             oldest read and on the first beat of    both end in I, the rest get OK
                             the next, then seven such reads with    data, then FAULT on both beats
                             SLVERR on the second beat of one.       with seven reads, AXI_ERR_COUNT 3
axi_aw_waits_w               Random traffic with many writes         every write completes, no W beat
                             against a memory that holds AWREADY     before its AW is at the port, data
                             low until it sees WVALID, on every      checks at the end
                             slice.
rebuild_end_saturated        Design review row 49: sets of slice 0   every end pass takes its slot by
                             are quarantined one after the other     the scrubber's rule (below), and at
                             while the agents keep stage I busy      least three of them waited 32
                             with new requests, until three end      cycles and then went ahead of a
                             passes have met the case or twelve      waiting new request
                             sets are rebuilt.
===========================  ======================================  ===================================

In rebuild_end_saturated the testbench finds each rebuild's end pass from the port log and the
probes. The end pass is a scrub pass, so it raises no acceptance event, but the rebuild tracker's
release seen in cycle ``r`` places it in issue slot ``r-6``, which must carry no acceptance. The
scrubber asks for the pass once the eighth SnpCleanInvSet answer is in, and in a quiet slice the
release comes at most 16 cycles after that answer, so the step is waiting from cycle ``a+10`` at
the latest (``a`` being the answer's cycle in the port log) and has waited 32 cycles from
``a+42``. The test fails when a cycle from ``a+11`` on is left without a pass although the bank
rule (a pass of the set's bank seven cycles before) and the same-set rule allow the step, when a
new request takes a cycle from ``a+42`` on that the two rules allow, and when the end pass issues
before ``a+32`` while a copy-back, which needs no reservation, was the oldest waiting request of
its agent and neither rule held it. An end pass meets the case when it issues 32 or more cycles
after the answer and some agent's oldest waiting request was allowed the slot by both rules. The
reservations of a waiting request are not visible, which is why the early check counts only
copy-backs.

Saturating the slice with new requests takes care. A snoop holds an ``m_snp`` credit for about 14
cycles, and a memory read sends two ``m_dat`` beats, so hits that forward and misses must share
the load, and Evicts, which need no reservation, fill the rest. Every cluster's fresh lines sit in
a tag-RAM bank of its own, so the bank rule rarely holds every waiting agent at once. The test
runs with a 1-cycle link, 12 ``m_snp`` credits at the agents and 16 cycles of memory latency. In
``make test-top`` (seeds 1 to 4), stage I issued a pass in 99.4% to 99.8% of the cycles while the
sets were rebuilt, and 12 of the 13 end passes issued 35 to 37 cycles after the eighth answer,
ahead of waiting new requests. The other one found a free slot 16 cycles after its answer. No end
pass waited past ``a+42``, so the check of the cycles from there on had nothing to judge in these
runs.

The throughput tests start the reference traffic on slice 0 and wait for its first acceptance.
After a further 2,000 cycles they count over a window of 8,000 cycles. Each agent resends a
retried request as soon as its PCrdGrant arrives, ahead of its own new requests. The result is one
line that the README quotes, with these fields in this order:

=======================  ===========================================================
field                    value
=======================  ===========================================================
``THROUGHPUT <test>``    the line's tag and the test name
first figure             first acceptances per cycle on slice 0
``slice``, ``window``    the measured slice and the window length in cycles
``completions``          final responses received per cycle
``passes``               acceptance events per cycle, replays included
``trackers_avg/max``     live trackers of the slice, average and maximum
``read_ids_avg/max``     AXI reads outstanding, average and maximum
``write_ids_avg/max``    AXI writes outstanding, average and maximum
``retries``              RetryAck responses sent by the slice in the window
``req_credits_unused``   average ``s_req`` credits held by the fabric and not used
=======================  ===========================================================

The target applies to the first figure, and a test whose figure is below 0.85 fails.

The generator draws each request type with its share of the reference traffic, and a type that is
more than 8 requests ahead of its share is drawn again, so a type that cannot be sent for a while
holds the others back. Without this the mix would follow the agents that have room, which the
slice serves round-robin, and the I/O agents' ReadOnce and WriteUnique would take more than their
share. A miss goes to a fresh line. A hit takes the first listed line that fits, scanning from a
random start as Reference traffic in the interface specification describes, whatever requests
other agents have in flight for it, so requests of different agents meet on a line. The requester's own rules limit the draw: it has no request of the line, no CompAck of it
still to send or on the link and, for a ReadShared or ReadUnique, holds it in I. A CleanUnique or
WriteBack is a hit only while its requester still holds the line, so one more rule keeps the
table's 100% for them. No ReadUnique, CleanUnique or WriteUnique is sent for a line on which another
agent has a CleanUnique or WriteBack in flight, and no CleanUnique or WriteBack for a line on which
another agent has one of those three in flight. Every other pair of requests may meet.

A hit can still become a miss before its acceptance, when the last holder gives the line up
first. The generator therefore follows each request it sent by its agent and TxnID, takes the
monitor's hit or miss at its first acceptance, and counts the hits measured so far plus the hits
in flight, scaled by the share of sent hits that were still hits at acceptance. It sends a hit
while that count is below the table's rate. The count restarts 1,000 cycles into the warm-up,
because the first hits find few held lines and the shortfall would otherwise be made up inside the
window. A cluster stores to each line it gets by ReadUnique or CleanUnique, and to no other line.
Every second WriteUnique writes the whole line while misses allow it, always on a fresh line, so
half of them are partial. In throughput_owned a hit takes a line that another cluster holds in O
or M and that no other agent has a request or CompAck of in flight, wherever one fits, and a
CleanUnique likewise takes a line that some cluster holds in O. Otherwise both fall back to the
ordinary draw, which may meet. The clusters' caches hold 4,096 lines, the L2 size of the
requirements, so no cache fills and evicts lines outside the mix. They start empty at reset, so
hits are drawn from the lines that the run itself has filled, some hundreds of lines, and the
generator's report gives how often a request met another agent's request on its line.

Each test prints one ``MIX`` line with the share and hit rate of every request type among the
first acceptances of the window. A hit is a line that another cluster holds in its cache or
write-back buffer in the acceptance cycle, or for CleanUnique and WriteBack one that the requester
still holds, and an Evict is sent only for a held line and counts as a hit. The test fails when a
share or a hit rate is more than one point from the table, or the overall hit rate more than one
point from the table's 69.8%. In throughput_allread the shares are those of the table without
WriteBack and WriteUnique, scaled to 100%, and the overall hit rate is 72.0%. The generator's
report gives, per request type, the share sent while another agent had a request or CompAck of the
line in flight, which other requests were met, the lines the clusters hold at the end and the
share of partial WriteUniques. An ``AGENT_WAIT`` line gives the mean drawn
snoop answer and CompAck delays and the mean extra cycles that each waited behind an earlier one,
because the agents send both in arrival order.

The throughput tests also print one ``POOL`` line per pool of slice 0, with the pool's size,
average and maximum occupancy over the window, the mean lifetime of an entry and the average
scaled to 0.85 requests per cycle at the same lifetime. Trackers are classed by the request that
holds them (copy-backs are WriteBack and Evict), and eviction trackers are counted from their
SnpCleanInvalid, because their pass raises no acceptance event. Read IDs, AR port-buffer entries,
read-queue entries and ``m_snp`` credits include the reservations of the stage I table: a pass that
may read holds an ID, an AR entry and a read-queue entry from its issue, and one that may snoop an
``m_snp`` credit, and what it does not use goes back in stage D. A first read keeps its ID and
entry until its move, after which ``rid_count`` and ``rdq_count`` count them, and its AR entry
until the AR handshake. A first snoop keeps its credit until it leaves in cycle 8, and a credit
then counts until the agent returns it. The request buffer is the requests that reached
``s_req`` less the credits returned beyond the 16 of the reset. Data slots are not a pool of their
own, because slot ``n`` belongs to tracker ``n``. Lifetimes of trackers and read-queue entries are
measured entry by entry, and the others follow from Little's law (average occupancy over
allocations per cycle).

Exclusives and tag errors
-------------------------

The exclusive tests drive load and store pairs from the agents. A cluster reads with an
exclusive ReadShared and stores with an exclusive CleanUnique, and an I/O agent reads the counter
bytes with an exclusive ReadOnce and writes the counter plus one with an exclusive WriteUnique
(byte enables 0 to 7). The reference model keeps one monitor per agent in each slice and predicts
EXOK or EXFAIL for every exclusive store, and the counter check fails if a passing store writes a
value that another agent had already stored. A cluster whose store fails keeps its line as it was.

The tag-error tests inject bit flips with the array test of the fault-injection registers over
APB, because the specification names no tag-RAM observation point. The way that holds a line is
free, so a test that needs the error in the line's own way repeats its scenario from reset with
the next way until a round shows the broadcast that a lost entry causes.

The scoreboard follows the array injections armed over APB. After a double-bit injection the set
is a suspect, and every line it lists may have lost its way. Until a broadcast shows the
quarantine, a miss may read memory or broadcast. From then on a miss must broadcast to every
cluster but the requester, at most one cluster may answer SnpRespFwded, and a forward that is not
made means a memory read once all answers are in. A listed line is checked against its entry
unless its first snoop is the broadcast, which shows that its way was the one dropped. The
rebuild ends at the release of the rebuild tracker, and from then the set is empty and checked
as any other. A general request of the set whose last acceptance event came five or more cycles
before that release was parked, and it may run only after a new acceptance. A request of the set that runs between SnpCleanInvSet and that release, a
SnpCleanInvSet sent while a transaction other than a copy-back holds a line of the set, and a
cluster that answers it while still holding a line of the set are failures.

========================  ======================================  ======================================
test                      what it does                            checks
========================  ======================================  ======================================
excl_race                 Clusters 1 and 2 read a line            exactly one EXOK and one EXFAIL, the
                          exclusively and send their exclusive    winner in M and the loser in I, one
                          CleanUniques in one cycle, then two     memory write for the I/O pair
                          I/O agents do the same with ReadOnce
                          and WriteUnique.
excl_intervening_write    A cluster store, an I/O write and a     EXFAIL after each intervening write,
                          cluster ReadUnique between an           no memory write for a failed store,
                          exclusive read and its store, and one   EXOK for the clean pair
                          clean pair.
excl_two_slices           Exclusive pairs of one agent in two     monitors of different slices are
                          slices at once, with a store by         independent
                          another cluster in one of them.
excl_backinv              An I/O pair around the back-            the monitor survives a back-
                          invalidation of its line, and a         invalidation and the I/O store passes
                          cluster exclusive CleanUnique sent
                          while the SnpCleanInvalid of its line
                          is unanswered.
excl_silent_store         Design review row 5: an exclusive       SnpSharedFwd, not SnpOnceFwd, to the E
                          ReadOnce of a line held E (and one      or M holder, which ends S or O, its
                          held M), then the holder's store races  store is a CleanUnique, no lost store
                          the exclusive WriteUnique.
excl_copy_back_monitor    Cluster 0's WriteBack or Evict is held  a cancelled WriteBack and an Evict
                          in the fabric while cluster 1 reads     leave cluster 1's monitor (EXOK, Comp
                          the line exclusively, in one round      state E), a WriteBack that finds
                          after cluster 2's ReadUnique took the   cluster 0 present clears it (EXFAIL,
                          line from cluster 0 and in one round    Comp state I) and writes memory once
                          without it, then cluster 1 stores
                          exclusively.
ue_own_pass               Cluster 1 holds a line M, the read of   cluster 0 gets cluster 1's counter, no
                          cluster 0 finds two flipped bits in     memory read, broadcast to clusters 1
                          the line's own way.                     to 7, UE_COUNT, UE_LOG, QUAR_COUNT
ue_then_readunique        Design review row 8: two flipped bits   acceptances two cycles apart, no stale
                          found by a ReadOnce of another line in  sharer, SnpUniqueFwd broadcast when
                          the set of a line shared by clusters 1  the bad way was the line's own
                          and 2, and a ReadUnique of that line
                          from cluster 3 two cycles later, while
                          the held rebuild of another set keeps
                          the rebuild tracker busy.
ue_set_traffic            Two flipped bits in a set where five    no data lost under random traffic
                          clusters hold lines, one of them M,     from all twelve agents before and
                          under traffic to that set.              after the error
ue_rebuild_traffic        Two flipped bits in a set where six     no data lost, one SnpCleanInvSet, the
                          clusters hold lines (one M, one O),     rebuild rules of the scoreboard,
                          found under traffic from all twelve     QUAR_COUNT 0 at the end and a fresh
                          agents, which goes on through the       line of the set read from memory in E
                          rebuild.
ue_two_sets               Two sets of one slice quarantined one   QUAR_COUNT 2, REBUILD set only for the
                          after the other while the clusters      first, a miss in the second broadcast,
                          hold their SnpCleanInvSet answers,      a read of the first parked until the
                          then released, then traffic to both.    answers come, the two rebuilds in
                                                                  order, both sets empty afterwards
rebuild_buffer_full       Design review row 45: eight clusters    55 general trackers live or promised
                          hold lines of a set (two M, one O),     and requests waiting at the fabric
                          the set is quarantined while they hold  before the answers, the rebuild ends,
                          their SnpCleanInvSet answers, and 120   no cluster holds a line of the set at
                          general requests from all twelve        its release, every request completes,
                          agents, 96 of them to the set, park     the two CleanUniques served as
                          behind the rebuild and fill the         ReadUnique, no data lost, one
                          request buffer before the answers go    SnpCleanInvSet, QUAR_COUNT 0 and a
                          out. Two CleanUniques of lines of the   fresh line of the set read from memory
                          set come last and still wait at the     in E
                          fabric. A hang fails on the watchdog.
rebuild_clean_unique      Design review rows 41 and 54:           each cluster gives its line up, each
                          CleanUniques of an S and an O line      CleanUnique served as ReadUnique with
                          parked behind the rebuild, then a       data from memory (the O line's counter
                          CleanUnique that waits at the fabric    kept), the waiting CleanUnique at the
                          behind forty ReadOnces of one other     port after its Evict and before that
                          set while its cluster's Evict of the    Evict's Comp, no agent-rule error, the
                          line passes it.                         set empty afterwards
rebuild_copyback_reserve  Design review row 50: as                59 live trackers and four copy-back
                          rebuild_buffer_full with sixteen lines  RetryAcks while the AWs wait, the
                          of the set held (eight M, eight E) and  granted copy-backs resent, the rebuild
                          every write ID taken by writes of       ends, every request completes, no data
                          other sets whose AWs wait at the port,  lost, one SnpCleanInvSet, QUAR_COUNT 0
                          so four WriteBacks keep their           and a fresh line of the set read from
                          trackers, four copy-backs are retried   memory in E
                          and the next are held. Then the AWs
                          are accepted.
rebuild_snoop_traffic     Design review row 52: cluster 3 holds   all twenty SnpSharedFwd answered and
                          an M line of the set under rebuild and  the reads complete while the set is
                          keeps its SnpCleanInvSet untouched      still under rebuild, then the rebuild
                          while reads of twenty lines it holds    ends and the set is empty
                          in other sets snoop it.
quar_overflow_safe_state  Four sets quarantined with their        fault line, FENCE, FAULT_CAUSE SEEN
                          rebuilds held, then a fifth             and FIRST both quarantine overflow,
                          uncorrectable set.                      error completion for the fifth read,
                                                                  no other slice faults
ecc_latency               Misses and hits with a clean, a         first snoop or AR 8 cycles after
                          corrected and an uncorrectable lookup.  acceptance in all six cases
ce_writeback              One flipped bit stored in a row, then   CE_COUNT 1 after the first read and
                          two reads of the set.                   still 1 after the second, CE_LOG
scrub_ce                  One flipped bit stored in a row, the    CE_COUNT 1 after the walk and no new
                          scrubber enabled with an interval of    error on a later read
                          one cycle.
scrub_ue                  Two flipped bits stored in the way of   set quarantined before any request
                          an M line, the scrubber enabled.        reads it, then the line's value read
ecc_victim_ce             A full set and a seventeenth            the same victim as with a clean row,
                          allocation, repeated from reset with    its real holder only, first AR at 8
                          one flipped tag bit and then one        cycles, CE_COUNT 1 and UE_COUNT 0 in
                          flipped presence bit in each way in     every round
                          turn.
deferred_write_read2_ce   The passes of deferred_write_read2,     every line still found by its
                          with one flipped bit per round in the   ReadUnique, CE_COUNT at least the
                          first row write (read two cycles later  number of read rounds, UE_COUNT 0
                          from the pending rows) or in the first
                          read.
ecc_multi_way             One pass finds two bad ways of a set:   after each pass the counters add one
                          a flip stored by an earlier row write   per bad entry (CE_COUNT 2 for the two
                          and one made in its own read. Two       corrected ways), each log holds the
                          corrected ways, then a corrected way    lowest way of its kind with VALID and
                          below an uncorrectable one, then an     no OVERFLOW, both IRQ_STATUS bits and
                          uncorrectable way below a corrected     ``irq`` as the register model says,
                          one, each in its own set.               both quarantined sets rebuilt
========================  ======================================  ======================================

Malformed and unmatched flits
-----------------------------

These tests break the agent rules on purpose. The testbench agents have hooks for it: a cluster
can give its next snoop answer a chosen STATE and leave out its forward, and an I/O agent can hold
its write data back or send one write beat with ERR set. A helper of the tests puts any response
or data beat on a slice's inbound channels and watches the port until it arrives, so the test
knows the ``s_rsp`` lane of every flit it expects a report for. The test feeds each expected
protocol error to the register model in arrival order and reads PROTO_LOG, PROTO_ERR_COUNT and
IRQ_STATUS after every step. Stray flits go out one transfer at a time, several cycles apart, so
that no two reports fall in one cycle.

The scoreboard matches inbound flits as the interface specification does. A data beat is write
data when it comes from a requester whose write data was announced and is not yet complete, and a
snoop answer when it comes from a cluster that was snooped and has not answered or whose
SnpRespData has started. A response on ``s_rsp`` is a snoop answer only from a cluster that was
snooped and has not begun to answer. Any other flit is counted and dropped. A SnpResp whose
STATE the cluster rules do not allow or whose ERR is not OK, or a snoop data transfer with a bad
beat, makes the transaction malformed. It must then end with Comp FAULT, and not before every
other snoop answer and data beat is in. A bad SnpRespFwded is only reported, and the forward
counts as made. No answer changes the entry that the model's decision wrote. A faulted WriteUnique over dirty snoop data must write the whole line. Each byte
that a good write beat enabled may be old or new, and every other byte must be the dirty value.
Without dirty data, a WriteUnique that ends on a bad snoop answer may write its enabled bytes or
nothing.

==============================  ======================================  ==================================
test                            what it does                            checks
==============================  ======================================  ==================================
proto_unmatched_live_beat       A ReadShared miss waiting for its       eight reports with REASON 5, the
                                memory read gets a SnpRespData beat     read filled in E with memory data
                                from a cluster that was not snooped, a  and no memory write, the write
                                NonCopyBackWrData beat from an I/O      ends with Comp OK and only its
                                agent and a whole CopyBackWrData        own lane written
                                transfer from its own requester. A
                                WriteUnique whose data is held back
                                gets a NonCopyBackWrData pair from
                                another I/O agent and single beats
                                from two clusters.
proto_snoop_answer_wrong_agent  While cluster 0 holds its answer to a   three reports with REASON 5, the
                                SnpSharedFwd for 150 cycles, cluster 2  read served by cluster 0's forward
                                and I/O agent 8 answer with its TXNID.  with no home CompData and no
                                Then a WriteUnique snoops clusters 2    memory read, Comp only after
                                and 3, cluster 3 answers late and       cluster 3's answer, status OK, the
                                cluster 2 answers twice.                new lane in memory
proto_snoop_bad_state           Cluster 4 answers the SnpInvalid of a   REASON 1 for each bad answer,
                                WriteUnique with SnpResp state S while  Comp FAULT for the WriteUnique
                                cluster 5 answers late. Cluster 6       after cluster 5's answer and both
                                forwards for a SnpSharedFwd and         data beats, its lane old or new,
                                answers SnpRespFwded with state I.      the ReadShared ended by the
                                                                        forward and its CompAck with no
                                                                        Comp, no other error completion
malformed_writeunique_dirty     A WriteUnique over a line that cluster  REASON 2 for the bad beat, Comp
                                2 holds in M, with a good beat 0 and a  FAULT, one memory write holding
                                beat 1 with ERR set (write data ahead   the dirty line with the good
                                of the snoop data), then with a bad     beat's enabled bytes replaced
                                beat 0 and a good beat 1 (snoop data
                                first). The bad beat enables bytes
                                too.
==============================  ======================================  ==================================

Corner cases
------------

The requirements name five corner cases. Each has a directed test.

========================================================  ============================================
corner case of the requirements                           test
========================================================  ============================================
a back-invalidation racing a write-back of the same line  backinv_writeback_race, random_mix
a corrected error on the chosen victim way                ecc_victim_ce, the victim cases of
                                                          test-sf-pipe
a divergence in the cycle of a retry-credit grant         divergence_at_grant_hit,
                                                          inject_pipe in test-lockstep
a deferred write to a set that is read two cycles later   deferred_write_read2,
                                                          deferred_write_read2_ce
reset released while the shadow's delay line holds X      reset_x_no_false_divergence
========================================================  ============================================

Cover points
------------

These are the cover points the plan asks for. The cover groups that are built are listed under
Coverage below, with the bins they miss and the reasons. A point here without a group there
(meeting, bypass, response lanes and data slot among them) is not measured yet.

================  ====================================================================================
cover group       bins
================  ====================================================================================
home decision     request opcode by snoop-filter state (miss, Invalid, Shared, Owned, Unique) by
                  requester present by number of other holders (0, 1, several)
snoop answer      snoop opcode by holder state (I, S, E, O, M) by line in the write-back buffer
meeting           chained behind a live transaction, link in the release cycle, wait for a write's B,
                  replay with every way busy, replay with no eviction tracker
bypass            same-set passes 2, 3, 4, 5 and 6 cycles apart, bank hold, same-set hold
retry             RetryAck and PCrdGrant of each class, first send retried while retries are owed, two
                  grants of different classes in flight
response lanes    both s_rsp lanes in one cycle, same tracker and different trackers
data slot         write data before snoop data, snoop data before write data, cancelled data
ECC               corrected error in each of the 16 ways and in the check bits, uncorrectable error,
                  set-index mismatch in each macro, PLRU parity error
m_snp             deferred snoop aged 32 cycles, first snoop and deferred snoop pending in one cycle
AXI               32 reads outstanding, 16 writes outstanding, RREADY low with beats in flight, SLVERR
                  and DECERR on each beat
reset and fault   request and APB access in the first cycle after reset, divergence in each comparator
                  group
================  ====================================================================================

Fault and register tests
------------------------

These tests drive the fault injection and the register window through APB and check the slice
at its ports against the safe-state rules and a register model of their own. The register model
(``chx_reg_model``) is written from the register table of the interface specification. It keeps
the reset value, the stored, write-1-to-clear and write-to-clear bits of every offset, and the
tests feed it the events they cause (AXI error responses as the memory model sent them,
unmatched flits the test sent, RetryAcks counted at the port, injections that fired), so every
expected register value comes from the model. A tag-error event is everything one pass found,
given as syndromes by way. The model adds one to CE_COUNT or UE_COUNT per entry, writes each log
once with the lowest way of its kind, and treats a row-address mismatch as one uncorrectable
error with INDEX set and no corrected entry.

In the safe-state tests, cycle ``c`` is the first cycle in which ``u_lockstep.divergence`` is
high. From ``c+1`` on the test checks every cycle of the faulted slice: nothing but Comp FAULT,
CompData FAULT (state I, zero data, beats in consecutive cycles) and PCrdGrant leaves it, no
snoop leaves, ``fault`` is high in ``c+1`` and stays high, the other slices carry on, and from
``c+2`` ``RREADY`` and ``BREADY`` are high. The memory model checks the AXI rules in every cycle
and every test: a valid stays high with the same payload until its handshake, no AR is started
after ``c``, an AW after ``c`` has a W beat waiting for it, and every W beat started after ``c``
has zero strobes and data. An audit of the port record then checks that every request to the
slice got exactly one final response (Comp, CompDBIDResp, both CompData beats in order, or a
forward reported by SnpRespFwded) and that every RetryAck was matched by a PCrdGrant.

In fault_safe_random and fault_portbuf_parity the scoreboard judges every slice up to the cycle in
which its fault line rises, and any of its reports fails the test. These tests send no request that
the specification answers with an error, so an error completion before the fence fails too. After
that the fenced slice's outcome is free within the safe-state rules, so it is checked only at the
ports as above. The scoreboard still follows its AXI writes, because the bursts that the fault
manager completes change memory for the rounds after the reset. Each round starts from a reset, and
the model then starts from the state that the reset rules of the specification give: no
transaction, no owed retry, an empty snoop filter, clear monitors and quarantine table, empty
caches, and memory as the writes with a B response left it. A line whose write had been handshaken
but had no B response at the reset may hold either value, so its contents are not judged after
that. The scoreboard follows memory through the AXI port, so it knows a line that the fence left
torn. The testbench's own data checks cannot see which writes were still inside the slice at the
fence, so from then on they accept a whole-line write line of the fenced slice whose two 32-byte
beats come from different writes, as long as each beat is whole.

Termination is the number of cycles from ``c`` to the cycle in which the faulted slice has no
open transaction at any agent, no flit waiting at an agent for a credit, no memory access in
flight and no write burst open. A transaction is open from its first send to its final response,
so an ordered WriteUnique that an I/O agent still holds back behind a write to another slice, or
keeps in its ordering queue after Comp FAULT, is not counted. A request that was retried before
``c`` stays open at its agent through the grant, the resend and the error completion, so it is
counted like any other. The
tests print one line per test, ``TERMINATION <test> <cycles> bound=<cycles> open_at_c=<count>
retried_at_c=<count> retried_worst=<cycles>``, with the worst figure over every round of the
test and the worst end of the requests that were retried before ``c`` (-1 when there was none),
and fail above 64 cycles plus the memory bound.
The memory bound is the memory model's latency and jitter plus 64 cycles for 32 queued two-beat
reads, to which the test adds the fabric's link delay both ways and the agents' longest snoop and
CompAck delay, because termination is seen at the agents.

============================  ========================================  ==================================
test                          what it does                              pass condition
============================  ========================================  ==================================
fault_safe_random             Random traffic, then a divergence at a    safe-state rules above,
                              random cycle in every slice in turn       termination bound, STATUS and
                              (pipeline test of either copy on          FAULT_CAUSE, no scoreboard
                              ``s_req_valid`` or ``s_rsp`` lane 0, or   report, on every seed
                              a fencing comparator test), reset
                              between slices.
fault_safe_force              As fault_safe_random on slice 0, with     safe-state rules, termination
                              the divergence from the testbench force   bound, FAULT_CAUSE
                              on the shadow's ``s_req_valid``, so that
                              it does not rely on the injection
                              controller.
divergence_at_grant_hit       Holds 54 general trackers with snoops     divergence in the grant's compare
                              that cluster 0 leaves unanswered and the  cycle (taken from a calibration
                              55th with a ReadOnce whose SnpOnceFwd     round as cluster 6's release plus
                              cluster 6 holds, so that the 56th         the measured delay), no grant at
                              request is retried. Cluster 6 alone is    ``m_rsp``, the retried request is
                              then let answer, and the PCrdGrant        granted, resent and answered with
                              follows that tracker's release. A         an error, safe-state rules
                              pipeline test with trigger GRANT, count
                              1, flips the shadow's ``s_rsp`` lane 0
                              valid.
wbq_safe_state_queued         Sixteen writes hold the AWIDs with their  safe-state rules, no queued write
                              B responses held, eight more WriteBacks   reaches memory after ``c``, the
                              wait in the write-back queue and a        waiting read answered with an
                              ReadShared waits for one of them, then a  error, termination bound
                              fencing comparator test diverges the
                              slice.
fault_retries_owed            Holds 55 general trackers with            every retried request granted,
                              unanswered snoops, so that 22 requests    resent and answered with an error,
                              of the other agents are retried, then a   safe-state rules, termination with
                              pipeline test diverges the slice.         the retried requests counted
inj_array_single_write,       One check bit of one way flipped in the   CE_COUNT 1, CE_LOG set, way and
inj_array_single_read         next row write or the next read of a      one-hot syndrome, UE untouched,
                              set, then reads of the set and random     interrupt, data checks at the end
                              traffic.
inj_array_double_write,       Two bits of one way flipped, as above.    UE_COUNT 1, UE_LOG set and way,
inj_array_double_read                                                   even-weight syndrome, quarantine
                                                                        entries name the set, no fault,
                                                                        data checks at the end
inj_cmp_record                Comparator test without fence under       no divergence, CMP_FIRED,
                              traffic.                                  CMP_SEEN, INJ interrupt
inj_cmp_fence                 Comparator test with fence.               safe-state rules, cause 0
inj_pipe_main_cycle,          Pipeline test on ``s_req_valid`` of       safe-state rules, PIPE_FIRED,
inj_pipe_shadow_cycle,        either copy, at a cycle count or on the   cause 0
inj_pipe_main_event,          next acceptance or snoop.
inj_pipe_shadow_event
fault_portbuf_parity          Each of the six port-buffer hooks, from   safe-state rules from the cycle the
                              reset under traffic: the parity of AR,    force takes effect, fault in c+1,
                              AW and W with the valid held at the port  FAULT_CAUSE 0x202, the held valid
                              by a low ready, and the three write       completes, no scoreboard report
                              pointer copies.
fault_cfg_parity              A stored field bit, a parity bit and an   safe-state rules from the deposit
                              arm pulse of the configuration registers  cycle, FAULT_CAUSE 0x404
                              deposited under traffic, each round
                              from reset.
fault_reset_safe_state        Safe state, then reset with an APB read   FAULT_CAUSE and STATUS cleared,
                              whose setup phase is the first cycle      APB waits for the sweep, request
                              after reset, and a request at ``s_req``   at the port in the cycle after the
                              in the cycle after the first credit       first credit and accepted in the
                              leaves the slice.                         next, normal completion, no fault
regs_reset_values             Every register of every slice after       reset values of the table
                              reset.
regs_write_strobe             Random data, strobes and PADDR[1:0] on    model read-back of every register
                              every register.
regs_pslverr                  Reads and writes in every unmapped gap.   PSLVERR, zero read, no change
regs_logs_counters            Two failed reads, a failed write and      last capture with OVERFLOW,
                              unmatched CompAcks, retries on slice 0.   clearing VALID, counters and
                                                                        write-to-clear
regs_irq                      Every interrupt source enabled and        ``irq`` against the model, low
                              disabled, and enabling a pending source.  whenever disabled
regs_counter_saturation       Each counter preset to 0xFFFFFFFE, then   reads 0xFFFFFFFF and stays there,
                              two or more events (tag errors found by   clears on a write
                              the scrub walk, failed reads, unmatched
                              CompAcks, RetryAcks).
regs_cfg_parity               Every configuration hook on a quiet       fault in c+1 and not in c,
                              slice, each from reset.                   FAULT_CAUSE 0x404, STATUS, the
                                                                        flipped field reads back, a fresh
                                                                        write leaves the fault
regs_first_cycle_after_reset  APB write whose setup phase is the first  waits for the sweep, takes effect,
                              cycle after a reset in mid-traffic, and   request accepted in the cycle after
                              a request in the cycle after the first    it arrives
                              ``s_req`` credit.
============================  ========================================  ==================================

Line-data tests
---------------

Line data lives in the shell's line-data buffer and read-data FIFO, so these tests reach it through
the line-data hooks and observation points of the interface specification (Test hooks,
Observation points). A deposit only acts when the word is next read, so each test first holds the
read back. A WriteBack's beats wait in the buffer while every AWID is held by sixteen earlier
writes whose B responses the memory model keeps, R beats wait in the FIFO while the agents keep
their ``m_dat`` credits, and a W beat waits in the W port buffer behind a low ``WREADY``. The test
finds the stored word by its data bits (the hashed words 5 to 7 of a line are unique), or reads the
buffer line from ``dbw_line`` at the main core, and then flips one or two code bits. The expected
syndrome is the sum of the flipped bits' columns, computed in the test from the code's rules and
the published columns of the interface specification (Code), never from the design's table.

The register model takes each line-data word as one event with its port, beat, word, syndrome and
line address, and the tests compare DCE_LOG or DUE_LOG, the address register, the counter,
IRQ_STATUS bits 5 and 6 and ``irq`` with it. Where the specification leaves a field free (the beat
of the last log among several beats, a mismatch syndrome that depends on the generated folded
columns) the comparison masks it.

For the fatal cases, cycle ``c`` is the first cycle in which ``u_fault_mgr.fatal`` is high, and the
safe-state checks of `Fault and register tests`_ apply from there, with the termination bound.
The scoreboard adds these checks, which hold in every test. A W beat whose strobes drop must be
followed by the fault line within two cycles. After the fence, every strobed byte of a burst that
the port buffer still drains must be a byte of that line's expected write, so memory never takes a
stale or foreign byte as good. With no fault, every WDATA byte under a clear strobe is zero. A
CompData beat with FAULT that no memory error explains is an error unless the test announced an
uncorrectable FIFO word for it, and its data is then not judged. A WriteUnique that fails after
dirty data has reached its line must write the dirty line with the requester's bytes of its
well-formed beats only, and without dirty data it writes nothing. Only the first snoop data to
reach a line beat counts. A read's CompData beat 0 may leave before its R beat 1 only once seven R
beats of other reads have been taken after its first, and each beat of such a split read then
carries the status of its own R beat. The safe-state check accepts a single CompData beat 1 with FAULT, state I
and zero data for a read whose beat 0 left before ``c``, and fails a read cut that way that is
never finished.

None of these tests has been run on the design with the line-data buffer yet. The testbench was
built against the design before the change, with the line-data hooks and observation points left
out (``TB_DEFINES=+define+CHX_NO_LINE_DATA``). There data_merge_orders, data_wu_fail_dirty and
data_rmw_w_wait passed on seeds 1 and 2, and data_rdq_ack_held and data_divergence_buffers on seed
1, which checks the testbench side only.

=========================  ========================================  ==================================  ============
test                       what it does                              pass condition                      status
=========================  ========================================  ==================================  ============
data_merge_orders          Partial WriteUniques of agent 8 over a    memory equals the dirty line with   passes     
                           line a cluster holds in M, at six byte    the requester's bytes on top, the
                           patterns (one byte, every other byte,     order seen at ``s_dat`` is the
                           half words, across a word boundary, a     planned one, scoreboard
                           word and a byte, most of three words),
                           with the requester's data first and with
                           the snoop data first.
data_sdat_stream           The four I/O agents send 52 full-line     write-back queue full, trackers     passes     
                           WriteUniques whose data they keep back,   all but 8 in use, a run of at
                           so the general trackers fill, and eight   least 64 cycles with an ``s_dat``
                           clusters then write back 64 lines with B  beat in each and W beats in at
                           held, so the write-back queue and the     least half of them, every credit
                           copy-back trackers fill. Both are let go  back at the fabric after the
                           at once, B after 4 cycles, over a         drain, scoreboard
                           one-cycle link, and the data streams in
                           while W drains.
data_rmw_w_wait            A partial WriteUnique whose snoop data    at least 8 W beats in the 16        passes     
                           arrives in the middle of a burst of 56    cycles after the snoop data, the
                           write-backs, six rounds at different      merged line in memory, no fault
                           delays.
data_ce_w                  One flipped data bit and one flipped      data corrected at W (scoreboard),   passes     
                           check bit in a waiting WriteBack's line,  DCE_LOG port 0 with beat, word and
                           and one flipped bit in the W port buffer  syndrome, DCE_ADDR, DCE_COUNT, IRQ
                           entry behind the presented head.          bit 5 and ``irq``
data_ce_mdat               One flipped bit in the FIFO slot of R     corrected CompData, DCE_LOG port    passes     
                           beat 1 of a waiting read.                 1, the read succeeds
data_ue_w                  Two flipped bits in one word of a         fatal cause 4, safe state and       passes     
                           waiting WriteBack's line.                 termination bound, DUE_LOG port 0,
                                                                     no stale or foreign byte in memory
data_ue_merge              Two flipped bits in the stored word that  fatal cause 4, DUE_LOG port 2, the  passes     
                           the second arrival of a partial           word never written, safe state
                           WriteUnique over dirty data merges into,
                           in both arrival orders.
data_ue_mdat               Two flipped bits in the FIFO slot of R    that beat alone with FAULT, line I  passes     
                           beat 1 of a waiting read.                 at the requester, CompAck sent,
                                                                     DUE_LOG port 1, IRQ bit 6, no
                                                                     fault, the next read of the line
                                                                     succeeds
data_addr_row              Three rounds from reset. A WriteBack      cause 5 and DUE_LOG with MISMATCH,  passes     
                           waits for an AWID, and a one-bit          port 0, beat 0 and the lowest word
                           ``row_fault`` mask is forced while it is  of the forced macros; cause 5 in
                           read, on every macro of both banks, then  the cycle of the force or the next
                           on one macro of bank 0. Last,             with no log; safe state in each
                           ``wr_line_reg`` is forced for one cycle
                           on a quiet slice.
data_gen_stale             ``wr_fold_gen_reg`` forced one Gray step  cause 5, DUE_LOG with MISMATCH,     passes     
                           away from the line's generation (read     word 0 and the column of F[8] as
                           from ``dbw_gen``) while a WriteBack's     syndrome, DUE_COUNT 1, safe state,
                           beats are written.                        no stale byte in memory
data_fifo_ptr              ``fifo_push_ptr_copy_reg`` forced for     cause 5 in the cycle of the force,  passes     
                           one cycle under read-heavy traffic.       no log, safe state, termination
                                                                     bound
data_wu_fail_dirty         Design review row 23: a partial           memory equals the dirty line with   passes     
                           WriteUnique over a line in M, one beat    the good beat's bytes only, Comp
                           with ERR FAULT, beat 0 or beat 1 bad, in  FAULT, one protocol error each,
                           both arrival orders.                      scoreboard
data_rdq_ack_held          Design review row 24: every cluster       read queue reaches 48 entries,      passes     
                           holds its CompAcks while 72 misses and    every first snoop or AR at the
                           18 hits arrive three cycles apart.        fixed latency (scoreboard and
                                                                     monitor), all end after the
                                                                     release
data_cut_compdata          Design review row 25: a fencing           divergence in the planned cycle,    passes     
                           comparator test on the quiet ``m_snp``    beats before ``c`` as planned,
                           group placed in the compare cycle of      exactly one two-beat CompData per
                           CompData beat 0 and of beat 1 of a read,  TxnID, the cut read finished with
                           from a calibration of arm to fence and    beat 1 FAULT, line I, termination
                           AR to CompData.                           bound
data_array_test            INJ_DATA and INJ_ARM.DATA with one bit    DATA_FIRED, DCE_LOG or DUE_LOG      passes     
                           (data or check) and two bits in one       port 3 with beat, word and
                           word, either beat, under light traffic.   syndrome, address 0, counters, IRQ
                                                                     bits, FAULT_CAUSE zero, scoreboard
data_divergence_buffers    A fencing comparator test while eight     safe-state rules, termination       passes     
                           write-backs wait for AWIDs and R beats    bound, every request ends, no
                           fill the FIFO behind held ``m_dat``       queued write reaches memory
                           credits.
reset_x_macros             Reset with every buffer row, FIFO slot    no divergence, no fault, no         passes     
                           and W port buffer entry holding random    unknown output, scoreboard
                           bits, then random traffic for 4,000
                           cycles.
=========================  ========================================  ==================================  ============

Formal proofs
-------------

The proofs run in SymbiYosys on harnesses in ``dv/formal``, at reduced sizes. A harness
instantiates the unit, leaves its inputs free within a few stated assumptions, and states each
property as an immediate assertion, the form that the open-source flow accepts. Every property is
also written as a concurrent SVA assertion and run in Verilator, either in a checker bound into a
unit testbench or in a short random run of the harness. A proof passes only when sby reports
PASS, so an undecided result, a time-out or a tool error fails its make target. ``make formal``
runs the proofs that finish within a few minutes and the simulation twins, and ``make
formal-long`` runs the others.

===========  ===========================================  ====================================
proof        property                                     rule it stands for
===========  ===========================================  ====================================
ecc          For any data word, the decoder returns it    the SECDED code of every
             unchanged and flags nothing on a clean       snoop-filter entry (architecture,
             codeword, corrects every single-bit error    ECC), on which Uncorrectable tags
             of the 42-bit codeword, and flags every      and set quarantine in the interface
             double-bit error as uncorrectable.           specification rests
port_buf     A valid at the port stays high with the      Safe state (a valid stays until its
             same payload until its handshake, fenced or  handshake), the port buffers of Test
             not. The sender's credits, the two-cycle     hooks, and the second fatal event
             compare delay, the buffer and the credits    of Safe state, which must never
             owed back always add up to the depth, so     fire without a fault
             neither the credit count nor the occupancy
             exceeds it, and the buffer never reports an
             error without a fault.
fence        For any main and shadow output streams, in   Safe state: nothing compared in
             the first cycle in which they differ after   cycle c or later reaches a port or
             the comparator is enabled, no flit valid,    the tag RAM, quiet ports in c+1,
             credit, event, port-buffer push or row       ``fault`` high in c+1 until reset
             write passes the fence, and none does
             later. ``fault`` is high in the next cycle
             and stays high until reset. In that next
             cycle every flit valid, credit, RREADY and
             BREADY is low, and ARVALID, AWVALID and
             WVALID are high only if they were waiting
             for a handshake.
dir_row      For any row that meets the directory         the first two invariants of the
             invariants (no tag in two valid ways, a      requirements at the level of one
             Unique entry held by its owner alone, every  row, and Home decisions of the
             valid entry held by its owner), the row      interface specification
             that stage D writes meets them again. A
             cluster granted a copy is listed in it, in
             Unique with itself as owner when granted E,
             an I/O agent never adds a presence bit,
             ways other than the pass's own are left
             alone, and every holder dropped from the
             hit entry or the victim gets an
             invalidating snoop.
tracker      No two live entries on one line are both     the third invariant of the
             outside a hazard chain, a new pass and an    requirements and Trackers and
             eviction take only free entries and never    classes, Where requests meet in the
             the same one, and a free entry holds no      interface specification
             line and waits for nothing.
copies       Two cores start from independent arbitrary   the fourth invariant of the
             register state, and the second sees the      requirements and Reset in the
             first's inputs and reset two cycles late.    interface specification
             From the cycle in which the shell enables
             its comparator, the second's outputs equal
             the first's of two cycles before, compared
             as the shell compares them (control bits in
             every cycle, payload with its valid).
===========  ===========================================  ====================================

The tracker harness stands in for ingress, stage D and the read queue. A new pass takes the entry
that the tracker offers, a replay the entry of the replay vector, and four cycles later stage D
takes any action that the decision could take for the lookup, WAIT_RD included. A victim is
another line of the same set that no live entry holds. A read moves from a running entry to a
free queue entry, and a live queue entry may end in any cycle. Events, readies and inbound flits
are free, and no set rebuild is started. New requests name one of eight lines (one tag bit and the
set bits), so two passes can still meet on a line or on a set. The harness reads these tracker
names: ``free_reg``, ``cam_reg``, ``chain_wait_reg``, ``read_wait_reg``, ``run_reg``,
``replay_reg``, ``write_wait_reg`` and ``req_reg``, whose address field gives each entry's line.
An entry waiting on a queued read of its line (``read_wait_reg``) counts as chained, because the
read queue is part of the line's hazard (interface specification, Misses).

The fence harness holds the lockstep shell and the fault manager. Both cores' outputs, the port
inputs and the tag-RAM read data are free, and the fault-injection controls are tied off. The
copies harness holds two ``chx_slice_core`` instances at 8 trackers, 4 sets and 4 read-queue
entries, with reset held for the first four cycles. Agents send only with a credit, and an R or B
beat comes only while the core drives RREADY or BREADY. Besides the shell's comparison groups it
compares the move and read-queue release events and the ECC event counts, each payload with its
valid. The AXI ID pools stay at their full size, because the core's ID fields do not shrink with
them.

The last runs, on a shared machine under heavy load, gave these results. The times are wall-clock
times of that run.

=====================  ==========================  ====================  ===========================
make target            size                        engine, depth         result
=====================  ==========================  ====================  ===========================
formal-ecc             the full (42,35) code       abc pdr, complete     proved, 55 s
formal-port-buf-aw     4 entries, 4-bit payload    abc pdr, complete     proved, 10 s
formal-port-buf-w      8 entries, 4-bit payload    abc pdr, complete     proved, 93 s
formal-port-buf-ar     16 entries, 4-bit payload   smtbmc yices,         proved, 7 s
                                                   induction depth 4
formal-fence           8 trackers, 4 sets          smtbmc yices,         proved, 539 s
                                                   induction
formal-dir-row         16 ways, 4 sets             smtbmc bitwuzla, one  proved, 448 s
                                                   step (no state)
formal-tracker-prove   4 trackers, 4 ways, 4 sets  smtbmc yices,         proved, 12 s
                                                   induction depth 3
formal-tracker-bmc     8 trackers, 4 sets          smtbmc bitwuzla, 24   time-out at 3,600 s after
                                                   steps                 steps 0 to 14 passed,
                                                                         failure
formal-tracker-pdr     8 trackers, 4 sets          abc pdr, complete     not rerun since the read
                                                                         queue (time-out at 3,600 s
                                                                         in frame 11 before it)
formal-copies          8 trackers, 4 sets, 4       abc bmc3, 30 steps    time-out at 2,400 s after
                       read-queue entries                                steps 0 to 22 passed,
                                                                         failure
=====================  ==========================  ====================  ===========================

PDR at 16 port-buffer entries ran past 1,200 s, while the port-buffer assertions are inductive by
themselves at depth 4. The tracker's hazard property is not inductive alone. The harness adds
invariants on the shape of the line CAM, which are proved with it: a CAM entry is live and is
either its line's only tail or links to a successor, a successor waits in the chain of the same
line and has exactly one predecessor, chains have no loops, the modes of an entry (running,
offered for replay, waiting on a chain, a queued read or a write, parked) exclude each other and
a free entry has none, the pool's free count matches the free entries, and a pass in flight
belongs to an idle entry of its own line with no other pass. With these, induction at depth 3
proves the property at 4 trackers in seconds. At 8 trackers the same induction ran past 20
minutes and PDR at 4 trackers past 30 minutes, so 4 trackers is the size in ``make formal``. A
copy of the tracker whose lookup never reports a chain fails the bounded check of the same
harness at step 7, so the assumptions do not hide the property.

The first copies counterexample came from the harness, not the cores. With every input free, it
drove an R beat in the first two cycles after reset, while the core's RREADY was still low, together
with response and data flits for which no credit was given. The main core then sent a CompData whose
agent field came from a register that has no reset and was never loaded, and the copies differed in
that field. With credits and RREADY and BREADY assumed, the next run gave a counterexample at step
13 of the same kind. The main core had sent no AR, yet an R beat with an error response arrived
three cycles after the sweep, and the core answered it with a CompData beat and an AXI error event,
after which the payloads of the two copies differed. The memory model never sends such a beat. The
harness now lets memory answer only bursts that the main core has sent, R beat 1 after beat 0 and B
after the burst's last W beat, returns AXI credits only for transfers sent, and lets each agent
return its depth of 8 and then one credit per flit. With these assumptions the copies agree in steps
0 to 22, and the run then timed out at 2,400 s, so the property is not decided at the 30 steps that
cover a first transaction. 23 steps hold the reset, the sweep (done by cycle 8), the credit return
and a first request as far as stage D, but not every path to its first snoop or read at the shadow.

The twins run with ``make formal-sva-ecc``, ``formal-sva-port-buf`` (random runs of the
harnesses), ``formal-sva-fence`` (bound into the lockstep unit testbench), ``formal-sva-dir-row``
(bound into the snoop-filter pipeline testbench at its reduced size) and ``formal-sva-tracker``
(bound into the tracker testbench at 8 trackers). The copies property and the tracker harness's
shape invariants have no twin yet. The tracker checker once took each entry's line from a vector
that the tracker no longer has after its split. Verilator made that name an implicit one-bit net,
so every two CAM entries looked like one line, and the twin failed at 9,525 ns of seed 1 with two
running entries of different lines. The checker now reads the line from each entry's request
word, and the twin builds stop on an implicit net or a missing port.

Other runs
----------

The unit testbenches of the snoop-filter pipeline (``make test-sf-pipe``) and the tracker
(``make test-tracker``) check their units against their own models at full and reduced sizes.
The snoop-filter pipeline bench ends with a stream case: four I/O agents stream snooping ReadOnce
hits, one per tag-RAM bank, with ``m_snp`` room in four cycles of five, and a ReadUnique is started
in each bank at ten phases. Each must be accepted within the issue pick's bound of 32 cycles to
become due and 12 for each of the 16 urgencies, counted in the four cycles of five that have room,
plus its buffer write (282 cycles at full size). The longest wait seen was 43 cycles.
Its grant cases stream Evicts beside a retried general request at both sizes, stream requests that
end with Comp FAULT at 16 trackers, and take ``m_rsp`` one cycle in 20 with a copy-back retry
owed. Each owed general grant must go within 152 cycles of its RetryAck, and under the slow
``m_rsp`` no two general grants may go in a row while a copy-back retry is owed.
``make test-ecc`` checks the Hsiao table over GF(2) with galois: distinct odd-weight columns, every
single error corrected and every double error detected. ``make model`` runs the two Murphi
models, one of the requester protocol at message level and one of the directory pipeline cycle by
cycle, which check ownership, data, order and deadlock. Each model lists what it leaves out in its
header.

Mutants
-------

The mutant table (``dv/mutants/mutants.tsv``) holds one-line faults in the RTL, each with its old
and new text and the unit test that must catch it. ``dv/mutants/draw.sh`` draws the lines with
``shuf`` from a fixed random source and picks each fault from a fixed list of operators, half of
every draw from control lines. Later draws only add rows, and the first line of the table says
what each draw took. The seventh draw (rows m96 to m103, random sources
``chuxiong-hn-mutants-7-<file>``) went over the units that had no live row left: ``chx_ingress``,
whose three rows had lost their lines or no longer built, ``chx_regs`` after its logs moved out,
and the wiring of ``chx_slice`` and the RAM wrapper ``chx_ram_sp_256x256``. Wiring has no line
that the first eight operators change, so that draw also takes port connections and adds a ninth
operator that leaves a port open. ``rtl/sim/fakeram7_256x256.v`` is our simulation model of the
PDK macro, not a unit of the design, and has no rows.

``make mutants`` applies every row with a recorded outcome to its own copy of the tree, builds the
row's test first (a build error is not a kill), runs it with a 900-second limit and fails when a
row ends otherwise than recorded. Each test command also runs once on an unmutated copy, and a row
whose test fails there fails the target. Every row runs in CI, none needs the top-level testbench.
``make mutants-record`` writes what it sees into the table for review.

===========================  =====  =======================================================
outcome                      count  rows
===========================  =====  =======================================================
killed                       79     every other row
survived, proved equivalent  2      m72, m80 (below)
survived, waived             2      m33, m51, each with its reason in the table
line gone                    20     m02, m09, m12 to m17, m20, m23, m24, m31, m42, m43, m45,
                                    m48, m49, m50, m56, m97
===========================  =====  =======================================================

Three rows are caught by tests that were written for them, because the unit's own testbench
could not see the fault:

* m87 (``core_ready`` of ``chx_slice_core`` tied low) by ``make test-core-start``. It builds one
  core at full size with its bound checkers and a tag-RAM model, resets it from random state and
  again in mid-sweep with every agent idle, and checks that every set is written exactly once,
  that ``core_ready`` rises no earlier than 1,024 cycles after the release and stays high, that
  no credit, ``rready`` or ``bready`` comes before it, that the first request credit leaves within
  1,100 cycles, and that 16 request, 8 response-lane and 8 data credits come back.
* m94 and m95 (the quarantine compare group of ``chx_lockstep_events``) by ``make
  test-lockstep``. The stub core keeps a quarantine table. While scrubbing is enabled, an issued
  request with a TxnID from 0xA0 to 0xAF sets entry TxnID[1:0] to its set, with REBUILD from
  TxnID[2], or clears the entry when TxnID[3] is set. The set of an entry is never reset, so the
  copies differ in every empty entry. The testbench compares the table of both copies as the
  comparator does (SET masked by VALID) and checks the compared table at the registers in every
  unfenced cycle. Its test ``quarantine_compare`` fills all four entries, reads QUAR_COUNT and
  every QUAR_ENTRY, clears one entry and reads them again, then inverts the shadow's REBUILD of
  one entry for a cycle and expects the divergence in that cycle, the fault line and
  FAULT_CAUSE bit 0.

Row m100 (the compared release event left unconnected in ``chx_slice``) first survived. The
lockstep testbench now checks in every cycle that the acceptance, release, move and read-queue
release events reach the fault manager, and the tag, AXI and protocol error events reach the
registers, as the main core drove them two cycles earlier, and that none passes from the
divergent cycle on.

A row whose fault no test can see is shown equivalent by its own proof in ``dv/mutants/equiv``,
run by ``make mutants-equiv`` before the rows. The proof applies the row to a renamed copy of its
file and compares that copy with the unmutated unit by k-induction from reset, with both fed the
same inputs. Outputs are compared as their reader uses them, a payload only with its valid. The
rows proved this way change a reset value that no output shows.

=====  ====================  =========================================================
row    unit                  why no output shows the change
=====  ====================  =========================================================
m72    ``chx_axi_rdata``     every push clears the entry's paired flag, and only live
                             entries are read (the snoop unit pops only a presented
                             entry, an assumption of the proof)
m80    ``chx_tracker_look``  the tracker reads the quiet flag only together with the
                             rebuild entry's run bit, which is still low in the cycle
                             after reset (an assumption of the proof, from the run
                             bit's reset)
=====  ====================  =========================================================

Fault simulation
----------------

``make kyupy`` puts stuck-at faults into one slice's duplicated pipeline and checks that the
comparator catches them. It runs at reduced sizes (``NUM_TRK=16``, ``TRK_W=4``, ``NUM_SETS=64``,
``SET_W=6``, every other size full), where the slice is still 575,130 cells, 131,635 of them
flops. The two copies of the write-back queue, which keeps its data in flops, are 234,000 of
those cells. The target is not part of CI, because a run takes about an hour and a half from a
clean build and needs about 10 GB of memory.

We synthesize ``chx_slice`` with Yosys (``read_slang``) onto KyuPy's own primitive cells, which
are a small generic gate set (AND, NAND, OR, NOR, XOR, XNOR, AOI, OAI, MUX and a D flop). The
hierarchy is kept through mapping, so that every cell name still carries its instance path after
flattening, and the sequential cells with enables or synchronous resets are split into a plain
flop and its logic. The tag RAM is cut out of the netlist. Its ports become ports of the netlist,
and the simulation models it once per simulated machine: four banks of read-first rows, read
data in the cycle after the read, taken from the bank last read.

Input sequence
~~~~~~~~~~~~~~

The input sequence is made of top-level tests, built at the same sizes from copies of the
testbench top and of ``chx_defines.vh`` that differ only in those sizes. A bound probe writes
slice 0's inputs and outputs at every rising clock edge, from zero initial state as in the fault
simulation. Every test below passes at this size, and each one's trace starts with its own reset
and tag-RAM sweep.

=========================  ====  ===============  ===============================================
test                       seed  cycles used      what it adds
=========================  ====  ===============  ===============================================
``inj_array_double_read``  4     1,200 of 2,506   a double-bit tag error injected in slice 0
                                                  (set 61, way 15) and found by a read, and the
                                                  uncorrectable-error handling that follows
``regs_logs_counters``     4     1,787 (all)      APB reads and writes, syndrome logs, error
                                                  counters, RetryAcks and error completions
``random_mix``             1     1,000 of 20,554  random traffic with snoop-filter victims
=========================  ====  ===============  ===============================================

The traces are simulated one after the other, and each one starts again from zero flops and an
empty tag RAM, as it was recorded. A fault stays in place through all of them. The fault-free
netlist must reproduce every recorded output bit in every cycle, and neither ``divergence`` nor
the safe state may rise in it, or the run fails. A test that fences slice 0 on purpose can
therefore not be part of the sequence.

We tried the other short tests that drive slice 0. ``error_slverr`` and ``write_unique_partial``
leave slice 0 idle after its sweep. ``regs_irq`` (seed 4), ``regs_write_strobe``,
``retry_general``, ``retry_copyback`` and ``evict_retry_refetch`` fail at the reduced sizes, so
they give no trace.

Simulation
~~~~~~~~~~

KyuPy's simulators are combinational, so we carry the flops from cycle to cycle ourselves. Each
batch runs 8,192 machines side by side in KyuPy's two-valued bit-parallel simulator: machine 0
is fault-free and every other machine carries one fault. The propagation of a cycle is split at
the fault sites, so that each segment injects the fault of one machine. The faults are dealt out
to the batches in turn, so the two faults of one cell never share a batch, and the batches are
shared out over three processes (``KYUPY_PROCS``) of about 3.3 GB each.

A stuck-at-0 and a stuck-at-1 fault is placed on the output of every cell of both cores, of the
shadow's input tap and of the main copy's output delay flops, 1,036,350 faults in all on the
current netlist. Each fault ends in exactly one class:

==================================  ===========================================================
class                               rule
==================================  ===========================================================
detected                            the machine's ``divergence`` rises
escaped                             a slice output differs from the fault-free machine in a
                                    cycle in which neither ``divergence`` nor the safe state
                                    fences the slice
never reaching an output            no output of the fault's own copy ever differs (core ports,
                                    and for the main copy also its delayed outputs)
reaching an output, not detected    an output of its copy differs, but neither of the above
==================================  ===========================================================

A difference counts on every bit, payload included, whatever the valid beside it. The report
(``build/kyupy/report.txt``) lists every escape and every fault of the last class in full, with
its cycle and the outputs that differed first. It also counts the faults whose stuck value never
differed from the fault-free value at their site, and the faults that change an unfenced row
write (in a cycle in which either machine writes a row) without being detected.

``make kyupy-explain`` simulates every fault that the last report lists again, on its own, and
prints the cycles in which it differs at its copy's outputs. Each differing payload is shown with
its valid in the fault-free and the faulty machine, and each fault gets a count of the cycles in
which a differing output was compared, that is, a valid or control output, or a payload with its
valid high in either machine.

Results
~~~~~~~

The figures below come from one ``make kyupy`` run with its default settings on the netlist of
the design before the reset of the port flit registers and of the port buffers' copies (573,448
cells). It drew a random sample of 24,573 of that netlist's 1,035,190 faults (seed 1) and ran it
in three batches of 8,191 over the 3,987 cycles of the three traces. The 95 % interval is that of
the sample. The sample has not been run on the current netlist, so these figures are not yet
those of the current design.

=============================================  ==================================
result                                         value
=============================================  ==================================
faults simulated                               24,573 of 1,035,190
detected                                       6,363
escaped                                        8
never reaching an output of its copy           18,125
of these, never activated                      8,407
reaching an output, not detected               77
undetected change of a row write               0
detected or never reaching an output           99.65 % (+-0.07 %), target 99 %
detected alone                                 25.89 %
toggle coverage, every cell output             30.1 %
toggle coverage, cells in scope                29.7 %
=============================================  ==================================

The target fails, because escapes must be zero, although the share is above 99 %. A batch took
3,712 s (0.93 s a cycle), with the three batches side by side on a machine that other jobs were
loading to 7 to 13 runnable processes on 8 cores. Synthesis took 10 minutes and the testbench
build 9 minutes. Every fault would take 128 batches, which is about 130 hours of processor time
or 44 hours over three processes, so the figure rests on a sample.

All eight escapes are stuck-at-1 faults of the main copy on the AR and AW address paths. The
report names them in full:

.. code-block:: text

   $flatten\u_core_main.\u_axi_mgr.$abc$2504253$auto$blifparse.cc:397:parse_blif$2504804  cycle 4  m_axi_araddr
   $flatten\u_core_main.\u_axi_mgr.$abc$2504253$auto$blifparse.cc:397:parse_blif$2504848  cycle 4  m_axi_araddr
   $flatten\u_core_main.\u_axi_mgr.$abc$2504253$auto$blifparse.cc:397:parse_blif$2504857  cycle 4  m_axi_araddr
   $flatten\u_core_main.\u_axi_mgr.\u_wbq.$auto$ff.cc:337:slice$1212729                    cycle 3  m_axi_awaddr
   $flatten\u_core_main.\u_axi_mgr.\u_wbq.$abc$2282387$auto$blifparse.cc:397:parse_blif$2364880  cycle 4  m_axi_awaddr
   $flatten\u_core_main.\u_axi_mgr.\u_wbq.$abc$2282387$auto$blifparse.cc:397:parse_blif$2366079  cycle 4  m_axi_awaddr
   $flatten\u_lockstep.\u_cmp_ar.$auto$ff.cc:337:slice$270507                              cycle 2  m_axi_araddr
   $flatten\u_lockstep.\u_cmp_ar.$auto$ff.cc:337:slice$270513                              cycle 2  m_axi_araddr

In each one, only address bits differ, and ``ARVALID`` or ``AWVALID`` is low in both machines.
The first differences fall in the four cycles before the first reset edge, because every test
holds ``rst_n`` high for its first four cycles and low for the next eight, and the flops still
hold their start-up zeros. The fault-free machine shows a zero address and the faulty one a set
bit. We simulated the eight again with every difference in the first five cycles of each trace
left uncounted (a change to a copy of the script, not to the committed rule). All eight then
escape in cycle 5, the first cycle after the first reset edge, again with the valids low. The
design under test predates the change that resets the port flit registers and the port buffers'
copies, and the interface specification lets the AR and AW addresses show the next entry while
the valid is low. Nothing is handed over without a valid, so no transfer carries the wrong
address, but the rule counts a difference on any bit. `Address paths on the current design`_
gives the same eight sites after the reset change.

The 77 faults that reach an output of their copy without detection fall into four groups:

=====  =========================================  =============================================
count  where                                      first difference
=====  =========================================  =============================================
45     tag-array wrapper, either copy             ``ram_wr_data`` while ``ram_wr_en`` is low,
                                                  from cycle 111 on
11     write-back queue, either copy              ``w_data`` or ``w_strb`` while ``w_valid`` is
                                                  low
4      snoop unit, either copy                    ``m_snp_flit`` while ``m_snp_valid`` is low
17     quarantine, ECC and protocol-error event   before the first reset edge (cycles 0 to 3)
       fields, accept event, AXI error ID, two
       delay flops
=====  =========================================  =============================================

``make kyupy-explain`` simulated the eight escapes and the 77 faults above again, in two batches
of 16 minutes. In every one of the 85, only payload bits differ, and their valid is low in both
machines in every cycle of a difference. Four quarantine faults, in both copies, also differ in
54 cycles in which another quarantine entry is valid. The comparator checks each entry's set
only with that entry's own valid and flagged nothing, so the entry that differs is not valid
then. None of the 77 is a miss of the comparator as the design specifies it, because no valid
hands their differing bits over in the sequence.

Note that the share still rests more on the sequence than on the comparator. Less than a third
of the cell outputs toggle, and 8,407 of the 18,125 faults that never reach an output are never
even activated. The two write-back queues are 234,000 cells, of which 22 % toggle, and they hold
182,000 of the 403,000 cell outputs that never toggle. The snoop slots (63,000 untoggled in both
copies), the read queues (22,000) and the tag-array wrappers (17,000) follow. The sequence is
longer and more varied than the 2,000 cycles of ``random_mix`` that an earlier run used, but the
design has since gained the write-back queue, whose 48 entries one short test does not fill, so
the toggle figure went down (33.4 % then). A longer window of ``random_mix`` would fill more
entries, at about 0.93 s a cycle for each batch.

Address paths on the current design
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After the reset change we synthesized the netlist again (575,130 cells), recorded the three
traces again on it and simulated every stuck-at fault of the AR and AW address paths of both
copies, with the same traces, cycles and classes as the sample. The faults were given to
``fault_sim.py`` as a list (``--select``), not drawn. The list holds 1,664 faults on 832 cells,
which a short script outside the repository picked by the nets they drive and their instance
paths:

- AR address, in each copy: every cell of the AXI manager in the fan-in of an ``ar_line`` bit,
  back through the output register and one more layer of flops,
- AW address, in each copy: the write-back queue's output flop of every ``aw_line`` bit and the
  cell that drives its D input,
- the comparator's two delay stages of every address bit of the main copy in ``u_cmp_ar`` and
  ``u_cmp_aw``.

The port buffers' address bits are not in the list. The buffers sit behind the comparator and
hold a single copy of each entry with its own parity bit, so they are outside the fault list of
either copy and ``fault_sim.py`` refuses them.

=======================================  =====  ======  ========  =======  ==================
part                                     cells  faults  detected  escaped  never reaching an
                                                                           output (never
                                                                           activated)
=======================================  =====  ======  ========  =======  ==================
AR address, main copy                    277    554     286       0        268 (126)
AR address, shadow copy                  283    566     284       0        282 (126)
AW address register and input, main      68     136     98        0        38 (38)
AW address register and input, shadow    68     136     98        0        38 (38)
comparator AR delay flops                68     136     100       0        36 (36)
comparator AW delay flops                68     136     98        0        38 (38)
all                                      832    1,664   964       0        700 (402)
=======================================  =====  ======  ========  =======  ==================

No fault of the list reaches an output of its copy without being detected, and none changes an
unfenced row write. The eight sites that escaped on the earlier netlist were found again by the
nets they drive (for example the flop of ``main_aw_line[18]`` and the AR delay flops of
``main_ar_line[11]`` and ``main_ar_line[17]``). Their stuck-at-1 faults still change the main
copy's AR or AW address from cycle 0 or 1 with the valid low, but no longer a slice output, and
every one of them is detected, three in cycle 104 and five between cycles 616 and 626.

The run took two processes of 848 machines and about 1.9 GB each, one per batch, because the
two faults of a cell may not share a batch. Each batch took 1,200 s (0.30 s a cycle). The random
sample of ``make kyupy`` has not been run on the current netlist.

Gate netlist from X
~~~~~~~~~~~~~~~~~~~

The KyuPy netlist is not simulated from X. An Icarus run of it with simple models of the
primitive cells needed 4.6 GB to compile and had not finished compiling after 48 minutes of
processor time, so we removed it. The reset from X is checked on the ASAP7 netlist by ``make
gate-reset`` (below), which fails on X at any output and on the fault line, and the fault-free
KyuPy netlist must match the RTL on every port in every traced cycle.

Gate-level runs
---------------

The gate-level runs use the slice synthesized at the tests' reduced sizes (``NUM_TRK=16``,
``TRK_W=4``, ``NUM_SETS=64``, ``SET_W=6``) with the ASAP7 cells and the project's own model of the
tag-RAM macro. None of them is part of CI.

``make gate-reset`` starts the netlist of ``make sta`` at those sizes from X in Icarus, which keeps
X where Verilator would pick a value. Every input other than the clock, the reset and the APB
select and enable is X while ``rst_n`` is low, so both input delay lines of the lockstep shell
still hold X, valids included, when reset is released. Reset is held for 4 cycles and every input
is idle for the 1,200 cycles after it. The bench fails when an output is not idle from the fourth
reset cycle on, when any bit of any slice output is X or Z in any cycle after release, when
``fault`` is not low in one of those cycles, or when no ``s_req`` credit arrives. ``make
rtl-reset`` runs the same bench on the RTL of the full-size slice.

``make gates`` runs top-level tests from the test list, with their own seeds and expectations, on
the top-level testbench with slice 0 replaced by its netlist and the other three slices in RTL.
The tests are ``smoke``, ``random_mix`` (traffic), ``divergence_fence`` (a flipped shadow input),
``fault_safe_force``, ``inj_pipe_shadow_cycle``, ``inj_array_double_read`` (an array injection in
slice 0) and ``reset_x_no_false_divergence``. The test hooks that deposit into RTL registers are
left out for slice 0, and the observation points are read from the netlist's nets. A test that
fails on the netlist is checked with ``make gates-rtl``, the same testbench with slice 0 in RTL,
before it is counted as a netlist fault. Verilator simulates two-valued logic, so the X case rests
on ``make gate-reset`` alone.

Three things differ from the normal top-level runs:

- The write-back queue has 8 entries instead of 48 (``CHX_WBQ_DEPTH`` 8, ``CHX_WBQ_W`` 3). At 48
  it was 45% of the slice's 790,000 cells, and the testbench build passed 12 GB in Verilator's
  front end. The depth is a define, so the synthesis and all four slices of the testbench include
  one build-time copy of ``chx_defines.vh`` with the reduced values. The queue's logic takes any
  depth up to ``2**CHX_WBQ_W``, and none of the listed tests depends on it. The netlist has
  493,386 cells.
- The netlist is flattened into the Liberty functions of its cells with Yosys before Verilator
  reads it. The design's modules keep their hierarchy and net names. On one unit's netlist this
  halved Verilator's memory compared with the cells' Verilog models.
- ``divergence_fence`` waits up to 100 cycles for the flipped shadow input to reach the
  comparator, against 20 in the normal runs. At the reduced sizes it arrived one cycle after the
  20-cycle window (divergence in cycle 410), and the specification bounds only what follows the
  first divergent cycle. The bench copies are edited at build time, so ``dv/tb`` is unchanged.

The last runs gave the figures below. Every run of the list passed on the netlist and in RTL.
The netlist's testbench build spent 71 s elaborating, 366 s converting and 79 s compiling the
C++ at 3 jobs. The time of each run is the simulator's own wall time.

====================================================  =========  ===============
step (target)                                         wall time  largest process
====================================================  =========  ===============
synthesis of the reduced slice (``make gates``)       17.3 min   2.2 GB
flattening with Yosys (``make gates``)                2.8 min    5.4 GB
testbench build with the netlist (``make gates``)     9.2 min    6.9 GB
testbench build, slice 0 in RTL (``make gates-rtl``)  3.7 min    1.6 GB
====================================================  =========  ===============

===============================  ====  ==============  ==================
test                             seed  ``make gates``  ``make gates-rtl``
===============================  ====  ==============  ==================
``smoke``                        1     pass, 2.7 s     pass, 0.1 s
``divergence_fence``             1     pass, 2.4 s     pass, 0.1 s
``reset_x_no_false_divergence``  3     pass, 22.7 s    pass, 1.3 s
``random_mix``                   1     pass, 122 s     pass, 7.8 s
``random_mix``                   2     pass, 119 s     pass, 8.2 s
``fault_safe_force``             1     pass, 12.1 s    pass, 1.2 s
``fault_safe_force``             2     pass, 6.2 s     pass, 0.6 s
``inj_array_double_read``        4     pass, 13.7 s    pass, 1.1 s
``inj_pipe_shadow_cycle``        4     pass, 7.5 s     pass, 0.6 s
===============================  ====  ==============  ==================

Coverage
--------

``make coverage`` measures code and functional coverage outside CI. It builds the unit
testbenches with line, branch and toggle coverage and the top-level testbench with line and branch
coverage and the cover groups below, runs every unit test of ``make test`` and every line of the
top-level test list once, merges the data files with ``verilator_coverage`` and prints one row per
RTL file and one line per bin (``dv/cov/cov_report.py``). The README gives the figures. A point
counts as covered when any run or any instance covered it, so a branch of the main core that only
the shadow core took still counts. The testbench files carry no coverage points, and no RTL line
is excluded from the count by a pragma.

The target fails when a file is below 90% line or branch coverage, or when an uncovered line, an
uncovered branch or a missed bin is not in the table of uncovered points below. The report reads
that table from this document, so a point is waived only by a row here that names it and gives
its reason. A row whose point has since been covered is reported but does not fail the target.

Line coverage counts the source lines of Verilator's statement blocks, which are the procedural
code only. Continuous assignments and the purely structural files (``chx_hn``, ``chx_slice``, the
codec and the RAM wrapper) show up in toggle coverage alone. Toggle coverage of the whole node made
the top-level build several times larger, so toggles are counted in the unit testbenches only, and
a file without a unit testbench of its own gets its toggle figure from the unit that instantiates
it (the lockstep testbench for the shell, with a stub in place of the cores). The requirements set
no toggle goal. Every top-level test starts from random register state before its first reset.
The cover groups ignore those cycles, but line and branch counts include them.

Last run
~~~~~~~~

The last ``make coverage`` ran on the integrated design with the line-data buffer, with 2 build
jobs and 2 top-level tests side by side. Every unit run passed, and of the 163 lines of the
top-level list 159 passed and the 4 known failures failed as listed. Every RTL file with line or
branch points is at or above 90% on both. The figures merge 184 data files.

==========================================  ==============================================
result (``make coverage``)                  figure
==========================================  ==============================================
files below 90% line or branch              0 of 46 with line or branch points
lowest line coverage                        ``chx_scrub.v`` 94.4% (17 of 18),
                                            ``chx_line_map.v`` 95.3% (41 of 43)
lowest branch coverage                      ``chx_sf_decide.v`` 97.8% (45 of 46), every
                                            other file 100%
all RTL, as ``verilator_coverage`` sums it  line 95.3%, branch 94.7%, toggle 94.1%
uncovered lines and branch points           4, each listed below
cover bins                                  351 of 373 hit, 22 missed, each listed below
unit builds and runs                        20 min
top-level build                             12.3 min
top-level runs                              7.1 min
==========================================  ==============================================

The unit part ran beside the top-level build's wait for the machine's build lock, so the whole
target took 43 minutes from start to report. The totals are those of the ``verilator_coverage``
summary, which counts coverage points rather than source lines, and its toggles come from the unit
runs alone.

Cover groups
~~~~~~~~~~~~

The cover groups live in ``dv/tb/chx_coverage.svh``, which ``tb_top`` includes when the build
defines ``CHX_COVERAGE``. They are sampled once a cycle before the testbench's own tick, from the
slice ports, the acceptance and read-queue probes, the clusters' caches, the memory models and the
compared events and line-data word events at each slice's register block, and from a few signals
inside the slice for the corner cases and the merges. A bin counts over all four slices.

======================  ==========================================================================
group                   bins
======================  ==========================================================================
``cg_request``          request opcode by the strongest state that another cluster holds the line
                        in at acceptance (miss, Shared, Owned, Exclusive, Modified), or held by
                        the requester alone, and the cross of both
``cg_snoop``            every snoop type with every answer that the cluster-cache table allows,
                        one bin per legal pair
``cg_credit``           RetryAck and PCrdGrant by class, and the cross
``cg_error``            each event of the fault table: corrected and uncorrectable tag, set-index
                        mismatch, AXI read and write error, protocol error, and the four fatal
                        causes as FAULT_CAUSE shows them
``cg_protocol``         each protocol-error reason
``cg_inject``           every injection type as it fires: array test by target and single or
                        double, comparator test recorded or fencing, pipeline test by copy and
                        trigger
``cg_memory``           read-queue and write-back queue entries in use (``rdq_count``,
                        ``wbq_count``): empty, some, full, and the read and write IDs in use at
                        the memory model: none, some, all
``cg_corner``           the five corner cases of the requirements, as defined below
``cg_data_write_line``  every line of the line-data buffer that a tracker or a write-back queue
                        entry owns (0 to 111), as a buffer write command names it (``dbw_line``)
``cg_data_w_line``      every such line as a W command reads it (``w_line``)
``cg_data_merge``       a merge in each arrival order, and a merge between two W commands
``cg_data_error``       every line-data word event by the port that read it (W, ``m_dat``, merge)
                        and its outcome (corrected, uncorrectable, address mismatch, generation or
                        lap mismatch), and the data array test with one bit, two bits and a row
                        mismatch
``cg_read_queue_full``  the read queue full (``rdq_count`` 48) by the entries that have sent
                        CompData beat 1 and wait for their CompAck: none, some, all
======================  ==========================================================================

The write-back queue's bins come from the ``wbq_count`` probe of the main core, which counts the
entries that live in a cycle, so the full bin is 48. The top-level test ``wbq_pool_full_empty``
fills and drains the queue and checks the probe at 48 and at 0.

The corner-case bins are taken as follows:

* back-invalidation racing a write-back: SnpCleanInvalid to a cluster whose WriteBack of the same
  line has been sent and has no CompDBIDResp yet.
* corrected error on the chosen victim way: in the main core, a corrected-error event in the
  stage-D cycle of a pass that evicts, with the event's way equal to the PLRU victim.
* divergence at a retry-credit grant: the first cycle of ``u_lockstep.divergence`` is the compare
  cycle of a main-core PCrdGrant (two cycles after the core sent it).
* deferred write read two cycles later: two main-core reads of the same row two cycles apart,
  that is two passes to one set issued two cycles apart. The younger pass reads the RAM before the
  older one's row write has reached it, so its row must come from the pending-row bypass.
* reset released while the shadow's delay line holds X: the first reset release of the run. A
  two-state simulator has no X, so the random initial state of the delay line's data flops
  (``+verilator+rand+reset+2``) stands in for it, and every test hits the bin. A later reset
  release is a bin of its own.

The line-data bins are taken from the main core's outputs and from the word events at the
register block:

* A merge is a buffer write command with a ``dbw_merge`` bit set (see the slice core
  microarchitecture, Core outputs). Its arrival order is that of the ``s_dat`` beat two cycles
  before the command. SnpRespData there means the requester's beat came first, and
  NonCopyBackWrData or CopyBackWrData means the snoop data came first.
* A merge between two W commands is a merge command with a W command in the cycle before and
  in the cycle after. The core sends no W command in the merge's own cycle, so the W stream
  waited one cycle for the merge's read.
* A word event of the W bus counts for port 0, and one of the buffer's bus for the port it
  names (1 ``m_dat``, 2 merge, 3 array test). A mismatch whose syndrome is the column of F[8] or
  F[11] (0x7f or 0x5b) differs in the generation or lap alone. Any other mismatch, a row-index
  mismatch included, counts as an address mismatch.
* A read-queue entry is followed from its move event to its ``rdq_rel_valid``. It waits for
  its CompAck once the move said one is due and CompData beat 1 naming the entry has left
  ``m_dat``.

The holder states of ``cg_request`` are the testbench's view, not the snoop filter's. A cluster
drops its copy when it sends WriteBack or Evict, so for a copy-back only the other clusters' copies
count.

These tests exist for bins that the rest of the list left empty:

=============================  ==========================================  ========================
test                           what it does                                bins
=============================  ==========================================  ========================
proto_repeated_beat            I/O agent 8 sends the second beat of its    protocol reason 3
                               WriteUnique data with BEAT 0 again. It
                               expects one report with REASON 3, Comp
                               FAULT, its lane old or new, and the line
                               free for the next WriteUnique.
proto_copyback_partial_be      As proto_repeated_beat, with the second     protocol reason 4
                               beat sent as CopyBackWrData with half its
                               bytes enabled. BE is judged before the
                               opcode, so the report gives REASON 4.
snoop_shared_answer_broadcast  Clusters 1 and 2 share X when X's way       SnpSharedFwd and
                               turns uncorrectable, with the rebuild       SnpOnceFwd answered
                               tracker held by another set. Cluster 3's    SnpResp S
                               ReadShared and agent 9's ReadOnce each
                               broadcast, every sharer answers SnpResp S,
                               and the data comes from memory.
inj_pipe_main_grant            Pipeline test of the main copy on a         pipeline test, main
                               PCrdGrant, after the general pool of slice  copy, GRANT
                               0 was filled and released. Checks as in
                               inj_pipe_main_cycle.
inj_pipe_shadow_grant          As inj_pipe_main_grant, on the shadow       pipeline test, shadow
                               copy.                                       copy, GRANT
inj_pipe_main_snoop            As inj_pipe_main_event, on a snoop.         pipeline test, main
                                                                           copy, SNOOP
inj_pipe_shadow_acceptance     As inj_pipe_shadow_event, on an             pipeline test, shadow
                               acceptance.                                 copy, ACC
=============================  ==========================================  ========================

Uncovered points
~~~~~~~~~~~~~~~~

A point is named by its file and source line (a branch by the line of its condition), or by its
cover bin, where ``*`` stands for any text.

================================================================  ==================================
point                                                             reason
================================================================  ==================================
``rtl/core/chx_scrub.v:51``                                       the elapsed counter saturating.
                                                                  It takes 65,535 cycles without a
                                                                  walk pass (scrubbing disabled or
                                                                  every walk slot taken), and no
                                                                  test runs that long.
``rtl/core/chx_sf_decide.v:401``                                  the empty last ``else`` of the
                                                                  opcode chain, unreachable because
                                                                  every allowed opcode has its own
                                                                  arm
``rtl/core/chx_line_map.v:138-139``                               a buffer write command to a line
                                                                  that a write-back queue entry
                                                                  owns. A write is asked for no
                                                                  earlier than one cycle after its
                                                                  last beat was judged, so only a
                                                                  command in the cycle of the swap
                                                                  could reach it. No test was seen
                                                                  to, and whether the timing allows
                                                                  it was not decided.
``cg_request.x_opcode_lookup.read_*_x_requester_only``            unreachable in the testbench's
                                                                  view. The I/O agents hold no
                                                                  lines, and the cluster models
                                                                  read only lines they do not hold
                                                                  and upgrade with CleanUnique.
``cg_request.x_opcode_lookup.write_unique_x_requester_only``      unreachable, because only the I/O
                                                                  agents send WriteUnique and they
                                                                  hold no lines
``cg_request.x_opcode_lookup.write_back_x_requester_only``        unreachable in the testbench's
                                                                  view, because the requester's
                                                                  copy has left its cache when the
                                                                  copy-back is sent
``cg_request.x_opcode_lookup.evict_x_requester_only``             as for WriteBack
``cg_request.x_opcode_lookup.evict_x_exclusive``                  not yet exercised. Another
                                                                  cluster holds the line in E at a
                                                                  copy-back's acceptance only if,
                                                                  while the copy-back waited, a
                                                                  snoop took the requester's copy
                                                                  and another cluster then read
                                                                  the line with
                                                                  no other holder, a race that no
                                                                  test sets up.
``cg_request.x_opcode_lookup.write_back_x_exclusive``             as for Evict
``cg_request.x_opcode_lookup.evict_x_modified``                   not exercised since the generator
                                                                  keeps to the reference mix. As
                                                                  for Evict in E, but the second
                                                                  cluster writes the line before
                                                                  the Evict is accepted. The
                                                                  generator now sends hits only to
                                                                  lines with nothing in flight, so
                                                                  random traffic no longer makes
                                                                  this race.
``cg_request.x_opcode_lookup.clean_unique_x_exclusive``           not exercised since the generator
                                                                  keeps to the reference mix. A
                                                                  snoop must take the requester's
                                                                  shared copy while its
                                                                  CleanUnique waits, and another
                                                                  cluster must then read the line
                                                                  with no other holder. Random
                                                                  traffic made this race before
                                                                  the generator kept hits off
                                                                  lines with requests in flight.
``cg_request.x_opcode_lookup.write_back_x_owned``                 not yet exercised. While the
                                                                  WriteBack waits, the line must go
                                                                  from the requester's write-back
                                                                  buffer to a second cluster in M
                                                                  and then be read by a third, a
                                                                  race that no test sets up.
``cg_error.cp_kind.set_index_mismatch``                           no hook of the specification
                                                                  reaches it at the top level. The
                                                                  set-index check is covered by
                                                                  test-sf-pipe.
``cg_data_write_line.cp_line.line[63]``                           unreachable. Line 63 belongs to
                                                                  the rebuild tracker (the highest
                                                                  tracker) from reset. That tracker
                                                                  takes no data and never moves a
                                                                  write into the queue, so the line
                                                                  is never swapped, written or read.
``cg_data_w_line.cp_line.line[63]``                               as for the write of line 63
``cg_data_error.cp_kind.m_dat_address_mismatch``                  no hook of the specification
                                                                  reaches it. It needs a CompData
                                                                  word read with a FIFO slot that
                                                                  differs from its writer's in one
                                                                  folded bit, and the FIFO hooks
                                                                  only invert stored bits or force
                                                                  the pointer copy, which raises
                                                                  cause 5 without a word event.
``cg_data_error.cp_kind.m_dat_lap_mismatch``                      as for the address mismatch on
                                                                  m_dat. A word one lap behind needs
                                                                  a lost R push, which no hook
                                                                  makes.
``cg_data_error.cp_kind.merge_corrected``                         not yet exercised. A single-bit
                                                                  deposit into the stored word that
                                                                  a merge then reads would reach it,
                                                                  and no test makes one.
                                                                  data_ue_merge deposits two bits.
``cg_data_error.cp_kind.merge_address_mismatch``                  not yet exercised. It needs
                                                                  row_fault forced while a merge
                                                                  reads its word. data_addr_row
                                                                  forces it only around W reads.
``cg_data_error.cp_kind.merge_generation_mismatch``               not yet exercised. It needs
                                                                  wr_fold_gen_reg forced while the
                                                                  first beat of a line is written
                                                                  and a merge into that word
                                                                  afterwards. data_gen_stale forces
                                                                  it for a WriteBack, which never
                                                                  merges.
``cg_data_error.cp_kind.array_test_row_mismatch``                 not yet exercised. It needs
                                                                  row_fault forced on the spare
                                                                  line's row while the data array
                                                                  test reads it, and data_array_test
                                                                  flips code bits only.
``cg_data_merge.cp_kind.merge_while_w_waits``                     not yet exercised as the bin
                                                                  defines it. data_rmw_w_wait puts
                                                                  its merges amid the W traffic of a
                                                                  burst of write-backs and checks
                                                                  the W beats at the port, but no
                                                                  merge command had a W command in
                                                                  both the cycle before and the
                                                                  cycle after it.
``cg_read_queue_full.cp_acks_held.none``                          not yet exercised. The queue fills
                                                                  only in data_rdq_ack_held and
                                                                  rdq_all_entries_wait_ack, which
                                                                  hold the CompAcks. A full queue
                                                                  with no CompAck held needs 48
                                                                  reads waiting for memory at once,
                                                                  and the random traffic never keeps
                                                                  that many.
================================================================  ==================================
