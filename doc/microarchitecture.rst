Slice core microarchitecture
============================

This note fixes the contracts between the six units of ``chx_slice_core``, and between the
cores and the shell units that act on their outputs. The wiring itself
is in the core's top file, and field positions, opcodes, plan bits and states are in
``chx_defines.vh``. Cycle numbers count from the issue cycle of a pass (stage I, cycle 0).

Unit boundaries
---------------

==================  ===========================================================================
unit                owns
==================  ===========================================================================
``chx_ingress``     request buffer, per-agent order, issue choice, bank ring and same-set check,
                    tracker admission by class, RetryAck, owed retries, PCrdGrant, reset sweep
                    and scrub pass insertion, acceptance events, ``s_req`` credits
``chx_sf_pipe``     stages A to D of every pass, the tag-array codec (``chx_tag_array``), the
                    pending-row bypass, tag match, the quarantine table (``chx_sf_quar``), PLRU,
                    victim choice, directory transition and the plan, first snoop and first read
                    of the pass, the row write
``chx_scrub``       scrub timer and set counter, requests towards stage I
``chx_tracker``     64 entries with request fields and plan, the line CAM, hazard chains, waits on
                    queued writes and reads, the replay vector, busy-way mask, execution of the plan
                    (second snoops, responses, late reads, memory writes), release events
``chx_snoop``       ``m_snp``, ``m_rsp`` and ``m_dat`` output registers with their credit
                    counters, ``m_snp`` reservations and the snoop age hold, response collection on
                    both ``s_rsp`` lanes and ``s_dat`` headers, each tracker's byte masks and the
                    buffer write commands, CompData headers with their FIFO slot
``chx_axi_mgr``     AR towards the shell's port buffer, the read ID pool, read reservations and
                    the late-read age hold, the read queue (``chx_axi_rdq``), the write-back queue
                    with the write ID pool, AW and W commands (``chx_axi_wbq``), the headers of
                    the read-data FIFO's slots and RREADY accounting, BREADY, AXI error events
==================  ===========================================================================

The tracker is split by function. ``chx_tracker`` keeps the per-entry state, the due items and
the four action ports. ``chx_tracker_match`` matches responses and data beats by sender and keeps
each entry's snoop phase and open transfers, ``chx_tracker_check`` registers the inbound headers
and turns what the entries and the read queue made of each flit into protocol error reports,
``chx_tracker_look`` answers the stage D lookups and holds the exclusive monitors and the
rebuild's quiet flag, and ``chx_tracker_pool`` allocates, releases, hands chains over and picks
replays and slot clears. The read queue is ``chx_axi_rdq`` and the write-back queue
``chx_axi_wbq``, both inside the AXI manager.

The ingress is split the same way. ``chx_ingress`` keeps the request buffer, the candidate and
admission checks, the bank ring, the sweep, the credits and the acceptance events.
``chx_ingress_pick`` makes the round-robin issue pick for each value of the late snoop and read
rooms, ``chx_ingress_urgent`` keeps the wait counts, the urgent request and the holds it places,
and ``chx_ingress_grant`` keeps the owed retries and promised trackers, works out the admission
rooms from them, and queues RetryAck and PCrdGrant towards ``m_rsp``.

Every core output is driven from a register, except the tag-RAM read address, which is driven
from stage I in cycle 0 so that the RAM samples it at the end of that cycle.

Stage timing
------------

=====  =====  ==============================================================================
stage  cycle  work
=====  =====  ==============================================================================
I      0      pick, admit, allocate the tracker, drive ``ram_rd_*``
A      1      ``ram_rd_data`` valid, registered at the end of the cycle
E      2      16 decoders, set-index and PLRU parity checks, registered
M      3      merge of pending rows, tag match, quarantine lookup, registered
D      4      lookups (``d_look_*`` answered combinationally), decision, new row, plan; the
              first snoop (``d_snp_*``), first read (``d_ar_*``) and row write are loaded into
              the owning unit's output registers at the end of the cycle
O      5      first snoop on ``m_snp_valid``, first read on ``ar_valid``, row on ``ram_wr_*``
=====  =====  ==============================================================================

The shell delays main outputs by two cycles and compares them with the shadow in cycle 7. Port
flits are registered after the fence, so the first snoop or AR of a pass is at the port in
cycle 8. A row write reaches the RAM at the end of cycle 7 and a read samples its address at the
end of cycle 0, so a pass may not issue to the bank used by the pass issued seven cycles earlier,
and a pass in M must merge the rows decided in D during the previous five cycles (six are kept).
No pass issues to the set of the pass issued in the previous cycle.

Stage I is the one place where a long decision feeds a RAM pin in the same cycle, so its logic is
arranged for depth. The tracker's free count is compared with bounds built from the registered
promised and owed counts, one bound for each outcome of the cycle's grant, rather than being
reduced by them first. The agent pick is a masked find-first from ``rr_reg`` and the entry and
its set come from a one-hot select. The snoop and read rooms count credits returned in the same
cycle, which come from the ports, so the whole pick is made for each of their four values and
the rooms only choose among the four results. A scrub step that has waited 32 cycles goes ahead
of new requests. The urgent request's holds are masks built from registers, rooms counted
without the cycle's returns and the buffer contents. Only the choice-cycle hold reads the late
free count, and it joins ``issue_base`` at the same depth as admission (see `Urgent request`_).

The retry pick and the grant pick are masked find-firsts as well, and the retried entry is selected
by a one-hot mask from the picked agent and class, so RetryAck's class and TxnID need no index mux.
The retry pick keeps a pointer for each class and, when both classes have a refused candidate, takes
them in turn, as the grant pick does. With one pointer, copy-back retries could carry it past a
general agent in every cycle in which the general class cannot refuse. The per-agent owed and
granted counts take the cycle's RetryAck, PCrdGrant and resend a cycle later from event registers,
and in the meantime we read each count as nonzero from its register and those pending events. The
readout is exact, so admission, grants and the retry bound behave as if the counts moved at once.
For example, an agent granted in cycle 0 is seen as holding a grant in cycle 1, though its
``granted_reg`` only counts it from cycle 2. The class totals (``owed_total_reg``, ``promised_reg``)
still move in the cycle, because the bounds read them, but their step up or down is computed from
the registers and the late events only select it. In the same way the tracker pool applies the
new-request allocation last to its free count.

Each grant hold is a five-bit counter that stops at 16, so its top bit is the due flag
(``hold_count_reg`` for the general class, ``copyback_count_reg`` for the copy-back class). The
general count is held at zero while ``reb_idle`` is low, and the copy-back count is not. Both
flags are registers and only choose among compares that are already made. For requests that end
with Comp FAULT there are three rows of four compares (``above_error``, ``above_fault_copyback``
and ``above_fault_general``), from the room's bound up to three above it, because the cycle's
grant moves the room and both urgent margins up by one. The flags pick a row, and ``grant_fire``
then picks ``room_error`` and the Comp FAULT bits of ``spare_one`` and ``spare_two`` from it. While
the general grant is due, the copy-back room is the general room and ``ready_copyback`` is off. A
due copy-back grant wins the turn between the classes (``grant_turn``).

Issue to pipeline and tracker
-----------------------------

``iss_valid`` marks a pass in stage I. ``iss_kind`` is NEW (a request from the buffer), REPLAY (a
tracker from the replay vector), SWEEP (reset sweep, writes the set in ``iss_req``'s set bits
all-invalid) or SCRUB (rewrite the set in ``iss_req``'s set bits with its entries corrected). For
NEW the tracker allocates entry ``iss_trk``, which equals ``trk_alloc_idx`` of that cycle, and
stores ``iss_req`` and ``iss_class``. The highest entry is the rebuild tracker, which
``trk_alloc_idx`` and ``ev_idx`` never name. ``trk_free_count`` counts free entries and counts the
rebuild tracker as free even while it runs, so the class limits of ingress keep their values.
Ingress alone applies the class reserves and subtracts the trackers it has promised with PCrdGrant
and to the urgent request, so the tracker never refuses an allocation. SWEEP and SCRUB passes carry
no tracker and raise no ``d_valid``.

``chx_scrub`` drives ``scrub_req`` and ``scrub_set`` from registers. Ingress issues a SCRUB pass
for ``scrub_set`` and asserts ``scrub_take`` only in a cycle where no other pass issues and the
bank and set checks allow it, and the scrubber then moves to the next set and restarts its
interval count. ``scrub_req`` drops for the cycle after each take.

``rpl_valid``, ``rpl_trk`` and ``rpl_req`` present one entry from the replay vector (round-robin).
Ingress asserts ``rpl_take`` in the cycle it issues that entry as a REPLAY pass. Replays go
ahead of new requests, except the urgent request.

RetryAck and PCrdGrant wait in a four-entry queue towards ``m_rsp``. A RetryAck and a grant can
enter it in one cycle, each only if the count at the start of the cycle leaves room, so
``ing_rsp_ready`` stays out of stage I. When both enter together, the grant takes the first
slot. It was chosen from the owed counts before that RetryAck, so if the RetryAck went first, an
agent that saw the grant would find that it had skipped the agent just retried. A resend with
ALLOWRETRY clear uses a grant only if its agent holds one of its opcode's class, and is treated
as a first send otherwise.

``held_reg`` marks buffer entries held by the retry limit. A class's retries out are
``owed_total_reg`` plus ``promised_reg`` of that class, and the limit is 4 (1 at reduced sizes
below 32 trackers, where 8 promised entries would leave no room above the reserves). A head is
held when its class refuses it at the limit, or when an older request of its agent and class is
held. The candidates of an agent are its head and its oldest held request of each class, and
``older_held`` keeps every younger one out of both picks. A head that is a resend or that ends
in Comp FAULT never waits for held requests.

When the picked agent has more than one candidate, the highest buffer entry wins, so a copy-back,
a resend or a Comp FAULT request of the same agent can take its turn ahead of its held request.
Round-robin alone does not bound the wait of a candidate. A stream of other passes can leave it
eligible only in cycles in which the pointer is elsewhere. For example, four agents that stream
to four banks under a shortage of ``m_snp`` credits can meet a fifth agent's candidate with a bank
conflict in exactly the cycle after the pointer wraps. The urgent request below bounds the wait.

The checker also asserts the fabric's credit reserve from the buffer contents. At most 14 entries
hold general requests with ALLOWRETRY set (``a_general_first_bound``), and at most 15 hold
general requests, WriteBacks or Evicts with ALLOWRETRY set (``a_first_send_bound``). Requests that
will end with Comp FAULT count as well, because the fabric sends them under the same reserve.

Reservations pass between ingress and the two output units as below. The rooms are computed from
registered counts and the credit returned in the same cycle, and each unit shifts the
reservation bits of stages A to D itself.

==================  ==========  ===============================================================
signal              from        meaning
==================  ==========  ===============================================================
``iss_snp_rsv``     ingress     the pass in stage I holds an ``m_snp`` credit
``iss_rd_rsv``      ingress     the pass in stage I holds a read ID and an AR buffer entry
``snp_room``        snoop       credits in hand exceed the reservations of stages A to D
``snp_room_early``  snoop       as ``snp_room``, without the credit returned in the cycle
``snp_room_two``    snoop       registered credits exceed the reservations by two, or by three
                                while a deferred snoop waits
``snp_age_hold``    snoop       a deferred snoop has waited 32 cycles, reserve no credit
``rd_room``         AXI         free read IDs and AR credits both exceed the reservations
``rd_room_early``   AXI         as ``rd_room``, without the ID and credit returned in the cycle
``rd_room_two``     AXI         the registered counts exceed the reservations by two, or by three
                                while a late read waits
``rd_age_hold``     AXI         a late read has waited 32 cycles, reserve no read
``scrub_req``       scrubber    a scrub step of ``scrub_set`` is due
``scrub_take``      ingress     the scrub step issued in this cycle
==================  ==========  ===============================================================

A held candidate is held before acceptance, never after it issued. The first snoop and first read
that stage D loads in cycle 4 therefore always find their credit, ID and buffer entry.

Urgent request
~~~~~~~~~~~~~~

Every buffer entry has a wait count (``wait_reg``) that rises in each cycle in which the entry
could have issued but for its bank, its set or the pick. In such a cycle the entry is a candidate,
it is in hand (its class admits it, it is a resend with a grant, or it ends in Comp FAULT and a
tracker above the scrubber's is free) and its own reservation can be made. In any other cycle the
count keeps its value, and it is cleared when the entry leaves the buffer or is written. Waits for
credits, read IDs or trackers alone therefore make nothing due. An entry is due once its count
reaches ``DUE`` (32, a parameter of ``chx_ingress``, and 4 in the reduced unit testbench).

At most one entry is urgent (``urgent_reg``, one-hot). In a cycle with none urgent, the first due
candidate at or above ``urgent_pointer_reg`` is chosen and the pointer moves past it. A resend
with a grant can always be chosen. A first send or a Comp FAULT request is chosen only while its
kind has a tracker to spare above its admission bound after the cycle's grant (``spare_one``), so
an eviction deciding in the same cycle cannot take the tracker it is promised. The choice is
registered, and an entry that issues in its choice cycle never becomes urgent. When the urgent
entry leaves, the next cycle has none urgent and is the next choice cycle.

=============  ==========================  ==================================================
hold           from, until                 effect
=============  ==========================  ==================================================
promise        first urgent cycle, issue   a first send or Comp FAULT request counts one
                                           tracker in ``promised_wide``, which every
                                           admission bound, the grant bound, ``room_error``
                                           and ``ev_room`` subtract, and is admitted by it
choice         choice cycle only           if a due entry that can be chosen has fewer than
                                           two trackers to spare (``spare_two``), no first
                                           send and no Comp FAULT request issues
rooms          first urgent cycle, issue   another request or replay takes an ``m_snp``
                                           credit or read reservation that the urgent
                                           request needs only with ``snp_room_two`` or
                                           ``rd_room_two``
bank           hold start, issue           no other request, replay or scrub step goes to the
                                           urgent bank, apart from one scrub step that has
                                           waited 32 cycles
grant          first urgent cycle, issue   a resend of the urgent resend's agent and class
                                           waits, because it would spend the same grant
=============  ==========================  ==================================================

The bank hold starts in the first cycle in which the early rooms (``snp_room_early``,
``rd_room_early`` and both age holds) allow the urgent reservation, and stays on until the urgent
request leaves. The early rooms leave out the credits, IDs and entries returned in the cycle, so
no port signal gates the other candidates. The two-spare rooms count one more unit while a
deferred snoop or a late read waits, because those take a unit whenever two are spare and another
pass could then take the second. Grants, evictions, copy-backs and the first sends of both
classes are never held after the choice cycle. The urgent entry is never refused, so it leaves
only by issuing.

The pick order is the urgent request when it can issue, the replay, a scrub step that has waited
32 cycles, the round-robin pick and an idle-slot scrub step. ``rr_reg`` stays where it was when
the urgent request issues. Most holds are masks built from registers (``urgent_reg``,
``bank_started_reg``, ``scrub_used_reg``), the early rooms and the buffer. The choice-cycle hold
is the late one, because it compares the free count. The count step uses the late rooms and
admission, but only feeds ``wait_reg``.

The checker keeps its own wait counts and margins. A cycle is counted unless an entry is urgent
and the early rooms refuse its reservation. ``a_urgency_cycles`` allows 12 counted cycles from
the choice cycle to the issue, one more than the delays it is made of: the choice cycle, seven
cycles for passes to the bank issued before the hold started, two for one waited scrub step in
the urgent set (the set in the next cycle and the bank seven cycles later), and the issue.
``a_due_wait`` allows ``REQ_DEPTH`` times 12 counted cycles (192) from the cycle an entry is due
until it issues, while it stays a candidate in hand with a tracker to spare, because the pointer
lets at most 15 other urgencies go first. ``a_promise_real`` checks that the promised tracker exists
above the scrubber's, and ``a_promises_covered`` that all promises fit in the free trackers above
it. ``a_retry_turns`` allows 11 RetryAcks of a class to other agents while a candidate of that class
can be refused.

Stage D lookups
---------------

In stage D the pipe drives ``d_look_valid``, ``d_look_trk`` (the pass's own tracker),
``d_look_line`` and ``d_look_set``. The answers are combinational from registered state:

* ``cam_chain`` and ``cam_tail``: another entry holds the line's hazard and the pass must join the
  chain behind ``cam_tail``. ``cam_chain`` is low when the pass's own entry already heads the
  chain (a released waiter or a woken write waiter).
* ``busy_ways``: ways of ``d_look_set`` recorded by entries with a valid way.
* ``ev_avail`` and ``ev_idx``: a free entry for an eviction. ``ev_idx`` is never the entry that
  ingress allocates in the same cycle. The core passes ``ev_avail`` to the pipe only while
  ingress's ``ev_room`` shows more than the scrubber's entry free beyond the trackers promised to
  PCrdGrant resends, so an eviction never takes a promised tracker.
* ``wbq_hit`` and ``wbq_idx`` (from the write-back queue): an entry holds a write of the line,
  waiting for its write ID or for its B. ``wbq_ways`` adds the ways of ``d_look_set`` that
  write-back queue entries recorded to ``busy_ways``.
* ``rdq_hit`` and ``rdq_idx`` (from the read queue): an entry holds the line. ``rdq_ways`` adds
  the ways of ``d_look_set`` that read-queue entries hold to ``busy_ways``.
* ``excl_hold``: the exclusive monitor of the requester of ``d_look_trk`` is valid and holds
  ``d_look_line``. Stage D uses it to pass or fail an exclusive store.

Stage D decision
----------------

``d_valid`` with ``d_trk`` and ``d_action`` is registered by the tracker at the end of cycle 4:

=========  ====================================================================================
action     meaning for entry ``d_trk``
=========  ====================================================================================
RUN        enters the line CAM as head and tail (if not already there), records ``d_set`` and
           ``d_way`` when ``d_way_valid``, and executes ``d_plan``
CHAIN      enters the CAM as the new tail behind ``d_tail``; waits until released
WAIT_WR    enters the CAM as head and waits for the end of write-back queue entry ``d_wbq`` (its
           B), then replays
WAIT_RD    enters the CAM as head and waits for the end of read-queue entry ``d_rdq``, then
           replays
REPLAY     goes straight back to the replay vector (all ways busy or no eviction entry); an
           entry already in the CAM keeps its place so that its waiters stay linked. With
           ``d_park`` the entry is parked behind the rebuild instead (see below)
ERROR      sends Comp with status FAULT and releases; the row is untouched
=========  ====================================================================================

If the tail of a chain is released in the cycle that D links a new entry behind it, the release
logic sees the link and moves the new entry to the replay vector in that cycle. Likewise, the end
of a write-back queue entry (``wbq_rel_valid``) in the cycle that D parks a pass with WAIT_WR on
that entry sends the pass straight to replay, because the queue drops the entry at the end of the
cycle in which stage D saw it.

The checks go in the order CAM, write-back queue, read queue, so a pass waits on the newest
holder of its line first and meets the others on its replays. A read-queue end in the cycle that
D parks a pass with WAIT_RD on that entry sends the pass straight to replay, as for B.

Stage D drives ``d_way_valid`` and ``d_way`` for CHAIN and WAIT_WR passes that hit as well as
for RUN, and the tracker records set and way at every decision (a REPLAY decision clears them).
When a chain head is released, its successor takes over the head's way if it has none of its
own and keeps it until its next decision or its release. A line held in the CAM is therefore
never chosen as a victim. The successor has no way of its own when its pass was one cycle
behind the head's allocating pass: it merged pending rows in M while the head was still in D,
so it missed the line that the head was about to write.

Stage D checks the write-back queue only for the pass's own line. Should a write reach the queue
while an entry of its line is still there, the queue refuses it (``trk_wr_ready`` low) until that
entry ends, and writes to one line reach AXI one at a time. An invalid way is allocated even when
the busy mask marks it, because no live line sits there.

With ``d_ev_valid`` the pass also starts an eviction in entry ``d_ev_trk`` (always ``ev_idx``)
for line ``d_ev_line``: the entry enters the CAM as head, sends SnpCleanInvalid to ``d_ev_tgt``
when ``m_snp`` has a free cycle, writes any dirty data to memory and is released.

Plan
----

The plan bits are in ``chx_defines.vh`` (``CHX_PLAN_*``). The tracker executes them:

* ``RSP_NOW``: send ``RSP_OP`` (DBIDResp, CompDBIDResp or Comp) with ``STATE`` and ``ERR`` at once.
* ``SNP1``: the pipe sent a first snoop to ``SNP1_TGT`` in cycle 5. One response is due from
  every target. ``SNP1_FWD`` marks a forwarding snoop.
* ``SNP2``: once every SNP1 response is in, send ``SNP2_OP`` to ``SNP2_TGT`` (second phase of
  ReadUnique). A forwarding SNP2 carries the requester's agent and TxnID.
* ``MEMRD``: the pipe sent the first read. CompData comes from memory with ``STATE``.
* ``MEMRD_NOFWD``: if the forwarding snoop (the last phase) is answered without SnpRespFwded,
  read memory and send CompData with ``STATE``.
* ``COMP_AFTER``: send Comp with ``STATE`` and ``ERR`` once every snoop response is in (and, for
  WriteUnique, both data beats).
* ``DATA_IN``: two write beats (or a cancelled pair) are due from the requester.
* ``MEMWR``: write the line to memory once its data is complete, unless the data came cancelled.
  Any well-formed SnpRespData also forces a write of the merged line, even when the transaction
  ends with Comp FAULT.
* ``COMPACK``: hold the line until CompAck.
* ``MON_SET``: set the requester's exclusive monitor to the line at this decision.
* ``MON_CLR``: clear, at this decision, the monitor of every other agent that holds the line.
  The decision sets it for ReadUnique, CleanUnique, WriteUnique and a ReadShared granted E. A
  WriteBack sets it only together with ``MEMWR``, so one from an absent requester clears nothing.
  A failed exclusive store never sets it.

``ERR`` is the status of the completion that the home sends itself (Comp, or CompData from
memory): OK, EXOK for an exclusive request that passed, EXFAIL for one that failed, FAULT for a
request error. DBIDResp and CompDBIDResp always go out with OK. A failed exclusive WriteUnique
has ``RSP_NOW`` (DBIDResp), ``DATA_IN`` and ``COMP_AFTER`` but no ``MEMWR``, so its data is
collected and dropped before Comp EXFAIL. A monitor set or cleared by a decision in cycle 4 must
be visible to ``excl_hold`` of the pass in D in the next cycle.

The four action ports (``trk_snp``, ``trk_rsp``, ``trk_rd``, ``trk_wr``) are registered
valid and ready pairs, and an entry is never released while its flit still sits in a port
register. At most one entry is released per cycle, round-robin among the finished ones.

An exclusive store's result travels in ``ERR``: EXOK for a pass, EXFAIL for a failure. The
tracker needs no other plan bit for it. ``ERR`` belongs to the Comp, so a DBIDResp sent at once
carries OK whatever the plan says. The tracker also keeps the twelve exclusive monitors
(``chx_excl_mon``). A RUN decision updates them at the end of cycle 4 from the entry's request
and the plan, following the monitor table of the interface specification: an exclusive
ReadShared or ReadOnce sets its agent's monitor, ReadUnique, CleanUnique, WriteUnique or
WriteBack with ``MEMWR``, and any other decision with ``MON_CLR``, clear every other agent's
monitor on the line, and an exclusive CleanUnique or WriteUnique clears its own too. An exclusive
store with EXFAIL changes nothing.

A matched response or data transfer that is malformed (see `Matching by sender`_ and
`Reports`_) faults the entry. The tracker then ends the transaction with Comp (status FAULT,
state I) in place of its planned completion, drops any late read and the requester's write, and
stops waiting for CompAck. Dirty data from a well-formed snoop answer is still written.

An entry is released when every due item is done, a required write has been accepted into the
write-back queue (``ev_wrq``), and a read, if any, has moved to the read queue (``rd_move``). The release frees the entry, drops
its CAM entry, moves its chain successor to the replay vector and raises ``rel_valid``.

Read queue and the move
-----------------------

Every AR that the AXI manager loads into its output register is a move. In that cycle the read
queue takes its lowest free entry for the read, and the ARID table records the entry instead of
the tracker. A first read brings its fields from stage D (``d_ar_*``), a late read from the
tracker's read port (``trk_rd_rec``). Both carry a ``CHX_MV_*`` record of the line, way, way
valid, requester, TxnID, granted state and whether a CompAck is due (the set is part of the
line). The tracker learns of the move through ``rd_move_valid``, ``rd_move_trk`` and
``rd_move_idx`` at the same edge. It then drops its CompData and CompAck items, records the entry
in ``moved_reg`` and ``rdq_idx_reg``, and is released once nothing else is due, with the usual
release event. For a first read the plan is loaded at the
same edge, so the tracker clears those items while loading it.

A tracker whose read moved keeps ``moved_reg`` until release or until its entry ends
(``rdq_end_valid`` with its index). When it is released with a chain successor and
``moved_reg`` is still set, the successor waits on that entry (``read_wait_reg``, as after a
WAIT_RD decision) instead of going to the replay vector, and an entry end in that same cycle
sends it to replay at once. A pass that links behind the tracker in its release cycle is handed
over the same way. This is the chain hand-over, and it covers a pass that linked in the cycle of
the move, because that pass is in the chain when the tracker is released.

The core's half of the read-data FIFO keeps, per slot, the read-queue entry, the beat and the
status of the R beat in it (the data sits in the shell), and ``chx_snoop`` takes the
CompData fields from the read queue (``info_rdq`` in, ``info_agent``, ``info_txnid`` and
``info_state`` out) and puts the home ID (``NUM_TRK`` plus the entry) in DBID. ``ev_cdat``
names the entry. The response events of ``chx_snoop`` carry every ``s_rsp`` flit whose TXNID is
a tracker or an entry (``ev_rsp_hid``, ``CHX_TXNID_W`` bits). The read queue takes the CompAck of
an entry whose CompAck is due, from the requester only and also before its CompData has left, and
tells the tracker's flit check (``rdq_rsp_taken``, ``rdq_rsp_misfit``) so that reports keep one
place. Entries whose CompData has left and whose CompAck is in (or not due) end one per cycle, the
lowest first, and ``rdq_end_valid`` with ``rdq_end_idx`` is high in the cycle that frees the
entry.

``rd_room`` now also needs more free read-queue entries than the reservations of stages A to
D, and a late read needs two spare entries, like IDs and AR credits. Free entries do not gate
``RREADY``.

Write-back queue
----------------

The tracker's write port offers one write at a time (``trk_wr_valid``, ``trk_wr_trk``,
``trk_wr_line``, ``trk_wr_way``, ``trk_wr_way_valid``). When ``trk_wr_ready`` is high the queue
takes the line, the way and both strobes into its lowest free entry at the edge, and the tracker
and the entry swap buffer lines at the same edge, so the data never moves. The tracker is never
waiting on a write ID, only on a free entry, and ``ev_wrq`` follows one cycle later. The line is
complete in the buffer before its first W command, because W commands keep the read gap (rule
R1 of `Line-data buffer`_). Each entry keeps a ready time for this, ``CHX_DB_GAP`` cycles after
the last buffer write command of its line, and the send register does not put out a W command of
the entry before it.

Entries that wait for a write ID sit in a ring of entry numbers in the order they arrived. When a
write ID is free and the send register is idle or finishing, the head of the ring takes the lowest
free ID, the ID table records the entry, and the send register puts out AW and beat 0 (credits
permitting) and then beat 1. Each W beat here is a W command that names the entry's buffer line,
beat and generation, and the shell reads the payload after the compare. A B looks the entry up by
its ID, frees both at the edge and raises ``wbq_rel_valid`` with the entry in the next cycle, which
is when the tracker wakes its WAIT_WR waiters.

=====================  ==============================================================
register               contents
=====================  ==============================================================
``valid_reg``          entry holds a write, from the edge that takes it to the B
``line_reg``           line, for the stage D and write-port compares
``way_reg``            snoop-filter way, with ``way_valid_reg`` when the tracker had one
``mask_reg``           both strobes, beside the buffer line the entry owns
``order_reg``          ring of entries waiting for a write ID, ``waiting_reg`` counts them
``wid_entry_reg``      entry of each busy write ID
``send_*_reg``         entry and write ID being sent, AW done, next beat
=====================  ==============================================================

An eviction's tracker records no way, because its victim way belongs to the allocating line by
the time the write is queued. The queue's ways and its set match on ``reb_set`` join the
tracker's busy mask and quiet flag through ``wbq_ways`` and ``wbq_reb_busy``.

Events
------

``ev_rsp_*`` (two lanes) carry every ``s_rsp`` flit whose TxnID names a tracker or a
read-queue entry (``ev_rsp_hid``), with its opcode, STATE and a status reduced to OK or FAULT.
``ev_cdat_*`` fires when the second CompData beat from memory has been sent and names the
read-queue entry. ``ev_wrq_*`` fires in the cycle after the write-back queue took the entry's
write. ``wbq_rel_*`` fires in the cycle after a B and names the write-back queue entry it ended.

The tracker also registers the headers of the raw ``s_rsp`` and ``s_dat`` flits, so in the cycle
after arrival it sees each flit's sender (AGENT) beside its event. That is the cycle in which
every inbound flit is matched, judged and reported. A data beat has no event of its own. The
snoop unit holds the beat's header for that cycle and registers its buffer write command only if
the tracker raises ``slot_wr_valid``, so the command for the beat at the port in cycle ``p`` leaves
the core in cycle ``p+2``.

Matching by sender
~~~~~~~~~~~~~~~~~~

Each entry keeps two 8-bit vectors over the clusters for its current snoop phase. ``pend_reg``
marks the agents that still owe an answer and ``open_reg`` those whose snoop data has started.
A phase loads ``pend_reg`` with its targets, SNP1 at the decision and SNP2 when that snoop
leaves, and a phase is over when both vectors are zero. The entry also keeps the snoop's opcode
(``kind_reg``, from ``d_snp_op`` for SNP1 and from the plan for SNP2) and whether a forwarding
SNP1 went to more than one cluster (``bcast_reg``), because the answers allowed depend on both.

The two lanes are taken in order, then the data beat, so the second of two answers from one
agent in a cycle finds the agent no longer pending. A response is taken as a snoop answer only
from an agent whose ``pend_reg`` bit is set, and as the CompAck only from the requester while the
CompAck is due. Anything else is UNMATCHED and changes nothing. A response from a pending agent
or from the requester whose opcode does not fit is consumed as malformed, as the CompAck when the
requester sends it and otherwise as that agent's answer. SnpRespFwded fits only a forwarding
snoop, so SnpRespFwded to SnpInvalid, SnpCleanInvalid or SnpCleanInvSet is malformed by opcode.

A data beat belongs to the requester's write while ``DATA_IN`` is due and AGENT is the requester,
whatever its opcode. Otherwise it belongs to the answer of a cluster that is pending or has an
open transfer. The rebuild tracker takes no data at all. A beat that belongs to nothing is
UNMATCHED, is not written and leaves the entry as it was. The first beat of a snoop answer moves
the agent from ``pend_reg`` to ``open_reg``, so a SnpResp from that agent afterwards is a second
answer and is UNMATCHED. The second beat closes the transfer. The entry keeps the first beat's
BEAT and whether it was malformed per open transfer (``open_beat_reg`` and ``open_bad_reg`` per
cluster, ``req_beat_reg``, ``req_bad_reg`` and ``req_op_reg`` for the write).

The STATE of a taken snoop answer must be one that the cluster rules allow:

==================  ==========================  ======================================
snoop               SnpResp                     SnpRespFwded
==================  ==========================  ======================================
SnpSharedFwd        I, or S on a broadcast      S or O
SnpUniqueFwd        I                           I
SnpOnceFwd          I, or S on a broadcast      S, E, O or M
SnpInvalid,         I                           opcode does not fit
SnpCleanInvalid,
SnpCleanInvSet
==================  ==========================  ======================================

SnpRespData must carry state I and fits only SnpInvalid and SnpCleanInvalid. The STATE of write
data is not checked. A bad STATE or ERR on SnpRespFwded is reported but does not fault the
entry, because the forwarder has already sent the requester its CompData, which is the final
response. Every other malformed answer faults the entry.

Reports
~~~~~~~

Every offending flit is registered as one protocol error report (``ev_proto_err_*``) at the end
of its judging cycle. A response is reported with the first of UNMATCHED, ERR, OPCODE (consumed
as malformed) and STATE that applies. A data beat is judged alone, with the first reason that
applies:

=========  ==========================================================================
reason     data beat
=========  ==========================================================================
UNMATCHED  its TxnID names no tracker, or the entry expects nothing from its sender
ERR        its ERR is not OK
BE         BE is not all ones on SnpRespData or CopyBackWrData
BEAT       a second beat whose BEAT repeats the first one's
OPCODE     a write opcode other than the request's own, a second write beat whose opcode
           differs from the first one's, or anything but SnpRespData in a snoop answer
           (SnpRespData to a forwarding snoop included)
STATE      SnpRespData with a state other than I
=========  ==========================================================================

A transfer is faulted when either beat was malformed, so a pair with one bad beat gives one
report. A malformed matched beat never gets a buffer write command, whatever the reason, and
only SnpRespData of a snoop answer and CopyBackWrData or NonCopyBackWrData of the write have
bytes to keep. With several offending flits in one cycle the report takes lane 0, then lane 1,
then ``s_dat``, and ``ev_proto_err_more`` is set.

Byte masks and buffer commands
------------------------------

The core keeps no line data. Slot ``n`` of the snoop unit belongs to tracker ``n`` and holds two
byte masks for the tracker's line: bytes written by the requester and bytes written by snoop data.
The tracker clears the slot through ``slot_clr_*`` after the entry is released, and clears every
slot after reset. ``slot_rd_mask`` gives the write strobes as before: all bytes if any snoop data
arrived, else the requester's bytes.

An ``s_dat`` header is registered in the snoop unit in its arrival cycle, and in the next cycle
``slot_wr_valid`` and ``slot_wr_snoop`` from the tracker say whether the beat is kept and which
mask it goes to. The snoop unit then registers one buffer write command (``dbw_*``) for the line
that the tracker owns, with the line's current 2-bit generation:

=================  ============================================================================
beat               bytes taken (``dbw_take``)
=================  ============================================================================
requester          its BE, all of which win
snoop data         every byte that the requester's mask does not hold yet
=================  ============================================================================

A word of the command has its ``dbw_merge`` bit set when it takes some bytes and the masks already
hold other bytes of that word that it does not replace. The buffer then reads, corrects and
merges that word instead of writing it whole. Requester bytes win in either arrival order. A beat
that takes no byte, a beat that is not kept (cancelled, malformed, unmatched) and a beat with an
error status get no command. A snoop beat for a beat whose snoop mask already holds bytes is
consumed as before and gets no command either, so at most one snoop data transfer is stored per
transaction. A line's beat gets at most one requester beat and one snoop beat per use, so it gets
at most two commands, and the first never merges.

A write of the line to memory is asked for at the earliest one cycle after the last beat was
judged. Its W commands keep the read gap of rule R1 by the entry's ready time, not by the order of
the beats, so a transfer whose beat 1 came first is safe too (see `Line-data buffer`_). Two
clusters that both answer one snoop with data would share the snoop mask, which only a
misbehaving agent can cause, because only one cluster can hold a line dirty. The second transfer
then stores nothing, as above.

Quarantine table and scrub passes
---------------------------------

Stage D raises ``quar_insert`` for every pass other than SWEEP that found an uncorrectable way or
a set-index mismatch in a set not yet in the table, and the table takes the set into its lowest
free entry at the end of the cycle (an entry whose rebuild ends in that cycle counts as free).
Stage M compares its set with the registered table and registers the answer. A request that misses the valid ways while that answer or its own error is
set gets the broadcast plan. Stage M of the pass two cycles behind an inserting pass runs in the
cycle after the insert, so it already sees the set. A full table drops the insert and raises
``ev_quar_overflow`` in the next cycle.

A SCRUB pass goes through A to D like any pass. Stage D makes no decision for it and writes back
the matched row with its uncorrectable ways invalid and its PLRU bits unchanged (or cleared after
a PLRU parity error). Its corrected and uncorrectable events are reported like those of a
request.

We rebuild one quarantined set at a time with the rebuild tracker. The table (``chx_sf_quar``)
starts the rebuild of its lowest waiting entry in a cycle where ``reb_idle`` shows the tracker
free: it raises ``reb_start`` with the set's line (tag zero) on ``reb_start_line`` and sets the
entry's REBUILD bit, and the tracker loads the rebuild tracker at the same edge. From the next
cycle ``reb_set`` names the set, and stage D parks every general request pass of that set (it
compares the set of the pass with the registered ``reb_set``, so the pass that decides in the
start cycle is the last one served).

A parked pass raises ``d_park`` with action REPLAY, and its entry waits for the end of the
rebuild before it replays. It leaves the line CAM and records no way, so a copy-back of its line
never chains behind it. If it was a chain head with a successor, the successor goes to the replay
vector in the same cycle and parks when its replay decides. The CAM
keeps nothing for a parked entry because the rebuild waits on the clusters' copy-backs, and those
must never wait on anything that waits on the rebuild.

The rebuild tracker's snoop port request is gated by a registered quiet flag: no live entry other
than copy-backs, parked entries and the rebuild tracker has a line in the set, and no read-queue
entry holds one (``rdq_reb_busy`` for ``rebuild_set``). The flag is taken
only from cycles in which the rebuild tracker already ran, because the pass deciding in the
start cycle is live but may not have been seen. The flit is SnpCleanInvSet to all eight
clusters, built like an eviction snoop (TXNID the rebuild tracker, FWDID and FWDTXNID zero), and
it expects eight answers. The rebuild tracker never takes SnpRespData (its beats are UNMATCHED),
and a malformed answer counts as an answer without sending any Comp.

Once the answers are in, the tracker raises ``reb_ready`` and the scrubber asks for a scrub pass
of ``reb_set`` in place of its next walk step, whether or not scrubbing is enabled. The first
scrub pass of that set to decide while ``reb_ready`` is high raises ``reb_clear`` and writes the
row with every way invalid and PLRU zero. The tracker then releases the rebuild tracker through
the normal release arbiter, and ``reb_end`` in that cycle clears the table entry and moves every
parked entry to the replay vector. A pass that parks in that same cycle goes to the replay vector
at once. A stage M lookup in the ``reb_end`` cycle ignores the ending entry, so the pass that
decides one cycle later already sees the set out of quarantine.

Shell interfaces
----------------

The shell units (lockstep shell, fault manager, fault injection and registers) see the cores only
through compared outputs. Every core output below is registered in the core, delayed and compared
in the ``events`` group of the comparator like any port flit, and only the compared main copy
reaches the fault manager and the registers.

=========================  ======================  ===================================================
core output                width                   meaning
=========================  ======================  ===================================================
``ev_axi_err_valid``       1                       R beat or B with SLVERR or DECERR
``ev_axi_err_write``       1                       the error was on a B response
``ev_axi_err_id``          ``CHX_ARID_W``          RID, or BID in the low bits
``ev_axi_err_resp``        2                       RRESP or BRESP
``ev_proto_err_valid``     1                       a protocol error by an agent this cycle
``ev_proto_err_more``      1                       a second one in the same cycle (counted, not
                                                   logged)
``ev_proto_err_agent``     ``CHX_AGENT_W``         AGENT field of the offending flit
``ev_proto_err_chan``      ``CHX_PCHAN_W``         ``s_rsp`` lane 0, lane 1 or ``s_dat``
``ev_proto_err_opcode``    3                       opcode of the offending flit
``ev_proto_err_reason``    ``CHX_PERR_W``          ``CHX_PERR_*`` (unmatched flits included)
``ev_quar_overflow``       1                       a set had to enter a full quarantine table
``ev_move_valid``          1                       a read moved to the read queue; high exactly
                                                   when ``ar_valid`` of the core is high
``ev_move_trk``            ``TRK_W``               tracker the read left
``ev_move_rdq``            ``CHX_RDQ_W``           read-queue entry (home ID ``NUM_TRK`` plus it)
``ev_move_agent``          ``CHX_AGENT_W``         requester
``ev_move_txnid``          ``CHX_TXNID_W``         requester's TxnID
``ev_move_ack``            1                       a CompAck is due
``rdq_rel_valid``          1                       a read-queue entry ended in the previous cycle
``rdq_rel_idx``            ``CHX_RDQ_W``           that entry
``quar_valid``             ``CHX_QUAR_DEPTH``      quarantine table entries in use
``quar_set``               ``CHX_QUAR_DEPTH`` x    set of each entry
                           ``SET_W``
``quar_rebuild``           ``CHX_QUAR_DEPTH``      entry whose rebuild has started
=========================  ======================  ===================================================

The move outputs are registered in the AXI manager together with the AR, so a move shows in
the cycle after it happened (cycle 5 for a first read), 3 cycles before its AR is at the port.
The tracker's release event for that read is at least one cycle later. The move output is 26
bits at full size (1 + 6 + 6 + 4 + 8 + 1) and the entry release 7 bits. ``CHX_RDQ_DEPTH`` is 48
and ``CHX_RDQ_W`` is 6. The core also has the probes ``rdq_count`` and ``rid_count``, which are
not outputs and are not compared.

The existing ``ev_ecc_*`` outputs keep their meaning. RetryAcks sent are counted by the shell from
the compared ``m_rsp`` flits, so no core output carries them.

The registers take the compared events, the status and the fault cause (``CHX_CAUSE_*`` bits) and
drive the configuration and the injection controls. Injection controls are configuration: they
carry parity and enter nothing but the injection controller.

=========================  =====  ===================  ===============================================
``chx_regs`` port          dir    width                meaning
=========================  =====  ===================  ===============================================
``inj_array_arm``          out    1                    one-cycle pulse, arms the array injection
``inj_array_target``       out    ``CHX_INJ_TGT_W``    next compared row write, or next read, of the
                                                       set
``inj_array_set``          out    ``SET_W``            set to corrupt
``inj_array_way``          out    4                    way whose codeword is corrupted
``inj_array_bit0``         out    6                    first codeword bit to flip (0 to 41)
``inj_array_bit1``         out    6                    second codeword bit to flip
``inj_array_double``       out    1                    flip both bits, else only the first
``inj_cmp_arm``            out    1                    one-cycle pulse, arms the comparator test
``inj_cmp_group``          out    ``CHX_CMP_GROUP_W``  compare group to invert for one cycle
``inj_cmp_fence``          out    1                    let the forced mismatch fence the slice
``inj_pipe_arm``           out    1                    one-cycle pulse, arms the pipeline injection
``inj_pipe_shadow``        out    1                    flip the shadow's input, else the main's
``inj_pipe_bit``           out    ``CHX_PIPE_BIT_W``   input bit to flip, index into the tap vector
``inj_pipe_trigger``       out    ``CHX_PIPE_TRIG_W``  ``CHX_PIPE_TRIG_*``
``inj_pipe_count``         out    16                   cycles after arming for the CYCLE trigger
``inj_data_arm``           out    1                    one-cycle pulse, arms the data array test
``inj_data_beat``          out    1                    beat of the spare line
``inj_data_bit0``          out    9                    first code bit of the beat to flip (0 to 287)
``inj_data_bit1``          out    9                    second code bit to flip
``inj_data_double``        out    1                    flip both bits, else only the first
``inj_fired``              in     4                    pulses: array, comparator, pipeline, data
``cmp_test_seen``          in     1                    pulse: the comparator test's mismatch was seen
``ev_retry_valid``         in     1                    a RetryAck left the slice
=========================  =====  ===================  ===============================================

Shell timing
------------

The fence is the one place where the comparator's result must act in the cycle it is formed.
Every outbound valid, credit return, port-buffer push and row write enable is gated by that
cycle's result, so the path from the last core register through the XOR and OR trees of the
compare groups to those gates has to fit one cycle. Everything else that only reacts to a
divergence takes a registered signal and acts a cycle later. These paths were cut for the
2.5 ns clock:

=============================  ===================================================================
path                           treatment
=============================  ===================================================================
tag-RAM read address compare   both copies registered, compared one cycle later (group 7)
logs, counters, ``irq``        a register stage on the compared events inside ``chx_regs_logs``
APB read data                  ``PRDATA`` and ``PSLVERR`` registered, one wait state per transfer
ledger answer pickers          the ``m_dat`` picker runs beside the ``m_rsp`` picker, not after it
injected row-write data        the flip mask no longer waits for the gated write enable
=============================  ===================================================================

The read address is the only core output that is not driven from a register. It comes straight
from stage I's choice, so comparing it in the cycle it left the shadow put the tracker's free
count, the agent pick and the scrub step in front of the fence, the ledger and the registers. We
now register the shadow's address and a third delayed copy of the main one and compare those.
This is safe because the address has no effect outside the core in the cycle it is compared. A
read has no side effect in the RAM, and the row it returns enters the main copy at once and the
shadow two cycles later, both through the input tap, so a wrong address in either copy hands
both copies the same row and the first difference it causes is in the address itself. For a read
issued in cycle 0 the address is compared in cycle 3, while the earliest output that depends on
its row is loaded in stage D and compared in cycle 7, so a corrupted address fences the slice
four cycles before anything built from its row could leave. The group waits one cycle longer
than the others after reset, because its third main stage still holds a value from reset in the
first enabled cycle.

The two ledger pickers run side by side. ``m_rsp`` takes the highest item of its class and
``m_dat`` the lowest read, so they choose the same item only when one read is left, and then
``m_dat`` sends nothing in that cycle. Neither pick waits for the other, which keeps the fault
manager's fence register off a path through two priority chains.

RAM block
---------

The tag RAM and the line-data buffer sit in one module, ``chx_ram_block`` (``u_ram_block`` in the
slice), so that the 24 macros and the logic around them can be laid out as one unit. The buffer's
ports pass through under their own names and the tag RAM's take a ``tag_`` prefix. The testbench
reaches the two parts as ``u_ram_block.u_tag_ram`` and ``u_ram_block.u_data_buf``.

===================================================  ==============================================
tag-RAM port                                         path to the macros
===================================================  ==============================================
``tag_rd_en``, ``tag_rd_bank``, ``tag_rd_index``     direct, from stage I's pick in cycle 0
``tag_wr_en``                                        direct, the delayed enable gated by the fence
``tag_wr_bank``, ``tag_wr_index``, ``tag_wr_data``   captured on the falling edge (778 flops)
``tag_rd_data``                                      direct from the macros, bank chosen by the
                                                     registered read bank
===================================================  ==============================================

The compared row write leaves the delay-line registers in cycle 7 and passes the injection flip.
We capture its bank, index and data on the falling edge of that cycle, and the macros sample
them at its end as before, so nothing changes at cycle level. The capture gives the macro pins
half a cycle of hold margin against their late clock, at the cost of half a cycle of setup for
the path from the delay line through the flip. The write enable and the read request cannot take
the falling edge, because the enable carries the comparator's result and the read is picked late
in stage I. These twelve nets rely on ordinary hold repair, and their ports are placed beside
the clock port below the middle of the macro array.

AXI port buffers
----------------

Each of AR, AW and W ends in a ``chx_port_buf`` inside the lockstep shell. The buffer keeps its
entries with one parity bit each and both pointers twice, and it checks every entry it holds in
every cycle. At each clock edge it also checks the entry that will be its head in the next cycle
(the entry behind a popped head, or the entry being pushed into an empty buffer) and loads a copy
of it with its own parity bit into ``hold_reg``. When there is no such entry, ``hold_reg`` keeps
its value, and reset clears it, so the port payload stays known while the valid is low.
``ready_reg`` records that this check passed, or that the valid is kept because it had no
handshake. The valid is ``ready_reg`` gated by the fence and by the owner's ``allow``, so it is
made from registers only and an upset between two edges cannot pull it down. The port payload is
``hold_reg`` while its parity holds and the stored entry otherwise. A buffer keeps the latency of
a pushed entry: an entry pushed into an empty buffer is at the port in the cycle after the push,
as before.

The fault manager paces the W buffer. ``balance_reg`` counts the W beats owed to handshaken AWs
and goes down to -2 while the two beats of the AW at the port run ahead of its handshake, so
``fm_w_open`` is ``balance > 0``, or ``AWVALID`` with ``balance > -2``. When a presented W beat
fails its own check, or belongs to the AW at the port (``balance <= 0``) while that AW fails its
check, ``fm_w_strip`` clears ``WSTRB`` in the same cycle and stays set until reset. The fence
follows in that cycle, so the rest of the burst is sent by the fault manager with WSTRB zero.

======================  =====  =============================================================
signal                  dir    meaning
======================  =====  =============================================================
``aw_bad`` (lockstep)   out    the AW at the port fails its check in this cycle
``w_bad`` (lockstep)    out    the W beat at the port fails its check in this cycle
``fm_w_open``           in     the head W beat may be presented
``fm_w_strip``          in     the W beat at the port is sent with WSTRB zero
======================  =====  =============================================================

``w_bad`` also covers a presented beat with an uncorrectable or mismatched word, so a failed code
check drops WSTRB exactly as a failed parity check does.

Line-data buffer
----------------

``chx_data_buf`` sits in the shell, once per slice, and holds the line data of writes and snoops
and the read-data FIFO. It acts only on compared commands, which the comparator hands over already
gated by the fence, and on the raw payloads at the ports. Nothing in it is duplicated. The code
carries every payload from the port where it arrives to the port where it leaves, and the places
where a fault can still slip through are listed in `Single points`_.

Core outputs
~~~~~~~~~~~~

The cores drive the buffer through these registered outputs. ``s_dat_flit`` shrinks to its
61 header bits at the core input, and ``r_data`` and ``w_data`` are gone.

=====================================  =========================================================
core output                            meaning
=====================================  =========================================================
``dbw_valid``, ``dbw_line``,           buffer write command for one ``s_dat`` beat, at the core
``dbw_beat``, ``dbw_gen`` (2)          output in cycle ``p+2`` for the beat at the port in ``p``
``dbw_take`` (32), ``dbw_merge`` (4)   bytes to store, and words that need a read-modify-write
``dbw_addr``                           line address, for the logs only
``w_valid``, ``w_line``, ``w_beat``,   W command: read this stored beat into the W port buffer
``w_gen`` (2), ``w_strb``, ``w_last``
``w_addr``                             line address of the burst, for the logs only
``m_dat_slot`` (5)                     FIFO slot of a CompData beat, with the lap count it was
                                       filled in as the top two bits ({lap, slot})
``m_dat_addr``                         line address of the read, for the logs only
=====================================  =========================================================

The ``dbw_*`` outputs form a compare group of their own, the W fields replace the old W group,
and ``m_dat_slot`` and ``m_dat_addr`` join the ``m_dat`` group.

R and B (handshake, ID, response and last) are registered at the input twice, once for the main
core and once as the first stage of the shadow's delay line, and both registers load from the port
pins. The main core sees an R or B handshake of port cycle
``p`` in ``p+1`` and the shadow in ``p+3``. We keep the two apart because a single shared register
would hand an upset BID or RID to both copies alike, and no comparison would ever see it. The
FIFO's own write enable comes from a third register, ``r_in_reg``, beside the payload.

Storage
~~~~~~~

There are two banks, one per beat. Each bank is six ``fakeregfile_128x64`` macros side by side
behind the wrapper ``chx_ram_rf_128x64``, 12 per slice, with the buffer line as the row. Macro
column ``N`` (``u_bank<B>_w<N>``, ``N`` from 0 to 5) holds code bits ``48N`` to ``48N+47`` of the
beat in its bits 0 to 47 and the 7-bit row index in bits 48 to 54, and bits 55 to 63 are written
zero. Code bit ``j`` is bit ``j % 72`` of word ``j / 72``, bits 0 to 63 of a word being data and
64 to 71 check bits, and it sits in column ``j / 48`` at bit ``j % 48``. Every write sets the index
bits of all six columns, whatever its word mask, taking the line from the register that builds
the fold rather than from the row address, and every read compares the six stored indices
with the row it asked for. A column whose index differs marks each word with a bit in it as
mismatched (column 1 covers words 0 and 1, column 4 words 2 and 3). The macros read synchronously (address at one edge, data in the next cycle), have a bit write mask,
and return the old word when a row is read and written at the same edge. Lines in use at full
size are ``NUM_TRK + WBQ_DEPTH + 1`` = 113 of the 128 rows, and line 112 is the spare line.

The codecs are three small modules used only in the shell: ``chx_ecc72_enc`` gives the check bits
of a data word, ``chx_ecc72_fold`` the contribution of the 12 folded bits, and ``chx_ecc72_dec``
the corrected word, the syndrome and the ``ce``, ``ue`` and ``mismatch`` flags. Their column
table, ``chx_hsiao72.vh``, is generated with its generator beside it.

Ownership is the cores' business (rule R5). After reset tracker ``t`` owns line ``t`` and
write-back queue entry ``q`` owns line ``NUM_TRK + q``. When a write moves from tracker ``t`` into
entry ``q``, the two swap lines at the same edge. Entry ``q``'s old line is free by then, because
the entry is reused only after its B response and its last W beat was read long before. Every
tracker and entry therefore owns exactly one line at all times, and no request waits for buffer
space.

The generation (rule R6) is 2 bits per line in each core, a Gray count (00, 01, 11, 10) reset to
00 and advanced when the tracker that owns the line is allocated. Write commands and W commands
carry it, and the buffer folds it into F[8] and F[11]. A beat that misses a write still holds an
earlier use, whose generation differs in one bit (one or three uses back, a mismatch) or in two
(two uses back, uncorrectable). Only a word exactly four uses back passes, see `Single points`_.

The macros are not reset. From reset on, the buffer runs its own sweep and writes every row of
both banks with the poison beat (data zero, check bits the fold of the row's own place with
generation 00 and pattern 0x05 added, index bits correct), one row per cycle, 128 cycles in all,
and the FIFO slots likewise. It starts with the main reset, in the same cycle as the main core's
tag-RAM sweep, and ingress counts that sweep as done only after the larger of ``NUM_SETS`` and the
buffer's rows (parameter ``DATA_ROWS`` of ``chx_ingress`` and ``chx_slice_core``, 128) have gone
by. At full size the tag-RAM sweep is the longer one. With fewer sets, as in a build with 64 sets,
ingress goes on counting in laps of the sets without issuing passes until the buffer's last row is
written. Every credit, PCrdGrant, ``RREADY`` and ``BREADY`` waits for ``sweep_done``, so no
command can meet the buffer's sweep, and a bound checker asserts that no buffer command is compared
while it runs. The poison is uncorrectable against every generation, so a row that no write has
reached since reset never reads as data.

Write pipeline
~~~~~~~~~~~~~~

Let ``p`` be the port cycle of an ``s_dat`` beat and ``k`` the compare cycle of a command. Every
write, merging or not, goes through the same four stages and is written at the edge that ends
``k+3`` (``CHX_DB_WR_LAT``), so writes stay in order and never meet on the write port.

======  ==============  =======================================================================
cycle   stage           work
======  ==============  =======================================================================
p       port            payload at ``s_dat``, registered in ``sdat_in_reg``
p+1     encode          data part of the code for the four words, into the payload delay line
p+2,    delay           the delay line shifts (three stages, no pointer)
p+3
k=p+4   compare         command compared, its line, beat and generation registered twice: once
                        for the row address, once for the fold
k+1     read            merge words only: row and bank of the stored beat at the macro's read
                        port, fold contribution of the command's line, beat and generation
k+2     correct         stored merge words decoded and corrected against the expected fold, new
                        words get their full check bits
k+3     merge, write    taken bytes over the corrected words, merge words re-encoded, every word
                        with a taken byte written with the bit mask, row from ``wr_line_reg``
======  ==============  =======================================================================

A word without a taken byte is not written, but the index bits are. A write that takes only some bytes of a word that
holds nothing else writes the whole word, so every word a later reader checks was written whole
in the current use. The row address and the fold travel in separate registers from the compare
cycle on. A fault in the row address therefore writes a word whose fold names another line, and a
fault in the fold writes a word that fails its check at its own line. The row address is kept
twice besides (``wr_line_reg`` and ``wr_line_copy_reg``) and the two are compared in every cycle,
because a misdirected second write of a beat would leave the first write's words, which carry
the current generation and pass their check.

A merge word that is uncorrectable raises ``fatal_data_ue`` and one that is mismatched raises
``fatal_data_addr``, registered at the end of ``k+2``, and the beat is not written. The fault
manager fences in ``k+3`` at the latest, which is no later than the compare cycle of the first W
command that could read the beat (rule R1), so that W command never passes the comparator. A W
command for the line's other beat can pass before, because R1 holds per beat.

Rules the core keeps
~~~~~~~~~~~~~~~~~~~~

The buffer has no hazard logic of its own beyond the forwarding below. It relies on these rules,
which bound SystemVerilog checkers assert on the core outputs:

====  ====================================================================================
rule  the core guarantees
====  ====================================================================================
R1    A W command that reads line ``L`` beat ``b`` is compared at least 3 cycles
      (``CHX_DB_GAP``) after the last write command to ``L`` beat ``b``. The write lands at the
      edge ending ``k+3`` and the read samples its row at the edge ending ``k'+1``, so
      ``k' >= k+3`` reads the new word. The core keeps a ready time per write-back queue entry,
      ``CHX_DB_GAP`` cycles after the last buffer write command of the entry's line, either beat,
      and sends no W command of the entry before it. A merge command is exempt, see below.
R2    In a cycle in which a write command with a merge bit is compared, no W command is
      compared, because both need the read port in the next cycle. A collision raises
      ``fatal_data_addr``.
R3    A line's beat gets at most two write commands per use, the requester's and one snoop
      transfer's, and the first never merges. A second snoop data transfer of one transaction
      stores no byte.
R4    A FIFO slot counts as free for ``RREADY`` only from the cycle after the ``m_dat`` flit
      naming its previous beat has left the core (see `Read-data FIFO`_).
R5    Every tracker and every write-back queue entry owns exactly one line at all times, the
      spare line is owned by nobody, and a tracker and an entry swap lines in the cycle a
      write moves into the queue.
R6    Each line has a 2-bit Gray generation in each core, reset to 00 and advanced when the
      tracker that owns the line is allocated. Write and W commands carry the line's current
      generation.
====  ====================================================================================

A merge cannot keep the gap of R1. The requester's beat and the snooper's beat of one line can
arrive in consecutive cycles, and the second one's command comes at a fixed distance behind its
beat, so it can follow the first write by one or two cycles. A write compared in ``k-1`` lands
at the edge ending ``k+2`` and one compared in ``k-2`` at the edge ending ``k+1``, the edge at
which the merge reads, so the macro returns the old word in both cases. The write pipeline
therefore keeps the words it wrote at the last two edges, with their line, beat, generation and
word mask. In ``k+2`` the merge compares its line, beat and generation with the write then in
stage ``k+3`` and with the write of the last edge, and ignores the decoder's verdict on any word
that matches. In ``k+3`` it takes those words from the kept registers instead of the macro. R3
allows at most one earlier write of the beat, so at most one of them matches.

Nothing waits
~~~~~~~~~~~~~

An arriving ``s_dat`` beat never waits, so the 8 credits of ``s_dat`` are never held by the buffer.
Each beat's command is compared at a fixed ``p+4`` and written at a fixed ``k+3``, and at most one
command is compared per cycle because ``s_dat`` carries at most one flit per cycle, so the write
port is never contended. The read port is shared by merges and W reads. Merges are rare (a partial
write meeting a dirty holder) and never wait: a merge takes the read port in ``k+1``, and the core
simply sends no W command in the cycle its merge command is compared (R2). W commands can wait, a
cycle at a time, with no effect on ``s_dat``. From the port to the compare, a beat's payload
spends four cycles in the input register and the delay line, which hold at most four beats.
``s_dat`` therefore needs no more than its credit loop, and the 8 credits are as before.

The array test uses the write port only in a cycle in which stage ``k+3`` is empty, and the read
port only in a cycle in which no merge or W read holds it, so it never delays a command.

W reads
~~~~~~~

A W command compared in ``k`` registers its line, beat, generation, strobes, last and address. The
read samples the row at the edge ending ``k+1``, and the beat is pushed into the W port buffer at
the end of ``k+2`` (``CHX_WRD_LAT`` is 2) as 288 code bits with the 10 bits of fold the reader
expects (``{gen[1:0], beat, line}``), a mismatch flag per word from the row-index check, the
strobes, last and the address. The expected fold comes from
the compared command through its own register, not from the read row register, so a wrong row
fails its check. A W beat is at the port three cycles after its command is compared at the
earliest, two cycles later than before.

The W port buffer decodes the presented beat word by word with the stored fold and the word
index. WDATA is the corrected data, and bytes whose strobe is clear are driven as zero. A word
whose strobes are all clear is not checked by the code. A single-bit error is logged as port 0.
An uncorrectable word raises cause 4, and a mismatch of the fold or a set row-index flag cause 5, and the beat's WSTRB drops in that
cycle through ``fm_w_strip``, exactly as for a failed parity check. The entry's parity bit covers
the strobes, last, address and fold but not the code.

Read-data FIFO
~~~~~~~~~~~~~~

The FIFO has 8 slots of 288 bits in flip-flops (``fifo_mem_reg``) and is a ring. The shell's push
pointer is 3 bits of slot and a 2-bit lap count (Gray, 00 01 11 10, advanced when the slot wraps to
0), and it is kept twice (``fifo_push_ptr_reg``, ``fifo_push_ptr_copy_reg``). The two are
compared in every cycle and a difference raises ``fatal_data_addr``. An R handshake at the port in
cycle ``p`` registers RDATA in ``r_in_reg``, and in ``p+1`` the beat is encoded and written into
the slot at the pointer at the end of ``p+1``. We take the slot from one copy and the fold from the
other, so a slip of either one also shows at the read. The fence stops the writes.

The core (``chx_axi_rdata``) keeps the header of every beat in its entry of the same number and
follows the pointer itself from the R events, which it sees in ``p+1``, four cycles after it drove
that cycle's ``RREADY``. Entries leave out of order. A first beat waits for its second and the
oldest entry that may leave goes first, so a free slot can sit behind the pointer while the slot
at the pointer is taken. ``RREADY`` is therefore asserted only while the free run of slots from
the pointer on is larger than the number of ``RREADY`` cycles still on their way to the port.

When the free run is zero and no entry may leave, the core sends the oldest entry alone with its
own status. That entry is the first beat at the pointer, whose second beat can no longer be taken.
Its second beat gets no partner on arrival and leaves alone as well. Example: R beats A0 B0 B1 C0
C1 D0 D1 E0 fill slots 0 to 7, the pairs B, C and D leave, and A0 in slot 0 blocks the pointer.
A0 then leaves alone and A1 is taken into slot 0 at lap 01. A1 finds no partner and leaves alone,
and E0 waits for E1 as usual.

A compared CompData flit in cycle ``k`` reads slot ``m_dat_slot`` in the same cycle. Its four
words are decoded against the slot and lap the core named, and the corrected data goes into
the ``m_dat`` port register with the header at the end of ``k``, so the flit is at the port in
``k+1``. ``md_ue`` turns the flit's ERR into FAULT. ``md_ce``, ``md_ue`` and ``md_mismatch`` are
all logged as port 1 with ``m_dat_addr``. ``md_mismatch`` turns ERR into FAULT in the same way and raises
``fatal_data_addr`` through a register, so the flit leaves with FAULT and the slice fences in
``k+1``. The fence does not wait on the FIFO decoder, which keeps the decoder off the path that
gates every port in the cycle it is formed.

Rule R4 with cycles: a beat handshaken in ``p`` overwrites its slot at the end of ``p+1``, so the
``m_dat`` flit naming the slot's previous beat must be compared in ``p+1`` at the latest, when it
still reads the old beat. That flit left the core in ``y`` and is compared in ``y+2``. The slot
counts as free from ``y+1`` on, and an ``RREADY`` driven then is at the port no earlier than
``y+4``, so ``p+1 >= y+5`` and the read comes three cycles ahead of the overwrite. At most four
``RREADY`` cycles are on their way at a time, because the core learns of a handshake four cycles
after it drove ``RREADY``.

Array test
~~~~~~~~~~

On ``test_start`` the buffer builds the spare line's beat ``test_beat`` from 0xA5 in every byte
with the fold of line ``NUM_TRK + WBQ_DEPTH``, that beat and generation 0, flips code bit
``test_bit0`` (and ``test_bit1`` with ``test_double``), and writes it in the first cycle in which
stage ``k+3`` is empty. It reads the beat back in the first free read cycle at least one edge
later, decodes it with the same fold, checks the six stored indices, reports every corrected,
uncorrectable or mismatched word on port 3 with address zero, and raises ``test_done``.
``test_busy`` is high in between. Two flipped bits never look like a mismatch, because the sum of
two odd columns is even. A mismatch can still come from a faulty row address or decoder, which is
what the test is for. It is logged with MISMATCH and counted, and raises no fatal cause, because
the spare line holds no live data.

Events
~~~~~~

Data events reach the registers on two buses, one from the W port buffer's check and one from the
buffer's merge, ``m_dat`` and array-test checks (``ev_dce_valid``, ``ev_due_valid``, ``ev_d_port``,
``ev_d_addr``, ``ev_d_beat``, ``ev_d_word``, ``ev_d_syndrome`` and a mismatch flag for DUE_LOG).
Each bus carries at most one word of each kind per cycle, the lowest failing word of the beat, with
separate fields for the corrected and the uncorrectable word. The counters add one per bus and
kind, so a beat with two failing words of one kind counts once. When both buses report a word of
one kind in one cycle, the log takes the W word, sets OVERFLOW and the counter adds 2. These
events are single copy and go straight to the registers and the fault manager, which
is the one exception to the rule that the shell acts only on compared events.

Single points
-------------

The buffer, the FIFO, their codecs and the payload path are single copy by design. The code covers
a payload from the encoder at its input port to the decoder at its output port, and the fold
covers where each word belongs. The table lists every place where one fault can still change a
payload without detection, or not in the way designed, and how it is covered or why it stands.
These places lie outside the duplicated pipeline, so they are outside the stuck-at target.

=================================  ===================================================================
place                              coverage
=================================  ===================================================================
``s_dat`` input register ahead     Stands. A flipped bit is encoded as good data. The requester
of the encoder                     protocol carries no protection of DATA, so nothing before the
                                   encoder can check it, and the register has the exposure of the
                                   link itself (256 flip-flops).
R input register ahead of its      Stands, for the same reason: the AXI R channel carries no data
encoder                            protection here (256 flip-flops).
merge byte select and the          Stands. A fault that picks the stored byte where the new one
corrected merge words              should win, or the reverse, or flips a corrected word before
                                   re-encoding, is written with a good code. The take mask is
                                   compared up to the compare cycle and then crosses three
                                   single-copy stages. About 300 flip-flops and a 256-bit two-way
                                   select.
forwarded words of the write       Stands, as part of the merge. A word handed to a merge within
pipeline                           two cycles is taken from pipeline registers, not re-checked.
merge re-encoder and input         Covered. An encoder fault changes check bits only, so the next
encoders                           reader sees one corrected check bit, or an uncorrectable word
                                   and a fatal fault, never changed data.
corrector output ahead of W or     Stands. After the decoder's correction the data reaches WDATA or
``m_dat``                          the ``m_dat`` port register unprotected, as at the end of every
                                   ECC path. A decoder fault that flips a good bit is silent.
W port buffer strobe path          Stands for the two registers between the compare cycle and the
                                   push, where strobes, last and address travel beside the payload
                                   without parity. From the push on, the entry's parity covers them.
                                   Forming the parity in the compare cycle would close it.
R and B input registers            Covered. The main copy and the shadow's delay line load their own
                                   registers from the port pins, so an upset in one reaches one copy
                                   and shows as a divergence within 3 cycles.
FIFO push pointer and write        Covered. The pointer is kept twice and compared, so a fault in one
enable (``r_in_reg``,              copy raises cause 5 at once. A lost write leaves the slot one lap
``fifo_push_ptr_reg``)             behind (a mismatch), or still poisoned if it was never filled since
                                   reset (uncorrectable).
FIFO read select                   Covered in part. The slot actually read carries its own lap.
                                   A one-bit select fault is a mismatch when that slot holds the
                                   named lap, and uncorrectable when it holds one a step away
                                   (CompData FAULT, logged, the slice carries on). When both lap
                                   bits differ, the difference is three folded bits and has no
                                   guaranteed outcome.
fold of the write command          Covered. The fold is built from its own registers, so a fault
                                   in it writes a word that fails its check at its own line (a
                                   one-bit fold error is a mismatch, a two-bit one uncorrectable).
write row address                  Covered for the registers, which are kept twice and compared. A
                                   fault past them that is common to the bank writes the beat into
                                   another row with the index of the intended one, which fails when
                                   that row is read, and the intended row keeps an earlier use.
lost write of a beat               Covered by the 2-bit generation and the poison. A beat whose
(bank write enable)                write is lost keeps its last use, one or three generations back
                                   (a mismatch), two back (uncorrectable) or the poison
                                   (uncorrectable). It stands when the beat was last written exactly
                                   four generations back, or a multiple of four, which the generation
                                   cannot tell from the current use.
lost or misdirected second write   Stands. The first write's words carry the current generation and
of a beat                          pass their check, so the requester's or the snooper's bytes are
                                   lost without a report.
write enable or write row          Stands in part. A write lost in one macro leaves that macro's 48
decoder of one macro column        bits from an earlier write, with the right index. If they hold
                                   the word's check bits, the earlier generation shows as usual. If
                                   they are data bits only, the code sees just the data difference,
                                   which two bits make uncorrectable and more bits can hide. The row
                                   the write went to instead fails its index check when read.
read row address and row decoder   Covered by the stored index. A word that takes the bits of one
of one macro column                macro, or of the whole bank, from another row finds that row's
                                   index there, and the read is a mismatch.
fold differences of three or more  Stands. The sum of three or more folded columns can equal a
bits                               stored column, so such a wrong place can be miscorrected. One
                                   stuck address, generation, slot or lap bit gives a one-bit difference,
                                   which is always a mismatch.
=================================  ===================================================================

The rows that can still lose data silently are the second write of a beat, the lost write of one
macro column, a beat four generations stale and a three-bit fold difference. Each needs a fault in
logic that is active for a write every few cycles, or a coincidence of generations, so we list them
here for the review rather than claim them covered.
