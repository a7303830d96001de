Chuxiong-HN interface specification
===================================

.. This draft fixes ports, flit formats and the home's decisions. It is extended in place.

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

Addresses
---------

Flits carry the line address PA[39:6] (34 bits). The slice is PA[7:6], the set PA[17:8], the
tag-RAM bank PA[9:8] and the tag PA[39:18]. Builds with fewer sets take the set from the low
bits of PA[17:8] and require the unused set bits of every address to be zero.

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

On flits that an agent sends to the home, TXNID carries the home tracker (the DBID or snoop
TxnID it received). On flits that the home sends to an agent, TXNID carries the requester's
TxnID and DBID the home tracker.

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
tag-RAM sweep the slice returns one credit per cycle on each inbound channel until it has
returned its buffer depth: 16 on ``s_req``, 8 on each ``s_rsp`` lane and 8 on ``s_dat``. The
testbench's agents return their own depths on ``m_snp``, ``m_rsp`` and ``m_dat`` after reset.
A flit is sent only with a credit in hand and is never refused. A two-beat data transfer uses
two credits.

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

Errors in normal operation: a request to another slice, a reserved opcode, or a request whose
opcode the agent may not send gets Comp with status FAULT. A read whose AXI read returns SLVERR
or DECERR gets CompData with status FAULT on both beats.

Agent rules
-----------

* An agent has at most one outstanding request per line.
* An agent sends no request for a line while its own Evict or WriteBack of that line awaits
  Comp or CompDBIDResp, retries included.
* RetryAck and PCrdGrant carry the tracker class (0 general, 1 copy-back). A grant is used only
  for a retried request of that class.
* An agent sends its next ordered WriteUnique only after the previous one's DBIDResp, and the
  CompAck of each ordered write only after that write's Comp and the CompAcks of its earlier
  ordered writes.
* A cluster whose WriteBack is in flight answers a snoop to that line from its write-back
  buffer. If the snoop invalidated the line, the write data is sent as CopyBackWrDataCancel.

Latency
-------

A request is accepted in the cycle its pass issues. Its first snoop or AR is at the port exactly
8 cycles later whenever the ``m_snp`` credit, or the read ID and AR port-buffer entry, is there.
A request arriving at an idle slice issues in the next cycle.
