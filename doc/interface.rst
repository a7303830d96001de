Chuxiong-HN interface specification
===================================

Chuxiong-HN is the coherent home node for 8 fully coherent CPU clusters (agents 0 to 7) and 4
I/O-coherent agents (agents 8 to 11). It is built as four slices, each owning a quarter of the
line addresses with its own snoop filter, 64 transaction trackers and AXI4 manager. A slice
orders every request to its lines, snoops the clusters that hold them and reads or writes memory
when no cache can serve the request.

What is seen at the ports and at the testbench probes is specified here fully enough to write
the reference model and the tests without reading the RTL. Where the RTL and this document
disagree, this document decides which is fixed.

Ports of chx_hn
---------------

The node has one clock and one synchronous active-low reset. Per-slice buses are flattened,
slice ``k`` occupying bits ``[k*W +: W]`` of a bus of width ``4*W``. Flit field positions are
those of the tables below.

==========================  =====  ===============  ==============================================
port                        dir    width            use
==========================  =====  ===============  ==============================================
``clk``                     in     1                400 MHz clock
``rst_n``                   in     1                synchronous reset, active low
``s_req_valid``             in     4                request flit valid, one per slice
``s_req_flit``              in     4 x 55           request flit
``s_req_crd``               out    4                request credit return
``s_rsp_valid``             in     4 x 2            response flit valid, two lanes
``s_rsp_flit``              in     4 x 2 x 30       response flits, lane 0 in the low half
``s_rsp_crd``               out    4 x 2            response credit return per lane
``s_dat_valid``             in     4                data flit valid
``s_dat_flit``              in     4 x 317          data flit
``s_dat_crd``               out    4                data credit return
``m_snp_valid``             out    4                snoop flit valid
``m_snp_flit``              out    4 x 65           snoop flit
``m_snp_crd``               in     4                snoop credit return
``m_rsp_valid``             out    4                response flit valid
``m_rsp_flit``              out    4 x 30           response flit
``m_rsp_crd``               in     4                response credit return
``m_dat_valid``             out    4                data flit valid
``m_dat_flit``              out    4 x 317          data flit
``m_dat_crd``               in     4                data credit return
``m_axi_arvalid``           out    4                AXI4 read address
``m_axi_arready``           in     4
``m_axi_arid``              out    4 x 5
``m_axi_araddr``            out    4 x 40
``m_axi_arlen``             out    4 x 8            always 1 (two beats)
``m_axi_arsize``            out    4 x 3            always 5 (32 bytes)
``m_axi_arburst``           out    4 x 2            always INCR
``m_axi_awvalid``           out    4                AXI4 write address
``m_axi_awready``           in     4
``m_axi_awid``              out    4 x 4
``m_axi_awaddr``            out    4 x 40
``m_axi_awlen``             out    4 x 8            always 1
``m_axi_awsize``            out    4 x 3            always 5
``m_axi_awburst``           out    4 x 2            always INCR
``m_axi_wvalid``            out    4                AXI4 write data
``m_axi_wready``            in     4
``m_axi_wdata``             out    4 x 256
``m_axi_wstrb``             out    4 x 32
``m_axi_wlast``             out    4
``m_axi_rvalid``            in     4                AXI4 read data
``m_axi_rready``            out    4
``m_axi_rid``               in     4 x 5
``m_axi_rdata``             in     4 x 256
``m_axi_rresp``             in     4 x 2
``m_axi_rlast``             in     4
``m_axi_bvalid``            in     4                AXI4 write response
``m_axi_bready``            out    4
``m_axi_bid``               in     4 x 4
``m_axi_bresp``             in     4 x 2
``s_apb_psel``              in     1                APB4 subordinate
``s_apb_penable``           in     1
``s_apb_pwrite``            in     1
``s_apb_paddr``             in     14               4 KiB window per slice, slice in bits 13:12
``s_apb_pwdata``            in     32
``s_apb_pstrb``             in     4
``s_apb_prdata``            out    32
``s_apb_pready``            out    1
``s_apb_pslverr``           out    1
``fault``                   out    4                fatal fault line per slice
``irq``                     out    4                interrupt per slice
==========================  =====  ===============  ==============================================

The AXI4 ports carry no cache, protection, QoS, lock or user signals. Every burst is one 64-byte
line (``ARADDR`` and ``AWADDR`` are the line address with PA[5:0] zero). The memory side of the
testbench must follow AXI4 in full, also after the fault line rises (see `Safe state`_).

The W port buffer presents a beat once the AW of its burst is presented, that is, while that AW
is valid at the port or after it has been handshaken. AW bursts and W beats keep one order, so
with ``n`` beats still owed to handshaken AWs the head beat belongs to a handshaken AW while
``n > 0``, and otherwise to the AW at the port, whose two beats may go before its own handshake.
A beat is never presented while its AW still waits in the AW buffer. For example, with AWREADY
held low and two writes queued, both beats of the first write can be taken while its AW waits,
and the beats of the second write wait until the first AW has been handshaken and the second is
at the port. A memory may therefore wait for ``WVALID`` before it asserts ``AWREADY``, as AXI
allows.

Addresses
---------

Flits carry the line address PA[39:6] (34 bits). The slice is PA[7:6], the set PA[17:8], the
tag-RAM bank PA[9:8] and the tag PA[39:18]. Builds with fewer sets take the set from the low
bits of PA[17:8] and require the unused set bits of every address to be zero.

The fabric sends a request to the slice named by its address. A slice that receives a request
for another slice answers it with Comp, status FAULT, and changes no state.

Flit formats
------------

Request flit (55 bits):

============  =====  =====================================================================
field         bits   meaning
============  =====  =====================================================================
OPCODE        3:0    request opcode
SRCID         7:4    requesting agent, 0 to 11
TXNID         15:8   requester's transaction ID
ADDR          49:16  line address PA[39:6]
EXCL          50     exclusive variant
ORDER         51     ordered WriteUnique
ALLOWRETRY    52     1 on a first send, 0 on a resend that uses a PCrdGrant
PCRDTYPE      54:53  class of the grant used when ALLOWRETRY is 0
============  =====  =====================================================================

Snoop flit (65 bits): OPCODE 2:0, TGTVEC 10:3 (clusters to snoop), TXNID 18:11 (home tracker),
FWDID 22:19 (requester for a forwarding snoop), FWDTXNID 30:23, ADDR 64:31.

Response flit (30 bits), used on ``s_rsp`` and ``m_rsp``: OPCODE 2:0, AGENT 6:3 (source on
``s_rsp``, target on ``m_rsp``), TXNID 14:7, DBID 22:15, STATE 25:23, ERR 27:26, PCRDTYPE 29:28.

Data flit (317 bits), used on ``s_dat`` and ``m_dat``: OPCODE 2:0, AGENT 6:3, TXNID 14:7,
DBID 22:15, STATE 25:23, ERR 27:26, BEAT 28, BE 60:29, DATA 316:61. Beat 0 carries bytes 0 to
31 of the line.

On flits that an agent sends to the home, TXNID carries the home ID (the DBID or snoop TxnID it
received). On flits that the home sends to an agent, TXNID carries the requester's TxnID and DBID
the home ID.

A home ID names either a tracker or an entry of the read queue (see `Misses`_). IDs 0 to 63
name trackers 0 to 63 and IDs 64 to 111 name read-queue entries 0 to 47. IDs 112 to 255 name
nothing. Builds with fewer trackers keep the same rule: with ``T`` trackers, ID ``n`` below ``T``
is tracker ``n`` and ID ``T+q`` is read-queue entry ``q``. Only CompData from memory carries a
read-queue ID, and only the CompAck that follows it is sent to one. Snoops, Comp, DBIDResp and
CompDBIDResp always carry a tracker.

The table below gives the fields of every message. A field shown as 0 is sent as zero and
ignored on receipt, and ERR is OK unless the table says otherwise. A snoop carries FWDID and
FWDTXNID only when it forwards, and its TGTVEC has exactly one bit set for a forwarding snoop
(except the broadcast described below) and one or more bits for the others.

======================  ========  =========  ==============  ============  =========  ====================
message                 channel   AGENT      TXNID           DBID          STATE      other
======================  ========  =========  ==============  ============  =========  ====================
CompData (home)         m_dat     requester  requester's     read-queue    granted    BE all ones, ERR OK
                                             TxnID           entry                    or FAULT
CompData (forwarder)    agent to  FWDID      FWDTXNID of     TXNID of the  see        BE all ones, never
                        agent                the snoop       snoop         snoops     at the slice ports
Comp                    m_rsp     requester  requester's     home tracker  granted    ERR any status
                                             TxnID
DBIDResp, CompDBIDResp  m_rsp     requester  requester's     home tracker  I
                                             TxnID
RetryAck                m_rsp     requester  requester's     0             I          PCRDTYPE class
                                             TxnID
PCrdGrant               m_rsp     granted    0               0             I          PCRDTYPE class
                                  agent
SnpResp, SnpRespFwded   s_rsp     snooper    TXNID of the    0             its new
                                             snoop                         state
CompAck                 s_rsp     requester  DBID received   0             I
SnpRespData             s_dat     snooper    TXNID of the    0             I          BE all ones
                                             snoop
CopyBackWrData          s_dat     requester  DBID of         0             I          BE all ones
                                             CompDBIDResp
CopyBackWrDataCancel    s_dat     requester  DBID of         0             I          BE and DATA ignored
                                             CompDBIDResp
NonCopyBackWrData       s_dat     requester  DBID of         0             I          BE the bytes written
                                             DBIDResp
======================  ========  =========  ==============  ============  =========  ====================

Every data transfer is two flits, beat 0 and then beat 1, not necessarily in consecutive
cycles. Flits of different transfers may interleave on ``s_dat`` and on ``m_dat``. The home does
not rely on the order of an arriving transfer's beats, and one whose BEAT 1 flit comes first is
stored and written to memory as if it had come in order.

Opcodes
-------

===================  =====  =============================================
request              code   sent by
===================  =====  =============================================
ReadShared           0      cluster
ReadUnique           1      cluster
CleanUnique          2      cluster
ReadOnce             3      I/O agent
WriteBack            4      cluster
Evict                5      cluster
WriteUnique          6      I/O agent
===================  =====  =============================================

Snoops: SnpSharedFwd 0, SnpUniqueFwd 1, SnpOnceFwd 2, SnpInvalid 3, SnpCleanInvalid 4,
SnpCleanInvSet 5. Responses: SnpResp 0, SnpRespFwded 1, CompAck 2, Comp 3, DBIDResp 4,
CompDBIDResp 5, RetryAck 6, PCrdGrant 7. Data: SnpRespData 0, CopyBackWrData 1,
NonCopyBackWrData 2, CopyBackWrDataCancel 3, CompData 4.

States in STATE fields: I 0, S 1, O 2 (shared dirty), E 3, M 4. Status in ERR fields: OK 0,
EXOK 1, EXFAIL 2, FAULT 3.

Snoop-filter states: Invalid 0, Shared 1, Owned 2 (the owner may hold the line dirty), Unique 3
(the owner holds it E or M).

Credits and buffers
-------------------

Every channel is credit flow controlled. A sender starts with zero credits. After reset and the
reset sweep (see `Reset`_) the slice returns one credit per cycle on each inbound channel until it
has returned its buffer depth: 16 on ``s_req``, 8 on each ``s_rsp`` lane and 8 on ``s_dat``. The
testbench's agents return their own depths on ``m_snp``, ``m_rsp`` and ``m_dat`` at any time
after ``rst_n`` rises, the sweep included. A flit is sent only with a credit in hand and is never
refused. A two-beat data transfer uses
two credits.

The two ``s_rsp`` lanes are independent, each with its own credits, and any response may use
either lane. The slice returns a credit for every inbound flit it takes, including flits that
it drops as malformed. The testbench must take a credit in any cycle and must never need one
to arrive at a particular time. The request buffer is shared by all twelve agents, so the
fabric model holds the ``s_req`` credits for all of them.

The fabric keeps the last ``s_req`` credits for requests that can always make progress. A request
with ALLOWRETRY clear (a resend) may use any credit. A WriteBack or Evict with ALLOWRETRY set may
be sent only while the fabric holds at least 2 credits, and any other request with ALLOWRETRY set
(a general request, or one with a reserved opcode) only while it holds at least 3. The request buffer therefore never holds more than 14 general first sends or 15 first sends in
all, so one entry is always left to resends and one more to copy-backs. The fabric keeps an
agent's resends, copy-backs and general requests apart, so that a resend or copy-back never waits
behind a request that waits for credits, and a copy-back can pass an earlier general request of
its own agent. Every agent presents its requests to the fabric in the same way.

The reserve matters when general trackers are scarce for a long time. During a set rebuild, up to
every general tracker can be parked, and refused general requests can then be held in the buffer
until the rebuild ends (see `Retry and PCrdGrant`_). The rebuild waits for the clusters' WriteBacks
and Evicts, and a retried copy-back for its resend. Without the reserve, held first sends could
fill the buffer and stop both, so the slice would hang.

Cluster caches
--------------

A cluster holds each line in I, S, E, O or M. O is shared and dirty: the cluster must write the
line back before it drops it, but other clusters may hold S copies with the same data. A cluster
never drops a line silently. It leaves an S or E line with Evict and an O or M line with
WriteBack. A cluster in E may move to M by storing, without telling the home.

A snooped cluster answers every snoop exactly once, from its cache or, while its own WriteBack
of the line is in flight, from its write-back buffer. It takes every snoop as it arrives and
returns its ``m_snp`` credit then, and it answers every other snoop without waiting for its answer
to SnpCleanInvSet, so snoops of other sets go on during a rebuild. A cluster that holds the line in neither
answers SnpResp with state I. Otherwise it answers as follows.

================  =============  ====================  ============  ===============================
snoop             holder state   CompData forwarded    new state     answer to the home
================  =============  ====================  ============  ===============================
SnpSharedFwd      S or E         S                     S             SnpRespFwded, state S
SnpSharedFwd      O or M         S                     O             SnpRespFwded, state O
SnpUniqueFwd      S or E         E                     I             SnpRespFwded, state I
SnpUniqueFwd      O or M         M                     I             SnpRespFwded, state I
SnpOnceFwd        S, E, O, M     I                     unchanged     SnpRespFwded, the unchanged
                                                                     state
SnpInvalid        S or E         none                  I             SnpResp, state I
SnpInvalid        O or M         none                  I             SnpRespData (dirty line)
SnpCleanInvalid   S or E         none                  I             SnpResp, state I
SnpCleanInvalid   O or M         none                  I             SnpRespData (dirty line)
SnpCleanInvSet    any            none                  I, after      SnpResp, state I, after its
                                                        copy-backs    copy-backs of the set
================  =============  ====================  ============  ===============================

A forwarding snoop with more than one bit in TGTVEC is a broadcast, which only the handling of
an uncorrectable tag sends. On a broadcast only a holder in E, O or M forwards, as in the table.
A holder in S does not forward and answers SnpResp with its new state (S for SnpSharedFwd and
SnpOnceFwd, I for SnpUniqueFwd). At most one cluster can hold a line in E, O or M, so at most one
CompData is forwarded.

A forwarding holder sends its CompData to the requester before it answers the home. A line held
in the write-back buffer is O or M. If the snoop leaves it in I, the WriteBack's data is later
sent as CopyBackWrDataCancel, otherwise as CopyBackWrData.

SnpCleanInvSet empties one snoop-filter set of the slice (see `Set rebuild`_). Its ADDR names the
set, and the cluster treats every line whose PA[17:6] equals PA[17:6] of ADDR as a line of that
set, whatever its tag. It sends Evict for every such line it holds in S or E and WriteBack for
every one it holds in O or M, as ordinary requests under the usual credit, retry and data rules.
It answers SnpResp with state I only once every WriteBack and Evict it has outstanding for a line
of the set has completed at the cluster, that is, once each Evict has its Comp and each WriteBack
has its CompDBIDResp and both data beats have been sent. This includes copy-backs sent before the
snoop arrived, and retried ones, which must first be granted and resent. A cluster that holds
no line of the set and has no such copy-back outstanding answers at once.

The Owned state exists so that memory is written only when dirty data leaves the caches. A
dirty holder hit by ReadShared keeps its line in O and forwards a clean copy, so the downgrade
costs no memory write. Memory is written by a WriteBack and by SnpRespData, which only an
invalidating snoop produces.

Home decisions
--------------

``others`` is the presence vector without the requester. The forwarder is the owner field if
that agent is in ``others``, else the lowest agent in ``others``.

================  ==========================  ===============================================  =================
request           snoop-filter lookup         action                                           new entry
================  ==========================  ===============================================  =================
ReadShared        miss or ``others`` empty    read memory, CompData E, CompAck                 Unique, owner req
ReadShared        Shared or Owned             SnpSharedFwd to forwarder, CompAck               add req
ReadShared        Unique                      SnpSharedFwd to owner, CompAck                   Owned, add req
ReadUnique        miss or ``others`` empty    read memory, CompData E, CompAck                 Unique, owner req
ReadUnique        one other holder            SnpUniqueFwd to it, CompAck                      Unique, owner req
ReadUnique        several other holders       SnpInvalid to all but forwarder, then            Unique, owner req
                                              SnpUniqueFwd to forwarder, CompAck
CleanUnique       req present, no others      Comp E, CompAck                                  Unique, owner req
CleanUnique       req present, others         SnpInvalid to others, Comp E after all           Unique, owner req
                                              responses, CompAck
CleanUnique       req not present             served as ReadUnique                             as ReadUnique
ReadOnce          miss                        read memory, CompData I                          unchanged
ReadOnce          hit                         SnpOnceFwd to forwarder                          unchanged
WriteBack         any                         CompDBIDResp, data, write memory if req was      remove req
                                              present and the data is not cancelled
Evict             any                         Comp                                             remove req
WriteUnique       miss                        DBIDResp, data, Comp, write memory               unchanged
WriteUnique       hit                         DBIDResp, SnpInvalid to all holders, Comp        invalid
                                              after all responses and data, write memory
================  ==========================  ===============================================  =================

A forwarding snoop answered without forwarded data makes the home read memory and send
CompData itself. SnpRespData carries dirty data to the home, which merges it under any
requester bytes and writes the line to memory. Removing the requester leaves the entry Invalid
when no holder remains, and Shared with the lowest remaining holder as owner when the owner
left. An allocation on a full set evicts a PLRU victim among the ways that no live transaction
uses, and the victim's holders get SnpCleanInvalid.

The table needs these details to be read exactly:

* The new entry is written when the request's pass decides, before any snoop is answered. The
  line's hazard covers the gap. Apart from lines under a live transaction, the snoop filter lists
  a superset of the real holders, and every rule above is safe against a listed agent that no
  longer holds the line.
* "Owner req" sets the owner field to the requester and the presence vector to the requester
  alone. "Add req" sets the requester's presence bit. "Owned, add req" also keeps the old owner
  as owner.
* CompData from memory after a forward was not made carries the state the forward would have
  given: S for ReadShared, E for ReadUnique and I for ReadOnce.
* CleanUnique's Comp carries state E. A requester that held the line in S moves to E, and one
  that held it in O moves to M because its copy is still dirty.
* An allocation takes an invalid way whenever the set has one. Only a full set evicts.
* A WriteBack whose requester is not present, or whose data comes cancelled, writes nothing.
  Its data is still collected and discarded.
* A WriteUnique always writes memory. The write strobes are the requester's byte enables,
  or all ones when a snooped cluster returned dirty data, in which case the requester's bytes
  are merged over the dirty line.
* ReadShared, ReadUnique and CleanUnique allocate on a miss. ReadOnce, WriteUnique, WriteBack
  and Evict never allocate.

Errors in normal operation: a request to another slice, a reserved opcode, or a request whose
opcode the agent may not send gets Comp with status FAULT. A read whose AXI read returns SLVERR
or DECERR gets CompData with status FAULT on both beats, and a CompData beat whose stored data is
uncorrectable leaves with status FAULT (see `Line data`_).

Flows
-----

The flows below are seen at one slice's ports. Cycle counts are in `Pipeline and latency`_.

Read served by forwarding
~~~~~~~~~~~~~~~~~~~~~~~~~

Cluster 2 sends ReadShared for line X, which cluster 5 holds in M. The slice sends SnpSharedFwd
to cluster 5 (TGTVEC bit 5, FWDID 2, FWDTXNID the TxnID of cluster 2's request, TXNID the home
tracker) and records X as Owned by cluster 5 with cluster 2 added. Cluster 5 sends CompData with
state S directly to cluster 2, keeps the line in O and answers SnpRespFwded with state O.
Cluster 2 sends CompAck to the home tracker. The tracker is released once both the snoop answer
and the CompAck are in. Memory is not written.

ReadOnce from an I/O agent is served the same way with SnpOnceFwd. The forwarder keeps its
state, the I/O agent gets CompData with state I and sends no CompAck, and the tracker is
released when the SnpRespFwded arrives. After a failed forward the home reads memory, and the
read moves to the read queue like any miss (see `Misses`_).

Two-phase ReadUnique and CleanUnique
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When a ReadUnique finds several other holders, the slice first sends one SnpInvalid flit to all
of them except the forwarder and waits for every answer. Only then does it send SnpUniqueFwd to
the forwarder, which hands the line to the requester with state E, or M if the forwarder held it
dirty. A CleanUnique whose requester is present and which finds other holders sends SnpInvalid
to all of them and sends Comp with state E only after every answer is in. Any SnpRespData
received in the first phase is written to memory. The requester therefore never holds the line
unique while a stale copy survives.

Misses
~~~~~~

A ReadShared or ReadUnique that finds no other holder reads memory and gets CompData with state
E from the home. A ReadOnce that misses gets CompData with state I. The AXI read is one
two-beat burst. The slice sends the two CompData beats as the R beats arrive, through the
read-data FIFO in the shell (see `Line data`_). ``RREADY`` is low whenever that FIFO might not
have room for every beat that could arrive.

Every memory read moves its transaction from the tracker to the read queue. The move happens
when the AR is sent, both for a first read from the pass's decision and for a late read after a
failed forward. The read queue has 48 entries, more than the 32 ARIDs. The move takes the
lowest free entry, which keeps the line, its snoop-filter set and way, the requester, its TxnID,
the granted state and whether a CompAck is due. CompData carries the entry's home ID as DBID
(64 plus the entry at full size), so the requester's CompAck names the entry, not the tracker.
The ARID goes back at the last R beat. The entry ends when its second CompData beat has left
for a ReadOnce, and when the CompAck has arrived for the other reads. It is never given to
another read before it ends, so a late CompAck can never match a newer read.

A tracker whose read has moved has nothing left to do and is released within a few cycles, one
or two after the move for a plain miss. Its release event always comes at least one cycle after
its move event (see `Observation points`_). The snoop rules never let a transaction that reads
memory also owe a memory write, because an invalidated holder that is not the forwarder never
holds the line dirty. If a misbehaving cluster answers such a snoop with SnpRespData anyway, the
tracker writes that data after the move and the order between that write and the read is free.

The entry takes one response from the requester while a CompAck is due, whenever it arrives,
also before the CompData has left. Any other response to the entry, and any data beat with a
read-queue ID, matches nothing. A response from the requester that is not a CompAck, or that has
ERR other than OK, is taken as the CompAck and reported (see `Malformed flits`_). The entry ends
once its second CompData beat has left and its CompAck, if one is due, has been taken, so an
early CompAck ends it at the CompData. CompData beat 0 normally leaves only once R beat 1 has
arrived. With SLVERR or DECERR on either R beat the entry then sends CompData with status FAULT on
both beats and ends in the same way.

That rule needs room in the read-data FIFO, which holds 8 beats in a ring. Every R beat taken at
the port goes into the next slot after the previous one, and beats leave out of order, so a slot
behind the push pointer can be free while the slot at the pointer is still taken. ``RREADY`` is
asserted only while the free slots from the push pointer on cover every beat that could still
arrive under ``RREADY`` already given. AXI lets memory interleave the R beats of all 32 read IDs.
When seven R beats of other reads have been taken since the first beat of a read and its second
beat has not arrived, the push pointer has come round to that first beat's slot, no R beat can be
taken and waiting would deadlock. Once no other beat in the FIFO may leave, the oldest beat, which
is that first beat, therefore leaves alone with the status of its own R beat. Its second beat
leaves when it arrives, also with only its own status. A read is split this way only when memory
sends at least seven R beats of other reads between its two beats. For example, with R beats A0,
B0, B1, C0, C1, D0, D1 and E0 in that order, A0 leaves alone once B, C and D have left, and A1 can
then be taken.

A split read can get CompData beat 0 and beat 1 far apart, with other flits on ``m_dat`` between
them, and FAULT on either beat alone. The requester must accept the two beats apart and treat a
read as failed when either beat carries FAULT, exactly as for FAULT on both beats: the data is
undefined, the line stays in I and, for ReadShared, ReadUnique and CleanUnique, the CompAck is
still sent after beat 1. Every R beat with SLVERR or DECERR is logged and counted as usual (see
`Error logs`_).

For the agent, a queued read is over when its CompAck reaches the slice, and the agent may then
reuse its TxnID. The entry's release event (``rdq_rel_valid``) can come in the same cycle as the
acceptance event of that next request, or a few cycles later when several entries end together,
because entries end one per cycle.

A forwarder that sends CompData and then answers SnpResp instead of SnpRespFwded breaks the
snoop rules. The home reads memory, the requester's CompAck to the tracker matches nothing, and
the entry keeps the line until reset unless the requester also acknowledges the home's CompData.
Like a SnpRespFwded without forwarding, the home cannot detect this.

The line stays held from the move until the entry ends. The read queue is part of the line's
hazard, so a later request for the line waits for the entry to end and then replays (see
`Where requests meet`_). The way of the line is busy for victim choice while the entry lives.

A request that may read memory reserves a read-queue entry at stage I together with its read ID
and AR port-buffer entry, so a first read always finds one. ``RREADY`` depends only on the room
in the read-data FIFO, because every R beat belongs to an entry allocated before its AR left.

CompAck
~~~~~~~

ReadShared, ReadUnique and CleanUnique end with a CompAck from the requester, sent after its
CompData (both beats) or its Comp, with TXNID set to the DBID it received. That DBID names a
tracker, or a read-queue entry for CompData from memory. An ordered
WriteUnique also ends with a CompAck (see below), and ReadOnce and unordered WriteUnique have
none. The slice holds the
line until the CompAck arrives, so no later snoop to that requester can overtake its data. The
requester also sends CompAck after CompData with status FAULT. It sends none after Comp with
status FAULT, which always ends the transaction at once.

CleanUnique served as ReadUnique
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A cluster holding X in S sends CleanUnique, and before the home reaches it another cluster's
ReadUnique invalidates the copy. When the CleanUnique's pass finds its requester absent, it is
handled exactly as a ReadUnique: the requester gets CompData (forwarded or from memory) instead
of Comp, and sends CompAck. The requester must accept CompData as the answer to CleanUnique.

WriteBack
~~~~~~~~~

The home answers WriteBack with CompDBIDResp as soon as its pass decides, and the cluster then
sends two beats of CopyBackWrData to that DBID. The home removes the requester from the entry,
writes the line to memory if the requester was present and the data was not cancelled, and
releases the tracker once the write has entered the write-back queue (or, with no write, once the
data is in). The line stays protected until the B response (see `Write-back queue`_).

While the WriteBack is in flight the cluster answers snoops for the line from its write-back
buffer. If a snoop invalidated the line, it sends the data as CopyBackWrDataCancel and the home
writes nothing. For example, cluster 3's WriteBack of X waits behind a ReadUnique from cluster 1.
The ReadUnique's SnpUniqueFwd reaches cluster 3, which forwards its dirty line from the buffer
with state M and answers SnpRespFwded. When the WriteBack replays, cluster 3 is no longer
present. It gets CompDBIDResp, sends CopyBackWrDataCancel, and memory is not written.

Evict
~~~~~

The home answers Evict with Comp once its pass decides, removes the requester from the entry
and releases the tracker when the Comp has left. No data moves.

WriteUnique
~~~~~~~~~~~

An I/O agent's WriteUnique gets DBIDResp once its pass decides, and the agent then sends two
beats of NonCopyBackWrData with its byte enables (a beat with no bytes is still sent). On a hit,
the same pass sends SnpInvalid to every holder and the entry becomes Invalid. Comp (state I) is
sent only when both data beats and every snoop answer are in, so Comp means that no cache still
holds an old copy. The merged line is then written to memory, and the tracker is released once the
write has entered the write-back queue and Comp has left. A miss takes the same path without
snoops.

Ordered WriteUnique
~~~~~~~~~~~~~~~~~~~

A WriteUnique with ORDER set is made visible only after its CompAck. The home keeps the write's
tracker, and with it the line's hazard, until the write has entered the write-back queue and the
CompAck has arrived, so no other request can observe the line before then. From then on the
queue holds the line until the B response. The agent sends the CompAck of an ordered write only
after that write's Comp and after the CompAcks of its earlier ordered writes, and it sends its
next ordered WriteUnique only after the previous one's DBIDResp. A chained ordered write gets
its DBIDResp on its replay pass, when it heads its line's chain. This orders the writes across
slices. For example, agent 8 writes data D (slice 0) and then flag F (slice 1), both ordered.
F is sent after D's DBIDResp, and F's CompAck follows D's CompAck, so a cluster that reads the
new F and then D waits behind D's hazard and reads the new D.

The DBIDResp rule prevents a deadlock between two I/O agents whose ordered writes cross. If
agent 8 wrote X then Y and agent 9 wrote Y then X with both second writes sent early, each
second write could head its line while each first write waited behind it, and each CompAck
would wait on the other agent.

Write-back queue
~~~~~~~~~~~~~~~~

Every memory write of the slice goes through the AXI manager's write-back queue: WriteBack data, the
merged line of a WriteUnique, and dirty data that a snoop returned to a read or an eviction. The
queue has 48 entries, three times the 16 AWIDs. A write enters it as soon as its tracker's data is
complete, without waiting for an AWID. For a WriteUnique the data is complete once both requester
beats and every snoop answer, with both beats of any SnpRespData, are in. The entry takes the line,
its snoop-filter set and way (when the tracker holds a way), the byte strobes of both beats and the
line-data buffer line that holds the data, so the tracker is free to go. The data itself is never
copied. The queue then sends the write on AXI when an AWID is free, and the entry ends at its B
response.

None of the responses waits for the queue. WriteBack gets CompDBIDResp, and WriteUnique gets
DBIDResp, at the pass that decides them, and the Comp of a WriteUnique leaves once both data
beats and every snoop answer are in. The queue only decides when the tracker is released. The
rule is the same for every transaction: a tracker with a memory write is released once all its
other items are done and its write has entered the queue, and a tracker without one is released
as before. For example:

======================  =================================================================
transaction             tracker released once
======================  =================================================================
WriteBack               its write has entered the queue, or with no write (cancelled data,
                        requester absent) its second data beat is in
unordered WriteUnique   its write has entered the queue and its Comp has left. A failed
                        exclusive or a Comp FAULT has no write.
ordered WriteUnique     its write has entered the queue, its Comp has left and its CompAck
                        has arrived
CleanUnique or          its CompAck has arrived and the dirty data of an invalidated O
ReadUnique              holder has entered the queue
eviction                the victim's holders have answered and any dirty data they
                        returned has entered the queue
======================  =================================================================

Writes enter the queue one per cycle, in the order the trackers offer them. A write waits in its
tracker, which keeps the line, while the queue is full or while the queue holds another write of the
same line, and the writes offered after it wait too. The queue sends writes in the order they
entered it. A write takes the lowest free AWID. Its AW and the command for its first W beat leave
the core in one cycle and the command for its second W beat in the next, credits permitting, and
each W beat reaches the W port buffer a fixed two cycles after its command has been compared, once
its data has been read from the line-data buffer. When all 16 AWIDs are in use, writes wait in the
queue. Waiting writes never stop issue, so requests that do not write memory go on being accepted at
the latency of `Pipeline and latency`_. Only a full queue reaches back to the trackers, and it never
reaches stage I other than through the tracker pool.

An entry lives from the cycle after its write enters to the cycle in which its B response reaches
the main core, one cycle after the handshake at the port. That is its end cycle. Its AWID and the
entry are free from the next cycle. Stage D sees the entry in every cycle it lives, the end cycle
included, and a request decided in the end cycle replays at once, like one that links behind a
tracker in its release cycle. A request for the line meanwhile waits without any response and
replays after the B, so it sees the written data in memory. Writes to one line therefore reach AXI
one at a time, in their serialization order, and writes to different lines complete in any order. An
error on B (SLVERR or DECERR) is logged and counted with its AWID, and the entry ends in the same
way. The agent that sent the write is not told, because its transaction had ended.

While an entry lives, its way is busy for victim choice in its set, like the way of a live tracker,
so the line of a queued WriteBack that keeps other holders (an O owner writing back beside S
sharers) is never back-invalidated while its write is queued. An invalid way is still allocated
even when marked busy, because no line sits there. A queued write whose line has no way in the
snoop filter cannot meet a back-invalidation either, because a request that would bring the line
back waits for the entry. Should a second write of a line still find a queued write of that line,
it waits in its tracker as described above.

A set under rebuild counts queue entries as it counts read-queue entries. The SnpCleanInvSet of
step 3 of `Set rebuild`_ waits until no queue entry holds a line of the set. WriteBacks that the
SnpCleanInvSet causes enter the queue normally, and the end of the rebuild does not wait for
their B responses. A parked request of such a line replays after the end and waits for the entry.

Sizing
^^^^^^

The AWID pool, not the queue, bounds the write rate. An AWID is held from the AW leaving the core
to the B reaching it, about 3 cycles to the port, one cycle for the second beat, 120 cycles of
memory latency and about 2 cycles back, so about 126 cycles. A slice can therefore complete at
most 16 / 126 = 0.127 writes per cycle, and at 0.85 requests per cycle at most 14.9% of requests
may write memory. The architecture's write budget is 10% to 15% of requests (Budgets), so its
upper end is past the bound, and a mix with that many writes cannot reach 0.85 with any queue.

The queue only smooths the arrivals. With writes arriving at random at a fixed rate, 16 AWIDs held
126 cycles each and the queue in arrival order, a queueing estimate gives:

======================  ===========  =================================  ========================
writes per cycle        AWIDs used   entries in use                     cycles with a full queue
======================  ===========  =================================  ========================
0.106 (12.5% at 0.85)   13.4         about 14                           none seen
0.118 (13.9% at 0.85)   14.9         about 19                           0.2%
0.124 (14.6% at 0.85)   15.6         about 28                           13%, with 2 to 4 writes
                                                                        waiting in trackers on
                                                                        average
======================  ===========  =================================  ========================

The reference traffic writes about 14.6% of its requests, the last row, where 32 entries would be
full in about a third of cycles and 48 in 13%. We take 48, the size of the read queue. More entries
buy little there, because the AWIDs themselves are 97.6% busy at 0.85 requests per cycle. The
throughput tests report the queue's occupancy beside the AWIDs'.

The figures above were worked out before line data moved into the shell. W beats now reach the
port two cycles later, because their payload is read from the line-data buffer after the compare,
and a B reaches the core one cycle later through its input register, so an AWID is now held about
129 cycles. The bound becomes 16 / 129 = 0.124 writes per cycle, or 14.6% of requests at 0.85,
which is the reference traffic's own share. At that rate the pool is busy in every cycle and the
last row of the table has no steady state. The throughput tests measure the hold (``wid_count``
against the writes completed) and the acceptance rate, and a rate below 0.85 is listed as a known
issue.

Queued writes in the safe state
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A queued write owes no agent a response, because every tracker that wrote it had sent its
CompDBIDResp, or its Comp and DBIDResp, before its release. The ledger therefore keeps no entry for
the queue, and the worst drain count and its cycles in `Answers in the safe state`_ do not change.
From cycle ``c`` the queue sends nothing more. A queued write whose AW had not reached the port by
cycle ``c`` is never written, and a burst whose AW had is completed as `AXI in the safe state`_
describes. A request that waits for a queued write holds a tracker and is answered like any tracker
entry. Every transaction still terminates within 64 cycles of ``c`` plus the memory model's response
bound.

A reset empties the queue like every other buffer, and the queued writes are lost with the agents'
caches.

Back-invalidation
~~~~~~~~~~~~~~~~~

An allocation on a full set evicts a victim line. The pass starts an eviction transaction in a
tracker of its own, which sends SnpCleanInvalid to the victim's holders (TXNID the eviction
tracker) in a free ``m_snp`` cycle, writes any returned dirty data to memory and is released.
No agent gets a response. The allocating request proceeds at once.

Exclusives
~~~~~~~~~~

Exclusive accesses give an agent a load and store pair that succeeds only if no other agent
wrote the line in between. A cluster reads with ReadShared and EXCL set and stores with an
exclusive CleanUnique. An I/O agent reads with ReadOnce and EXCL set and stores with an exclusive
WriteUnique. The slice keeps one monitor per agent, twelve in all, each a line address and a
valid bit, and all monitors are clear after reset. Monitors change only when a request's pass is
decided, so every rule below is applied in serialization order, the order of the requests' last
acceptance events (see `Where requests meet`_).

========================================================  ========================================
request decided                                           monitors
========================================================  ========================================
exclusive ReadShared or ReadOnce of line X by agent A     A's monitor is set to X (a monitor on
                                                          another line moves to X)
ReadUnique or CleanUnique of X by A, passing exclusive    every other agent's monitor on X is
CleanUnique included                                      cleared
WriteUnique of X by A, passing exclusive WriteUnique      every other agent's monitor on X is
included                                                  cleared
WriteBack of X by A that finds A present in the entry     every other agent's monitor on X is
(so its pass plans a memory write)                        cleared
ReadShared of X by A granted E (no other holder), so A    every other agent's monitor on X is
may later store without a request                         cleared
passing exclusive store of X by A                         A's own monitor is cleared as well
failed exclusive store, reads without EXCL, Evict,        no change
back-invalidation, error completions
========================================================  ========================================

A WriteBack that misses a quarantined set counts its requester as present (see `Uncorrectable
tags and set quarantine`_), so it plans a write and clears the other monitors. A WriteBack whose
requester is absent plans no write and changes no monitor, whether or not its data is cancelled.

An exclusive store passes when its pass finds the requester's monitor valid and set to the
store's line. An exclusive CleanUnique also needs its requester present in the snoop-filter
entry, because a CleanUnique from an absent requester would have to return data. A passing
store is handled exactly like the request without EXCL, and its Comp carries status EXOK. A
failed store changes no directory entry, no monitor and no memory, and sends no snoop:

* A failed exclusive CleanUnique gets Comp with status EXFAIL and state I at once. The requester
  keeps its copy as it was and still sends CompAck.
* A failed exclusive WriteUnique gets DBIDResp with status OK, sends its two data beats, and then
  gets Comp with status EXFAIL. The data is discarded. An ordered one still ends with CompAck.

An exclusive read completes with status OK, like any read. Its CompData often comes from a
forwarder, which cannot tell an exclusive read from a plain one, so the status carries nothing
about exclusivity, and CompData from the home is sent with OK as well for the same reason. The
read sets the monitor whatever its completion status. It also never leaves another agent unique.
A ReadShared always downgrades a holder in E or M to S or O, and an exclusive ReadOnce that finds
a unique holder sends SnpSharedFwd in place of SnpOnceFwd, and the entry becomes Owned, owner
kept. A later store by that holder therefore
needs a unique request, which clears the monitor.

The outcome wherever exclusives meet on one line follows from the table. For example, clusters 1
and 2 both read X exclusively. Cluster 2's exclusive CleanUnique is serialized first, passes with
EXOK and clears cluster 1's monitor, so cluster 1's exclusive CleanUnique fails with EXFAIL.

=========================================================  ======================================
meeting on line X                                          outcome
=========================================================  ======================================
exclusive reads by two agents                              both monitors are set
two exclusive stores after both agents read X              the first serialized store passes, the
                                                           second fails
another agent's write or unique request serialized         the store fails
between an exclusive read and its store
another agent's write or unique request serialized after   no effect on the passed store
the store
the agent's own write or unique request between its        the monitor stays, so the store can
read and its store                                         pass
an exclusive store with no exclusive read before it, or    the store fails
after the agent's exclusive read of another line
another agent's ReadShared, ReadOnce or Evict              no effect
a back-invalidation of X between read and store            the monitor stays, an exclusive
                                                           CleanUnique fails because its requester
                                                           is absent, an exclusive WriteUnique
                                                           passes
a failed exclusive store                                   nothing changes, so another agent's
                                                           store can still pass
=========================================================  ======================================

Retry and PCrdGrant
~~~~~~~~~~~~~~~~~~~

Requests are in two classes. Class 0 (general) is ReadShared, ReadUnique, CleanUnique, ReadOnce
and WriteUnique. Class 1 (copy-back) is WriteBack and Evict. When a request sent with ALLOWRETRY
set cannot have a tracker of its class, the home answers RetryAck with PCRDTYPE set to the
class and counts one retry owed to that agent for that class. The request is dropped and must be
sent again.

A retry is out from its RetryAck until its resend is accepted, so it is either owed or granted. A
slice has at most 4 retries of each class out at a time (one in builds with fewer than 32 trackers).
A first send that cannot have a tracker while its class is already at this limit is held in the
request buffer, neither accepted nor retried. A later request of the same agent and class that
reaches the head of the agent's order behind a held request is held as well, so an agent's requests
of one class still leave oldest first. Requests of the other class, resends and requests that end
with Comp FAULT are not held back, so they can be accepted past a held request, just as past a
retried request.

A held request competes in stage I like any head. It is accepted in a cycle in which its class
admits it and it wins the issue pick, or, while its class is below its limit of retries out, it can
get RetryAck from the retry pick. Acceptance wins a tie, because an admitted request is never a
candidate for RetryAck. In the issue pick a held request has the bounds of any candidate (see
`Pipeline and latency`_). The retry pick goes round-robin over the agents within each class, and the
two classes take turns when both have a request to refuse, so while a request can have RetryAck, at
most 11 RetryAcks of its class go to other agents before its own. Because the promised trackers
never exceed that limit in each class and one for the urgent request, a held request always finds
room once the transactions in flight have ended. When the buffer fills with held and waiting
requests, the slice returns no ``s_req`` credit, so the fabric's request credits run out.

Whenever retries of a class are owed and the class's grant condition holds (see `Trackers and
classes`_), the home sends PCrdGrant of that class to the next owed agent in round-robin order and
reserves the tracker, so at most 11 grants of a class go to other agents while one is owed to an
agent. Copy-back grants wait while the general grant is due, and requests that end with Comp
FAULT wait while either grant is due, so a retry of either class is granted within the bound given
there, whatever other agents send. RetryAck and PCrdGrant are sent beside the issue of passes and
never delay one.
The agent resends one of its retried requests of that class with ALLOWRETRY clear and PCRDTYPE
set to the class, and the resend is always accepted. A grant is used only for a retried request
of its class. The home never grants more than it owes, so the agent always has a retried request
of the class to resend, and it must resend every retried request.

Error completions
~~~~~~~~~~~~~~~~~

Any request can end with an error completion, which supersedes any data beats already received.
The home sends these:

* Comp with status FAULT and state I, at once, for a request to another slice, a reserved
  opcode, an opcode the agent may not send (a cluster sending ReadOnce or WriteUnique, an I/O
  agent sending any other request) and a SRCID above 11. Nothing else happens, and a reply to a
  SRCID above 11 is discarded by the fabric.
* CompData with status FAULT on both beats for a read whose AXI read returns SLVERR or DECERR
  on either beat, or only on the beat whose R beat failed when memory sent at least seven R beats
  of other reads between the read's two beats (see `Misses`_). The data is undefined. The requester keeps the line in I and, for ReadShared,
  ReadUnique and CleanUnique, still sends CompAck. The entry written by the pass stays, so the
  requester remains listed as a holder, and a later snoop to it is answered with state I.
* CompData with status FAULT on one beat, or both, when the data read from the read-data FIFO for
  that beat is uncorrectable. The requester handles it as above (see `Read data and CompData
  FAULT`_).
* Comp with status FAULT after a malformed flit was consumed (see below). For WriteUnique it
  replaces the normal Comp. A WriteBack, which already has its CompDBIDResp, gets it as one
  more response after its data.

A write with BRESP SLVERR or DECERR is not reported to any agent. ORDER is ignored on requests
other than WriteUnique, and EXCL on ReadUnique, WriteBack and Evict. A resend with ALLOWRETRY
clear whose agent holds no grant of the class in PCRDTYPE, or whose PCRDTYPE is not the class of
its opcode, is handled as a first send and may get RetryAck. These cases break the agent rules,
so they never stop the slice but have no defined outcome beyond that.

Malformed flits
~~~~~~~~~~~~~~~

An inbound flit on ``s_rsp`` or ``s_dat`` matches when its TXNID names a tracker or a read-queue
entry that is waiting for a response or data beat from the agent in AGENT: an answer to a snoop sent to that agent, a
CompAck from the requester, or a data beat announced by DBIDResp, CompDBIDResp or an
invalidating snoop. A matching flit is malformed in any of these cases:

* Its opcode is not one the tracker can take from that agent (for example CompData on ``s_dat``,
  SnpRespData for a forwarding snoop). Write data must carry its request's own opcode:
  CopyBackWrData or CopyBackWrDataCancel for a WriteBack and NonCopyBackWrData for a
  WriteUnique, so CopyBackWrData for a WriteUnique and NonCopyBackWrData for a WriteBack are
  malformed.
* Its STATE is not one that the snoop rules above allow for that snoop.
* Its ERR is not OK.
* Its BEAT repeats a beat already received for that transfer.
* It is the second beat of a transfer and its opcode differs from the first beat's.
* Its BE is not all ones on CopyBackWrData or SnpRespData.

An agent answers a snoop once, so its answer is complete with its SnpResp or SnpRespFwded, or
with the first beat of its SnpRespData, and a later response on ``s_rsp`` from it for the same
snoop matches nothing. A data beat from the requester while its write data is due is taken as
write data, and one from a snooped agent that has not answered, or whose SnpRespData has started,
as that agent's answer. STATE is checked only on snoop answers. A SnpResp with state S is allowed
only on a broadcast, because a single holder in S must forward.

A malformed matching flit is consumed as the response or beat it matched and marked as an error. A
response on ``s_rsp`` whose opcode the tracker cannot take is taken as the CompAck when the tracker
waits for a CompAck and AGENT is the requester, and otherwise as one of the snoop answers the
tracker waits for. A malformed beat counts as received: a transfer is complete once two beats have
arrived for it, whatever their form, and the tracker may be released after that as for a well-formed
transfer. Its bytes are never stored, and the transaction ends with Comp, status FAULT, once every
other expected response is in. The requester's bytes are written only together with dirty data from
a well-formed snoop answer, which is still written to memory, so no data is lost (see `Failed
WriteUnique after dirty data`_). A read requester discards any CompData of a transaction that ends
with Comp FAULT, including forwarded data that arrives after it. A malformed CompAck is taken as the
CompAck and no further completion is sent, because the requester already has its final response.

SnpRespFwded is the one answer that does not lead to Comp FAULT. The home takes it as the agent's
word that it has sent CompData to the requester, and that CompData is the requester's final
response. A SnpRespFwded with a STATE the table does not allow, or with ERR not OK, is therefore
reported and otherwise handled like a well-formed one. An agent that sends SnpRespFwded without
forwarding leaves its requester waiting, which the home cannot detect.

The snoop-filter entry is the one that the request's decision wrote, before any answer arrived,
and a malformed answer changes no entry. After a malformed answer to SnpInvalid for a WriteUnique,
for example, the line is listed for no agent.

When a WriteUnique hits a dirty line and its transaction ends with Comp FAULT, the dirty line is
written with the bytes of the requester's well-formed beats over it, and a malformed beat keeps
all its bytes out, whatever made it malformed (see `Failed WriteUnique after dirty data`_). A
WriteUnique that ends with Comp FAULT therefore leaves every byte that its BE enabled either
unchanged or written with the requester's value, as after a write that memory answers with
SLVERR, and every byte it did not enable unchanged. The only dirty bytes lost are bytes that the
requester asked to overwrite, and no other agent's write is lost.

A flit that matches nothing is dropped. This covers a TXNID that names neither a tracker nor a
read-queue entry (112 or more at full size), a released or idle tracker or entry, an agent that
owes nothing, a second answer, any data beat to a read-queue entry, and a response to a
read-queue entry before its second CompData beat has left. Every
malformed or unmatched flit is reported by the core as one protocol error, with its channel,
AGENT, opcode and the first reason that applies in this order: unmatched, ERR, BE, repeated
BEAT, opcode, STATE. The two beats of a transfer are judged one by one, so a transfer with one bad beat
gives one report and an unmatched transfer gives two. The reports reach PROTO_LOG and
PROTO_ERR_COUNT (see `Registers`_).

Uncorrectable tags and set quarantine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A pass that finds an uncorrectable entry, or a set-index mismatch in any macro word of the row,
writes the bad ways as invalid in its new row and puts the set into the slice's quarantine table,
which holds 4 sets. Scrub passes do this too. Reset-sweep passes do not, because the rows they read
are not yet initialized, and neither does a pass of a set that is already in the table. A set
leaves the table when its rebuild ends (see `Set rebuild`_) or at reset.

A request whose line misses the valid ways of a quarantined set, including the request whose pass
found the error, acts as if every cluster other than the requester held the line, and it never
reads memory on the strength of the miss:

* ReadShared, ReadUnique (and CleanUnique from an absent requester) and ReadOnce broadcast their
  forwarding snoop (SnpSharedFwd, SnpUniqueFwd, SnpOnceFwd) to every cluster but the requester.
  An exclusive ReadOnce broadcasts SnpSharedFwd instead. The requester gets CompData from the
  holder in E, O or M if there is one, else from memory after every answer is in, with state S,
  E or I as for a forward.
* WriteUnique sends SnpInvalid to every cluster.
* WriteBack counts its requester as present and writes its data unless it comes cancelled.
* The request records no entry for the line and allocates no way.

A line that hits a valid way of a quarantined set is served from its entry as usual. The
quarantine holds from the next pass on. For example, while the rebuild of another set holds the
rebuild tracker, a ReadUnique of line X whose pass issues two cycles after a pass that found X's
way uncorrectable takes the row from the pending writes (X's way now invalid), misses, and
broadcasts SnpUniqueFwd. With the rebuild tracker free, the rebuild of the set starts at once
(see `Set rebuild`_) and that ReadUnique is parked, so the only general request of the set
served as quarantined is then the one whose pass found the error. The first snoop of a
quarantined request still leaves at cycle 8. A set that must enter a full table is a fatal
fault, and the slice enters the safe state.

Set rebuild
~~~~~~~~~~~

A quarantined set is rebuilt by emptying it. The rebuild tracker (the highest-numbered tracker,
63 at full size) asks every cluster to give up every line it holds in the set, and once they all
have, the set is written with every way invalid and good check bits and leaves the table. The
slice rebuilds one set at a time. The rebuild runs whether or not scrubbing is enabled.

The rebuild goes through these steps:

1. Start. When the rebuild tracker is free and the table holds a set whose rebuild has not
   started, the rebuild of the lowest-numbered such entry starts in the next cycle, and the
   entry's REBUILD bit is set (QUAR_ENTRY, see `Quarantine table`_).
2. Parking. From the start, every pass of a general request (ReadShared, ReadUnique, CleanUnique,
   ReadOnce, WriteUnique) to a line of the set that reaches its decision is parked behind the
   rebuild tracker. A parked request keeps its tracker, gets no response, sends no snoop or read,
   leaves the row and the monitors unchanged and does not hold its line against other requests.
   WriteBack and Evict are never parked and are served as in any quarantined set.
3. Quiet set. The rebuild waits until no transaction other than a WriteBack, an Evict or a parked
   request holds a line of the set, and no read-queue or write-back queue entry holds one.
   Transactions decided before the start, requests waiting behind them, behind a queued write or
   behind a queued read, queued reads and writes, and back-invalidations of victims in the set
   all end first.
4. Snoop. The rebuild tracker sends one SnpCleanInvSet flit with TGTVEC 0xFF, TXNID the rebuild
   tracker, FWDID and FWDTXNID 0, and ADDR with PA[39:18] zero, PA[17:8] the set and PA[7:6] the
   slice. It is a deferred snoop: it takes an ``m_snp`` cycle and credit that no first snoop
   holds, like a second-phase snoop.
5. Answers. Each cluster writes back and evicts its lines of the set and answers SnpResp with
   state I (see `Cluster caches`_). The eight answers arrive in any order.
6. End. Once all eight answers are in, a scrub pass of the set writes the row with all 16 ways
   invalid, good check bits and PLRU bits zero, and removes the set from the table. The rebuild
   tracker is released in the same cycle, with a release event on the probe, and every parked
   request is put back in the replay queue.

The pass that ends the rebuild is a scrub pass. The scrubber asks for it as soon as the eighth
answer is in, instead of its next walk step, and stage I issues it like any other scrub pass. The
scrub walk then goes on from the set it had reached. Its corrected and uncorrectable events are reported like those
of any pass, but it writes the all-invalid row whatever it read and never quarantines.

A parked request replays after the end and is decided then, as if it had first arrived at that
point. On the emptied set a read misses and reads memory, allocating as usual. Parked requests
replay in the order the replay queue takes them, so their order among themselves is free, and
those of one line are serialized by its hazard as usual.

The reference model places the end of the rebuild by the release event of the rebuild tracker,
whose release goes ahead of every other release. If that event is seen in cycle ``r``, the set
was emptied by the pass decided in cycle ``r-2``. A pass whose acceptance event is seen in cycle
``r-6`` or earlier decided before the end, and one whose acceptance event is seen in cycle
``r-4`` or later decided after it. No acceptance event is seen in cycle ``r-5``, because the
emptying scrub pass took that issue slot. Between the start and
the end the only passes of the set that decide are WriteBacks, Evicts and passes that were
already active at the start, so every line of the set is listed for no agent at the end, and every
cluster holds none of them.

The slice never changes the outcome of a copy-back because of a rebuild, so these cases follow:

* A WriteBack of a line of the set that arrives while the rebuild waits for a quiet set is served
  at once (CompDBIDResp) and its data is written, even if the line's way was dropped.
* A WriteBack already in flight when SnpCleanInvSet arrives completes first, and the cluster
  answers afterwards. The line stays held by the WriteBack's tracker until its write has entered
  the write-back queue, and by the queue entry until its B response, so a parked read of that line
  replays behind it and reads the written data.
* A cluster whose CleanUnique for a line of the set is parked still holds the line in S or O and
  sends Evict or WriteBack for it. This is the one case in which an agent has two requests
  outstanding for one line. The CleanUnique later replays with its requester absent and is served
  as ReadUnique. A CleanUnique still waiting at the fabric when the copy-back is sent can reach
  the slice after it. It then waits behind the copy-back's tracker like any request of the line,
  and is parked, or after the end served as ReadUnique.
* A second uncorrectable entry in the set during the rebuild invalidates its way and adds nothing
  to the table, because the set is already there. A WriteBack whose way was dropped is served as
  a miss in a quarantined set.
* Two quarantined sets are rebuilt one after the other. The second keeps broadcasting its misses
  until its own rebuild starts, and its requests are parked only from then.
* A reset in mid-rebuild ends it like any transaction. The table is cleared and the sweep writes
  every set as invalid.

A malformed answer to SnpCleanInvSet (another opcode on ``s_rsp``, a STATE other than I, or ERR
not OK) is consumed as that cluster's answer and logged, and the rebuild goes on. SnpCleanInvSet
announces no data beat, so SnpRespData with the rebuild tracker's TXNID matches nothing and is
dropped. No agent gets an error completion from a rebuild.

Nothing in the rebuild has a fixed latency, but verification checks these limits:

* In QUAR_ENTRY, REBUILD of an entry rises one cycle after its VALID when no other rebuild runs,
  and otherwise one cycle after VALID of the previous rebuild's entry falls.
* SnpCleanInvSet leaves only after every transaction of step 3 has been released.
* No parked request gets a response or replays before the release of the rebuild tracker.
* The release comes at least 5 cycles after the eighth answer reaches the slice, and in a test
  that sends no other requests at most 16 cycles after it.
* After the release, the set holds no valid entry, no cluster holds a line of it, and QUAR_ENTRY
  of its entry shows VALID clear.

Parked requests hold general trackers, not request-buffer entries, and copy-backs are never
parked, so a cluster's copy-backs queued behind its own parked request still issue and find a
tracker of the copy-back reserve. Up to every general tracker can be parked behind one rebuild,
and further general requests then wait for a tracker like any other. Held general requests can
fill at most 14 buffer entries, so the clusters' copy-backs and the resends of their retried
copy-backs still reach the slice (see `Credits and buffers`_).

Line data
---------

Line data passes through a slice without entering either core. The bytes of every ``s_dat`` beat
and every R beat are stored once in the shell, and the bytes of every W beat and every CompData
beat from the home are read from there. The cores see only the headers of the inbound flits and
decide where each beat is stored and when it leaves, and these decisions are compared like any
other core output. Every 64-bit word of line data carries a SECDED code from the port where it
arrives to the port where it leaves, and the code also covers the place the word belongs to.

Storage
~~~~~~~

Write data and snoop data are held in the line-data buffer. It has one line of two beats for every
tracker, one for every write-back queue entry and one spare line, 113 lines at full size and 65
with 16 trackers. The spare line is line ``NUM_TRK + WBQ_DEPTH`` (112 at full size). No tracker or
queue entry ever owns it, so only the data array test (see `Fault injection`_) writes or reads it.
R beats are held in the read-data FIFO, which has 8 slots of one beat. Every R beat handshaken at
the port takes the slot at the push pointer, slot 0 first after reset, and the pointer moves on by
one. The pointer carries a 2-bit lap count that advances in Gray order (00, 01, 11, 10) each time
the pointer wraps to slot 0. Every R beat leaves in exactly one CompData beat on ``m_dat``, with
status OK or FAULT, and its slot is free again once that beat has left the core.

Reset does not clear the macros or the FIFO directly. Instead, in the 128 cycles after reset,
which are part of the reset sweep (see `Reset`_) so that no command can arrive before they end,
the buffer writes every row of both banks with a poison beat, and every FIFO slot is written with
a poison beat as well. A poison word has data zero and check bits
that make it uncorrectable against every expected generation (see `Code`_), so a row or slot not
written since reset can never pass as data. Whatever the storage held before a reset, or after
power-up, raises no event unless it is read.

The buffer and the FIFO take no part in flow control. The slice takes an ``s_dat`` flit in every
cycle in which one arrives and returns its credit as before, and no beat waits for buffer space or
for a port of the buffer. A beat that has to be merged with bytes already stored is merged at a
fixed latency behind its arrival, whatever else the buffer is doing.

Data integrity
~~~~~~~~~~~~~~

With no fault, the data at the ports is what the reference model gives, exactly as before line
data moved out of the cores:

* every CompData beat from the home carries the R beat that memory returned for it;
* every W beat carries the line as `Merge`_ gives it, under the strobes of `Home decisions`_, and
  every WDATA byte whose WSTRB bit is clear is zero.

A fault in the stored bits of a word, in the row a word is read from, or in the line, beat,
generation, FIFO slot or lap that a word is read with, is found when the word is read on its way out. The outcome depends on where the word is
going:

=================  ==================  ==============================  ==============================
word read for      one bit in error    uncorrectable word              address mismatch
=================  ==================  ==============================  ==============================
W, to memory       corrected, DCE log  fatal (cause 4), the beat and   fatal (cause 5), the beat and
                   port 0              the rest of its burst leave     the rest of its burst leave
                                       with WSTRB zero                 with WSTRB zero
CompData on        corrected, DCE log  the beat leaves with ERR        fatal (cause 5), the beat
``m_dat``          port 1              FAULT, DUE log port 1, the      leaves with ERR FAULT
                                       slice carries on
a merge in the     corrected before    fatal (cause 4), the word is    fatal (cause 5), the word is
buffer             the merge, DCE log  never written                   never written
                   port 2
data array test    DCE log port 3      DUE log port 3                  DUE log port 3 with MISMATCH,
                                                                       not fatal
=================  ==================  ==============================  ==============================

A corrected word leaves with the value that was stored, and nothing else changes. Every
uncorrectable or mismatched word is logged, counted and sets IRQ_STATUS bit 6, whether or not it
is also fatal. The logs, counters and interrupt bits are described in `Error logs`_. The data array
test reads only the spare line, so a mismatch found there concerns no live data and is only
logged. A handful of places in the
single-copy data path can still change a payload without detection. The slice core
microarchitecture lists them (Single points). They lie outside the duplicated pipeline, and no
test is expected to catch a fault there.

Merge
~~~~~

Partial write data and dirty snoop data for one line merge in either arrival order, with the same
outcome as before: every byte that a well-formed beat of the requester enabled holds the
requester's value, and every other byte holds the snoop's value. The write strobes are those of
`Home decisions`_, all ones once dirty data has arrived.

For example, agent 9 sends WriteUnique for X with BE 0x0000_000F on beat 0 and BE zero on beat 1,
and cluster 3, which holds X in M, answers the SnpInvalid with SnpRespData. The SnpRespData beats
may arrive before, between or after agent 9's beats, on consecutive cycles or not. In every order
memory receives cluster 3's line with bytes 0 to 3 replaced by agent 9's bytes, with WSTRB all
ones on both beats. Bytes 4 to 7 share a code word with agent 9's bytes, so whichever beat comes
second is merged into that word inside the buffer, which no port shows.

At most one snoop data transfer is stored per transaction. A misbehaving cluster may answer with
SnpRespData where another already has. Its beats are consumed as usual, but a beat whose line beat
already holds snoop bytes contributes no byte, so the line holds the first snoop data to arrive.

Failed WriteUnique after dirty data
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A WriteUnique that ends with Comp FAULT because a flit of its transaction was malformed (see
`Malformed flits`_) still writes its line to memory if a snooped cluster returned dirty data in a
well-formed SnpRespData, whether that data arrived before or after the malformed flit. The line is
written with WSTRB all ones. Each byte holds the requester's value where a well-formed requester
beat enabled it, and the dirty value everywhere else. A malformed beat contributes no byte,
whatever made it malformed. Without dirty data nothing is written. Otherwise one faulty I/O agent
could destroy the only copy of a cluster's dirty line.

For example, cluster 2 holds X in M and an I/O agent sends WriteUnique for X with BE 0x0000_00FF
on beat 0 and 0xFFFF_FFFF on beat 1. If beat 0 is good and beat 1 has ERR set, memory receives
cluster 2's line with bytes 0 to 7 replaced by the agent's bytes. If beat 0 has ERR set and beat 1
is good, memory receives cluster 2's line with bytes 32 to 63 replaced. In both cases the agent
gets Comp FAULT, and the arrival order of the four beats does not change what memory receives.

Read data and CompData FAULT
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each CompData beat from the home is read from its FIFO slot and checked as it leaves. An
uncorrectable word turns the ERR of that beat into FAULT (3). The beat is otherwise sent as it
would have been, with the same opcode, IDs, STATE, BEAT and BE, and its DATA is undefined. A beat
that the read queue already sends with FAULT keeps it. The other beat of the read is not
affected, so a requester can see FAULT on either beat alone.

The requester treats such a read as failed, exactly as after an AXI read error (see `Misses`_).
The data is undefined and the line stays in I at the requester, and after ReadShared, ReadUnique
or CleanUnique the requester still sends CompAck after beat 1. The read-queue entry, the
snoop-filter entry and the line's hazard are handled as after any CompData, so the requester stays
listed as a holder and a later snoop to it is answered with state I. The word is logged in
DUE_LOG with port 1 and the line address of the read, DUE_COUNT counts it, IRQ_STATUS bit 6 is set
and the slice carries on. The word is logged and counted whatever status the beat already had.

A mismatched word on its way to ``m_dat`` is fatal (cause 5). The beat leaves with ERR FAULT like
an uncorrectable one, and cycle ``c`` of `Safe state`_ is the cycle after the beat's compare
cycle. If it was beat 0, the fault manager finishes the read with beat 1 carrying FAULT, as for
any CompData cut by the fence.

Writes to memory
~~~~~~~~~~~~~~~~

Each W beat is checked word by word while it is presented. Only words with at least one WSTRB bit
set are checked, because no byte of the other words reaches memory. WDATA carries the corrected
words.

An uncorrectable word (cause 4) or a mismatched word (cause 5) in a presented beat is fatal. Cycle
``c`` of `Safe state`_ is no later than the first cycle in which the beat is presented. From
cycle ``c`` the beat has WSTRB zero until its handshake, and every later beat of its burst leaves
with WSTRB zero, as for a beat whose port-buffer check failed (see `AXI in the safe state`_). No
byte of a word that failed its check ever reaches memory. The slice gives up here rather than
carry on, because the buffer held the only good copy of the line, and memory would otherwise keep
its old bytes and later hand them out as good data. Whether the line's other beat reaches memory
follows the torn-line rule of `AXI in the safe state`_.

A merge reads the stored words of the beat it completes. A single-bit error in one of them is
corrected before the merge, and the merged word is written back with a good code. An
uncorrectable or mismatched word is fatal (cause 4 or 5) and is never written back. Cycle ``c``
is no later than 3 cycles after the merge's compare cycle, which is no later than the compare
cycle of the first W beat that could read the merged beat, so that beat never leaves with a
nonzero strobe. The line's other beat can have left already, and the line is then torn as any
burst cut by the fence (see `AXI in the safe state`_).

Code
~~~~

Every 64-bit word of line data is stored with 8 check bits of a Hsiao (72,64) code. Check bit
``i`` has the column with only row ``i`` set. Data bits 0 to 55 take the 56 columns of weight 3,
in lexicographic order of their row triples (data bit 0 has rows 0, 1 and 2), and data bits 56 to
63 take 8 columns of weight 5, chosen so that every row has 26 ones among the data columns. The
encoder, the syndrome trees and the decoders' column matches are balanced XOR and OR trees, with
partial results that do not overlap regrouped instead of added, as in the reference thesis on
finite-field arithmetic architectures ("Design of finite-field arithmetic architectures in VHDL
with applications in elliptic-curve cryptography"), chapter on the 192-bit polynomial
multiplier.

The place a word belongs to enters its check bits as 12 folded bits F[11:0], which are never
stored. Each folded bit has its own column, odd in weight (5 or 7), different from every stored
column and from the other folded columns. The writer folds in the place it writes to, and the
reader folds in the place it expects.

================  ==========================  ==========================
folded bits       line-data buffer word       read-data FIFO word
================  ==========================  ==========================
F[6:0]            buffer line                 FIFO slot in F[2:0], F[6:3]
                                              zero
F[7]              beat                        zero
F[8]              generation bit 0 of the     lap count bit 0 of the
                  line                        push
F[10:9]           word within the beat        word within the beat
F[11]             generation bit 1 of the     lap count bit 1 of the
                  line                        push
================  ==========================  ==========================

The stored check bits are the data columns times the data, plus the folded columns times F as the
writer knew it. The syndrome is the stored check bits, plus the data columns times the data read,
plus the folded columns times F as the reader expects it. A reader classifies every word it
checks:

=================================================  ====================================
syndrome                                           outcome
=================================================  ====================================
zero                                               clean
equal to one stored column                         single-bit error, corrected
equal to exactly one folded column                 address mismatch
anything else                                      uncorrectable
=================================================  ====================================

One flipped stored bit is therefore always corrected, and two flipped stored bits in one word are
always uncorrectable, because the sum of two odd columns is even. A word read with a line, beat,
generation, word, slot or lap that differs from its writer's in exactly one folded bit is a
mismatch, and one that differs in two folded bits is uncorrectable. A difference in three or more
folded bits has no guaranteed outcome. The syndrome of flipped check bit ``i`` alone is ``1 << i``.
The code's test checks the table over GF(2) against the rules above. The columns that the rules
leave open are these (hex, bit ``i`` of a column is row ``i``):

.. table:: Weight-5 data columns and folded columns, from the generated table of the code

   =====  ======  =====  ======  =====  ======
   bit    column  bit    column  bit    column
   =====  ======  =====  ======  =====  ======
   d56    1f      F[0]   fe      F[6]   bf
   d57    3e      F[1]   fd      F[7]   2f
   d58    7c      F[2]   fb      F[8]   7f
   d59    f8      F[3]   f7      F[9]   d3
   d60    f1      F[4]   ef      F[10]  bc
   d61    e3      F[5]   df      F[11]  5b
   d62    c7
   d63    8f
   =====  ======  =====  ======  =====  ======

The generation of a line is a 2-bit Gray count (00, 01, 11, 10), reset to 00 and advanced each time
the tracker that owns the line is allocated. A FIFO word folds the lap count of the push pointer
that wrote it, and plays the same part as the generation, because a slot is filled once per lap. A
word that a lost write left from the previous use of its line or slot is one generation or lap
behind and differs in one folded bit, so it fails as a mismatch. A word two uses behind differs in
two bits and is uncorrectable, and one three uses behind is again a mismatch. A word exactly four
uses behind, or a multiple of four, has the same generation and passes. The slice core
microarchitecture lists this with the other single points.

The poison word written after reset has data zero, and its check bits are the fold of its own place
with generation or lap 00, with check bits 0 and 2 inverted (pattern 0x05). Its syndrome is 0x05
against generation 00 and 0x05 plus the columns of the differing generation bits against any other,
and the table is chosen so that none of these is zero, a stored column or a folded column. A read of
a poison word is therefore uncorrectable whatever generation the reader expects.

Each macro word of the buffer also stores the 7-bit row index it was written at (see `Test
hooks`_ for the layout). A read compares the stored index of all six macros of the bank with the
row it meant to read, and every word with a bit in a macro whose index differs is a mismatch. This
catches a read row address that is wrong in one macro only, where the word would take some bits
from another row and its check bits from the right one, which the fold alone cannot see.

Where requests meet
-------------------

Every pass of a line goes through one in-order pipeline, and each line has at most one live
transaction. A request that finds its line busy waits without any response and replays when the
line is free, so the transactions to one line are serialized. The reference model orders them by
their last acceptance events at the probe (see `Observation points`_), because a request's last
acceptance is always the pass that decides it.

=========================================  =========================================================
meeting                                    outcome
=========================================  =========================================================
two requests for one line                  Serialized. The later one gets no response until the
                                           earlier transaction is released, then replays and sees
                                           the snoop filter as the earlier one left it. Between
                                           waiting requests of different agents the order is free.
a link in the cycle the tail is released   The new request is released to replay at once and is
                                           never lost.
a request and a queued write               The request waits for the write's B response and then
                                           replays, so reads see the written data, whether the
                                           write still waits for an AWID or is in flight. Writes
                                           to one line reach AXI one at a time in serialization
                                           order. Writes to different lines may complete in any
                                           order (see `Write-back queue`_).
a request and a queued read                The request waits for the read-queue entry to end
                                           (its CompAck, or for ReadOnce its second CompData
                                           beat) and then replays, before or after that entry's
                                           CompData alike. It then sees the snoop filter as the
                                           read left it, so a ReadShared or ReadUnique after a
                                           queued ReadUnique snoops the first requester and gets
                                           the data it holds.
a link in the cycle of the move            A request that joins the chain behind a read's tracker
                                           in any cycle up to the move, in the cycle of the move
                                           or in the tracker's release cycle, waits on the
                                           read-queue entry once the tracker is released, and
                                           replays when the entry ends. If the entry has already
                                           ended, it replays at once. A waiting request can
                                           raise more acceptance events than before (each replay
                                           is one), and only its last one decides it.
a queued read and a set under rebuild      A general request to a line of the set is parked, as
                                           any general request of the set, whether or not its
                                           line has a queued read. The queued read ends
                                           normally, and the rebuild waits for it.
a CompAck and the last CompData beat       A CompAck to a read-queue entry is taken whenever it
                                           arrives. It ends the entry in the cycle after it
                                           reaches the core if the second CompData beat has
                                           left by then, and otherwise when that beat leaves.
two requests for one set                   Serialized in issue order, each seeing the row the
                                           earlier left, with PLRU updated in that order. Two passes
                                           to one set never issue in consecutive cycles, so the
                                           later is accepted one cycle later. The outcome does not
                                           change.
two passes to one tag-RAM bank             The later cannot issue seven cycles after the earlier. It
                                           is held before acceptance. Only acceptance time changes,
                                           within the bounds of `Pipeline and latency`_.
allocation and victim way                  An invalid way is taken first. Otherwise the victim is
                                           chosen among ways that no live transaction, no
                                           read-queue entry and no write-back queue entry uses.
                                           Which
                                           valid line becomes the victim is free, and the testbench
                                           learns it from the SnpCleanInvalid. If every way is in
                                           use, or no eviction tracker is free, the request replays
                                           with no response.
a request for a victim line                It waits behind the eviction and sees the line absent.
back-invalidation and copy-back            If the eviction comes first, the cluster answers from its
                                           write-back buffer with SnpRespData, the home writes that
                                           data, and the WriteBack replays, finds its requester
                                           absent, gets CompDBIDResp and sends cancelled data that
                                           is not written. An Evict answers SnpResp and later gets
                                           Comp. If the copy-back comes first, its way is in use and
                                           cannot be the victim.
a snoop and the holder's WriteBack         The cluster answers from its write-back buffer. If the
                                           line was invalidated the data comes cancelled and nothing
                                           is written.
a snoop and the holder's CleanUnique       The cluster answers the snoop. If its copy was
                                           invalidated, its CleanUnique is served as ReadUnique.
a forwarding snoop and the holder's Evict  The cluster answers SnpResp, state I, and the home reads
                                           memory and sends CompData.
crossing ordered writes of two agents      No deadlock, because a second ordered write is sent only
                                           after the first has its DBIDResp.
ordered and unordered writes of one agent  Only the ordered writes are ordered. Everything else is
                                           free.
two requests of one agent                  Requests of one agent issue in arrival order. A retried
                                           request loses its place, and its resend is ordered by its
                                           own arrival. A held request lets the agent's requests of
                                           the other class pass, but not those of its own class.
a first send and owed retries              The first send is admitted only while it leaves
                                           trackers for up to four owed retries of its class (for
                                           a general request, of the owed copy-backs too), so the
                                           next grant never waits. Otherwise it gets RetryAck, or
                                           is held while its class is at its limit of retries
                                           out (see `Retry and PCrdGrant`_).
a grant and a new request                  A resend with a grant always gets its reserved tracker.
                                           Grants of one class go round-robin over owed agents. The
                                           order between the two classes is free.
two responses in one cycle                 Both lanes are taken in the same cycle, for the same
                                           tracker or different ones. No order between the lanes
                                           exists.
write data and snoop data for one line     They merge in either arrival order, the requester's bytes
                                           win, and the line is written once (see `Merge`_).
a first snoop and deferred snoops          A pass's first snoop always takes ``m_snp`` with the
                                           credit reserved before acceptance. Second-phase snoops
                                           and back-invalidations use cycles and credits that no
                                           pass holds, in any order. Once one has waited 32 cycles,
                                           stage I reserves no ``m_snp`` credit until it has gone.
a request that may read and a full pool    The request is held before acceptance until a read ID,
                                           an AR port-buffer entry and a read-queue entry can be
                                           reserved for it, and, while the urgent request needs
                                           the last of one of them, until a second one is spare.
                                           Reads after a failed forward use IDs and entries that no
                                           pass holds. Once one has waited 32 cycles, stage I
                                           reserves none until it has gone.
a RetryAck, a PCrdGrant and an issue       All three happen in one cycle if they are due. None of
                                           them delays another.
a waiting request and other agents'        Whatever the other agents send, the request becomes
streams                                    urgent and is accepted within the bounds of
                                           `Pipeline and latency`_. A retried request of either
                                           class is granted within the bound of `Trackers and
                                           classes`_, and its resend then has the same bounds.
an owed general grant and a copy-back      Once a general retry has been owed through 16 grant
stream                                     slots, copy-backs are admitted only at the general
                                           bound and copy-back grants wait until the general
                                           grant has gone. A refused copy-back gets RetryAck or
                                           is held. Only a set rebuild waits for copy-backs,
                                           and during a rebuild the hold does not apply.
an owed copy-back grant and a Comp FAULT   Once a copy-back retry has been owed through 16 grant
stream                                     slots, requests that end with Comp FAULT issue only
                                           while they leave ``available`` above 5 after the
                                           cycle's PCrdGrant, and the copy-back grant goes ahead
                                           of a general one, until it has gone. A waiting Comp
                                           FAULT request gets its Comp later. The hold refuses
                                           no copy-back, so it also applies during a set
                                           rebuild.
a scrub pass and a request to one set      Serialized like any two passes. A scrub pass changes no
                                           directory state and only rewrites the row, except the
                                           pass that ends a rebuild.
a general request and a set under rebuild  Parked without a response from the start of the rebuild
                                           to its end, then replayed and decided on the emptied set
                                           (see `Set rebuild`_). A copy-back is served at once.
exclusives and writes on one line          Monitors change in serialization order, and an exclusive
                                           store passes only on the monitor as the requests before
                                           it left it (see `Exclusives`_).
=========================================  =========================================================

Agent rules
-----------

* An agent has at most one outstanding request per line, except that a cluster sends the Evict or
  WriteBack that SnpCleanInvSet asks for even while its own CleanUnique of that line is
  outstanding (see `Set rebuild`_).
* An agent sends no request for a line while its own Evict or WriteBack of that line awaits
  Comp or CompDBIDResp, retries included. The one exception is a CleanUnique that was outstanding
  when the cluster sent the copy-back for SnpCleanInvSet. Because copy-backs pass general requests
  at the fabric, that CleanUnique can reach the slice after the copy-back.
* The fabric sends first sends and resends under the credit reserve of `Credits and buffers`_.
* RetryAck and PCrdGrant carry the tracker class (0 general, 1 copy-back). A grant is used only
  for a retried request of that class.
* An agent sends its next ordered WriteUnique only after the previous one's DBIDResp, and the
  CompAck of each ordered write only after that write's Comp and the CompAcks of its earlier
  ordered writes.
* A cluster whose WriteBack is in flight answers a snoop to that line from its write-back
  buffer. If the snoop invalidated the line, the write data is sent as CopyBackWrDataCancel.
* A cluster sends ReadShared or ReadUnique only for a line it holds in I, CleanUnique only for a
  line it holds in S or O, Evict only from S or E, and WriteBack only from O or M.
* An agent does not reuse a TxnID until the transaction that used it has ended at the agent
  (final response received and any CompAck sent). After Comp with status FAULT it waits a
  further 64 cycles, because forwarded data sent before the error can still arrive.
* After CompDBIDResp or DBIDResp an agent sends both data beats, whatever happened to its line.

The testbench checks every rule at the port with an assertion.

Protocol models
---------------

Two Murphi models check the protocol before and beside the RTL (``make model``, run with
rumur, not in CI). They fixed several rules of this specification, and their findings are the
design's.

The message model has clusters and one I/O agent on two lines in a one-way snoop-filter set,
two request trackers (three in RUN 3), one of which is kept for copy-backs, one eviction
tracker, a three-entry request buffer whose credits the fabric holds, and a bound of one retry
out per class. Agents send bursts of requests and wait for the slice to go quiet, so a lost
transaction shows up as a deadlock. Every run checks one writer or many readers, that every
cached line has an entry (outside a rebuild), the data value (a small counter per line), that
no transaction is lost or duplicated, and deadlock freedom. ``make model`` runs the model file
five times, with the constant ``RUN`` set by the make target, and the pipeline model once. Each
run must finish within five minutes.

=========  =======================================================  =========  ========
run        what it contains                                         states     time (s)
=========  =======================================================  =========  ========
RUN 0      three clusters, bursts of two requests, ordered          1,022,444  76
           WriteUnique, exclusive pairs of the I/O agent
RUN 1      the set rebuild, with two clusters, no ReadUnique and    1,135,807  137
           I/O ReadOnce only
RUN 2      exclusive pairs of cluster 0, without ordered writes       729,444  55
           and without the I/O agent's pairs
RUN 3      the urgent request, with two clusters, three request       546,722  63
           trackers and bursts of three, without ordered writes
           and exclusives
RUN 4      the grant hold, with two clusters, two request             492,820  57
           trackers and bursts of three, without the rebuild,
           ordered writes and exclusives
pipeline   stages I to D with both queues of the AXI manager          512,000  47
           (see below)
=========  =======================================================  =========  ========

The times are rumur's own, with three threads on a shared machine under load (a load average
of 6 to 8 on 8 cores). They show only the margin to the limit, and the whole of ``make model``
with compilation took 777 s. Three more targets must find an error: ``model-rebuild-hang`` (the
rebuild with the credit reserve switched off, a deadlock in 356,795 states),
``model-rebuild-hold-hang`` (the rebuild with the grant hold left on, a deadlock in 280,823
states) and ``model-rdq-early-end`` (read-queue entries that end at their CompData instead of
their CompAck, caught as a CompAck for an entry that has ended, in 406 states).

Memory reads go through a read queue of two entries with one read ID, and memory writes through
a write-back queue of one entry, so a second read waits for the first's R burst and a second
write waits for the first's B. A request that may read memory (ReadShared, ReadUnique,
CleanUnique, ReadOnce) is issued, first send or resend or replay, only while a read ID and an
entry are free, because stage I reserves both. When the AR leaves, the entry takes the line, its
way, the requester, the granted state and whether a CompAck is due, and the tracker is released
in the same step. The R burst gives the ID back and sends CompData naming the entry, and the
entry ends at the CompAck, or with the CompData for a ReadOnce. Every tracker and every
write-back queue entry owns one buffer line. When a write enters the queue the two swap lines,
and the model asserts that every line but the spare has exactly one owner and that no line is
written by a new use before the last W read of its previous use. With one read ID, any request
that may read waits while a read is in flight, which is why these runs have fewer states than
the runs before the queues.

Retries follow `Retry and PCrdGrant`_ and `Trackers and classes`_ with the thresholds scaled
down. A general first send is admitted while more than 1 + min(1, owed general + owed
copy-back) trackers are neither busy nor promised, a copy-back first send while more than
min(1, owed copy-back) are, and a grant of either class while more than 1 or 0 are. A refused
first send gets RetryAck while its class has no retry out, and is held in the buffer otherwise.
The fabric keeps the reserve of `Credits and buffers`_ with the same figures, which at this
size take the whole buffer. A general first send goes only with 3 credits in hand, a copy-back
first send with 2 and a resend with 1.

The grant hold is scaled the same way. The model counts neither cycles nor grant slots, so the
general grant may fall due at any step while a general retry is owed, which covers every count,
and the next general grant clears it. While it is due, a copy-back first send is admitted only
at the general bound of 1 + min(1, owed general + owed copy-back), and no copy-back grant is sent.
The urgent choice then uses the general bound for the copy-back margin as well. The due flag is
a register, so it never rises inside the cycle that chooses an urgent request. A rebuild clears
it when it starts, and nothing falls due until the rebuild ends. Every run asserts that a grant
is due only while a general retry is owed and never during a rebuild.

RUN 4 is the run made for the hold. With two trackers and bursts of three, one request can hold
a tracker while a general request gets RetryAck, and a copy-back sent next is refused by the hold
although its own bound would admit it. RUN 4 fails unless it reaches a due grant, a copy-back
first send that only the hold refuses and a copy-back grant that has room but is held back. The
hold also refuses copy-backs in RUN 1, where a general request retried during a rebuild is still
owed its grant after the end, and the grant then falls due. RUN 0, RUN 2 and RUN 3 reach a due
grant but never a refusal, because a burst there is too short to hold the trackers, have a
general request retried and still send a copy-back.

In RUN 0 every ReadOnce of the I/O agent on line 0 is exclusive, and its next unordered
WriteUnique is the exclusive store. In RUN 2 every ReadShared of cluster 0 on line 0 is
exclusive, and its next CleanUnique is the store. A store must find that no other agent stored
to the line after its exclusive read returned data. A run with the pairs of both agents was
stopped after ten minutes on one thread with 1.8 million states explored, so RUN 2 checks the
cluster's pairs against plain requests of the other agents and leaves out ordered writes as
well.

In RUN 1 an uncorrectable tag can clear the set's way and start its rebuild once per burst,
before the burst's first request or after it. The agents can then send two more requests than
the burst allows, or one more if a request went before the error. General requests of the set
park, SnpCleanInvSet goes out once the set is quiet, and each cluster sends its Evicts and
WriteBacks under the usual credit and retry rules and answers once they have completed. This
includes the copy-back of a line whose CleanUnique is parked or still in the buffer. When the
rebuild ends the model asserts that no cluster holds a line of the set, and the parked requests
replay. ReadUnique is left out of this run to keep it within the limit, and its path is still
taken by a CleanUnique served as ReadUnique, which every parked CleanUnique becomes. The run
with the I/O agent's WriteUnique added (``IO_WRITES`` true) found no error in 2,257,074 states
but took 311 s, so it was run once and is not part of ``make model``.

Every run also holds the urgent request, which bounds how long a request waits before
acceptance, with a due count of 2. A step of the model is not a cycle, so a request in the
buffer counts the passes of other requests and replays that issue while it is in hand and its
read reservation can be made. A resend, a first send that its class admits and the urgent
request are in hand. While no request is urgent and a due request is in hand, no pass issues
until one due request in hand has been made urgent. The model may choose any of them, which
covers every position of the rotating pointer. An urgent first send is promised a tracker from
the step after its choice, and admission and grants subtract the promise from ``available``.
Between the choice and that step at most one other pass issues, and no RetryAck or PCrdGrant.
That pass may be a first send only while the urgent request's class has a margin, that is
``available`` above the class bound + 1. Evictions have a tracker of their own in this model, so
only the one pass can take the promised tracker. From then on the urgent request goes ahead of
every other pass whenever its read reservation can be made, and another pass that may read
issues only while two read reservations are spare, which with one read ID never happens.

Every run asserts that the trackers promised to grants and to the urgent request are free, that
at most one request is urgent and that the urgent request is never refused, and rumur checks
that a state without an urgent request can be reached from every state. RUN 3 fails unless it
reaches an urgent general first send, an urgent copy-back first send, an urgent resend, each of
the three outcomes of the choice (every first send held, copy-back first sends held, nothing
held) and an urgent request waiting for its read reservation. RUN 1 reaches urgent requests as
well. RUN 0 and RUN 2 never make a request due, because a general first send is in hand there
only while both trackers are free, and a burst of two is too short for a copy-back to lose two
turns.

At this size the model needs none of the holds. RUN 3 was run once each without the hold of the
choice, with a margin of 0, without the urgent request's place in the pick, without the hold on
read reservations, and with the promise left out of admission or of grants. None found an error
other than the covers of the hold it removed. With one read ID the hold on read reservations
never acts, because the urgent request goes first whenever a reservation is spare. Leaving the
promise out of admission or of grants does not change the state count of RUN 3, because the
trackers are never short while a promise counts. In RUN 1, leaving it out of admission changes
the state count but breaks no invariant, because the general bound still keeps the copy-back
tracker. The holds serve the bound in cycles, which the model does not count. RUN 3 with bursts
of four was stopped by the time-out after 300 s and about 2 million states, without an error.

The message model leaves out exclusives on line 1 and from the other clusters, ordered
exclusive writes, partial writes, requests served as quarantined before their rebuild starts, a
second quarantined set, the rebuild together with ordered writes or exclusives (and, in ``make
model``, with WriteUnique), error completions and the safe state, link credits other than those
of ``s_req``, the order of one agent's requests in the buffer, more than one outstanding
write per line, write IDs and the order of writes in the queue, single R beats and the
read-data FIFO, CompAcks that arrive before their CompData, AXI error responses, and the cycles
between a move and the release of its tracker. Of the urgent request it leaves out the rotating
pointer, the bank hold, every bound in cycles, ``m_snp`` credits in the hold on reservations,
scrub steps, requests that end in Comp FAULT and the RetryAck pointer of each class (any refused
request may get RetryAck).

Of the grant hold the model leaves out the count itself and the room in the ``m_rsp`` queue,
because any step may make the grant due, and the admission of requests that end in Comp FAULT.
The copy-back grant hold is left out as a whole, because it holds back only those requests,
which the model does not send.
No run reaches the urgent request while a grant is due, so the choice's margins under the hold
are not checked. RUN 4 with bursts of four was stopped after about 320 s and 2 million states
without a result. With one retry out per class, a general grant never leaves another general
retry owed, so the count never starts again with retries still owed. In RUN 1 the tag error
comes before the second request of a burst, when no retry is owed yet, so no grant is due when
a rebuild starts.

The pipeline model follows stages I to D cycle by cycle with three trackers, two sets in two
banks and the bank ring, the same-set rule, the deferred row writes, the pending-row bypass, the
line CAM with chain links and ends, and the two queues of the AXI manager. In every cycle a
running entry may send its AR (the first read when D decides RUN for its line in that cycle, a
late read otherwise), put its write into the write-back queue, or be released, and a queue entry
may end. Stage D checks the CAM, the write-back queue and the read queue in that order. The
model checks that no pass reads a stale row, that no waiter is lost, that a running entry never
shares its line with a queue entry other than its own, and that a queue entry's way holds its
line. It leaves out snoops, data, plans, classes, scrub and sweep passes, ECC, the shadow copy,
read IDs and R beats, and issue holds, so the read queue is never full. Removing the bank ring,
the same-set rule or two of the pending rows each gives a stale read. Removing the read-queue
check of stage D, the read queue's ways in the busy mask, the replay of a pass parked on a
read-queue entry that ends in that cycle, or the same check in the chain hand-over, each breaks
an invariant within about a thousand states.

The writer of the message model had to decide these points:

* A request enters the buffer when it is sent, and its credit comes back when it is accepted or
  gets RetryAck. The buffer is a bag, so a held request does not hold back the agent's younger
  requests of its class. We expect this to hide no hang, because admission and retry are
  decided per class and a resend is always accepted.
* The fabric keeps no queue. An agent sends a request once the credits allow it, so a copy-back
  or a resend never waits behind a general request, as `Credits and buffers`_ requires.
* The tag error and the start of the rebuild are one step, and the error clears the only way,
  so no request of the set is served as quarantined by broadcast.
* A cluster's answer to SnpCleanInvSet can overtake its CopyBackWrData, so the rebuild can end
  while a WriteBack still waits for its data. A parked read of that line then replays behind
  the WriteBack.
* With one general tracker and a bound of one, a single granted general retry promises the
  whole general pool, as 55 parked requests do at full size. At this size a hang without the
  reserve therefore needs no parked request (see the findings).
* A tracker whose read moves is released in the step of its move. Its chain successors wait for
  the read-queue entry. The cycles between the move and the release, and a pass that links in
  between, are checked in the pipeline model.
* The R burst is one step, which returns the read ID and sends both CompData beats.
* The W beats of a queued write are read in the step of its B, the latest they can be, which is
  the hardest case for the reuse of its buffer line.
* The Comp of a WriteUnique and the CompAck of a CleanUnique or ReadUnique do not wait for the
  write-back queue. The requester may therefore store to the line before the older dirty data
  reaches the queue, so the model's data check accepts a stale value on its way to memory while
  a newer dirty copy is held, and relies on its check of every CompData.
* An entry of either queue holds its way busy for victim choice. The eviction's write records
  no way.
* A miss takes the way when it is invalid, even while an entry has marked it busy, as the design
  does. A waiter keeps the way it recorded when a WriteUnique ahead of it invalidates the line,
  so with a stricter rule the chain head would replay for ever behind its own waiter.

Rules that the models settled:

* A PCrdGrant may reach the agent before the RetryAck it answers.
* A pass that finds its line in the read queue waits for that entry's end, and a chain
  successor of a tracker whose read has moved waits for the same entry when the tracker is
  released, unless the entry ends in that cycle.
* A chain head that replays keeps its place in the line CAM.
* A non-ordered WriteUnique gets DBIDResp on its first pass, an ordered one only on the pass
  that runs it.
* A failed forward makes the home read memory and send CompData with state S for ReadShared, E
  for ReadUnique and I for ReadOnce.
* ReadShared forwarded by an E owner leaves the entry Owned with a clean owner.
* A memory write waits for the B response of an earlier write to the same line.
* A parked request gives up its line, and a request waiting behind it replays at once.

Findings, each now a rule of the design and a test:

=====================================================  =============================================
case                                                   rule and test
=====================================================  =============================================
A line held in the CAM by a waiting entry (chained,    Waiting entries record the set and way of a
released for replay, or waiting for a write's B) was   line they hit, so the line is never a victim.
taken as a victim. Cluster 1 holds X dirty, its        The tracker checker ``a_evict_line_unheld``
SnpRespData write of X is held, cluster 0 writes X     guards it in every top-level test, and
back and then reads Y in the same set. The eviction    ``random_mix`` drives it.
of X lets the WriteBack replay with X absent, and the
dirty data never reaches memory.
A write's B response arriving in the cycle that D      The wake-up logic sees that cycle's decision,
parks a pass on that write lost the waiter.            like a chain link. Covered by the tracker's
                                                       unit test at every offset.
RUN 1 with a two-entry buffer and no credit reserve.   The reserve of `Credits and buffers`_. RUN 1
Cluster 1 holds line 0 in E when the rebuild starts.   finds no deadlock with it.
Cluster 0's ReadShared of line 0 parks on the          ``make model-rebuild-hang`` runs RUN 1 with
general tracker, its ReadShared of line 1 gets         the reserve off and a two-entry buffer and
RetryAck, and two ReadOnces of the I/O agent are held  passes only on this deadlock (347,829
and fill the buffer. Cluster 1's Evict for             states). ``rebuild_buffer_full`` is the test.
SnpCleanInvSet finds no credit, no grant or admission
can fire, and the rebuild never ends.
The same run with three entries and no reserve         The resend-only entry of the reserve. This
deadlocks after the rebuild has ended. The general     run took 724,386 states and is not part of
tracker is promised to cluster 0's granted             ``make model``.
ReadShared, three held general requests fill the
buffer, and the resend finds no credit.
RUN 1 with the grant hold left on during the rebuild.  The grant hold is off while a rebuild runs
Cluster 0 holds line 0 in E when the rebuild starts.   (`Retry and PCrdGrant`_).
Its ReadShared of line 1 parks on the general          ``make model-rebuild-hold-hang`` passes only
tracker, and cluster 1's ReadShared of line 0 gets     on this deadlock (280,823 states).
RetryAck, so the general grant falls due. Cluster 0's  ``rebuild_grant_hold`` is the test.
Evict of line 0 for SnpCleanInvSet is refused under
the hold. No copy-back grant may go while the grant
is due, the general grant needs the parked tracker,
and the rebuild never ends.
=====================================================  =============================================

The model does not show the one-level reserve failing. RUN 1 with a general first send at 2
credits and a copy-back first send at 1 also finds no deadlock (1,042,417 states). The case in
which held copy-backs fill the reserve needs three copy-backs in flight beside the parked and
held general requests, one holding the copy-back tracker, one granted and one held. A one-way
set leaves few lines in the clusters' caches, and the exhaustive run did not reach it. That case
rests on row 50 of the design review and on ``rebuild_buffer_full``.

Pipeline and latency
--------------------

Every request, replay, reset-sweep step and scrub step is one pass through an in-order pipeline
that issues at most one pass per cycle. Cycles count from the issue cycle of a pass.

=====  =====  ===============================================================================
cycle  stage  what is seen or decided
=====  =====  ===============================================================================
0      I      pass issued, tracker allocated (the request is accepted), tag-RAM read address
1      A      acceptance event on the probe, tag-RAM row read
2      E      SECDED correction of all 16 entries, set-index and PLRU parity checks
3      M      pending row writes merged, tag match
4      D      hazard checks, victim, new row, snoop and memory decisions
5      O      first snoop or first read leaves the main core
6, 7          output delay. The comparison is made in cycle 7, and the row write reaches the
              tag RAM at the end of cycle 7.
8             first snoop on ``m_snp``, or first read at the AR port-buffer output
=====  =====  ===============================================================================

No pass stalls after stage I, and a corrected tag error costs no cycle because every pass goes
through the correction logic. Responses that a pass sends at once (Comp for Evict, CompDBIDResp,
DBIDResp, Comp FAULT) leave the core in cycle 5 or later and reach ``m_rsp`` no earlier than
cycle 8.

Stage I chooses among the tracker that the replay queue offers and the candidates of each agent:
its oldest request that is not held behind a held request of its own class, and its oldest held
request of each class (see `Retry and PCrdGrant`_). Replays go first, and agents are served
round-robin. A candidate cannot issue when its tag-RAM bank is the bank of the pass issued seven
cycles earlier, or its set is the set of the pass issued in the previous cycle. The scrubber uses
only cycles in which no request or replay issues, except that a scrub step that has waited 32
cycles goes ahead of new requests (not of replays or of the urgent request below) in the first
cycle its bank and set checks allow. The last pass of a set rebuild is a scrub step, so a
saturated slice still ends a rebuild.

Round-robin alone can pass over a candidate without end, when the cycles in which its bank and set
allow it always fall where the pointer is at other agents. Stage I therefore ages its candidates
and makes one of them urgent at a time. A candidate is in hand in a cycle when it could be accepted
then apart from its bank and set: it is a resend with a grant of its class, its class admits it,
or it ends with Comp FAULT and its row of the table in `Trackers and classes`_ admits it, and its reservation (see
below) can be made. Each request-buffer entry counts the cycles in which it is a candidate and in
hand, keeps the count in other cycles until it leaves the buffer, and is due at 32. In a cycle in
which no request is urgent, the first due entry at or above a pointer that rotates over the 16
entries becomes urgent from the next cycle, and the pointer moves past it. A resend is chosen
whenever it is due. Any other request is chosen only while a tracker beyond the one it would take
is free after the cycle's PCrdGrant, and when fewer than two are, no other first send and no
request that ends with Comp FAULT issues in that cycle. While a request is urgent:

* one tracker is promised to it, as to a resend with a grant (see `Trackers and classes`_), so it
  stays admitted and never gets RetryAck;
* it goes ahead of the replay and of every other candidate in any cycle in which it can issue;
* from the first cycle in which its reservation can be made, judged by the credits, IDs and
  entries that are spare at the start of the cycle, no other pass to its tag-RAM bank issues
  until it has issued, except one scrub step that has waited 32 cycles;
* no other pass takes the last ``m_snp`` credit, or the last read ID, AR port-buffer entry or
  read-queue entry, that its reservation needs.

An urgent request is accepted within 12 cycles of the cycle that chose it, and a due request that
stays in hand with a tracker to spare is accepted within 192 cycles of becoming due (16 urgencies
at most). Both bounds leave out the cycles in which the urgent request's reservation cannot be
made, judged at the start of the cycle. When the agents return ``m_snp`` credits as snoops
arrive, ``ARREADY`` is high and fewer reads are outstanding than there are read IDs and read-queue
entries, no cycle is left out, so a candidate that stays in hand with a tracker to spare is
accepted within 224 cycles of becoming a candidate. A first send that its class does not admit
gets RetryAck or is held (see `Retry and PCrdGrant`_), and its resend then has the same bounds.
Only the acceptance cycle changes, and the latency after acceptance stays 8 cycles.

Before a request or replay issues, stage I reserves what its first snoop or first read could need,
so that nothing can delay them once the request is accepted:

==============================================  =============================================
request                                         reserved for the pass
==============================================  =============================================
ReadShared, ReadUnique, CleanUnique, ReadOnce   one ``m_snp`` credit, one read ID, one
                                                entry of the AR port buffer and one
                                                read-queue entry
WriteUnique                                     one ``m_snp`` credit
WriteBack, Evict                                nothing
==============================================  =============================================

A candidate whose reservation cannot be made waits before acceptance, and a candidate that needs
nothing can issue past it, unless it goes to the bank of the urgent request. A pass that sends no first snoop or read (a hit that forwards, a chained
or replayed pass, an error) gives its reservation back in stage D. The read part goes back one
cycle earlier, on the way from M to D, when the tag match in M already rules the read out: the
line is held by an agent other than the requester, or a CleanUnique's requester still holds it.
A read ID whose last R beat arrives in a cycle already counts as spare for stage I in that cycle,
because the pass takes its ID no earlier than stage D. Second-phase snoops,
back-invalidations and reads after a failed forward take only credits, read IDs and buffer entries
that no pass holds. Once one of them has waited 32 cycles, stage I makes no new reservation of that
resource until it has gone, so it cannot be starved.

A first send whose class has no tracker for it is answered with RetryAck, or held (see `Retry
and PCrdGrant`_), and is not accepted. RetryAck and PCrdGrant never take the issue slot. In every cycle, beside the pass that issues,
stage I may move one such request out of the buffer with RetryAck and send one PCrdGrant.

A request is accepted in the cycle its pass issues with a tracker. A request that waits behind
another transaction or a memory write, or that found every way busy, is accepted again when its
replay pass issues. Only the last acceptance of a transaction decides it, and every earlier pass
of it sends nothing.

The latency of a pass is the number of cycles from its acceptance to its first snoop or first
read at the port. It is exactly 8 cycles for every pass that sends one, for clean lookups and for
lookups with a corrected or an uncorrectable tag error alike. The specification's limit is 10
cycles. A pass whose decision sends neither (a WriteUnique miss, an Evict, a WriteBack, a
CleanUnique with no other holder) has no latency to measure. A request that arrives at an idle
slice issues in the next cycle, so its first snoop or read is at the port 9 cycles after arrival.
Second-phase snoops, back-invalidations and reads after a failed forward have no fixed latency.

A first read enters the AR port buffer in cycle 8, and ``ARVALID`` shows it in that cycle unless
an earlier AR in the buffer still waits for ``ARREADY``. AXI keeps that AR on the port until the
memory accepts it, so the later AR is shown in the cycle after that acceptance. This depends only
on when the memory raises ``ARREADY``. With ``ARREADY`` high, as in the reference traffic, it
never happens.

The test measures latency from the probes. For every acceptance event seen in cycle ``t+1`` with
tracker ``n``, it takes ``t`` as the issue cycle. For the last acceptance of a transaction, the
first flit on ``m_snp`` with TXNID ``n`` must be in cycle ``t+8``. The first cycle in which
``ARVALID`` is high with that line's address must be cycle ``t+8``, or cycle ``c+1`` when the AR
before it was accepted in a cycle ``c`` later than ``t+7``. For every earlier acceptance, nothing
of that transaction may appear before its next acceptance. Every top-level test applies this check
to every pass, under any load, with full ``m_snp`` buffers and with ``ARREADY`` low.

Throughput is the number of first acceptances (acceptance events whose agent and TxnID were not
already live) per cycle, counted over a window of at least 8,000 cycles. The window opens after a
warm-up of at least 2,000 cycles that starts once traffic is flowing. The testbench offers
requests as fast as the ``s_req`` credits and their reserve allow, and an agent resends a retried request as soon as
its PCrdGrant arrives, ahead of its new requests. The requirement is at least 0.85 per slice under
the reference traffic below.

Trackers and classes
--------------------

Each slice has 64 trackers in one pool with reserves. An entry is held from acceptance until the
transaction is released, and a waiting request keeps its tracker while it waits. A read that goes
to memory gives its tracker up after the move to the read queue (see `Misses`_), so memory
latency is not spent in a tracker.

============  ========  ======================================  ================================
class         PCRDTYPE  used by                                 entries kept free for the class
============  ========  ======================================  ================================
general       0         ReadShared, ReadUnique, CleanUnique,    none
                        ReadOnce, WriteUnique
copy-back     1         WriteBack, Evict                        4
eviction      none      back-invalidation of a victim line      4
scrubber      none      rebuild of a quarantined set            1
============  ========  ======================================  ================================

Let ``available`` be the number of free entries, counting the rebuild tracker as free even while
a rebuild holds it, minus the entries promised by PCrdGrants whose resend has not yet been
accepted and the one promised to the urgent request (see `Pipeline and latency`_), and let ``owed_general`` and ``owed_copyback`` count the retries of each class that are
owed and not yet granted. Owed retries hold up to 4 trackers:

=====================================  =========================================================
event                                  condition
=====================================  =========================================================
general first send admitted            ``available`` above 9 + min(4, ``owed_general`` +
                                       ``owed_copyback``)
copy-back first send admitted          ``available`` above 5 + min(4, ``owed_copyback``), or
                                       while the general grant is due, the general bound above
general PCrdGrant sent                 a general retry is owed and ``available`` is above 9
copy-back PCrdGrant sent               a copy-back retry is owed, ``available`` is above 5 and
                                       the general grant is not due
request that ends with Comp FAULT      ``available`` after the cycle's PCrdGrant above 1,
issued                                 while the copy-back grant is due above 6, and while
                                       the general grant is due above 10
=====================================  =========================================================

A first send that is not admitted gets RetryAck, or is held while its class is at its limit of
retries out (see `Retry and PCrdGrant`_). At most one PCrdGrant is sent per cycle, and when both
classes could have one they take turns. A first send is judged after the PCrdGrant of its cycle has
been counted. While a retry is owed, a new request therefore always leaves a tracker for the next
grant, and grants go out at the rate ``m_rsp`` allows. Once trackers beyond the held ones are free,
the slice admits new requests directly instead of retrying them, even while a long list of owed
retries is still being granted. For example, with 12 entries available and one general retry owed,
the grant goes out and a new general request is admitted in the same cycle, because after the grant
11 is above 9 + 0.

With copy-back bounds alone, a steady stream of copy-backs could keep a general retry waiting for as
long as it lasts, because each tracker that frees would be taken by a copy-back first send or grant
and ``available`` would never climb above 9. We therefore make the general grant due once it has
waited long enough. A grant slot is a cycle after the reset sweep in which the queue of RetryAck and
PCrdGrant flits towards ``m_rsp`` has room. When the queue and the responses of passes both have a
flit for ``m_rsp``, the two take turns, so a full queue frees an entry at least with every second
flit that ``m_rsp`` carries. A counter counts, up to 16, the grant slots in which a general retry is
owed and no general PCrdGrant is sent. It keeps its value in other cycles, and it is cleared in any
cycle in which a general PCrdGrant is sent, no general retry is owed, or the rebuild tracker is busy
with a set rebuild (see `Set rebuild`_). While it stands at 16 the general grant is due, and the
rows of the table above for copy-backs and Comp FAULT requests take their stricter bounds. The
urgent request is chosen with the same bounds (see `Pipeline and latency`_). Promises already made
to resends and to the urgent request are kept, and evictions are not affected.

Once due, the general grant is sent in the first grant slot in which ``available`` is above 9.
Until then only transactions already accepted, their evictions and the promised resends hold the
trackers it needs, so its wait does not depend on what other agents send. The counter starts again
after the grant, so the general grant is due again at the latest in the 17th grant slot after the
previous one, and the copy-back class gets the slots in between. With at most 11 general grants to
other agents ahead of its own, a general retry is therefore granted after at most 12 such waits.
During a set rebuild the counter stays at 0 and copy-backs follow their own bounds, because the
rebuild waits for the copy-backs of its set, retried ones included, while parked general requests
hold their trackers. The bound leaves out the cycles of a rebuild. For example, at 16 trackers with
``available`` at 6 and a general retry owed through 16 grant slots, an Evict needs ``available``
above 9 + min(4, 1) = 10 and gets RetryAck, and the general PCrdGrant goes once four of the held
trackers have been released.

Requests that end with Comp FAULT can keep a copy-back retry waiting in the same way. While their
Comp responses leave more slowly than new ones arrive (when ``m_rsp`` credits come back slowly,
for example), they take every tracker that frees above 1, and ``available`` never climbs above 5.
The copy-back grant therefore falls due as well. A second counter counts, up to 16, the grant
slots in which a copy-back retry is owed and no copy-back PCrdGrant is sent. It keeps its value in
other cycles, and it is cleared in any cycle in which a copy-back PCrdGrant is sent or no
copy-back retry is owed. A set rebuild does not clear it. While it stands at 16 the copy-back
grant is due, and when both grants could be sent, the copy-back grant goes first. While either
grant is due, a request that ends with Comp FAULT needs ``available`` one above that grant's
bound (see the table above), so that it leaves the grant its tracker also in a cycle that is no
grant slot. The urgent request is chosen with the same bound. First sends, promises and
evictions are not affected.

Once due, the copy-back grant is sent in the first grant slot in which ``available`` is above 5 and
the general grant is not due. While it is due, every first send, general PCrdGrant and Comp FAULT
request leaves ``available`` above 5, so until then only transactions already accepted, their
evictions, the promised resends and the urgent request hold the trackers the grant needs. A due
general grant goes first, within its own bound. The counter starts again after the grant, so the
copy-back grant is due again at the latest in the 17th grant slot after the previous one. Only
clusters can be owed a copy-back retry, because a WriteBack or Evict from an I/O agent or with a
SRCID above 11 ends with Comp FAULT. With at most 7 copy-back grants to other clusters ahead of its
own, a copy-back retry is therefore granted after at most 8 such waits, and in builds with fewer
than 32 trackers, which have one copy-back retry out at a time, after one. Each wait lasts at most
17 grant slots, then as many grant slots as the transactions already accepted and their evictions
keep ``available`` at 5 or below, and then at most one general grant with its own wait.

The copy-back hold refuses no copy-back, which is why a set rebuild does not stop it. A request
that ends with Comp FAULT can still wait ahead of a copy-back in its agent's order that the
rebuild needs. During a rebuild every general first send and general PCrdGrant leaves
``available`` at 9 or more, and parked requests keep their trackers. Only copy-back promises made
after them lower it further, and while a copy-back retry is owed at most 3 of them exist (none in
builds with fewer than 32 trackers). Once the copy-backs, evictions and Comp FAULT requests in
flight have ended and the urgent request has issued, ``available`` is therefore at least 6, the
due copy-back grant goes and the waiting request issues, so the hold cannot stop a rebuild.

For example, at 64 trackers with ``available`` at 3, a copy-back retry owed through 16 grant slots
and requests that end with Comp FAULT queued at the I/O agents, those requests wait while other
transactions end. When ``available`` reaches 6, the copy-back PCrdGrant goes in the first grant
slot and leaves 5, and from the next cycle the waiting requests need only ``available`` above 1
again.

A resend with a grant and the urgent request are admitted by their promise, which was made while
their class admitted them. An eviction takes any free entry except the scrubber's and those promised
to resends and to the urgent request. A general request can therefore hold at most 55 trackers and a
copy-back at most 59. A request that ends at once with Comp FAULT (see `Error completions`_) never
gets RetryAck, because its agent may not exist to resend it. It takes any free entry but the
scrubber's for the few cycles until its Comp has left, except while a grant is due (see the table
above).

The reference model does not predict retries cycle by cycle. A directed test holds trackers by
leaving snoops unanswered. With 55 general trackers held it checks that copy-backs are still
accepted and that the 56th live general request is not (it gets RetryAck, or is held once 4
general retries are out). Once that retry has been owed through 16 grant slots, a copy-back gets
RetryAck and is accepted after the snoops are released. With no general retry owed, the 60th live
tracker refuses a copy-back. Every retried or held request must be accepted in the end. Other
tests stream WriteBacks or Evicts from several clusters, or requests that end with Comp FAULT at
16 trackers, beside a retried general request, and check that its grant comes within the bound
above. Further tests keep requests that end with Comp FAULT queued at the I/O agents while every
credit comes back 12 cycles after its flit, retry a WriteBack beside them, and check at both sizes
that the copy-back grant comes within the bound above and that the resend is accepted. At 16
trackers a cluster's request that ends with Comp FAULT also waits ahead of the WriteBack that a set
rebuild needs, and the rebuild must end.

Reference traffic
-----------------

The throughput target is measured with the traffic below, which the testbench generates. It has
a 70% snoop-filter hit rate overall. A hit means that the line is held by an agent other than the
requester (for CleanUnique, Evict and WriteBack, that the requester holds it).

============  ======  ========
request       share   hit rate
============  ======  ========
ReadShared    45%     64%
ReadUnique    10%     64%
ReadOnce      15%     64%
CleanUnique   5%      100%
Evict         15%     100%
WriteBack     4%      100%
WriteUnique   6%      17%
============  ======  ========

==============================================  ========================================
parameter                                       value
==============================================  ========================================
memory latency, reads and writes                120 cycles from the AR or last W
                                                handshake to the first R beat or B
AXI ready signals                               always high
fabric link, every channel and credit return    2 cycles each way
snoop answer                                    1 to 16 cycles after the snoop, uniform,
                                                counted at the agent, before the link back
CompAck                                         1 to 8 cycles after the data, uniform,
                                                counted at the agent, before the link back
agents' buffer depths                           8 on each of ``m_snp``, ``m_rsp`` and
                                                ``m_dat``
requests per agent                              up to 16 outstanding
WriteUnique                                     unordered, half of them partial
line of a miss                                  never used before, in a random set
line of a hit                                   the first listed line that fits,
                                                scanning from a random start (see
                                                below)
clusters' caches                                4,096 lines each, empty at reset
shares and hit rates                            those of the first acceptances in the
                                                window, with hit or miss judged from
                                                the caches and write-back buffers in
                                                the cycle of first acceptance, and
                                                every Evict counted as a hit
measured window                                 8,000 cycles, opened 2,000 cycles after
                                                the first acceptance on the slice
==============================================  ========================================

The clusters send ReadShared, ReadUnique, CleanUnique, Evict and WriteBack, and the I/O agents send
ReadOnce and WriteUnique. A cluster stores to each line it gets by ReadUnique or CleanUnique, and
to no other line. The testbench lists the lines of the clusters' ReadShared and ReadUnique misses
in the order they were sent. For a hit of ReadShared, ReadUnique, ReadOnce or WriteUnique, it scans
this list from a random position, wrapping round, and takes the first line that fits, so the draw
is not uniform. A line fits when a cluster other than the requester holds it in its cache or
write-back buffer and the rules below allow the request. A line that the scan passes leaves the
list when no cluster holds it and no agent has a request of it in flight or a CompAck of it still
to send, and the last line takes its place. A CleanUnique, Evict or WriteBack takes a line that the
requester holds in S or O, S or E, or M or O respectively, drawn uniformly from those the rules
allow.

A hit may be drawn on a line for which other agents have requests or CompAcks in flight, so
requests of different agents meet on one line, and a hit can turn into a miss before its
acceptance. The requester itself has no request or CompAck of the line outstanding and, for a
ReadShared or ReadUnique, holds it in I. To keep CleanUnique and WriteBack at 100%, no
ReadUnique, CleanUnique or WriteUnique is sent for a line on which another agent has a
CleanUnique or WriteBack in flight, and no CleanUnique or WriteBack for a line on which another
agent has one of those three in flight. Each slice is loaded alone, and the other three slices get
no traffic.

The throughput tests also run three variants of this traffic:

* every miss a memory read: WriteBack and WriteUnique left out, the other shares scaled up, hit
  rates kept (``throughput_allread``);
* a 3-cycle fabric link (``throughput_link3``);
* dirty lines raised: a hit takes a line that another cluster holds in O or M, and a CleanUnique
  a line that some cluster holds in O, wherever such a line is free, which means that no agent
  has a request or CompAck of it in flight. These lines are found by the same scan of a second
  list, which holds the lines that clusters have sent ReadUnique or CleanUnique for and drops in
  the same way those that no cluster holds in O or M. Otherwise the draw above is used
  (``throughput_owned``).

Reset
-----

There is one clock and one reset for the whole node, APB included, so a reset of the clock
domain resets every slice, the APB decoder and the registers together. The testbench resets its
agents and its memory model with the node, because the snoop filter starts empty and AXI needs
both ends reset together. ``rst_n`` is held low for at least 4 cycles.

While ``rst_n`` is low, every output is idle: no flit valid, no credit, ``ARVALID``,
``AWVALID``, ``WVALID``, ``RREADY``, ``BREADY`` and ``PREADY`` low, ``fault`` and ``irq`` low.
Reset frees every tracker, empties every buffer and forgets every owed retry and grant. The
line-data buffer and the read-data FIFO keep their bits, which no reader checks before they are
written again (see `Storage`_).

After ``rst_n`` rises, each slice runs its reset sweep. It writes every set as invalid, one per
cycle, and at the same time the line-data buffer writes its 128 rows with poison, one per cycle.
The sweep ends when both are done, which is after as many cycles as the larger of the set count and
128 (1,024 cycles at full size, and 128 cycles in a build with 64 sets). The slice then sets
STATUS.ready, and only then does it return credits, one per cycle on each inbound channel: 16 on
``s_req``, 8 on each ``s_rsp`` lane and 8 on ``s_dat``. The first credit reaches the port within
1,100 cycles of reset release at every size. No port accepts a transfer while the logic behind it
is in reset or sweeping, because no agent holds a credit and no APB transfer completes.

The payload outputs are known from the first clock edge with ``rst_n`` low on, whatever the
inputs carry in reset. The flits and the AR and AW IDs and addresses are zero after that edge.
Later, a flit keeps the last value sent while its valid is low, and the AR and AW IDs and
addresses show the last entry sent or the next one. ``WDATA`` and ``WSTRB`` are zero while
``WVALID`` is low, and ``PRDATA`` is zero outside the cycle that completes a read.

The first access after reset is a request sent in the cycle after the third ``s_req`` credit
arrives, the first cycle in which the credit reserve lets a general first send go. It issues in the next cycle and behaves as at an idle slice. An APB transfer started in
the first cycle after reset waits with ``PREADY`` low until the addressed slice has finished its
sweep and then completes. A reset in mid-traffic loses every transaction in flight, and the
agents' caches are emptied with it.

The shadow copy leaves reset two cycles after the main copy. The comparator is enabled only when
both copies have left reset and both delay lines hold values from after reset, so delay lines
that hold X when reset is released cannot raise a fault.

Safe state
----------

Six events are fatal: a lockstep divergence, a parity or pointer error in an AXI port buffer, a
parity error in a configuration register, a set that has to enter a full quarantine table (the
compared ``ev_quar_overflow`` of the cores), an uncorrectable line-data word on its way to memory or
met by a merge, and a line-data mismatch (a word whose line, beat, generation, word, FIFO slot or
lap is not the one expected, a stored row index that differs from the row read, a disagreement
between the two copies of the buffer's write row address or of the FIFO push pointer, or a merge and
a W read of the buffer compared in one cycle).
`Line data`_ gives the line-data cases. Let cycle ``c`` be the first cycle in which the comparator
sees a difference, or in which one of the other errors is detected. From then on the cores are never
trusted again, and the slice is answered for by the fault manager until reset. The comparator sees a
main core output two cycles after the main copy drove it, in the same cycle as the shadow's. The
tag-RAM read address (compare group 7) is the exception: both copies' values are registered first,
so it is compared one cycle later, three cycles after the main copy read the RAM with it. The
address reaches no port, and the row it reads enters both copies alike.

* No output compared in cycle ``c`` or later reaches a port, the tag RAM or the line-data buffer.
* In cycle ``c+1`` every flit valid, credit return, ``RREADY`` and ``BREADY`` of the slice is
  low. ``ARVALID``, ``AWVALID`` and ``WVALID`` are low too, except that a valid that was high in
  cycle ``c`` without its handshake stays high until its handshake, with the same payload (a W
  beat whose own or whose AW's port-buffer check failed loses its strobes, see `AXI in the safe
  state`_).
* ``fault`` of the slice is high in cycle ``c+1`` and stays high until reset, and STATUS and
  FAULT_CAUSE show the state and its cause.
* From cycle ``c+2`` the fault manager drives the ports as described below.
* The APB port keeps working, so software can read STATUS and FAULT_CAUSE.
* The other slices carry on.

A fatal fault during the reset sweep, before STATUS.ready was first set, fences the slice in the
same way, but the fault manager then sends nothing at all, because no agent holds a credit and no
transaction can exist.

Ledger
~~~~~~

The fault manager keeps a ledger while the slice runs normally, built only from flits and events
that passed the comparator before cycle ``c`` and from the slice's port inputs. It holds one entry
per tracker, set by the tracker's first acceptance event and cleared by its release event, with
the requester, its TxnID, the request's opcode (taken from the request flit as it arrived) and
these marks:

* final response sent: Comp or CompDBIDResp with DBID equal to the tracker has left on
  ``m_rsp``, or a forwarding snoop of the tracker was answered SnpRespFwded, or the read has
  moved to the read queue;
* forwarding snoop outstanding: the agents of a SnpSharedFwd, SnpUniqueFwd or SnpOnceFwd with
  TXNID equal to the tracker that have not yet answered it on ``s_rsp`` (SnpResp or SnpRespFwded)
  or ``s_dat`` (the second beat of SnpRespData);
* CompAck expected: the final response of a ReadShared, ReadUnique, CleanUnique or ordered
  WriteUnique has left and its CompAck (TXNID equal to the tracker) has not arrived.

It also holds one entry per read-queue entry. The compared move event (``ev_move_valid``) sets
entry ``q`` with the requester, its TxnID and whether a CompAck is due, and marks the tracker's
entry as answered, so that from then on only the read-queue entry owes the requester a final
response. The compared entry release (``rdq_rel_valid``) clears it. Its marks are data started
(the first CompData beat with DBID ``64+q`` has left but not the second), final response sent
(the second beat has left) and CompAck expected (the final response has left, a CompAck is due
and no CompAck with TXNID ``64+q`` from the requester has arrived). If cycle ``c`` falls between
a move and the tracker's release, the tracker's entry is already answered and the read is owed
exactly once, by the read-queue entry. If the move itself is blocked in cycle ``c``, no read-queue
entry exists and the tracker's entry answers.

It also mirrors the request buffer. Every request flit that arrives on ``s_req`` enters the
mirror, and leaves it when an acceptance event or a RetryAck with the same agent and TxnID passes
the comparator. The mirror has room for 24 requests, so it cannot overflow. A mirrored request
still holds its request buffer entry, whose credit the agents cannot use again (16 at most), or
it was refused with RetryAck and counts among the retries out (at most 4 per class and 8 in all) until its
resend issues. An accepted request leaves the mirror before its entry's credit can reach the
port, because its acceptance event leaves the core at least one cycle ahead of that credit.

For every agent and class the ledger counts the retries owed: RetryAcks minus PCrdGrants that
passed the comparator. It keeps its own credit counts as well: credits returned at the ports on
``m_rsp`` and ``m_dat`` minus flits sent, and for every inbound channel the credits the agents
hold (credits returned minus flits received).

Answers in the safe state
~~~~~~~~~~~~~~~~~~~~~~~~~

From cycle ``c+2`` the fault manager answers as follows. Every answer is sent only with a credit
of its channel in hand.

==================================================  ============================================
ledger item                                         answer
==================================================  ============================================
tracker entry with its final response sent          nothing, and its CompAck is taken and dropped
(a moved read included)
tracker entry with a forwarding snoop outstanding   waits for every addressed agent to answer.
                                                    If one answers SnpRespFwded, nothing more is
                                                    sent, otherwise an error completion
any other tracker entry                             error completion
read-queue entry with its final response sent       nothing, and its CompAck is taken and dropped
read-queue entry with data started (CompData beat   CompData beat 1 with status FAULT at once,
0 has left, beat 1 has not)                         and the CompAck that follows is taken and
                                                    dropped
any other read-queue entry                          error completion at once, without waiting for
                                                    memory, and the CompAck that follows
                                                    CompData FAULT is taken and dropped
request in the mirror (arrived but neither          error completion
accepted nor retried before ``c``)
request arriving from cycle ``c`` on                error completion
retry owed to an agent for a class                  one PCrdGrant of that class per owed retry
==================================================  ============================================

An error completion is one of these two messages, and which one a request gets is free:


* Comp with status FAULT and state I on ``m_rsp``, for any request. The requester sends no
  CompAck.
* CompData with status FAULT and state I on both beats on ``m_dat`` (beat 0 then beat 1 in
  consecutive cycles, BE all ones, DATA zero), only for ReadShared, ReadUnique, CleanUnique and
  ReadOnce, and never to an entry whose first CompData beat already left. The requester of a
  ReadShared, ReadUnique or CleanUnique sends CompAck afterwards, as after an AXI read error.

A CompData cut by the fence between its two beats is finished instead. When beat 0 of a read-queue
entry passed the comparator before cycle ``c`` and beat 1 did not, the fault manager sends beat 1 on
``m_dat`` as CompData with status FAULT, state I, the same TXNID and DBID as beat 0, BE all ones and
DATA zero, and the entry gets no Comp. The requester sees one two-beat CompData with FAULT on beat
1, treats the read as failed, and sends its CompAck as after any CompData FAULT, which the fault
manager takes and drops. It never sees a second final response. The ledger knows that beat 0 has
left from the compared ``m_dat`` flits (the data started mark). Only read-queue entries send
CompData, so no tracker entry is ever cut this way.

TXNID is the requester's TxnID. DBID is the home ID of the entry: the tracker for a tracker
entry and ``64+q`` for read-queue entry ``q``. A request from the mirror gets 112 plus its mirror
slot (0 to 23), an ID that names neither a tracker nor a read-queue entry, so a CompAck that
follows never names a live one. Builds with ``T`` trackers and ``R`` read-queue entries use
``T+R`` plus the slot. Each request gets exactly one final response in total, counting the ones
sent before cycle ``c``.

Error completions use ``m_rsp`` and ``m_dat`` in the same cycle. The owed PCrdGrants go first on
``m_rsp``, so that the agents' resends travel while the rest is answered. The trackers, the
read-queue entries, the requests that were in the mirror in cycle ``c+1`` and the resends
(requests with ALLOWRETRY clear) are answered next, in any order among them. Other requests that
arrive from cycle ``c`` on are answered in batches: when none of the items above and no earlier
batch is left, every request then waiting forms the next batch, so a request waits behind at most
one batch of later arrivals. ``m_rsp`` prefers an item that only Comp can answer, so that ``m_dat`` carries the
reads. The agent resends each granted request with ALLOWRETRY clear, and the resend gets an error
completion like any new request. A retried request therefore ends only after the grant, its
resend and its completion, which takes two ``m_rsp`` flits for each retry owed at ``c``. An entry
that waits on a forward adds the agent's snoop response time.

The worst case is bounded as follows. At cycle ``c`` at most these items still need an error
completion:

==========================================================  ======  ==========================
item                                                        count   needs
==========================================================  ======  ==========================
tracker entries and promised resends (every tracker but     63      Comp or CompData FAULT
the scrubber's)
read-queue entries                                          48      Comp or CompData FAULT
buffered requests in the mirror                             16      Comp or CompData FAULT
retries out (RetryAck in the mirror, or owed)               8       PCrdGrant if owed, then an
                                                                    answer to the resend
==========================================================  ======  ==========================

That is at most 135 error completions and 8 grants. ``m_rsp`` sends one flit a cycle and ``m_dat``
one CompData FAULT every two cycles, and only reads can use ``m_dat``. The read-queue entries are
all reads. A cut CompData needs one ``m_dat`` flit where a read not yet started needs two, so
finishing cut reads never lengthens the drain, and it takes nothing from ``m_rsp``. The slowest
case is the one in which every other item is a write or a copy-back: the 87 Comp and 8 grants
take ``m_rsp`` for 95 cycles, while the 48 queued reads take ``m_dat`` for at most 96 cycles
beside them, so both channels empty about 98 cycles after ``c`` and the agent sees the
last answer about 119 cycles after ``c``, counting the resends of granted requests and the credit
loop of `Reference traffic`_. When most items are reads, as in the reference traffic, the 143
flits share both channels at one and a half completions a cycle and empty in about 96 cycles.
Note that the 87 Comp flits on ``m_rsp`` alone cannot leave within 64 cycles. The termination
figure therefore assumes that the memory model's response bound is at least 55 cycles, which
covers the slowest case. The bound of `Reference traffic`_ (120 cycles of latency) meets this. A
memory model with a shorter bound does not, and the slice is not claimed to meet the figure with
it. The unit test of the fault manager (``make test-fault-mgr``) measures 94 cycles for writes
and copy-backs only, 82 cycles with up to 43 reads queued at the fault, and 101 cycles with the
mirror full, from ``c`` to the last final response at the agent.

Every transaction of the slice terminates within 64 cycles of ``c`` plus the memory model's
response bound, with the agents returning credits within the link delays of `Reference traffic`_.
The README lists what has been measured against this figure.

Every inbound flit on ``s_req``, ``s_rsp`` and ``s_dat`` is taken and dropped: CompAcks, snoop
answers, snoop data and write data alike. The slice returns credits on every inbound channel, at
most one per cycle per channel, until the agents hold the full depth again (on ``s_req``, the
full depth less the requests still waiting for their error completion). An agent therefore never
waits for a credit or a response.

AXI in the safe state
~~~~~~~~~~~~~~~~~~~~~

From cycle ``c`` nothing new reaches memory, and the AXI rules hold throughout.

* An AR, AW or W presented in cycle ``c`` stays valid until its handshake, with its payload. No
  other AR or AW is sent.
* Every write burst whose AW was handshaken is completed with W beats of WSTRB zero and WDATA
  zero, WLAST on the second beat, from cycle ``c+2`` on.
* ``RREADY`` and ``BREADY`` are high from cycle ``c+2`` until reset, so every R beat and B
  response is accepted and dropped.

The memory model must still answer every AR and AW it accepted within its response bound.

A write burst cut by the fence can leave its line torn, with beat 0 written and beat 1 not, and
of the writes still in the slice at cycle ``c``, queued ones included, some reach memory and
others don't. So after a
fence, each byte that a write in flight at cycle ``c`` enabled holds either its value before that
write or a value one of those writes carried, and every other byte keeps its value. This includes
copy-backs whose CompDBIDResp was already sent, because a slice that is fenced is reset before it
is used again, and the reset empties the agents' caches too.

A port buffer checks every entry it holds in every cycle. It presents an entry only after the
entry passed its check at the clock edge before, so ``ARVALID``, ``AWVALID`` and ``WVALID`` are
decided by registers and never change between two edges. An entry that fails its check before it
is presented never raises a valid. A buffer whose pointer copies disagree in cycle ``c``
presents no entry after cycle ``c`` other than the one at its port in that cycle. The payload at
the port comes from a copy of the entry taken when it was checked, which has its own parity bit.
While that copy passes its check it is presented, otherwise the stored entry is. One upset in
either therefore leaves the presented payload unchanged.

An upset in the entry of a valid that waits for its handshake, or in the entry's copy, is
detected in that cycle and fences the slice, but AXI requires the valid to stay high until the
handshake. The three buffers handle it as follows.

* AR: the transfer completes with its payload as presented, and the data is dropped.
* AW: the transfer completes with its payload as presented. Every beat of its burst that has not
  been handshaken is sent with WSTRB zero, the beat at the port included, so memory writes at most
  the beats it took before the failed check. Those beats were taken while the AW was presented
  with the payload it keeps, so they are written to the right line.
* W: ``WVALID``, ``WDATA`` and ``WLAST`` stay, but ``WSTRB`` is zero from the cycle of the
  failed check until the handshake, and the rest of the burst is sent with WSTRB zero.

Dropping ``WSTRB`` of a W beat at the port is the only case in which a presented payload
changes. It happens in the cycle in which the beat's own check, or the check of the presented AW
that the beat belongs to, first fails, and it lasts until reset. The beat's own check includes
the code check of its words (see `Writes to memory`_). The W port buffer's parity bit covers every
field of an entry except the 288 code bits of the beat, which the code covers, so a flipped code
bit is corrected or fails the code check and never fails the parity check.

Reset in the safe state
~~~~~~~~~~~~~~~~~~~~~~~

Reset is the only way out of the safe state. It clears the fence, the fault line, FAULT_CAUSE,
the ledger and every armed injection, and the slice starts its sweep as after any reset. The
testbench resets its agents and memory model with the node.

Fault injection
---------------

Four latent-fault tests are armed over APB through the injection registers. Each is one-shot:
an arm pulse stores the test's parameters, the test fires once, and its bit of ``inj_fired``
pulses for one cycle in the cycle after it fired. Arming a test again before it has fired
replaces its parameters. A fenced slice fires no test, and reset disarms every test.

Array test
~~~~~~~~~~

The array test flips bit ``inj_array_bit0`` (and, with ``inj_array_double``, also
``inj_array_bit1``) of the 42-bit codeword of way ``inj_array_way`` in set ``inj_array_set``.
Bits 0 to 34 are the entry's data bits and 35 to 41 its check bits, and a bit number above 41
flips nothing. With target WRITE (0) the bits are flipped in the next compared row write to the
set on its way to the tag RAM, so the stored row is wrong until it is written again. With target
READ (1) they are flipped in the read data of the next tag-RAM read of the set, on its way to both
cores (the shadow gets the same flipped data two cycles later), and the stored row stays good.

One flipped bit is corrected in line: the pass sees the entry as good, the core reports a
corrected error with the syndrome, and the row is written back corrected. Two flipped bits are an
uncorrectable error in that way, handled as in `Uncorrectable tags and set quarantine`_. Software
needs to do nothing after either, apart from reading the logs and counters. Note that a WRITE
target stays in the RAM until the set is next written, so the error is reported by the next pass
to the set, however late that is.

Data array test
~~~~~~~~~~~~~~~

The data array test checks the line-data buffer and its decoders on the spare line, so it never
touches live data. It writes beat BEAT of the spare line with 0xA5 in every byte, encoded for the
spare line (line ``NUM_TRK + WBQ_DEPTH``, that beat, generation 0), with code bit BIT0 flipped and,
with DOUBLE set, code bit BIT1 as well (all fields of INJ_DATA). It then reads the beat back
through the decoders and the row-index check and reports what they find. The write takes a cycle in which no compared
command writes the buffer, and the read a cycle in which no compared command reads it, so the test
never delays traffic. ``inj_fired`` pulses once the beat has been read back, and
STATUS.DATA_FIRED is set in the cycle after. An arm of the data test while a test is running, or
after the fence, starts nothing.

Bit ``j`` of the 288-bit beat code belongs to word ``w = j / 72``. Bits 0 to 63 of a word are its
data bits, which are bits ``64w`` to ``64w+63`` of the beat, and bits 64 to 71 are its check bits
0 to 7. For example, bit 70 is check bit 6 of word 0, and bit 72 is bit 0 of word 1, which is
bit 64 of the beat. A bit number above 287 flips nothing, and BIT1 equal to BIT0 flips that one
bit once.

=====================================  ===========================================================
bits flipped                           result
=====================================  ===========================================================
none                                   nothing logged or counted
one bit, in word ``w``                 DCE_LOG with PORT 3, BEAT, WORD ``w`` and the bit's column
                                       as SYNDROME, DCE_ADDR zero, DCE_COUNT plus 1, IRQ_STATUS
                                       bit 5
two bits in word ``w``                 DUE_LOG with PORT 3, MISMATCH clear, BEAT, WORD ``w`` and
                                       the sum of the two columns as SYNDROME, DUE_ADDR zero,
                                       DUE_COUNT plus 1, IRQ_STATUS bit 6
one bit in each of two words           DCE_LOG holds the lower word, DCE_COUNT plus 1 (see `Error
                                       logs`_)
a stored row index that differs        DUE_LOG with PORT 3, MISMATCH set, BEAT and the lowest
from the spare line (a fault, no       word with a bit in that macro, DUE_ADDR zero, DUE_COUNT
bit flipped by the test)               plus 1, IRQ_STATUS bit 6
=====================================  ===========================================================

Nothing of the test reaches a port, no fatal cause is raised and FAULT_CAUSE does not change,
even for a mismatch, because the spare line holds no live data.
IRQ_STATUS bit 4 is set when the test is done, as for the other tests. Flipped check bit ``i``
alone gives SYNDROME ``1 << i``, which a test can check without the code's table.

Comparator test
~~~~~~~~~~~~~~~

The comparator test inverts the first control bit of the shadow side of compare group
``inj_cmp_group`` for one cycle. It waits after arming for the first enabled comparator cycle in
which the group is quiet (both copies' control bits of the group are zero and agree, or for the
status group, agree), so that the inversion can never hide a real difference. The groups are:

=====  ================================  =====  ================================
group  compared outputs                  group  compared outputs
=====  ================================  =====  ================================
0      credits, RREADY, BREADY, ready    7      tag-RAM read address
1      ``m_snp``                         8      tag-RAM row write
2      ``m_rsp``                         9      acceptance and move events
3      ``m_dat`` header, FIFO slot with  10     tracker and read-queue releases
       its lap, and line address
4      AR to the port buffer             11     ECC, AXI error, protocol error and
                                                quarantine events
5      AW to the port buffer             12     buffer write commands (line, beat,
                                                generation, bytes taken, merge
                                                words, line address)
6      W commands (line, beat,
       generation, strobes, last, line
       address)
=====  ================================  =====  ================================

In groups 9 and 10 the test inverts the acceptance and the tracker release valid, and the group
is quiet only when its other events are quiet too. A group number above 12 selects nothing, and
the test never fires. With ``inj_cmp_fence`` clear the forced mismatch is only recorded:
``cmp_test_seen`` pulses in the cycle after it, and nothing is fenced. A real difference in
another group in the same cycle still fences the slice. With ``inj_cmp_fence`` set the forced
mismatch is handled exactly like a divergence in that cycle (``u_lockstep.divergence`` is high,
the slice enters the safe state and FAULT_CAUSE shows a divergence), and software must reset the
node afterwards.

.. note::

   Open item: group 12 is the number this specification gives the new group of buffer write
   commands. The lockstep shell may renumber the groups when it is built, and this table, the
   GROUP field of INJ_CMP and the comparator test then follow.

Pipeline test
~~~~~~~~~~~~~

The pipeline test inverts bit ``inj_pipe_bit`` of the input-tap vector of the main copy, or of
the shadow copy with ``inj_pipe_shadow`` set, for exactly one cycle. The other copy sees the true
value. The cycle is chosen by ``inj_pipe_trigger``:

=========  ====  ===========================================================================
trigger    code  the bit is inverted in cycle ``t + inj_pipe_count``, where ``t`` is
=========  ====  ===========================================================================
CYCLE      0     the cycle after the arm pulse
GRANT      1     the next cycle in which the main copy's ``m_rsp`` output carries a PCrdGrant,
                 which the comparator compares in ``t+2``
SNOOP      2     the next cycle in which the main copy's ``m_snp`` output is valid (compared in
                 ``t+2``)
ACC        3     the next cycle in which the main copy's acceptance event is valid (compared in
                 ``t+2``)
=========  ====  ===========================================================================

The trigger is taken only from the cycle after the arm pulse. An inverted input that changes the
copy's state makes the copies differ, and the slice enters the safe state as after any
divergence, so software must reset the node afterwards. An input that the copy ignores in that
cycle may cause no divergence at all, in which case ``inj_fired`` still pulses and nothing else
happens.

The input-tap vector, bit 0 first:

===========  ===========================  ===========  =========================
bits         input                        bits         input
===========  ===========================  ===========  =========================
0            ``s_req_valid``              29 to 83     ``s_req_flit``
1, 2         ``s_rsp_valid`` lanes 0, 1   84 to 143    ``s_rsp_flit``
3            ``s_dat_valid``              144 to 147   BID
4            ``m_snp_crd``                148, 149     BRESP
5            ``m_rsp_crd``                150 to 154   RID
6            ``m_dat_crd``                155, 156     RRESP
7            AR credit (handshake)        157          RLAST
8            AW credit (handshake)        158 to 218   ``s_dat_flit`` bits 0 to
9            W credit (handshake)                      60 (the flit without DATA)
10           R handshake                  219 to 511   tag-RAM read data, bits 0 to
11           B handshake                               292
12           scrub enable
13 to 28     scrub interval
===========  ===========================  ===========  =========================

The DATA field of ``s_dat`` and RDATA do not enter the tap, because line data never enters a
core. The R and B inputs (bits 10, 11 and 144 to 157) pass one register for the main copy and
one for the first stage of the shadow's delay line, each fed from the port pins, so the main copy
sees an R or B handshake one cycle after it happened at the port and the shadow three cycles
after. An upset in either register reaches one copy only and shows as a divergence. The injection
flips these bits after the register of the chosen copy. A bit number above 511 selects nothing.

A divergence can be placed in a chosen compare cycle this way. For example, to put it in the
compare cycle of a PCrdGrant, the test arms trigger GRANT with count 1 on the shadow copy and
bit 1 (``s_rsp`` lane 0 valid) while that lane is idle and the slice owes no ``s_rsp`` credit.
The shadow then returns an ``s_rsp`` credit one cycle later that the main copy does not, and the
status group differs in cycle ``t+2``, the grant's own compare cycle.

Test hooks
----------

Some fatal errors have no trigger that software or an agent can reach, and a counter would take
too long to fill, so a testbench sets stored state of slice ``k`` by hierarchical name. It either
forces a signal with ``force`` and ``release`` or deposits a value, which is one procedural
assignment made between two clock edges. A register keeps a forced or deposited value until the
logic next assigns it, as after an upset. The signals below are named from ``g_slice[k].u_slice``
and keep their names and meaning, like the observation points. The result column gives the fatal
cause that follows, numbered as in `Control and status`_, or the preset of a counter. The slice
must have left reset.

====================================================  ===============================================  ============
signal                                                value                                            result
====================================================  ===============================================  ============
``u_lockstep.u_ar_buf.parity_reg``                    its inverse, while the AR buffer holds an entry  cause 1
``u_lockstep.u_aw_buf.parity_reg``                    its inverse, while the AW buffer holds an entry  cause 1
``u_lockstep.u_w_buf.parity_reg``                     its inverse, while the W buffer holds an entry   cause 1
``u_lockstep.u_ar_buf.wr_ptr_copy_reg``               any value other than ``u_ar_buf.wr_ptr_reg``     cause 1
``u_lockstep.u_aw_buf.wr_ptr_copy_reg``               any value other than ``u_aw_buf.wr_ptr_reg``     cause 1
``u_lockstep.u_w_buf.wr_ptr_copy_reg``                any value other than ``u_w_buf.wr_ptr_reg``      cause 1
``u_regs.scrub_en_reg`` (CTRL)                        one bit inverted                                 cause 2
``u_regs.scrub_interval_reg`` (SCRUB_INTERVAL)        one bit inverted                                 cause 2
``u_regs.irq_enable_reg`` (IRQ_ENABLE)                one bit inverted                                 cause 2
``u_regs.inj_array_set_reg`` (INJ_ARRAY_SET)          one bit inverted                                 cause 2
``u_regs.inj_array_target_reg`` (INJ_ARRAY)           one bit inverted                                 cause 2
``u_regs.inj_array_double_reg`` (INJ_ARRAY)           one bit inverted                                 cause 2
``u_regs.inj_array_way_reg`` (INJ_ARRAY)              one bit inverted                                 cause 2
``u_regs.inj_array_bit0_reg`` (INJ_ARRAY)             one bit inverted                                 cause 2
``u_regs.inj_array_bit1_reg`` (INJ_ARRAY)             one bit inverted                                 cause 2
``u_regs.inj_cmp_group_reg`` (INJ_CMP)                one bit inverted                                 cause 2
``u_regs.inj_cmp_fence_reg`` (INJ_CMP)                one bit inverted                                 cause 2
``u_regs.inj_pipe_bit_reg`` (INJ_PIPE)                one bit inverted                                 cause 2
``u_regs.inj_pipe_trigger_reg`` (INJ_PIPE)            one bit inverted                                 cause 2
``u_regs.inj_pipe_shadow_reg`` (INJ_PIPE)             one bit inverted                                 cause 2
``u_regs.inj_pipe_count_reg`` (INJ_PIPE)              one bit inverted                                 cause 2
``u_regs.scrub_en_par_reg`` (CTRL)                    inverted                                         cause 2
``u_regs.scrub_interval_par_reg`` (SCRUB_INTERVAL)    inverted                                         cause 2
``u_regs.irq_enable_par_reg`` (IRQ_ENABLE)            inverted                                         cause 2
``u_regs.inj_array_set_par_reg`` (INJ_ARRAY_SET)      inverted                                         cause 2
``u_regs.inj_array_par_reg`` (INJ_ARRAY)              inverted                                         cause 2
``u_regs.inj_cmp_par_reg`` (INJ_CMP)                  inverted                                         cause 2
``u_regs.inj_pipe_par_reg`` (INJ_PIPE)                inverted                                         cause 2
``u_regs.inj_arm_reg`` (arm pulses)                   one bit set                                      cause 2
``u_regs.inj_arm_par_reg`` (arm pulses)               inverted                                         cause 2
``u_regs.u_logs.ce_count_reg`` (CE_COUNT)             any value                                        count preset
``u_regs.u_logs.ue_count_reg`` (UE_COUNT)             any value                                        count preset
``u_regs.u_logs.axi_count_reg`` (AXI_ERR_COUNT)       any value                                        count preset
``u_regs.u_logs.proto_count_reg`` (PROTO_ERR_COUNT)   any value                                        count preset
``u_regs.u_logs.retry_count_reg`` (RETRY_COUNT)       any value                                        count preset
``u_regs.inj_data_double_reg`` (INJ_DATA)             one bit inverted                                 cause 2
``u_regs.inj_data_bit0_reg`` (INJ_DATA)               one bit inverted                                 cause 2
``u_regs.inj_data_bit1_reg`` (INJ_DATA)               one bit inverted                                 cause 2
``u_regs.inj_data_beat_reg`` (INJ_DATA)               one bit inverted                                 cause 2
``u_regs.inj_data_par_reg`` (INJ_DATA)                inverted                                         cause 2
``u_regs.u_logs.dce_count_reg`` (DCE_COUNT)           any value                                        count preset
``u_regs.u_logs.due_count_reg`` (DUE_COUNT)           any value                                        count preset
====================================================  ===============================================  ============

Each AXI port buffer (AR 16 entries, AW 4, W 8) keeps one even-parity bit per entry in
``parity_reg``, bit ``i`` for entry ``i``, and checks only the entries it holds. Inverting the
whole vector therefore fails the check of every held entry, whichever entry is the oldest. A
buffer holds an entry while its valid is high at the port, so a test can hold ARREADY, AWREADY
or WREADY low after a valid rises and force in a later cycle. The write pointer copy is checked
whether the buffer holds an entry or not.

Let ``c`` be the first cycle in which a forced value is in effect. The buffer reports the error in cycle
``c`` itself, and the slice enters the safe state exactly as in `Safe state`_:
``u_fault_mgr.fatal`` is high in cycle ``c``, no output compared in cycle ``c`` or later reaches
a port, ``fault`` rises in cycle ``c+1``, STATUS.FENCE and STATUS.FAULT read 1, and FAULT_CAUSE
reads 0x00000202 (SEEN and FIRST both show cause 1). A valid that was high at the port in cycle
``c`` without its handshake stays high until the handshake, as in `AXI in the safe state`_, so a
buffer whose parity was forced under a waiting valid still completes that one transfer. An AR or
AW keeps its payload. A W beat keeps ``WDATA`` and ``WLAST``, and ``WSTRB`` reads zero from
cycle ``c`` on. After a forced AW, every beat of its burst not yet handshaken is sent with WSTRB
zero. No other entry of the buffer is presented afterwards. A force applied between two edges
changes no valid before the next edge, because the valids come from registers. ``WSTRB`` is
gated by the check without a register, so it can drop between the force and the next edge, and a
W beat handshaken at that edge carries zero strobes.

A force can be released after one cycle. The register keeps the forced value until the entry is
written again, which changes nothing because the slice stays in the safe state until reset, and
reset empties the buffer.

Configuration parity. Inverting one stored bit of a configuration field or of its parity bit in
cycle ``c`` raises ``u_regs.cfg_parity_err`` in that same cycle, and the slice enters the safe
state with ``c`` as its first cycle, as for a port buffer above. FAULT_CAUSE reads 0x00000404
(SEEN and FIRST both show cause 2) from cycle ``c+1`` until reset. ``inj_arm_reg`` and its parity
bit are rewritten at every edge, so a value put there lasts one cycle and raises
``cfg_parity_err`` in that cycle only, while the fault stays. A configuration field changed this
way also reaches its user. SCRUB_EN and INTERVAL enter both core copies alike through the input
tap, so they cause no divergence.

Counter preset. A value deposited into a counter register is the count from then on. The
counters carry no parity, so a deposit raises no error. For example, a test deposits 0xFFFFFFFE
into ``u_regs.u_logs.ce_count_reg``, causes two corrected errors and reads 0xFFFFFFFF from CE_COUNT, and
a further event leaves it at 0xFFFFFFFF.

Line-data hooks. The signals below, also named from ``g_slice[k].u_slice``, reach the line-data
buffer, the read-data FIFO and the W port buffer. ``B`` is the beat (bank), ``N`` the macro
column (0 to 5) and ``row`` the buffer line. Code bits are numbered as in `Data array test`_.
Code bit ``j`` of a beat is bit ``j % 48`` of macro column ``j / 48``, so column ``N`` holds code
bits ``48N`` to ``48N+47`` in its bits 0 to 47. Bits 48 to 54 of every macro word hold the row
index it was written at, and bits 55 to 63 are written zero. For example, code bit 70 (check bit
6 of word 0) is bit 22 of column 1. Every write writes the index bits of all six columns. The
words that share a column are these:

======  ==============  ======  ==============
column  words           column  words
======  ==============  ======  ==============
0       0               3       2
1       0 and 1         4       2 and 3
2       1               5       3
======  ==============  ======  ==============

The buffer line of a write or W beat can be read from the observation
points (``dbw_line``, ``w_line``), and the FIFO slot of a CompData beat from ``m_dat_slot``.

=============================================================  ==================================  ================================
signal                                                         action                              result
=============================================================  ==================================  ================================
``u_ram_block.u_data_buf.u_bank<B>_w<N>.u_macro.mem[row]``     deposit, stored bits inverted       when the word is next read, as
                                                                                                   in `Data integrity`_
``u_ram_block.u_data_buf.u_bank<B>_w<N>.u_macro.row_fault``    force, a mask XORed into the        as below
                                                               macro's read and write row
                                                               address
``u_ram_block.u_data_buf.fifo_mem_reg[slot]``                  deposit, stored bits of the slot    when its CompData beat leaves,
                                                               inverted (288 per slot)             as in `Data integrity`_
``u_ram_block.u_data_buf.fifo_push_ptr_copy_reg``              force, any value other than         cause 5 in the cycle the two
                                                               ``fifo_push_ptr_reg``               copies differ
``u_ram_block.u_data_buf.wr_line_reg``                         force, any line other than the one  cause 5
                                                               the write pipeline holds
``u_ram_block.u_data_buf.wr_fold_gen_reg``                     force, one bit inverted, in the     cause 5 when the word is next
                                                               cycle a write passes                read
``u_lockstep.u_w_buf.code_reg[entry]``                         deposit, stored code bits of an     when the beat is presented, as
                                                               entry that is not the head          in `Data integrity`_
                                                               inverted
=============================================================  ==================================  ================================

A deposit into the buffer or the FIFO acts when the word is next read, so a test makes it after
the write or R handshake that filled the word and before the word is read. One inverted bit in a
word is corrected and logged, and two in one word make it uncorrectable. A word that is written
whole again before it is read loses the deposit. On its way to memory only a word with a strobe
bit set is checked, so a deposit into a word without one has no effect. A test can hold the read
back by keeping WREADY low with the W port buffer full, or by withholding ``m_dat`` credits.

``row_fault`` applies its mask to both row addresses of one macro, so while it is forced, data
written and read through it stays consistent, and only a word written before the force and read
during it comes from the wrong row. Such a word takes the bits of that macro from row ``row``
XOR mask, whose stored index names the other row, so the read is a mismatch whatever the rows
hold: cause 5 on its way to memory or in a merge, and DUE_LOG with MISMATCH for the array test.
The same holds with the mask forced on all six macros of a bank.

The FIFO push pointer, with its lap count, is kept twice (``fifo_push_ptr_reg`` and
``fifo_push_ptr_copy_reg``), and the two are compared in every cycle. A forced copy that differs
from the pointer raises cause 5 in the cycle in which the two differ, whatever the traffic.
``wr_line_reg`` is kept twice in the same way, so a forced value that differs from its copy raises
cause 5 in the first cycle in which it is in effect, or in the next. A forced ``wr_fold_gen_reg``
with one bit inverted stores the words of the write passing in that cycle with a generation one
step away folded in (both bits inverted give a word two steps away, which reads as
uncorrectable, cause 4). The next
read of such a word is a mismatch (cause 5), on its way to memory no later than the first cycle in
which its W beat is presented, and in a merge no later than 3 cycles after the merge's compare
cycle. ``code_reg`` of the head entry may already have been copied to the presented payload, so a
test deposits into an entry behind the head.

A fatal result enters the safe state exactly as in `Safe state`_, with ``u_fault_mgr.fatal`` high
in cycle ``c``. FAULT_CAUSE reads 0x00001010 for cause 4 alone and 0x00002020 for cause 5 alone
from cycle ``c+1`` until reset.

Registers
---------

Each slice has a 4 KiB APB window selected by PADDR[13:12], and the top level returns PRDATA,
PREADY and PSLVERR of the addressed slice. Registers are 32 bits wide and word aligned, and
PADDR[1:0] is ignored. A write changes only the bytes whose PSTRB bit is set, and bits shown as
reserved read zero and ignore writes. Writes to read-only registers are ignored without an
error.

Every transfer has exactly one wait state, which is ordinary APB: ``PREADY`` is low in the
first cycle of the access phase and high in the second, and ``PRDATA`` and ``PSLVERR`` come
from registers loaded at the end of the first. ``PREADY`` also stays low while ``rst_n`` is low
and, after reset, until the addressed slice has finished its sweep (STATUS.READY) or has been
fenced. A transfer started in the first cycle after reset therefore waits and then completes
normally, with its one wait state after the sweep. A transfer to an offset that is not in the
table below completes with ``PSLVERR`` high, reads zero and changes nothing. ``PSLVERR`` is low
for every listed offset.

Timing is counted in clock edges. A write takes effect at the edge that completes its access phase.
A read returns the register as it stood at the edge that ends its wait state, one edge before the
transfer completes. The compared events that fill the logs, the counters and the interrupt status
(tag errors, AXI errors, protocol errors and RetryAcks) pass a register stage first, so an event
that is high at an edge is visible in the registers and on ``irq`` from the next edge on. Line-data
events come from the shell's decoders, not from the cores. Each is visible in the registers and on
``irq`` no later than 8 cycles after its W beat was first presented, its CompData beat was at
``m_dat``, its merge command was compared or the data array test read the spare line. STATUS,
FAULT_CAUSE, the quarantine table and the injection flags take their inputs at the edge itself. An
event and a write that clears its log or counter meet when the event's edge is the one before the
write's completing edge, and the event is then counted or logged as the first after the clear.

The access column uses these codes:

======  ============================================================================
access  meaning
======  ============================================================================
RO      read only
RW      read and write, stored with parity (see below)
W1C     read, and writing 1 to a bit (with its PSTRB bit set) clears it
WC      read, and a write with any PSTRB bit set clears the whole register to zero
WO      write only, reads zero
======  ============================================================================

Register map
~~~~~~~~~~~~

=======  ===============  =======  ==================  ======  ==========  ==================================
offset   register         bits     field               access  reset       meaning
=======  ===============  =======  ==================  ======  ==========  ==================================
0x000    ID               31:0     ID                  RO      0x43480100  identification
0x004    CTRL             0        SCRUB_EN            RW      0           scrub enable
0x008    SCRUB_INTERVAL   15:0     INTERVAL            RW      0x0100      cycles between scrub passes
0x00C    STATUS           0        READY               RO      0           reset sweep done
0x00C    STATUS           1        FENCE               RO      0           safe state, outputs fenced
0x00C    STATUS           2        FAULT               RO      0           fault line
0x00C    STATUS           6:4      QUAR_COUNT          RO      0           quarantine entries in use, 0 to 4
0x00C    STATUS           8        ARRAY_FIRED         RO      0           array injection done
0x00C    STATUS           9        CMP_FIRED           RO      0           comparator injection done
0x00C    STATUS           10       PIPE_FIRED          RO      0           pipeline injection done
0x00C    STATUS           11       CMP_SEEN            RO      0           comparator test mismatch seen
0x00C    STATUS           12       DATA_FIRED          RO      0           data array test done
0x010    FAULT_CAUSE      5:0      SEEN                RO      0           every fatal cause seen
0x010    FAULT_CAUSE      13:8     FIRST               RO      0           cause of the first fault
0x014    IRQ_ENABLE       6:0      ENABLE              RW      0           interrupt enable per source
0x018    IRQ_STATUS       6:0      STATUS              W1C     0           interrupt status per source
0x040    INJ_ARRAY_SET    9:0      SET                 RW      0           set to corrupt
0x044    INJ_ARRAY        1:0      TARGET              RW      0           0 next row write, 1 next read
0x044    INJ_ARRAY        2        DOUBLE              RW      0           flip BIT0 and BIT1, else BIT0
0x044    INJ_ARRAY        7:4      WAY                 RW      0           way whose codeword is corrupted
0x044    INJ_ARRAY        13:8     BIT0                RW      0           first codeword bit, 0 to 41
0x044    INJ_ARRAY        21:16    BIT1                RW      0           second codeword bit, 0 to 41
0x048    INJ_CMP          3:0      GROUP               RW      0           compare group to invert, 0 to 12
0x048    INJ_CMP          4        FENCE               RW      0           let the mismatch fence the slice
0x04C    INJ_PIPE         9:0      BIT                 RW      0           tap input bit to flip
0x04C    INJ_PIPE         13:12    TRIGGER             RW      0           0 cycle count, 1 PCrdGrant,
                                                                           2 snoop, 3 acceptance
0x04C    INJ_PIPE         15       SHADOW              RW      0           flip the shadow, else the main
0x04C    INJ_PIPE         31:16    COUNT               RW      0           cycles after arming (TRIGGER 0)
0x050    INJ_ARM          0        ARRAY               WO      0           arm the array injection
0x050    INJ_ARM          1        CMP                 WO      0           arm the comparator test
0x050    INJ_ARM          2        PIPE                WO      0           arm the pipeline injection
0x050    INJ_ARM          3        DATA                WO      0           arm the data array test
0x054    INJ_DATA         0        DOUBLE              RW      0           flip BIT0 and BIT1, else BIT0
0x054    INJ_DATA         9:1      BIT0                RW      0           first code bit of the beat, 0 to
                                                                           287
0x054    INJ_DATA         18:10    BIT1                RW      0           second code bit of the beat
0x054    INJ_DATA         20       BEAT                RW      0           beat of the spare line
0x080    CE_LOG           0        VALID               W1C     0           log holds an error
0x080    CE_LOG           1        OVERFLOW            RO      0           error seen while VALID was set
0x080    CE_LOG           2        INDEX               RO      0           row-address mismatch
0x080    CE_LOG           7:4      WAY                 RO      0           way
0x080    CE_LOG           14:8     SYNDROME            RO      0           SECDED syndrome
0x080    CE_LOG           25:16    SET                 RO      0           set
0x084    UE_LOG           25:0     as CE_LOG           as      0           last uncorrectable tag error
                                                       CE_LOG
0x088    AXI_LOG          0        VALID               W1C     0           log holds an error
0x088    AXI_LOG          1        OVERFLOW            RO      0           error seen while VALID was set
0x088    AXI_LOG          2        WRITE               RO      0           1 BRESP, 0 RRESP
0x088    AXI_LOG          5:4      RESP                RO      0           2 SLVERR, 3 DECERR
0x088    AXI_LOG          12:8     ID                  RO      0           RID, or BID in bits 11:8
0x08C    PROTO_LOG        0        VALID               W1C     0           log holds an error
0x08C    PROTO_LOG        1        OVERFLOW            RO      0           error not logged
0x08C    PROTO_LOG        7:4      AGENT               RO      0           AGENT field of the flit
0x08C    PROTO_LOG        9:8      CHANNEL             RO      0           0 ``s_rsp`` lane 0, 1 lane 1,
                                                                           2 ``s_dat``
0x08C    PROTO_LOG        14:12    OPCODE              RO      0           opcode of the flit
0x08C    PROTO_LOG        18:16    REASON              RO      0           see below
0x090    DCE_LOG          0        VALID               W1C     0           log holds a corrected word
0x090    DCE_LOG          1        OVERFLOW            RO      0           word seen while VALID was set
0x090    DCE_LOG          3:2      PORT                RO      0           0 W, 1 ``m_dat``, 2 merge,
                                                                           3 data array test
0x090    DCE_LOG          4        BEAT                RO      0           beat of the line
0x090    DCE_LOG          6:5      WORD                RO      0           64-bit word within the beat
0x090    DCE_LOG          15:8     SYNDROME            RO      0           SECDED syndrome
0x094    DCE_ADDR         31:0     PA                  RO      0           PA[39:8] of the line
0x098    DUE_LOG          0        VALID               W1C     0           log holds an uncorrectable or
                                                                           mismatched word
0x098    DUE_LOG          1        OVERFLOW            RO      0           word seen while VALID was set
0x098    DUE_LOG          3:2      PORT                RO      0           as in DCE_LOG
0x098    DUE_LOG          4        BEAT                RO      0           beat of the line
0x098    DUE_LOG          6:5      WORD                RO      0           64-bit word within the beat
0x098    DUE_LOG          7        MISMATCH            RO      0           1 address mismatch, 0
                                                                           uncorrectable
0x098    DUE_LOG          15:8     SYNDROME            RO      0           SECDED syndrome
0x09C    DUE_ADDR         31:0     PA                  RO      0           PA[39:8] of the line
0x0C0    CE_COUNT         31:0     COUNT               WC      0           corrected tag entries
0x0C4    UE_COUNT         31:0     COUNT               WC      0           uncorrectable tag entries
0x0C8    AXI_ERR_COUNT    31:0     COUNT               WC      0           AXI error responses
0x0CC    PROTO_ERR_COUNT  31:0     COUNT               WC      0           protocol errors
0x0D0    RETRY_COUNT      31:0     COUNT               WC      0           RetryAcks sent
0x0D4    DCE_COUNT        31:0     COUNT               WC      0           corrected line-data words
0x0D8    DUE_COUNT        31:0     COUNT               WC      0           uncorrectable or mismatched
                                                                           line-data words
0x100    QUAR_ENTRY0      0        VALID               RO      0           entry in use
0x100    QUAR_ENTRY0      1        REBUILD             RO      0           rebuild of the set has started
0x100    QUAR_ENTRY0      25:16    SET                 RO      0           quarantined set
0x104    QUAR_ENTRY1      25:0     as QUAR_ENTRY0      RO      0           entry 1
0x108    QUAR_ENTRY2      25:0     as QUAR_ENTRY0      RO      0           entry 2
0x10C    QUAR_ENTRY3      25:0     as QUAR_ENTRY0      RO      0           entry 3
=======  ===============  =======  ==================  ======  ==========  ==================================

All other offsets, including 0x01C to 0x03C, 0x058 to 0x07C, 0x0A0 to 0x0BC, 0x0DC to 0x0FC
and 0x110 to 0xFFC, answer PSLVERR. The C register header mirrors this table with offsets,
masks and shifts. Builds with fewer sets keep only the set bits they have. The others read zero
and ignore writes.

Control and status
~~~~~~~~~~~~~~~~~~

With SCRUB_EN set, the scrubber is to issue a scrub pass in the first free issue slot at least
INTERVAL cycles after its previous one, walking all 1,024 sets in order. A scrub pass reads a row
and writes it back corrected, and changes no directory state. Configuration enters both
core copies through the input tap, so a change reaches the shadow two cycles after the main
copy.

STATUS.READY, FENCE and FAULT show the slice state in the current cycle, and QUAR_COUNT is the
number of quarantine entries in use. ARRAY_FIRED, CMP_FIRED and PIPE_FIRED are set when the
injection controller reports that the injection has been applied, DATA_FIRED when the data array
test has read the spare line back, and CMP_SEEN when the comparator saw the mismatch of a
comparator test. Each of these five flags is cleared by the write to INJ_ARM that arms the same
injection (CMP_SEEN with CMP), and a report in the same cycle as that write leaves the flag set.

FAULT_CAUSE uses the cause numbering below in both fields. SEEN collects every cause reported
until reset. FIRST holds the causes reported in the first cycle in which any cause was reported,
and keeps them until reset, so two causes that arrive together both appear in FIRST. A slice
that has never faulted reads 0 in both.

=====  ===================================================================
bit    fatal cause
=====  ===================================================================
0      lockstep divergence
1      port-buffer parity or pointer error
2      configuration register parity error
3      quarantine table overflow
4      uncorrectable line-data word on its way to memory or met by a merge
5      line-data mismatch: a word read with another line, beat, generation,
       word, FIFO slot or lap, a stored row index that differs from the row
       read, two copies of the write row address or of the FIFO push
       pointer that disagree, or a merge and a W read of the buffer in one
       cycle
=====  ===================================================================

For example, a slice fenced by an uncorrectable word on its way to memory alone reads 0x00001010.

Interrupts
~~~~~~~~~~

Every source below sets its IRQ_STATUS bit whether or not it is enabled. ``irq`` of the slice is
high exactly when IRQ_STATUS and IRQ_ENABLE have a bit in common, in every cycle, so it rises at
the edge that records the event (or enables a pending bit) and falls at the edge that clears the
last enabled bit. Writing 1 clears an IRQ_STATUS bit, and an event of that source in the same
cycle leaves it set. Fatal faults are reported on ``fault``, not on ``irq``, with one addition:
an uncorrectable or mismatched line-data word sets bit 6 even when it is also fatal.

=====  ========  ====================================================================
bit    source    set by
=====  ========  ====================================================================
0      CE        a corrected tag error
1      UE        an uncorrectable tag error or a row-address mismatch
2      AXI       an R beat or B response with SLVERR or DECERR
3      PROTO     a protocol error by an agent
4      INJ       an injection done or a comparator test mismatch seen
5      DCE       a corrected line-data word
6      DUE       an uncorrectable or mismatched line-data word
=====  ========  ====================================================================

Error logs
~~~~~~~~~~

Each log holds the last error of its kind. An error always writes its fields into the log and
sets VALID. If VALID was already set, it also sets OVERFLOW, so OVERFLOW means that at least one
error was overwritten since software last cleared the log. Software reads the log and then
writes 1 to VALID, which clears VALID and OVERFLOW together. The other fields keep their values
until the next error. A write that clears VALID together with an error (in the sense of
`Registers`_) leaves the new error logged with VALID set and OVERFLOW clear. Reading has no side
effect.

The CE log takes corrected tag errors and the UE log uncorrectable ones, including a row-address
mismatch, which sets INDEX. A pass that reads a row with errors reports them together. It writes
the CE log with the lowest way that held a corrected entry, and the UE log with the lowest way
that held an uncorrectable one, so a corrected way beside an uncorrectable one is logged too.
CE_COUNT and UE_COUNT count entries, not passes. For example, a pass that finds corrected entries
in ways 2 and 7 and an uncorrectable one in way 9 writes WAY 2 to the CE log and WAY 9 to the UE
log, adds 2 to CE_COUNT and 1 to UE_COUNT, and sets both IRQ_STATUS bits. A row-address mismatch
makes every way of the row unreadable. It counts as one uncorrectable error, writes the UE log
with INDEX set, and reports no corrected entry, whatever the decoders of that row found. Sweep
passes report nothing, and a pass whose row comes from a deferred write of a younger pass
reports nothing either, because that row never came from the RAM.

At most one protocol error is logged per cycle. When the core reports two in one cycle, the log
takes the first and sets OVERFLOW, whatever VALID was, and PROTO_ERR_COUNT counts both. The REASON values are 0 opcode, 1 state, 2 status, 3 repeated beat,
4 byte enables and 5 unmatched flit (see `Malformed flits`_).

The AXI log and AXI_ERR_COUNT take one error for every R beat and every B response with SLVERR
or DECERR. A read whose two beats both fail is therefore two errors, so it sets OVERFLOW and
adds 2 to the count, and the log keeps the RESP of beat 1. R errors are logged a few cycles
after the read's last beat, and the order in which R and B errors that arrive close together
are logged is free.

DCE_LOG takes corrected line-data words and DUE_LOG uncorrectable and mismatched ones, with PORT
telling where the word was read (0 on its way to memory, 1 on its way to ``m_dat``, 2 in a merge, 3
by the data array test). BEAT and WORD place the word in the line, and DCE_ADDR or DUE_ADDR hold
PA[39:8] of the line, that is bits 33:2 of its line address (PA[7:6] is the slice). The address is
that of the write for ports 0 and 2 and of the read for port 1, and zero for the data array test.
DUE_LOG sets MISMATCH for a mismatch of the fold or of a stored row index. Every uncorrectable or
mismatched word is logged, counted in DUE_COUNT and sets IRQ_STATUS bit 6, whether it is fatal
(causes 4 and 5), ends a CompData beat with FAULT or was found by the data array test. The check of
the write row address and a merge meeting a W read concern no word, so they raise cause 5 and
write neither log.

The logs take two event buses, one from the check of the W port and one from the checks of the
buffer and of ``m_dat``. Each bus reports at most one word of each kind per cycle, the lowest
failing WORD of the beat it checked, and the counters count reported words. Two corrected words
of one beat are therefore logged as the lower one and add 1 to DCE_COUNT, and OVERFLOW is set
only if VALID was already set. When both buses report a word of one kind in the same cycle, the
log takes the W word, sets OVERFLOW and the counter adds 2. Which of the words of different beats
that are reported within 8 cycles of each other is logged last is free, and OVERFLOW is then set
as for any two errors. Words whose WSTRB bits are all clear are never checked,
so they are never logged. A W beat or CompData beat is checked once, however long it waits at the
port.

Counters
~~~~~~~~

The seven counters are 32 bits wide and saturate at 0xFFFFFFFF. A write with any PSTRB bit set
clears a counter, whatever PWDATA holds, and an event that meets the clear (in the sense of
`Registers`_) is counted from zero, so the counter then reads 1 (or 2 for two protocol errors).
CE_COUNT and UE_COUNT add the entries of their kind that a pass found, so one pass can add up to
16 (see `Error logs`_). RETRY_COUNT counts RetryAck flits sent on ``m_rsp``. DCE_COUNT and
DUE_COUNT count line-data words, so one beat can add up to 4.

Quarantine table
~~~~~~~~~~~~~~~~

QUAR_ENTRY0 to QUAR_ENTRY3 show the compared quarantine table of the main core as it is in the
current cycle. An entry with VALID clear shows REBUILD and SET as the core drives them, which
software must ignore.

Injection registers
~~~~~~~~~~~~~~~~~~~

The injection registers only describe an injection. Writing 1 to a bit of INJ_ARM (with
PSTRB[0] set) arms that injection. The arm reaches the injection controller as a one-cycle pulse
in the cycle after the write completes, together with the fields stored at that time, so the
fields must be written before the arm. Several bits may be written together, and writing 0
arms nothing.

Parity
~~~~~~

CTRL, SCRUB_INTERVAL, IRQ_ENABLE, INJ_ARRAY_SET, INJ_ARRAY, INJ_CMP, INJ_PIPE and INJ_DATA each keep
one even-parity bit over their stored fields, and the one-cycle arm pulses keep one more. The parity
is checked in every cycle. A stored bit that changes without a write, for example by an upset,
raises the configuration parity error (``cfg_parity_err`` of ``u_regs``) in the same cycle, and it
stays high until the register is written again, which stores fresh parity. The slice treats the
error as fatal (cause 2) and stays in the safe state until reset, whatever software writes
afterwards. A stuck arm pulse is caught the same way.

Observation points
------------------

The testbench reads these signals by hierarchical name. They let a test measure acceptance,
latency, release and the safe state without reading the RTL. Slice ``k`` of the top level is
``g_slice[k].u_slice``, which contains the main core ``u_core_main``, the shadow core
``u_core_shadow``, the lockstep shell ``u_lockstep``, the fault manager ``u_fault_mgr``, the
fault-injection controller ``u_fault_inject``, the RAM block ``u_ram_block`` and the register
block ``u_regs``. The RAM block contains the tag RAM ``u_tag_ram`` and the line-data buffer with
the read-data FIFO ``u_data_buf``.

==========================  ==============================================================
signal of ``u_core_main``   meaning
==========================  ==============================================================
``acc_valid``               a request or replay pass was accepted in the previous cycle
``acc_trk``                 its tracker
``acc_agent``               its requester
``acc_txnid``               its TxnID
``rel_valid``               a tracker was released in the previous cycle, including eviction
                            trackers and the rebuild tracker
``rel_trk``                 the released tracker
``ev_move_valid``           a read moved from its tracker to the read queue. High exactly in
                            the cycles in which the core presents a new AR, one cycle after
                            the move, so it is seen 3 cycles before that AR reaches the
                            AR port buffer
``ev_move_trk``             the tracker the read left
``ev_move_rdq``             the read-queue entry it moved to (its home ID less 64 at full
                            size)
``ev_move_agent``           the requester
``ev_move_txnid``           the requester's TxnID
``ev_move_ack``             a CompAck is due (ReadShared, ReadUnique, CleanUnique)
``rdq_rel_valid``           a read-queue entry ended in the previous cycle
``rdq_rel_idx``             the entry
``rdq_count``               read-queue entries in use in this cycle
``rid_count``               read IDs in use in this cycle, counted from the AR to the
                            last R beat
``wbq_count``               write-back queue entries live in this cycle, counted from the
                            cycle after a write enters to its end cycle (see
                            `Write-back queue`_)
``wid_count``               AWIDs in use in this cycle, counted from the cycle before
                            the core presents the write's AW (earlier when the AW waits
                            for a port-buffer credit) to the cycle its B response
                            reaches the main core, one cycle after its handshake
``core_ready``              the reset sweep has finished
``dbw_valid``               a buffer write command at the main core's output. The command
                            for the ``s_dat`` beat at the port in cycle ``p`` is here in
                            cycle ``p+2`` and is compared in cycle ``p+4``
``dbw_line``, ``dbw_beat``  buffer line and beat it writes, and the line's 2-bit
``dbw_gen``                 generation
``dbw_addr``                line address of the write
``w_valid``                 a W command (read of a stored beat for the W port buffer)
``w_line``, ``w_beat``      buffer line and beat it reads
``w_addr``                  line address of the burst
``m_dat_valid``             a flit at the main core's ``m_dat`` output
``m_dat_slot``              FIFO slot it reads, with the lap count of its push in the top
                            two bits ({lap, slot})
``m_dat_addr``              line address of the read
==========================  ==============================================================

A read's tracker release event is never earlier than the cycle after its move event, and an entry
is never named by a second move event before its ``rdq_rel_valid``. ``rdq_count``,
``rid_count``, ``wbq_count`` and ``wid_count`` are probes only. The move and the entry release are compared core outputs, which
the fault manager uses to follow each read from tracker to read queue to its end.

Acceptance and release are registered core outputs, so they are visible one cycle after the
event. Sweep and scrub passes, eviction trackers and the rebuild tracker raise no acceptance
event. The main core
sees each port input in the cycle it arrives at the slice, and the shadow two cycles later,
except R and B, which the shell registers once, so the main core sees them one cycle after the
port and the shadow three cycles after. Line data never reaches either core. Every
outbound port signal, including the AXI valids from the port buffers, is registered after the
fence, which is why a core output of cycle 5 is at the port in cycle 8.

=============================  ===========================================================
shell signal                   meaning
=============================  ===========================================================
``u_lockstep.divergence``      high in every enabled comparator cycle in which the two
                               copies differ (a comparator test with ``inj_cmp_fence`` set
                               included). The safe-state tests use its first rising edge as
                               cycle ``c``.
``u_fault_mgr.fatal``          a fatal event in this cycle (cycle ``c`` is its first)
``u_fault_mgr.safe``           the fault manager drives the ports, from cycle ``c+1``; its
                               answers reach the ports one cycle later
``u_fault_mgr.drained``        in the safe state, every ledger entry has had its final
                               response, every expected CompAck and forwarding answer is in,
                               no request waits for its error completion, no grant is owed
                               and no W beat is owed
=============================  ===========================================================

To force a divergence from the testbench, a test inverts ``u_core_shadow.s_req_valid`` for one
cycle with a ``force``. The shadow then takes a request that the main copy never saw, or misses
one that it did, so the copies' credit returns and acceptance events differ within a few cycles.
The pipeline test of `Fault injection`_ does the same from software, with a chosen bit and cycle.
