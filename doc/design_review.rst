Design review
=============

Before design work, the plan was reviewed by engineers who had no part in it and who had only the
requirements and the plan. They worked concrete cases through it (operations meeting on the same
state, full queues, errors and resets in mid-operation), recomputed its budgets and reported only
faults they could show with a failing case. Rows 1 to 15 come from that review, rows 16 to 21
from a second review of the revised plan, rows 22 to 30 from a review of the stage I
reservations and retry rules, and rows 31 to 36 from a review of the bound on retries out.
Rows 40 to 49 come from walking the set rebuild through concrete cases before its RTL was
written, and rows 50 to 55 from a review of the credit reserve that fixes row 45. Rows 56 to 60
come from the review of the plan that moves reads to the read queue, and rows 61 to 67 from a
review of the interface specification of that change by a reviewer who read only the
requirements and the documents. Rows 68 to 71 come from a review of the specification of the
write-back queue by a reviewer who read only the specification and the architecture. Rows 72
to 76 come from the review of the plan that holds line data once in the shell, in a line-data
buffer and a read-data FIFO under SECDED, by a reviewer who had no part in it and read only the
requirements and the revised plan, and rows 77 to 87 from the review of its specification (see
`Review of the line-data specification`_). Rows with severity "none" record cases that needed no
change.
Every applied fix
is part of the architecture and the interface specification. A row whose fix column says it is
not fixed stands in the known issues of the README.

The names in rows 22 to 30 are bound assertions of the ingress, snoop and AXI-manager checkers.
They run in the unit tests of those units and in every top-level test, which is where the
throughput rows are measured.

A test marked "not yet written" does not exist yet, in most cases because its feature is not yet
built, and it stands in the known-issues list until it exists. The table records which test
covers each finding, not whether it passes.

===  =====================================  ========  ==============================  ========================
row  failing case                           severity  fix, or reason for none         covering test or run
===  =====================================  ========  ==============================  ========================
1    A request for line X links behind the  critical  The release logic sees the      chain_link_end, with the
     chain tail in stage D in the same                link that D makes in the same   CompAck landing at every
     cycle that the tail's CompAck                    cycle and moves the waiter to   offset around the link
     releases it. The release logic does              the replay queue at once.       and the pipeline model
     not see the new link, so the waiter                                              (make model)
     never replays and its agent hangs.
2    Clusters B and C share X. A's          critical  ReadUnique and CleanUnique of   litmus_mp_two_phase and
     ReadUnique forwards from B while C's             a shared line run in two        the protocol model (one
     invalidation is still queued. A                  phases. Every invalidation      writer or many readers)
     stores X and then flag Y, and C reads            answer is in before
     the new Y and then its stale copy of             SnpUniqueFwd or Comp is sent.
     X.
3    A WriteBack of X enters the write      critical  Stage D checks the              wb_then_wu_ooo
     queue and releases its tracker. An               outstanding-write table, and
     I/O WriteUnique of X finds no holder             any pass of a line with a
     and is queued under another AWID.                write in flight waits for its
     Memory completes the second write                B response.
     first, and the I/O data is lost.
4    An I/O agent writes data D on slice 0  major     WriteUnique gets DBIDResp       ordered_litmus_two_slice
     and then flag F on slice 1, both                 early and Comp only after
     ordered. Slice 0 completes D before              every snoop answer. The agent
     its SnpInvalid is answered, so F                 sends each ordered CompAck
     becomes visible while a cluster still            after that write's Comp and
     reads the old D.                                 after its earlier CompAcks,
                                                      and the home holds the line
                                                      until the CompAck.
5    Cluster 2 holds X in E. Agent 10's     major     An exclusive read snoops a      excl_silent_store
     exclusive ReadOnce of X is forwarded             unique holder with a            (passes) and the Murphi
     without a downgrade, cluster 2 stores            downgrading forward, so no      message model with
     silently (E to M), and agent 10's                other agent stays unique.       exclusive monitors
     exclusive WriteUnique still passes,
     losing cluster 2's store.
6    After a divergence the fault manager   critical  The ledger follows what each    test-fault-mgr,
     sends an error completion for a read             agent has seen. No error        fault_safe_random and
     whose data a peer is already                     completion goes out after the   inject_pipe
     forwarding, or for a transaction the             final response, and an entry
     agent has closed. The agent has                  with a forward outstanding
     reused the TxnID and takes the late              waits for the holder's answer
     message as the new transaction's.                and gets an error completion
                                                      only if nothing was forwarded.
7    A set is being rebuilt. Cluster 3's    critical  Stage D chains new requests to  rebuild_queue,
     ReadShared to the set waits in the               a set under rebuild behind the  rebuild_buffer_full, the
     request buffer, and the WriteBack                rebuild tracker, copy-backs     protocol model (make
     that SnpCleanInvSet makes it send                excepted. They hold trackers    model, rebuild run)
     queues behind it in arrival order, so            instead of buffer entries, and
     the rebuild never ends. Sixteen                  copy-backs can still issue.
     requests to the set can also fill the
     buffer.
8    A double error in way 5 is found, but  critical  The pass that finds an          ue_then_readunique (known
     the pass's pending row still carries             uncorrectable entry writes      failure, scoreboard) and
     way 5's raw bits. A ReadUnique two               that way as invalid in its new  the test-sf-pipe case
     cycles later hits way 5 through the              row.
     bypass, skips the broadcast and
     leaves a stale sharer.
9    An I/O agent sends a malformed second  major     A malformed flit that matches   malformed_beat
     beat of WriteUnique data. The beat is            an expected response or beat
     dropped, the tracker never finishes              is consumed as that response,
     and every later request to the line              and the transaction ends with
     chains behind it. The slice hangs                Comp FAULT. Only a flit that
     with no fault line.                              matches nothing is dropped.
10   With every miss a memory read, 0.85    critical  Read IDs are held only from     throughput_ref,
     requests per cycle with 30% misses               port-buffer entry to the last   throughput_allread
     need all 32 read IDs for about 123               R beat, and the reference mix
     cycles each. Reads queue and the                 keeps memory reads near 25% of
     trackers run out.                                requests. The all-read figure
                                                      is reported and listed as a
                                                      known issue if below 0.85.
11   Requests wait in the buffer for        critical  Acceptance is the issue of the  latency_constant, and
     round-robin and bank slots, misses               pass. Nothing stalls after      the latency check of
     wait for read IDs and reads wait                 stage I, the first snoop has    every random test
     behind write-backs, so the time from             absolute priority on m_snp,
     arrival to the port varies.                      every hold is applied before
                                                      acceptance, and same-line
                                                      write hazards are settled in
                                                      D. Latency is constant
                                                      whenever the outbound resource
                                                      is there.
12   With eight s_req credits, a loop of    major     The request buffer has 16       throughput_link2,
     about 6 cycles plus two 2-cycle                  entries, and the specification  throughput_link3
     fabric links carries only about 0.81             states the link latency of the
     requests per cycle.                              throughput test.
13   The plan's tracker figure (55) did     major     Budgets recomputed with a       throughput_ref,
     not follow from its own basis (about             stated traffic mix, write       reporting tracker
     61), and it had no AXI write budget.             budget included. WriteBack and  occupancy and retries
                                                      WriteUnique release their
                                                      tracker once their data is
                                                      queued.
14   Folding the set index into the check   minor     Each macro word stores its      tag-RAM unit test
     bits maps ten address bits into seven            row's 10-bit set index and      (row-address fault in
     check bits, so some multi-bit                    stage E checks all three. The   each of the 12 macros)
     row-address faults give a zero                   Hsiao code stays a plain        and the SF-pipeline
     syndrome.                                        (42,35) code.                   set-index case
15   RREADY is decided two cycles before    minor     The core counts the RREADY      rready_credit_hold and
     it reaches the port, so asserting it             cycles still in the delay line  the read-data FIFO
     whenever the read-data FIFO has room             as taken.                       assertion
     can overflow the FIFO.
16   I/O agents 8 and 9 send ordered        critical  An agent sends its next         ordered_cross_deadlock
     WriteUniques to X then Y and to Y                ordered WriteUnique only after
     then X, each sending its second write            the previous one's DBIDResp,
     at once. Each second write heads its             and a chained ordered write
     line while the other agent's first               gets its DBIDResp only on its
     write waits behind it, and each                  replay pass, when it heads its
     CompAck waits on the other agent.                chain.
     Both agents hang.
17   Cluster 4's Evict of X is retried.     critical  An agent sends no request for   evict_retry_refetch
     Before resending it, the cluster                 a line while its own Evict or
     reads X again and is recorded as a               WriteBack of that line awaits
     holder. The resent Evict then removes            Comp or CompDBIDResp, retries
     it, and a later writer does not snoop            included. The testbench
     its copy.                                        asserts the rule at the port.
18   A pass finds an uncorrectable entry    critical  The pass that finds the error   ue_own_pass (passes)
     in the set of line X, which may be               treats its own lookup as
     the entry of X itself, held M by a               quarantined, and a miss snoops
     cluster. The set is not yet                      every cluster but the
     quarantined for that pass, so its                requester instead of reading
     miss reads stale memory.                         memory.
19   Retries were counted per agent only,   major     Retry credits are counted per   retry_class_rebuild, not
     so a grant made from the copy-back               agent and class. RetryAck and   yet written for the
     reserve could be spent on a retried              PCrdGrant carry the class in    rebuild part
     ReadShared, and general requests                 PCRDTYPE, and a grant is used
     filled the copy-back reserve. During             only for a retried request of
     a set rebuild every general entry                its class.
     waits on the rebuild, the rebuild
     waits for the clusters' WriteBacks,
     and those are retried for want of a
     copy-back entry.
20   Under steady first snoops m_snp has    major     When a deferred snoop has       snoop_starvation
     no free cycle, so a second-phase                 waited 32 cycles, stage I
     snoop or back-invalidation waits                 skips one issue slot so that
     without bound and its chain never                m_snp has a free cycle.
     moves.                                           Requests are held before
                                                      acceptance, so latency stays
                                                      constant.
21   The write budget left out dirty        major     The fourth snoop-filter state   throughput_owned
     downgrades. If half of the ReadShared            is Owned. A dirty holder hit
     hits find an M holder that writes its            by ReadShared keeps its line
     line back, writes reach about 24% of             in O and forwards a clean
     requests, and 16 write IDs of about              copy, and memory is written
     123 cycles carry only 0.53 requests              only when dirty data leaves
     per cycle.                                       the caches. The recomputed
                                                      budget is 10% to 15% of
                                                      requests.
22   Stage I holds one spare m_snp credit   critical  One arbitration per cycle. A    spare_credit_same_cycle
     and no reservation. A ReadShared                 deferred snoop or late read
     reserves it in I, and in the same                takes a credit, read ID or AR
     cycle a second-phase snoop takes the             entry only if it is spare
     same credit. The ReadShared reaches D            after the reservations made
     with no credit, so its snoop leaves              in I that cycle.
     late or overruns the agents' buffer.
     A freed read ID and a late read meet
     the same way.
23   Every returned credit is reserved by   major     While a deferred snoop has      deferred_snoop_starve
     stage I in the cycle it arrives. The             waited 32 cycles, no pass
     32-cycle rule skips one issue slot,              that may snoop issues until it
     which frees an m_snp cycle but no                has left.
     credit, so a back-invalidation waits
     without bound.
24   Every freed read ID is reserved by     major     Late reads get the same age     late_read_starve
     the next pass that may read, so a                rule. While one has waited 32
     read after a failed forward never                cycles, no pass that may read
     finds a spare ID and its line stays              issues until it has its ID
     blocked.                                         and AR entry.
25   Passes reserve for what they could     major     Not taken: an accepted request  throughput_ref,
     send (81% may snoop, 51% do; 75% may             must never wait after           throughput_link3
     read, 25% do). A cycle model of stage            acceptance, so reservations
     I gives 0.78 to 0.83 requests per                stay in I. Stage I narrows
     cycle. Reserving at stage M and                  what each pass reserves. The
     replaying a pass that finds nothing              reference traffic states that
     spare gives 0.90 in the same model.              an agent frees an m_snp entry
                                                      when the snoop arrives.
26   Two copy-back grants are out with 7    major     An eviction takes an entry      grant_vs_eviction
     entries free. Six replays start                  only while free entries minus
     evictions, which may take any free               outstanding grants exceed one,
     entry but the scrubber's, and the                otherwise its pass replays.
     granted resends find no entry.
27   Counting the other class's owed        major     Owed retries of a class hold    retry_class_independent
     retries against a copy-back makes a              entries only in their own
     WriteBack retry while 9 entries are              class's accounting, and the
     free, so the copy-back reserve no                copy-back reserve is never
     longer holds.                                    taken by general retries.
28   A request with SRCID 14 arrives while  major     Error checks come before the    retry_bad_request
     the general class is full. It gets               class check. Such requests get
     RetryAck and counts as owed, but the             Comp FAULT and are never
     fabric drops the reply, so the owed              retried.
     count never clears.
29   The reservation ends at the end of     minor     Credit, read-ID and AR-entry    spare_credit_same_cycle
     cycle 4 but the credit is spent at               counters change on the same
     the end of cycle 5, so a credit looks            edge as the reservation, and
     free for one cycle.                              an assertion checks that
                                                      credits never fall below
                                                      reservations.
30   Agents return m_snp, m_rsp and m_dat   minor     Outbound credit returns are     reset_credit_during_sweep
     credits during the reset sweep. A                counted from the first cycle
     core that ignores them until the                 after reset. Only inbound
     sweep ends loses them and hangs.                 credits wait for the sweep.
31   55 general trackers are live, 16       critical  The bound counts retries out    sf_pipe unit test, tracker
     general first sends are held and 4               (owed, or granted and not yet   pressure phase (its fabric
     retries are owed. Each released                  resent), so at most 8 trackers  sends oldest first and hung
     tracker sends a grant and frees one              are promised. A held request    on the first form of the
     entry, which the oldest-first fabric             is admitted directly once its   bound), a_out_bound
     fills with another first send, which             class admits it, so freed
     is held. With 55 trackers promised,              trackers alone empty the
     available stays at 9: no grant, no               buffer.
     RetryAck, no admission, no credit,
     and 55 resends wait forever.
32   Set Q rebuilds and 55 general          critical  The same case as row 45, fixed  rebuild_buffer_full
     requests to Q are chained behind it.             there by the fabric's credit
     16 held general requests fill the                reserve. The cap and the
     buffer, no general grant can go out,             retries beyond the bound first
     and the copy-backs that the rebuild              proposed here were not built,
     waits for can never arrive.                      because such retries have no
                                                      bound.
33   Agent 8's ordered WriteUnique sits in  major     An agent's requests of one      a_held_oldest_issue,
     a high buffer entry while its newer              class leave oldest first. A     a_held_oldest_retry,
     requests, held in lower entries, win             head behind a held request of   a_retry_turns
     every turn of a lowest-entry pick. It            its own class is held too, and
     is never retried, and the agent's                only the oldest held request
     ordered stream stops.                            of each class is a candidate.
34   The spec said a held request is        major     Held requests compete like      sf_pipe unit test
     accepted "as soon as" its class                  heads. Acceptance wins a tie,   (tracker pressure phase),
     admits it and retried "once" room                and the spec gives the          a_retry_ack_first_send
     appears, while one RetryAck per                  round-robin bound of 11 other
     cycle goes round robin, and it did               agents' turns.
     not say which wins a tie.
35   The all-write safe-state worst case    major     The Safe state section states   test-fault-mgr (the fault
     needs about 119 cycles and the                   that the figure assumes a       manager's unit test
     reads case about 72, so the                      memory response bound of at     follows the bound)
     termination figure holds only when               least 55 cycles. The 64-cycle
     the memory model's response bound is             part alone is not met and is
     at least 55 cycles.                              a known issue.
36   Texts still said a refused first       minor     Pipeline, Where requests meet   review of the text
     send always gets RetryAck, and the               and the directed test text
     mirror's room of 20 seemed to assume             name held requests. The mirror
     at most 4 RetryAcks queued in total              stays at 20, because RetryAcks
     while 8 retries can be owed.                     and grants share the core's
                                                      4-entry queue whatever the
                                                      bound.
40   The rebuild of set S has started.      critical  A parked request leaves the     tracker unit test
     Cluster 3's ReadShared X (set S) is              line CAM and records no way. A  (rebuild with a chain of
     chained behind the rebuild tracker               chain head that parks hands     waiters, random with
     and registered in the line CAM.                  its line to its successor,      rebuilds),
     Cluster 5, which holds X in M,                   which replays and parks in      a_park_unheld,
     answers SnpCleanInvSet with a                    turn, so no copy-back of the    ue_set_traffic
     WriteBack X, whose pass chains behind            set ever waits behind a parked
     cluster 3's request. That request                request.
     waits for the rebuild, which waits
     for cluster 5's answer, so the slice
     hangs.
41   Cluster 3 holds X in S or O and its    critical  A cluster writes back or        rebuild_clean_unique,
     CleanUnique of X is parked.                      evicts every line of the set    the protocol model (make
     SnpCleanInvSet asks for an Evict or              even while its own CleanUnique  model, rebuild run)
     WriteBack of X, which the one-                   of that line is outstanding,
     request-per-line agent rule forbids.             the one exception to that
     The cluster cannot answer and the                agent rule. The CleanUnique
     rebuild hangs, or it answers keeping             later replays with its
     X, and a stale copy (or dirty data)              requester absent and is served
     survives the emptied set.                        as ReadUnique.
42   A ReadShared of set S issues in the    major     The lookup of a stage M pass    ue_set_traffic
     cycle before the rebuild tracker is              in the release cycle ignores
     released. Its quarantine lookup in M             the entry that ends in that
     saw the set still in the table, so it            cycle. The end of the rebuild
     broadcasts after the end, although               is the release of its tracker,
     the reference model places it after              seen on the probe, and passes
     the rebuild and expects a memory                 are placed against it by their
     read.                                            acceptance events.
43   A pass of set S parks in the same      critical  A pass that parks in the        tracker unit test
     cycle as the release of the rebuild              release cycle goes straight to  (random with rebuilds)
     tracker, which moves every parked                the replay queue, like a chain
     request to the replay queue. The new             link in the cycle its tail
     one is not yet parked and waits                  ends.
     forever.
44   The rebuild tracker checks for a       critical  The quiet flag is taken only    tracker unit test (the
     quiet set with a registered flag. A              from cycles in which the        model refuses an early
     broadcast ReadUnique of set S decides            rebuild tracker was already     SnpCleanInvSet)
     in the start cycle, and the flag of              running.
     that cycle was computed before the
     rebuild ran, so SnpCleanInvSet leaves
     while the forward is in flight and
     the requester ends up holding a line
     of the emptied set.
45   With refused requests held in the      critical  The fabric keeps a reserve of   rebuild_buffer_full,
     request buffer, 55 general requests              ``s_req`` credits (rows 50 to   the protocol model
     parked behind a rebuild leave 8                  53). A general first send goes  (make model),
     trackers available. No general grant             only with 3 credits in hand,    a_general_first_bound
     or admission fires, 16 held general              so held general requests fill
     requests fill the buffer, and the                at most 14 entries and the
     clusters' copy-backs for                         copy-backs still arrive.
     SnpCleanInvSet cannot arrive. The
     rebuild never ends.
46   A WriteBack of X in set S arrives      none      None needed. Copy-backs are     ue_set_traffic
     while the rebuild waits for a quiet              never parked, and a WriteBack
     set, and X's way was the one dropped             that misses a quarantined set
     as uncorrectable.                                counts its requester as
                                                      present and writes its data.
47   SnpCleanInvSet reaches cluster 2       none      None needed. The cluster        ue_set_traffic
     while its WriteBack of X in set S is             answers only after that
     still in flight or retried.                      WriteBack has its CompDBIDResp
                                                      and its data is sent. A parked
                                                      read of X replays behind the
                                                      WriteBack's tracker or its
                                                      write's B response.
48   A second uncorrectable entry in set S  none      None needed. S is already in    ue_two_sets, tracker
     during its rebuild, a second set                 the table, so no entry is       unit test (reset in
     quarantined meanwhile, a reset in                added. Sets are rebuilt one at  traffic)
     mid-rebuild, or a scrub walk pass of             a time. Reset clears the table
     S.                                               and the trackers. A walk pass
                                                      of S after the last answer
                                                      ends the rebuild as the clear
                                                      pass would.
49   Stage I takes a scrub pass only in a   major     Stage I puts a scrub step that  rebuild_end_saturated
     cycle that no request or replay uses,            has waited 32 cycles ahead of
     so under saturating traffic the pass             new requests.
     that ends a rebuild, and every
     request parked behind it, can wait
     without bound.
50   A one-level reserve of 2 credits for   critical  Three levels: a resend may use  rebuild_copyback_reserve,
     copy-backs and resends. With 55                  any credit, a copy-back first   rebuild_buffer_full,
     parked and 4 copy-back retries out,              send needs 2 credits in hand    the protocol model,
     two Evict first sends take the                   and a general first send 3, so  a_first_send_bound
     reserve and are held. Each freed                 one entry is always left to
     copy-back tracker goes to a grant,               resends.
     the granted resends find no credit,
     and nothing moves again.
51   Each agent has one in-order request    major     The fabric keeps resends,       rebuild_buffer_full (the
     port. A ReadShared waiting for                   copy-backs and general          fabric checks its own
     credits at its head blocks the                   requests of an agent apart,     reserve)
     Evicts behind it, so the reserve is              and every agent presents them
     never used.                                      that way (an agent rule).
52   A cluster handles snoops in order.     major     A cluster takes every snoop as  rebuild_snoop_traffic,
     While its SnpCleanInvSet answer                  it arrives and answers every    ue_rebuild_traffic
     waits for its Evict, it takes no                 other snoop without waiting
     other snoop, so the slice runs out               for its SnpCleanInvSet answer.
     of ``m_snp`` credits and granted
     general resends in the reserve
     cannot issue.
53   The first access after reset is a      minor     The first access goes in the    regs_first_cycle_after_reset,
     general first send, which the                    cycle after the third credit    fault_reset_safe_state
     reserve lets go only with 3 credits              arrives.
     in hand, not after the first.
54   Cluster 3's CleanUnique of X (set S)   minor     An agent-rule exception: that   rebuild_clean_unique
     waits at the fabric for credits when             CleanUnique may reach the
     SnpCleanInvSet arrives. Its Evict of             slice after the copy-back. It
     X passes it, so the CleanUnique                  waits behind the copy-back's
     reaches the slice while the Evict                tracker and is parked, or
     still waits for Comp.                            after the end served as
                                                      ReadUnique.
55   The reserve under the reference        minor     The review expected no cost,    throughput tests
     traffic: general requests use about              because about 7 credits are in
     7 of the 14 credits they may use.                use. Measured, throughput_ref
                                                      rose from 0.759 to 0.784 and
                                                      throughput_owned fell from
                                                      0.725 to 0.675. Not fixed, and
                                                      listed with the throughput
                                                      miss.
56   The CompAck of a queued read named     critical  Read-queue entries are          rdq_ack_after_arid_reuse,
     the read by its ARID. The ARID went              numbered apart from the ARIDs   rdq_all_entries_wait_ack,
     back at the last R beat and the next             (home IDs 64 to 111) and        a_alloc_free
     read took it, so a late CompAck                  outnumber them. CompData names
     released the new read's line early,              the entry, which is allocated
     or matched nothing and held the line             before its AR and not reused
     forever.                                         before its CompAck. RREADY
                                                      needs only FIFO room, because
                                                      the AR waits for a free entry.
57   An ordered WriteUnique to Y released   critical  An ordered WriteUnique keeps    rdq_ordered_litmus,
     its tracker when its data was queued             its tracker until its write is  ordered_litmus_two_slice
     and its line at the B response.                  in the write-back queue and
     Another agent read the new Y and then            its CompAck has arrived. An
     the old X before the writer's                    unordered one is released once
     CompAck.                                         its write is queued and its
                                                      Comp has left.
58   A divergence came while a read sat in  critical  The move is a compared core     fault_rdq_random (seeds
     the read queue. The ledger had                   output with the tracker,        1 to 3), test-fault-mgr
     dropped it at its tracker's release,             entry, requester, TxnID and
     and the AR carries no requester, so              CompAck due, and the entry
     no error completion was sent.                    release is one too. The ledger
                                                      follows each read to its end.
59   A ReadUnique chained behind a read     major     A released head with a queued   rdq_chain_handover,
     miss's tracker in the cycle before               read hands the entry to its     test-tracker (hand-over
     the move. The tracker was freed and              successor, which waits for the  count), a_read_wait_ends
     reused, so the waiter was released by            entry's end. A link in the
     the wrong transaction or never.                  release cycle is handed over
                                                      the same way.
60   The read-ID budget counted IDs from    major     Budget corrected to about 29.5  throughput tests
     the AR, not from their reservation at            of 32. Stage I skips a          (read-ID occupancy)
     stage I, and left out read hits                  read-class head when no ID is
     holding IDs from I to D.                         free.
61   A queued read got no error completion  critical  The ledger keeps one item per   test-fault-mgr
     in the safe state, or got two, one               read-queue entry, made by the   (safe_state_queued_reads),
     for its tracker and one for its                  compared move, which marks the  fault_rdq_random
     entry.                                           tracker's item as answered.
                                                      CompData and CompAck with ID
                                                      64 plus the entry update it,
                                                      and the entry release clears
                                                      it.
62   Safe-state answers to mirrored         minor     Mirror answers carry DBID 112   test-fault-mgr
     requests used DBID 64 plus the slot,             plus the slot.
     which are read-queue IDs, so two
     CompAcks with one TXNID could clear
     each other.
63   A CompAck that arrived after CompData  major     The entry takes one response    rdq_ack_last_beat,
     beat 0 but before beat 1 left was                from its requester whenever a   a_end_done
     dropped as unmatched, so the entry               CompAck is due and ends once
     and its line stayed held for ever.               its second beat has left. A
                                                      forwarder that sends CompData
                                                      and answers SnpResp still
                                                      holds the line, like a false
                                                      SnpRespFwded, and the
                                                      specification says so.
64   The specification's example of a       minor     Example dropped. The            none needed (text)
     tracker with work after the move (a              specification says that such
     ReadUnique whose first phase returned            data only comes from a
     dirty data) cannot happen under the              misbehaving cluster and that
     snoop rules, and would race its own              the order of that write and
     write.                                           the read is then free.
65   Stale text after the move: the         minor     Text updated in the interface   none needed (text)
     ReadOnce release after a failed                  specification and the
     forward, the ledger's CompData DBID,             microarchitecture note.
     matching names a tracker only, the
     event list and the rebuild quiet
     flag.
66   The comparator test could not be       minor     The move is compared in group   test-lockstep (all
     aimed at the move and entry-release              9 with the acceptance events    groups)
     outputs.                                         and the entry release in group
                                                      10 with the tracker releases.
67   Silent spots: the order of an entry's  minor     Specified: the release may      rdq_read_error,
     release and the next request with its            come with or after the next     rdq_rebuild_queued,
     TxnID, SLVERR on beat 1 only, a link             acceptance, beat 0 waits for    rdq_chain_handover
     in the release cycle, and a queued               beat 1, a link in the release
     read in a set under rebuild.                     cycle is handed over, and a
                                                      general request of the set
                                                      parks.
68   All 16 AWIDs are busy and cluster 3's  critical  Stage D matches every live      test-snpaxi (writes
     WriteBack of X enters the write-back             queue entry, with or without    behind slow B
     queue with no AWID. If stage D                   an AWID, and WAIT_WR waits for  responses),
     matched only writes that hold an                 that entry's end. The           test-tracker,
     AWID, a ReadShared of X from cluster             tracker's write event fires     wbq_read_queued_write,
     1 would miss, read memory and get the            when the queue takes the        wbq_pool_full_empty
     old data.                                        write. Stale text on the
                                                      outstanding-write table
                                                      removed.
69   At 0.85 requests per cycle and 14.6%   major     The specification states the    throughput tests (queue
     writes the AWIDs are 97.6% busy, and             AWID pool as the bound (0.127   and AWID occupancy)
     a 32-entry queue is full in about a              writes per cycle, at most
     third of cycles with up to 97 writes             14.9% writes at 0.85) and a
     held in trackers. At 15% writes no               queueing estimate. The queue
     queue reaches 0.85.                              has 48 entries, full in 0.2%
                                                      of cycles at the measured
                                                      share. The 15% end of the
                                                      budget is a throughput limit.
70   An entry's last cycle was stated two   minor     One end cycle, the cycle in     test-tracker (wait on an
     ways, and a pass that stage D parked             which B reaches the slice.      outstanding write, B at
     on an entry in the cycle of its B                Stage D sees the entry up to    six offsets),
     could miss its wake-up and hang the              it, and a pass parked on the    a_rel_follows
     line.                                            entry in that cycle replays at
                                                      once. The probe counts the
                                                      same cycles.
71   The release table listed only          minor     One rule for every tracker      none needed (text)
     WriteBack, WriteUnique and eviction.             with a memory write, with
     A CleanUnique that invalidates a                 examples for CleanUnique and
     dirty O holder also writes memory,               ReadUnique, failed exclusives
     and a model that released it at its              and Comp FAULT. A
     CompAck would expect a later read to             WriteUnique's data is complete
     miss while the line is still held.               once both requester beats and
                                                      every SnpRespData beat are in.
72   Cluster 2 forwards X and returns it    critical  An uncorrectable word on its    data_ue_w,
     dirty to the home. A double-bit upset            way to memory, or met by a      data_ue_merge,
     hits a word of X in the line-data                merge, is fatal. The beat       data_ue_mdat,
     buffer. The beat leaves with WSTRB               leaves with WSTRB zero and the  data_array_test
     zero, memory keeps its old bytes and             slice enters the safe state,
     the slice carries on. The clusters               and a merge never re-encodes
     then drop their clean copies, and a              such a word. An uncorrectable
     later read gets the stale bytes as               read-FIFO word only turns its
     good data. A merge that read the bad             CompData beat into FAULT, and
     word would even re-encode it with a              the slice carries on. The
     good code.                                       array test writes and reads
                                                      only the spare line, so it
                                                      never damages live data.
73   A stuck row-address bit of the         critical  The line, the beat, the word    data_addr_row,
     single-copy buffer writes a WriteBack            and a per-use generation bit    data_gen_stale,
     beat of line 5 into line 13, which               are folded into each word's     data_fifo_ptr
     holds another write. Both bursts                 code as unstored bits, and the
     leave with good codes and nothing is             FIFO folds its slot and a
     logged. A stuck write enable sends a             generation bit. The FIFO
     line's previous contents as good, and            pointer and the write row
     a slip of the read-FIFO pointer gives            address are kept twice. A
     one cluster another's CompData.                  mismatch or a disagreement is
                                                      fatal (rows 77, 79 and 80
                                                      revise this). A lost
                                                      second write of a beat is not
                                                      caught and is listed as a
                                                      single point.
74   Agent 9 sends a partial WriteUnique    major     Once dirty snoop data is in a   data_wu_fail_dirty
     to X, which cluster 3 holds dirty.               WriteUnique's line, the line
     Beat 0 merges over cluster 3's bytes             is always written, with the
     and beat 1 arrives with an error. The            dirty bytes and the
     error completion superseded the data,            requester's bytes from its
     so cluster 3's dirty line, now held              well-formed beats only. The
     only in the buffer, was either lost              requester gets Comp FAULT. The
     or written with the failed write's               outcome is the same in every
     bytes.                                           arrival order.
75   Agents hold their CompAcks until       major     Stage I reserves a read-queue   data_rdq_ack_held
     every read-queue entry waits for one.            entry together with the ARID,
     A read miss has reserved an ARID and             and a request waits before
     an AR slot at stage I but finds no               acceptance while none is free.
     entry for its CompData, so its AR
     leaves late and the latency varies.
76   A divergence comes between the two     major     The ledger marks the first      data_cut_compdata
     beats of a CompData from the read                beat as sent from the compared
     queue. Beat 0 has left and the fence             m_dat flits, and the fault
     blocks beat 1. The ledger only knows             manager finishes a cut
     that the final response was sent, so             CompData with beat 1 carrying
     the requester either waits forever               FAULT, within the drain bound.
     for beat 1 or gets a second
     completion.
===  =====================================  ========  ==============================  ========================

Review of the line-data specification
-------------------------------------

The interface specification of the line-data change went to a reviewer who read only the
requirements and the three specification documents, as rows 61 to 67 did for the read queue. Rows
77 to 87 are the findings, and every fix is in the architecture and the interface specification.
Row 82 is stated and measured rather than removed.

===  =====================================  ========  ==============================  ========================
row  failing case                           severity  fix, or reason for none         covering test or run
===  =====================================  ========  ==============================  ========================
77   Memory returns A0, B0, B1, C0, C1,     critical  The FIFO stays a ring, with     data_fifo_interleave,
     D0, D1 and E0. B, C and D complete               the push pointer kept twice in  data_fifo_random,
     and free slots 1 to 6. The FIFO                  the shell. RREADY is asserted   data_fifo_ptr
     pushed in slot order, so the next                only while the free slots from
     beat needs slot 0, which A0 holds                the push pointer on cover
     until A1 comes, and RREADY stays low             every beat that RREADY already
     for good with 2 of 8 slots in use.               given could bring. When that
                                                      run is empty and no entry may
                                                      leave, the oldest entry leaves
                                                      alone with its own status, so
                                                      A0 leaves, A1 is taken and
                                                      leaves alone later. The
                                                      requester accepts the two
                                                      beats apart and treats FAULT
                                                      on either as a failed read.
                                                      The slot's lap is a 2-bit Gray
                                                      count in F[8] and F[11].
78   The R and B inputs passed one shared   critical  R and B are registered          data_rb_upset,
     register before both cores. A flipped            separately for the main copy    data_divergence_buffers
     BID bit ends the wrong write-back                and for the shadow's delay
     entry, a flipped RID bit hands one               line, each from the port pins.
     read's data to another, and a lost R             An upset reaches one copy and
     handshake drops a beat, all in both              is a divergence.
     copies alike, so nothing is compared.
79   Tracker 9's line holds W1's beat with  critical  The generation is 2 bits (Gray  data_gen_stale,
     generation 1. Two allocations later              count) for lines, and the FIFO  data_lost_write,
     the write of W2's beat 0 is lost. The            lap count too, folded in F[8]   data_reset_poison,
     one-bit generation is 1 again, so                and F[11]. After reset every    reset_x_macros
     W1's bytes go to memory as clean                 buffer row and FIFO slot is
     data. A lost write after a reset                 written with a poison word
     passes the same way.                             that is uncorrectable against
                                                      any generation. A word four
                                                      uses stale still passes and is
                                                      listed as a single point.
80   Read address bit 0 of bank 0 column 0  critical  Six macros per bank. Every      data_addr_row,
     is stuck. Word 0 of line 5 takes its             macro word stores its 7-bit     data_row_fault_macro
     data bits from line 4 (all ones) and             row index, and every read
     its check bits from line 5 (zeros).              checks the index of all six
     Every row of H has 26 data ones, so              macros. A wrong row in any one
     the syndrome is zero and memory gets             macro is a mismatch.
     ones.
81   Cluster 3 sends CopyBackWrData as      major     The core keeps R1 itself with   data_beat_order
     BEAT 1 and then BEAT 0 on consecutive            a ready time per write-back
     cycles. The W command for beat 0 is              entry, after the last buffer
     compared 2 cycles after its write                write of the line in either
     command and reads the old word, which            beat order. The interface says
     fences the slice or sends stale                  the beat order is free.
     bytes.
82   With the W read after the compare and  major     Not removed. The hold of about  throughput_ref,
     the B input register, an AWID is held            129 cycles and the bound of     throughput_owned
     about 129 cycles. At 14.6% writes and            14.6% are stated alike in the
     0.85 requests per cycle the pool                 interface and the
     needs 16.01 of 16 AWIDs, so the queue            architecture. The throughput
     has no steady state. The architecture            tests measure the hold and the
     still said about 126.                            rate, and a rate below 0.85 is
                                                      listed as a known issue.
83   The interface fixed only the weight-3  minor     The interface publishes the     test-ecc,
     columns. The weight-5 data columns               weight-5 data columns and the   data_array_test
     and the folded columns were left to              folded columns in a table,
     the generated table, so an expected              with the poison pattern and
     syndrome could only come from the                the rule it must meet.
     design.
84   The core names slot 4 and a stuck      minor     The single points table states  data_fifo_select
     select bit reads slot 5, which holds             the outcome by the lap count
     a beat of the other lap. The                     of the slot read: a mismatch,
     difference is two folded bits, so the            an uncorrectable beat
     beat leaves with CompData FAULT and              (CompData FAULT, logged), or
     the slice carries on, against the                no guaranteed outcome when
     claim that a select fault is a                   both lap bits differ.
     mismatch.
85   A stuck read-address bit turns the     minor     The array test logs a mismatch  data_array_test
     spare line into a live line during               in DUE_LOG with PORT 3 and
     the data array test. The read is a               MISMATCH, counts it and sets
     mismatch, which the interface said               IRQ_STATUS bit 6. No fatal
     cannot happen, and its outcome was               cause is raised, because no
     not defined.                                     live data was read.
86   Every mismatch is fatal, and so is     minor     Every uncorrectable or          data_due_fatal_log,
     every uncorrectable W or merge word.             mismatched word is logged,      data_ue_w
     The interface did not say whether                counted and sets IRQ_STATUS
     such a word also writes DUE_LOG,                 bit 6, whether it is fatal or
     counts in DUE_COUNT and sets                     not.
     IRQ_STATUS bit 6.
87   Two snooped clusters both answer one   minor     At most one snoop data          data_snp_twice
     partial WriteUnique with SnpRespData.            transfer is stored per
     A merge then finds two earlier writes            transaction. A later snoop
     of its beat in the forwarding                    beat for a beat that already
     registers, the winner is not defined             holds snoop bytes is consumed
     and the R3 checker fails on traffic              and stores nothing, so R3
     that must not stop the slice.                    holds.
===  =====================================  ========  ==============================  ========================

Review of the stage I fairness plan
-----------------------------------

A request could wait before acceptance without bound when other agents' streams kept taking the
cycles in which its bank and set allowed it. The plan that bounds that wait by an urgent request
went through four rounds, each reviewed by a reviewer who had no part in it and read only the
requirements, the plan and the interface specification. Rows 88 to 92 come from the first
round, rows 93 to 103 from the second, rows 104 to 113 from the third and rows 114 to 119 from
the fourth. The mechanism as built is the fourth plan with the fixes of rows 114 to 119. The
assertion names are those of the ingress checker, which runs in the SF pipeline unit test and in
every top-level test.

===  =====================================  ========  ==============================  ========================
row  failing case                           severity  fix, or reason for none         covering test or run
===  =====================================  ========  ==============================  ========================
88   A held ReadShared becomes urgent       critical  The urgent request is promised  fair_stream_starve,
     while its class admits it, waits                 a tracker from its first        a_urgent_promise,
     seven cycles for its bank, and                   urgent cycle and is admitted    a_urgent_not_refused
     another agent's first send of the                by the promise until it
     same class takes the tracker freed               issues.
     for it. The urgency ends and the race
     repeats on every release.
89   While the urgent request waits for     major     No other pass takes the last    a_urgent_snoop_room,
     its bank, other passes take the last             m_snp credit or read            a_urgent_read_room,
     read ID it needs, and it then waits              reservation that the urgent     throughput tests
     about 130 cycles for an R beat that              request needs, from its first
     its own holds made it miss.                      urgent cycle.
90   Holding every room and bank for the    major     Holds are narrowed: the bank    throughput tests before
     whole urgency, stalled cycles                    hold starts once the            and after the change
     included, could cost the reference               reservation can be made, the
     throughput.                                      rooms hold leaves a unit to
                                                      others while two are spare,
                                                      and there are no tracker or
                                                      grant holds.
91   A scrub step that has waited 32        major     A waited scrub step to that     a_urgent_bank_scrub,
     cycles to the urgent request's bank              bank is exempt from the bank    rebuild_end_saturated
     would wait for it without bound.                 hold once per urgency, and
                                                      scrub steps to other banks are
                                                      never held.
92   The plan counted an unadmitted cycle   minor     In hand and counted cycles are  review of the text
     as stalled in one rule and dropped               defined once, in Pipeline and
     urgency for it in another.                       latency, as the checker counts
                                                      them.
93   A held general request that becomes    critical  Only entries in hand are        a_urgent_chosen,
     urgent keeps the only urgency while              chosen, and the chosen one is   a_urgent_stays, rebuild
     its class refuses it, through a whole            promised a tracker, so it       tests
     rebuild, and a due copy-back behind              stays in hand.
     it gets no protection.
94   An eviction decided in stage D takes   critical  The promise counts in the       a_promise_real,
     the urgent request's tracker while it            bound evictions use.            a_promises_covered
     waits for its bank, which lifts the
     holds and can repeat.
95   Grant, Comp FAULT and first-send       critical  Those holds are gone. Only the  review of the text
     holds made four specification rules              choice cycle holds first
     false, among them that a first send              sends, and only at a class's
     is judged after the cycle's PCrdGrant            last spare tracker.
     and that none of RetryAck, PCrdGrant
     and issue delays another.
96   Holds that stay on while the urgent    major     The bank hold starts once the   throughput tests
     request lacks a read ID stop most of             reservation can be made, and
     the slice during read-pool stalls.               the wait count rises only
                                                      while the entry's own
                                                      reservation can be made.
97   The urgent request won only over       major     The urgent request goes ahead   a_urgency_cycles
     replays, so an urgent Evict could                of every other candidate and
     lose 11 round-robin turns and last 19            of the replay when it can
     cycles.                                          issue.
98   Skipping a due entry whose bank has a  major     No skip. A waited scrub step    a_due_wait
     waited scrub step moved the pointer              takes its place behind the
     past it, with no bound under                     urgent request and the replay.
     adversarial phase.
99   In hand was not defined for a request  critical  Such a request is in hand       a_urgent_chosen,
     that ends in Comp FAULT, which could             while a tracker above the       a_urgent_stays
     hold the urgency while exposed to the            scrubber's is free, needs no
     original starvation.                             reservation and is promised a
                                                      tracker.
100  A count cleared whenever candidacy     major     The count freezes while the     a_due_wait
     lapses never reaches 32 for a copy-              entry is not a candidate and
     back behind a held request that comes            clears only when it leaves.
     and goes.
101  Bounds stated in stalled cycles        major     The specification also states   fair_stream_starve
     cannot be checked from the ports.                the bound in cycles under
                                                      traffic the testbench
                                                      controls.
102  A replay-queue head in the urgent      minor     Accepted as a cost, bounded by  throughput tests
     request's bank blocks every replay               the urgency, since the bank
     behind it.                                       hold starts only once the
                                                      reservation can be made.
103  The new assertions would fire after a  minor     They are disabled after that    divergence and fault-
     fence or under fault injection.                  core's fence and while an       injection tests
                                                      injection is armed.
104  An urgent Comp FAULT request is        critical  A request is chosen only with   a_promise_real,
     chosen at the last free tracker, and             a tracker to spare, and the     a_promises_covered
     an eviction in the choice cycle takes            choice cycle holds first sends
     it.                                              and Comp FAULT requests unless
                                                      two are spare.
105  A waited scrub step in the urgent      major     Order: urgent, replay, waited   a_urgency_cycles
     request's set costs three cycles and             scrub, new, idle scrub. One
     recurs every 33 cycles, and the order            scrub step to the urgent bank
     of scrub, urgent request and replay              per urgency.
     was circular.
106  A blackout in every choice cycle caps  major     No blackout with two trackers   throughput tests
     first acceptances near 0.5 per cycle             to spare, and waits for
     when urgencies run back to back.                 credits or IDs do not make an
                                                      entry due.
107  Counted cycles depend on internal      major     Defined on counts at the start  fair_stream_starve
     reservation state.                               of the cycle, and the cycle
                                                      form of the bound under
                                                      controlled traffic is stated.
108  Rules on the full read pool, the       critical  The margins keep the 60th-      review of the text,
     scrub order and the 60th tracker                 tracker rule, and the           retry tests
     became false under the promise.                  specification states the rest.
109  The sticky bank hold lasts while the   minor     Accepted as a cost. The hold    throughput tests
     urgent request's reservation is                  starts only once the
     missing.                                         reservation can be made.
110  The definition of candidate left out   minor     Candidate defined in Pipeline   review of the text
     a copy-back that may pass a held                 and latency.
     general request.
111  The protocol models did not hold the   major     The models take the mechanism   make model
     promise, the choice hold and the bank            at a small due threshold.
     and room holds.
112  The bounds were not stated for other   minor     Per entry 12 cycles per buffer  review of the text
     buffer sizes.                                    entry, picks 11 other agents.
113  Whether the hold-start test counts     minor     It uses counts at the start of  a_rooms_early,
     this cycle's returns was undefined.              the cycle, as the checker       a_urgent_bank
                                                      does.
114  A per-entry bound from candidacy is    critical  The bound runs from the cycle   a_due_wait
     false when reads cannot reserve for a            the entry is due.
     long time, because nothing becomes
     due.
115  A Comp FAULT choice with two spare     critical  One to spare at the choice and  a_promise_real,
     but no hold can still be left without            a hold unless two are spare,    a_promises_covered
     a tracker when another Comp FAULT                with an assertion that
     request and an eviction take two.                promises never exceed free
                                                      trackers.
116  A Comp FAULT request at exactly one    minor     The bound is stated for         review of the text
     free tracker is never chosen.                    requests in hand with a
                                                      tracker to spare.
117  The rebuild's last scrub pass would    major     Only scrub steps to the urgent  rebuild_end_saturated
     wait behind the urgent request once              bank count, and a waited one
     the one scrub step allowed per                   to that bank is allowed once
     urgency was used by a walk step.                 per urgency.
118  A read after a failed forward could    major     Deferred snoops and late reads  a_urgent_snoop_room,
     take the last read ID after the bank             take only spare units unless    a_urgent_read_room
     hold starts, so the hold lasts a                 aged, and an age hold counts
     memory stall.                                    as no reservation.
119  A margin tested before the cycle's     minor     Margins are tested after the    a_promise_real,
     grant leaves the promise one short               cycle's grant, as admission     a_promises_covered
     when many retries are owed.                      is.
===  =====================================  ========  ==============================  ========================

Review of the grant hold
------------------------

A general retry could stay owed for as long as other agents kept sending copy-backs, because each
tracker that freed was taken by a copy-back at its lower bound. The plan that makes an owed general
grant due after 16 grant slots, and then holds copy-backs and Comp FAULT requests at the general
bound, was reviewed by a reviewer who had no part in it and read only the requirements, the plan
and the interface specification. All three findings were taken before the RTL was written. The
assertion names are those of the grant checker, which runs in the SF pipeline unit test and in
every top-level test.

===  =====================================  ========  ==============================  ========================
row  failing case                           severity  fix, or reason for none         covering test or run
===  =====================================  ========  ==============================  ========================
120  At 16 trackers seven general requests  critical  No counting and no hold while   rebuild_grant_hold,
     of a set under rebuild park, an                  a set rebuild runs.             a_hold_outside_rebuild,
     eighth is retried and its grant                                                  model-rebuild-hold-hang
     becomes due, and the cluster's Evict
     that SnpCleanInvSet waits for is
     refused and never granted, so the
     rebuild never ends.
121  With ``m_rsp`` taking a flit one       major     Only grant slots, cycles in     sf_pipe grant throttle
     cycle in 20, the general grant is                which a PCrdGrant could be      case, a_due_after_slots
     due at every slot, so a copy-back                queued, are counted.
     grant is never sent.
122  At 16 trackers one agent sending       minor     While the general grant is      sf_pipe grant case with
     requests that end with Comp FAULT                due, such a request needs       a Comp FAULT stream,
     every cycle keeps ``available`` at 9             ``available`` above 10 after    a_fault_room
     or below, so a due grant never goes.             the cycle's grant (row 123).
===  =====================================  ========  ==============================  ========================

Review of the copy-back grant hold
----------------------------------

A copy-back retry could stay owed for as long as other agents kept sending requests that end with
Comp FAULT, because while their Comp responses left more slowly than new ones arrived they took
every tracker that freed above 1. The plan that makes an owed copy-back grant due after 16 grant
slots, and then holds Comp FAULT requests above the copy-back bound, was reviewed by a reviewer
who had no part in it and read only the requirements, the plan and the interface specification.
All six findings were taken before the RTL was committed. The assertion names are those of the
grant checker (``chx_ingress_grant_sva``) and the ingress checker (``chx_ingress_sva``), which run
in the SF pipeline unit test and in every top-level test.

===  =====================================  ========  ==============================  ========================
row  failing case                           severity  fix, or reason for none         covering test or run
===  =====================================  ========  ==============================  ========================
123  While a grant is due, a Comp FAULT     major     While a grant is due, a Comp    a_fault_room,
     request issued in a cycle that is no             FAULT request needs             a_fault_leaves_due_grant
     grant slot (the RetryAck and                     ``available`` one above that    (no run reached a full
     PCrdGrant queue full) takes the                  grant's bound after the         queue while a grant was
     tracker the grant waits for: at 6                cycle's grant: above 6 for      due; not tested)
     for copy-back, at 10 for the                     copy-back, above 10 for the
     general hold already landed.                     general hold.
124  The bound is counted in grant slots,   major     The specification states that   fair_fault_starve, bound
     and nothing said how ``m_rsp``                   the queue and the responses     derived in ``m_rsp``
     shares its flits between the queue               of passes take turns on         flits at the test's
     and the responses of passes, so no               ``m_rsp``, so a full queue      credit return
     test could turn slots into cycles.               frees an entry at least with
                                                      every second flit.
125  Only clusters can be owed a copy-back  minor     The bound states 7 grants to    sf_pipe copy-back fault
     retry, so the bound of 11 grants to              other clusters and at most 8    cases (one owed retry
     others ahead was loose.                          waits at full size, one wait    only; several owed
                                                      below 32 trackers.              clusters not run)
126  When both grants can go, the turn can  minor     A due copy-back grant wins      a_copyback_grant_goes,
     give the slot to a general grant                 the turn.                       c_copyback_due_over_general
     that is not due, so "the first slot
     with room" was not exact.
127  The rebuild argument left out granted  minor     Trackers and classes counts     rebuild_fault_hold (16
     resends that wait behind their own               the case: at most 3 copy-back   trackers and full size,
     agent's Comp FAULT request.                      promises while one is owed,     one WriteBack behind a
                                                      so ``available`` returns to 6   Comp FAULT request; the
                                                      or more and the hold cannot     full-size case with
                                                      stop a rebuild.                 granted resends behind
                                                                                      such requests not built)
128  The tests could pass without reaching  minor     Covers of the hold in the       c_copyback_due and
     the hold, and their cycle bounds                 checker; the tests derive       c_copyback_due_fault_refused
     were round numbers.                              their bounds from the           (reached in the unit
                                                      specification.                  bench), fair_fault_starve
===  =====================================  ========  ==============================  ========================
