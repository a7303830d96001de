-- Chuxiong-HN requester protocol at message level, one slice
--
-- Clusters and one I/O agent share two lines that fall in the one
-- snoop-filter set, which has a single way, so every allocation of the other
-- line evicts. The last cluster only reads and evicts line 0. The slice has
-- NTRK request trackers (one kept for copy-backs), one eviction tracker, a
-- request buffer of REQ_BUF entries whose credits the fabric holds, and at
-- most RETRY_BOUND retries out per class. A refused first send gets RetryAck
-- while its class may have another retry out and is held in the buffer
-- otherwise. While an owed general grant is due, outside a rebuild,
-- copy-back first sends take the general bound and no copy-back grant goes.
-- A home pass is atomic here, the pipeline timing is in the pipeline model. Agents send requests in bursts of BURST, and the next
-- burst starts only when the slice is quiet, which bounds the states.
--
-- RUN picks one of five runs, each small enough to finish within five
-- minutes:
--   0  three clusters, ordered writes, and exclusive pairs of the I/O agent
--      on line 0 (every ReadOnce there is exclusive, and its next unordered
--      WriteUnique is the store)
--   1  the set rebuild, with two clusters, no ReadUnique and I/O reads
--      only. An uncorrectable tag may clear the way once per burst, after
--      at most ERROR_WINDOW of its requests, and the agents may then send
--      REBUILD_BURST more, less those sent before the error. General
--      requests park, SnpCleanInvSet goes out once the set is quiet, and
--      each cluster answers after its copy-backs of the set, including the
--      one for a line whose CleanUnique is parked.
--   2  exclusive pairs of cluster 0 on line 0 (every ReadShared there is
--      exclusive, and its next CleanUnique is the store), without ordered
--      writes and without the I/O agent's pairs
--   3  the urgent request, with two clusters, three request trackers and
--      bursts of three, without the rebuild, exclusives and ordered writes.
--      Runs 0 and 2 never make a request due, because a general first send
--      is in hand only while every tracker is free and a burst of two is too
--      short for a copy-back to lose two turns.
--   4  the grant hold, with two clusters, two request trackers and bursts of
--      three, without the rebuild, exclusives and ordered writes. A burst
--      can then hold a tracker, owe a general retry and send a copy-back.
-- A ghost flag per agent says whether the value its exclusive read returned
-- is still the latest, and a passing exclusive store asserts it.
--
-- The fabric sends a general first send only while it holds GENERAL_CREDITS
-- request credits, a copy-back first send only with COPYBACK_CREDITS, and a
-- resend with any credit, so one buffer entry is left to resends and one
-- more to copy-backs. With both at 1 and a two-entry buffer, run 1
-- deadlocks: the general tracker is parked behind the rebuild, a general
-- retry is owed, and two held general requests fill the buffer, so the
-- Evict that the rebuild waits for cannot be sent.
--
-- Memory reads go through a read queue of NRDQ entries with NARID read
-- IDs. A request that may read memory is issued only while an ID and an
-- entry are free, as stage I reserves them. When the AR leaves, the entry
-- takes the line, the requester, the granted state and the CompAck, and the
-- tracker is released in the same step. Its chain successors then wait for
-- the entry as a pass does that finds the line in the queue. The R burst
-- gives the ID back and sends CompData named by the entry, which ends at
-- the CompAck (or at once for a ReadOnce). A late read after a failed
-- forward waits in its tracker for an ID and an entry. Memory writes go
-- through a write-back queue of NWBQ entries, one write of a line at a
-- time. A tracker's write enters the queue when its data is complete and,
-- for WriteUnique, every snoop answer is in, and the tracker is released
-- then unless it still waits for a CompAck. Every tracker and every queue
-- entry owns one buffer line. The write and the entry swap lines, and a
-- line may be written by a new use only after its last W read, which
-- happens in the step of the B. With RDQ_END_AT_R the read-queue entry ends
-- with its CompData, which the checker must reject.
--
-- Every buffered request counts the passes of other requests and replays
-- that issue while it is in hand (a resend, a first send that its class
-- admits, or the urgent request) and its read reservation can be made. At
-- DUE it is due, and the next pass waits until one due entry in hand has
-- been chosen as urgent. An urgent first send is promised a tracker from
-- the step after its choice, and admission and grants subtract the promise.
-- Between the choice and that step at most one other pass issues, without
-- first sends when the urgent class has no margin and with no RetryAck or
-- grant. The urgent request then goes ahead of every other pass while its
-- read reservation can be made, and no other pass takes the last one.
--
-- Left out: exclusives on line 1 and from cluster 1, ordered exclusive
-- writes, partial writes (every WriteUnique is a full line), requests served
-- as quarantined before their rebuild starts (the error and the start are
-- one step), a second quarantined set, error completions and the safe
-- state, repeated stores by a holder already in M, credits on channels
-- other than s_req (the network is an unordered bag of flits), the order of
-- one agent's requests in the buffer, write IDs and the order of writes in
-- the queue, single R beats and the read-data FIFO, CompAcks that come
-- before their CompData, AXI error responses, and the cycles between a move
-- and the release of its tracker (the pipeline model has them). Of the
-- urgent request: the rotating pointer (any due entry may be chosen), the
-- bank hold and every bound in cycles (a step is not a cycle), m_snp credits
-- in the rooms hold, scrub steps, requests that end in Comp FAULT and the
-- per-class RetryAck pointers. Of the grant hold: the count of grant slots
-- and the m_rsp room (any step may make the grant due), Comp FAULT
-- admission, and the urgent request while a grant is due, which no run
-- reaches. The copy-back grant hold as a whole, as it holds back only
-- requests that end in Comp FAULT.

const
  -- 0 the full message model, 1 the set rebuild, 2 exclusive pairs of
  -- clusters, 3 the urgent request, 4 the grant hold
  RUN: 0;
  -- request credits the fabric must hold to send a general or a copy-back
  -- first send, a resend needs one. 1 and 1 turn the reserve off.
  GENERAL_CREDITS: 3;
  COPYBACK_CREDITS: 2;

  REBUILD: RUN = 1;
  CL_EXCL: RUN = 2;
  IO_EXCL: RUN = 0;
  ORDERED: RUN = 0;
  IO_WRITES: RUN != 1;
  -- ReadUnique of the clusters, which run 1 sees only as a CleanUnique
  -- served as ReadUnique
  READ_UNIQUE: RUN != 1;
  -- the urgent request must be reached in run 3
  COVER_URGENT: RUN = 3;
  -- the grant hold must refuse a copy-back in run 4
  COVER_HOLD: RUN = 4;
  NCL: (RUN = 0 | RUN = 2) ? 3 : 2;
  IO: NCL;
  NL: 2;
  NTRK: (RUN = 3) ? 3 : 2;
  EVT: NTRK;
  RSV_CPB: 1;
  -- retries out per class
  RETRY_BOUND: 1;
  -- passes of other requests that make an entry in hand due
  DUE: 2;
  -- first sends that can take a tracker in the cycle an urgent request is
  -- chosen. Evictions have their own tracker here, so only the pass counts.
  CHOICE_MARGIN: 1;
  REQ_BUF: 3;
  BURST: (RUN = 3 | RUN = 4) ? 3 : 2;
  -- first sends that an uncorrectable tag adds to the burst
  REBUILD_BURST: 2;
  -- first sends of a burst that may go before the tag error
  ERROR_WINDOW: 1;
  NMSG: (RUN = 0 | RUN = 2) ? 10 : 12;
  -- memory side: read-queue entries, read IDs and write-back queue entries
  NRDQ: 2;
  NARID: 1;
  NWBQ: 1;
  -- broken on purpose: a read-queue entry ends with its CompData, not at
  -- the CompAck
  RDQ_END_AT_R: false;
  -- broken on purpose: the grant hold goes on during a set rebuild
  HOLD_IN_REBUILD: false;

type
  Cl: 0..NCL-1;
  Ag: 0..NCL;
  Ln: 0..NL-1;
  Tk: 0..NTRK;
  ReqTk: 0..NTRK-1;
  Rq: 0..NRDQ-1;
  Wq: 0..NWBQ-1;
  -- home IDs: the trackers, then the read-queue entries
  Hid: 0..NTRK+NRDQ;
  -- buffer lines: one per tracker, one per write-back queue entry, a spare.
  -- Which line is which matters only to ownership, so they are symmetric.
  Bl: scalarset(NTRK+NWBQ+2);
  Count: 0..NL;
  Slot: scalarset(NMSG);

  Cls: enum {GEN, CPB};
  Op: enum {RS, RU, CU, RO, WB, EV, WU, BINV};
  Cst: enum {CI, CS, CO, CE, CM};
  DirSt: enum {DINV, DSHARED, DOWNED, DUNIQUE};
  TrkSt: enum {T_FREE, T_RUN, T_CHAIN, T_REPLAY, T_WAITWR, T_WAITRD, T_PARK};
  RdqSt: enum {Q_FREE, Q_READ, Q_ACK};
  WbqSt: enum {W_FREE, W_QUEUED};
  RbSt: enum {RB_IDLE, RB_QUIET, RB_ANSWERS};
  Hold: enum {HOLD_NONE, HOLD_CPB, HOLD_ALL};

  Flit: enum {
    REQ,
    SNP_SHARED_FWD, SNP_UNIQUE_FWD, SNP_ONCE_FWD, SNP_INVALID, SNP_CLEAN_INVALID,
    SNP_CLEAN_INV_SET,
    SNP_RESP, SNP_RESP_FWDED, COMP_ACK,
    SNP_RESP_DATA, CB_WR_DATA, CB_WR_CANCEL, NCB_WR_DATA,
    COMP, DBID_RESP, COMP_DBID_RESP, RETRY_ACK, PCRD_GRANT, COMP_DATA
  };

  -- fields unused by a flit stay undefined
  Msg: record
    flit: Flit;
    agent: Ag;
    line: Ln;
    op: Op;
    allow: boolean;
    ordered: boolean;
    trk: Hid;
    cls: Cls;
    state: Cst;
    fresh: boolean;
    fwd: Ag;
    excl: boolean;
    exok: boolean;
    -- request wait count and urgency
    wait: 0..DUE;
    urgent: boolean;
  end;

  Pend: record
    op: Op;
    retried: boolean;
    ordered: boolean;
    older: boolean;
    dbid: boolean;
    comp: boolean;
    trk: Hid;
    wb_state: Cst;
    wb_fresh: boolean;
    wb_cancel: boolean;
    excl: boolean;
  end;

  Dir: record
    st: DirSt;
    line: Ln;
    pres: array [Cl] of boolean;
    owner: Cl;
  end;

  Trk: record
    st: TrkSt;
    in_cam: boolean;
    op: Op;
    agent: Ag;
    line: Ln;
    ordered: boolean;
    cls: Cls;
    behind: Tk;
    snp: array [Cl] of boolean;
    fwd_tgt: Cl;
    phase2: Cl;
    grant: Cst;
    read_nofwd: boolean;
    comp_after: boolean;
    data_due: boolean;
    req_data: boolean;
    req_cancel: boolean;
    req_fresh: boolean;
    snp_data: boolean;
    snp_fresh: boolean;
    write_mem: boolean;
    written: boolean;
    ack_due: boolean;
    dbid_sent: boolean;
    way: boolean;
    excl: boolean;
    exfail: boolean;
    -- its read has moved to the read queue
    moved: boolean;
    -- a late read waits for a read ID and an entry
    read_due: boolean;
  end;

  Rdq: record
    st: RdqSt;
    agent: Ag;
    line: Ln;
    grant: Cst;
    ack: boolean;
    way: boolean;
  end;

  Wbq: record
    st: WbqSt;
    line: Ln;
    fresh: boolean;
    way: boolean;
  end;

var
  cache: array [Cl] of array [Ln] of Cst;
  cfresh: array [Cl] of array [Ln] of boolean;
  pend: array [Ag] of array [Ln] of Pend;
  credits: array [Ag] of array [Cls] of Count;
  owed: array [Ag] of array [Cls] of Count;
  reserved: array [Cls] of 0..NTRK;
  sf: Dir;
  trk: array [Tk] of Trk;
  rdq: array [Rq] of Rdq;
  arids: 0..NARID;
  wbq: array [Wq] of Wbq;
  -- buffer line of each tracker and queue entry, and lines whose data has
  -- not had its last W read
  trk_bl: array [Tk] of Bl;
  wbq_bl: array [Wq] of Bl;
  unread: array [Bl] of boolean;
  spare: Bl;
  budget: 0..BURST+REBUILD_BURST;
  rebuilt: boolean;
  mem_fresh: array [Ln] of boolean;
  net: array [Slot] of Msg;
  mon_valid: array [Ag] of boolean;
  mon_line: array [Ag] of Ln;
  xline: array [Ag] of Ln;
  xfresh: array [Ag] of boolean;
  -- requests in the shared buffer, so the fabric holds REQ_BUF minus this
  buffered: 0..REQ_BUF;
  rebuild: RbSt;
  answer_due: array [Cl] of boolean;
  set_snooped: array [Cl] of boolean;
  -- the Evict or WriteBack that SnpCleanInvSet asks for while the cluster's
  -- own CleanUnique of the line is outstanding
  set_cpb: array [Cl] of array [Ln] of Pend;
  -- first sends held in the cycle that chooses an urgent request, undefined
  -- in every other cycle
  choice_hold: Hold;
  -- an owed general grant has waited long enough to hold copy-backs back
  gen_due: boolean;

-- Network

-- slots are a scalarset, so the verifier sees the network as a bag
procedure Send(m: Msg);
begin
  for s: Slot do
    if isundefined(net[s].flit) then
      net[s] := m;
      return;
    end;
  end;
  error "network full";
end;

procedure SendReqX(a: Ag; l: Ln; o: Op; allow: boolean; c: Cls; ordered: boolean; excl: boolean);
var m: Msg;
begin
  undefine m;
  m.flit := REQ; m.agent := a; m.line := l; m.op := o; m.allow := allow;
  if !allow then m.cls := c; end;
  if o = WU then m.ordered := ordered; end;
  if excl then m.excl := true; end;
  m.wait := 0; m.urgent := false;
  buffered := buffered + 1;
  Send(m);
end;

-- The fabric holds the request credits of every agent
function CanSend(c: Cls; first: boolean): boolean;
begin
  if !first then
    return buffered < REQ_BUF;
  elsif c = GEN then
    return REQ_BUF - buffered >= GENERAL_CREDITS;
  else
    return REQ_BUF - buffered >= COPYBACK_CREDITS;
  end;
end;

procedure SendReq(a: Ag; l: Ln; o: Op; allow: boolean; c: Cls; ordered: boolean);
begin
  SendReqX(a, l, o, allow, c, ordered, false);
end;

procedure SendSnoop(f: Flit; c: Cl; l: Ln; t: Tk; requester: Ag);
var m: Msg;
begin
  undefine m;
  m.flit := f; m.agent := c; m.line := l; m.trk := t;
  if f = SNP_SHARED_FWD | f = SNP_UNIQUE_FWD | f = SNP_ONCE_FWD then m.fwd := requester; end;
  Send(m);
end;

procedure SendToHome(f: Flit; a: Ag; l: Ln; t: Hid);
var m: Msg;
begin
  undefine m;
  m.flit := f; m.agent := a; m.line := l; m.trk := t;
  Send(m);
end;

procedure SendDataToHome(f: Flit; a: Ag; l: Ln; t: Hid; fresh: boolean);
var m: Msg;
begin
  undefine m;
  m.flit := f; m.agent := a; m.line := l; m.trk := t;
  if f != CB_WR_CANCEL & f != NCB_WR_DATA then m.fresh := fresh; end;
  Send(m);
end;

procedure SendRsp(f: Flit; a: Ag; l: Ln; t: Hid; s: Cst);
var m: Msg;
begin
  undefine m;
  m.flit := f; m.agent := a; m.line := l;
  if f != RETRY_ACK & f != PCRD_GRANT then m.trk := t; end;
  if f = COMP & a != IO then m.state := s; end;
  Send(m);
end;

procedure SendExComp(a: Ag; l: Ln; t: Hid; s: Cst; ok: boolean);
var m: Msg;
begin
  undefine m;
  m.flit := COMP; m.agent := a; m.line := l; m.trk := t; m.exok := ok;
  if a != IO then m.state := s; end;
  Send(m);
end;

procedure SendCredit(f: Flit; a: Ag; l: Ln; c: Cls);
var m: Msg;
begin
  undefine m;
  m.flit := f; m.agent := a; m.cls := c;
  if f = RETRY_ACK then m.line := l; end;
  Send(m);
end;

procedure SendCompData(a: Ag; l: Ln; t: Hid; s: Cst; fresh: boolean);
var m: Msg;
begin
  undefine m;
  m.flit := COMP_DATA; m.agent := a; m.line := l; m.state := s; m.fresh := fresh;
  if a != IO then m.trk := t; end;
  if a = IO then assert fresh "ReadOnce returned stale data"; end;
  Send(m);
end;

-- Data value: a write makes every other copy of the line stale

procedure Write(l: Ln; w: Ag);
begin
  for a: Ag do
    if a != w & !isundefined(xline[a]) & xline[a] = l then xfresh[a] := false; end;
  end;
  mem_fresh[l] := false;
  for c: Cl do
    if cache[c][l] != CI then cfresh[c][l] := false; end;
    if !isundefined(pend[c][l].wb_fresh) then pend[c][l].wb_fresh := false; end;
    if !isundefined(set_cpb[c][l].wb_fresh) then set_cpb[c][l].wb_fresh := false; end;
  end;
  for t: Tk do
    if trk[t].st != T_FREE & trk[t].line = l then
      if !isundefined(trk[t].snp_fresh) then trk[t].snp_fresh := false; end;
      if trk[t].op = WB & trk[t].req_data & !trk[t].req_cancel then trk[t].req_fresh := false; end;
    end;
  end;
  for q: Wq do
    if wbq[q].st != W_FREE & wbq[q].line = l then wbq[q].fresh := false; end;
  end;
  for s: Slot do
    if !isundefined(net[s].fresh) & net[s].line = l then net[s].fresh := false; end;
  end;
end;

-- Snoop filter

function Hit(l: Ln): boolean;
begin
  return sf.st != DINV & sf.line = l;
end;

function Present(a: Ag; l: Ln): boolean;
begin
  return a != IO & Hit(l) & sf.pres[a];
end;

function HasOthers(a: Ag; l: Ln): boolean;
begin
  return Hit(l) & exists c: Cl do c != a & sf.pres[c] end;
end;

function OtherCount(a: Ag; l: Ln): 0..NCL;
var n: 0..NCL;
begin
  n := 0;
  if Hit(l) then
    for c: Cl do
      if c != a & sf.pres[c] then n := n + 1; end;
    end;
  end;
  return n;
end;

function Forwarder(a: Ag): Cl;
begin
  if sf.owner != a & sf.pres[sf.owner] then return sf.owner; end;
  for c: Cl do
    if c != a & sf.pres[c] then return c; end;
  end;
  error "no forwarder";
  return 0;
end;

procedure SetUnique(a: Cl; l: Ln);
begin
  sf.st := DUNIQUE; sf.line := l;
  for c: Cl do sf.pres[c] := (c = a); end;
  sf.owner := a;
end;

procedure RemoveHolder(a: Cl);
begin
  sf.pres[a] := false;
  if forall c: Cl do !sf.pres[c] end then
    undefine sf;
    sf.st := DINV;
  elsif sf.owner = a then
    sf.st := DSHARED;
    for c: Cl do
      if sf.pres[c] & sf.owner = a then sf.owner := c; end;
    end;
  end;
end;

-- Trackers

function FreeTrackers(): 0..NTRK;
var n: 0..NTRK;
begin
  n := 0;
  for t: ReqTk do
    if trk[t].st = T_FREE then n := n + 1; end;
  end;
  return n;
end;

function Owed(c: Cls): 0..(NCL+1)*NL;
var n: 0..(NCL+1)*NL;
begin
  n := 0;
  for a: Ag do n := n + owed[a][c]; end;
  return n;
end;

function RetriesOut(c: Cls): 0..(NCL+1)*NL+NTRK;
begin
  return Owed(c) + reserved[c];
end;

function InChoice(): boolean;
begin
  return !isundefined(choice_hold);
end;

function IsReq(s: Slot): boolean;
begin
  return !isundefined(net[s].flit) & net[s].flit = REQ;
end;

-- an urgent first send holds a tracker from its first urgent cycle
function Promised(): 0..1;
begin
  if !InChoice() & exists s: Slot do IsReq(s) & net[s].urgent & net[s].allow end then
    return 1;
  end;
  return 0;
end;

function Unpromised(): -NTRK-1..NTRK;
begin
  return FreeTrackers() - reserved[GEN] - reserved[CPB] - Promised();
end;

function Least(x: 0..(NCL+1)*NL*2; y: 0..(NCL+1)*NL*2): 0..(NCL+1)*NL*2;
begin
  if x < y then return x; else return y; end;
end;

-- A first send leaves trackers for the retries owed. While a general grant
-- is due, copy-back first sends take the general bound.
function ClassBound(c: Cls): 0..RSV_CPB+RETRY_BOUND;
begin
  if c = GEN | gen_due then
    return RSV_CPB + Least(RETRY_BOUND, Owed(GEN) + Owed(CPB));
  else
    return Least(RETRY_BOUND, Owed(CPB));
  end;
end;

function Admit(c: Cls): boolean;
begin
  return Unpromised() > ClassBound(c);
end;

function GrantRoom(c: Cls): boolean;
begin
  if c = GEN then
    return Unpromised() > RSV_CPB;
  else
    return !gen_due & Unpromised() > 0;
  end;
end;

-- queue entries keep the way busy as trackers do
function WayBusy(self: Tk): boolean;
begin
  return (exists t: Tk do t != self & trk[t].st != T_FREE & trk[t].way end) |
         (exists q: Rq do rdq[q].st != Q_FREE & rdq[q].way end) |
         (exists q: Wq do wbq[q].st != W_FREE & wbq[q].way end);
end;

-- Read queue

function RdqHolds(l: Ln): boolean;
begin
  return exists q: Rq do rdq[q].st != Q_FREE & rdq[q].line = l end;
end;

function ReadRoom(): boolean;
begin
  return arids < NARID & exists q: Rq do rdq[q].st = Q_FREE end;
end;

function MayRead(o: Op): boolean;
begin
  return o = RS | o = RU | o = CU | o = RO;
end;

-- Urgent request

function ReqClass(o: Op): Cls;
begin
  if o = WB | o = EV then return CPB; else return GEN; end;
end;

-- a resend has its grant, and the urgent request its promise
function InHand(m: Msg): boolean;
begin
  return m.urgent | !m.allow | Admit(ReqClass(m.op));
end;

function ReservationOk(m: Msg): boolean;
begin
  return !MayRead(m.op) | ReadRoom();
end;

function UrgentExists(): boolean;
begin
  return exists s: Slot do IsReq(s) & net[s].urgent end;
end;

function UrgentCanIssue(): boolean;
begin
  return exists s: Slot do IsReq(s) & net[s].urgent & ReservationOk(net[s]) end;
end;

function UrgentReads(): boolean;
begin
  return exists s: Slot do IsReq(s) & net[s].urgent & MayRead(net[s].op) end;
end;

function SpareReads(): 0..NRDQ;
var n: 0..NRDQ;
begin
  n := 0;
  for q: Rq do
    if rdq[q].st = Q_FREE then n := n + 1; end;
  end;
  if NARID - arids < n then n := NARID - arids; end;
  return n;
end;

-- a due entry in hand must be chosen before the next pass
function ChoiceDue(): boolean;
begin
  return !UrgentExists() &
         exists s: Slot do IsReq(s) & net[s].wait = DUE & InHand(net[s]) end;
end;

function Margin(c: Cls): boolean;
begin
  return Unpromised() > ClassBound(c) + CHOICE_MARGIN;
end;

-- Stage I holds for a pass other than a RetryAck. In the choice cycle only
-- the first sends that could take the promised tracker wait. Afterwards the
-- urgent request goes first whenever its reservation can be made, and
-- otherwise no other pass takes the last read reservation it needs.
function PassAllowed(urgent: boolean; first: boolean; c: Cls; reads: boolean): boolean;
begin
  if InChoice() then
    return urgent | !first | choice_hold = HOLD_NONE | (choice_hold = HOLD_CPB & c = GEN);
  end;
  if ChoiceDue() then return false; end;
  if urgent | !UrgentExists() then return true; end;
  if UrgentCanIssue() then return false; end;
  return !(reads & UrgentReads() & SpareReads() < 2);
end;

-- a pass costs every other entry in hand with its reservation one turn
function WaitRises(r: Slot): boolean;
begin
  return IsReq(r) & !net[r].urgent & net[r].wait < DUE & InHand(net[r]) & ReservationOk(net[r]);
end;

-- The AR leaves: the lowest free entry takes the read, and the tracker
-- drops its CompData and CompAck
procedure MoveRead(t: Tk; grant: Cst);
var q: Rq; found: boolean;
begin
  assert ReadRoom() "read moved without an ID or an entry";
  assert !RdqHolds(trk[t].line) "second read of a line in the read queue";
  found := false;
  for r: Rq do
    if !found & rdq[r].st = Q_FREE then q := r; found := true; end;
  end;
  arids := arids + 1;
  rdq[q].st := Q_READ;
  rdq[q].agent := trk[t].agent;
  rdq[q].line := trk[t].line;
  rdq[q].grant := grant;
  rdq[q].ack := trk[t].agent != IO;
  rdq[q].way := trk[t].way;
  trk[t].moved := true;
  trk[t].ack_due := false;
end;

procedure RdqEnd(q: Rq);
var l: Ln;
begin
  l := rdq[q].line;
  undefine rdq[q];
  rdq[q].st := Q_FREE;
  for t: Tk do
    if trk[t].st = T_WAITRD & trk[t].line = l then trk[t].st := T_REPLAY; end;
  end;
end;

-- Write-back queue

function WbqHolds(l: Ln): boolean;
begin
  return exists q: Wq do wbq[q].st != W_FREE & wbq[q].line = l end;
end;

function WbqRoom(): boolean;
begin
  return exists q: Wq do wbq[q].st = W_FREE end;
end;

-- The write enters the lowest free entry, and the tracker and the entry
-- swap buffer lines
procedure QueueWrite(t: Tk; fresh: boolean);
var q: Wq; found: boolean; b: Bl;
begin
  found := false;
  for r: Wq do
    if !found & wbq[r].st = W_FREE then q := r; found := true; end;
  end;
  assert found "write queued with no free entry";
  wbq[q].st := W_QUEUED;
  wbq[q].line := trk[t].line;
  wbq[q].fresh := fresh;
  wbq[q].way := trk[t].way & trk[t].op != BINV;
  b := wbq_bl[q];
  wbq_bl[q] := trk_bl[t];
  trk_bl[t] := b;
  unread[wbq_bl[q]] := true;
end;

-- A write into a tracker's own buffer line
procedure FillLine(t: Tk);
begin
  assert !unread[trk_bl[t]] "buffer line written before its last W read";
end;

function SnoopsDue(t: Tk): boolean;
begin
  return exists c: Cl do trk[t].snp[c] end;
end;

-- A released head whose read is still queued hands the entry to its
-- successor, which waits for the entry's end
procedure Release(t: Tk);
var handover: boolean;
begin
  handover := trk[t].moved & RdqHolds(trk[t].line);
  for u: Tk do
    if trk[u].st = T_CHAIN & trk[u].behind = t then
      if handover then trk[u].st := T_WAITRD; else trk[u].st := T_REPLAY; end;
      trk[u].way := trk[u].way | trk[t].way;
      undefine trk[u].behind;
    end;
  end;
  undefine trk[t];
  trk[t].st := T_FREE;
end;


-- A parked pass gives up its line, so a waiter behind it replays
procedure Park(t: Tk);
begin
  for u: Tk do
    if trk[u].st = T_CHAIN & trk[u].behind = t then
      trk[u].st := T_REPLAY;
      undefine trk[u].behind;
    end;
  end;
  trk[t].st := T_PARK;
  trk[t].in_cam := false;
  trk[t].way := false;
end;

-- a cluster holds the line dirty, in its cache or in a write-back
function DirtyCopy(l: Ln): boolean;
begin
  return exists c: Cl do
    cache[c][l] = CM | cache[c][l] = CO |
    (!isundefined(pend[c][l].op) & pend[c][l].op = WB & !pend[c][l].wb_cancel) |
    (!isundefined(set_cpb[c][l].op) & set_cpb[c][l].op = WB)
  end;
end;

-- Memory writes and completions once every snoop response and data beat is in
procedure Advance(t: Tk);
var l: Ln; fresh: boolean;
begin
  if trk[t].st != T_RUN then return; end;
  l := trk[t].line;
  if SnoopsDue(t) then return; end;

  -- second phase of ReadUnique
  if !isundefined(trk[t].phase2) then
    trk[t].snp[trk[t].phase2] := true;
    trk[t].fwd_tgt := trk[t].phase2;
    SendSnoop(SNP_UNIQUE_FWD, trk[t].phase2, l, t, trk[t].agent);
    undefine trk[t].phase2;
    return;
  end;

  if trk[t].data_due | trk[t].read_due then return; end;

  -- merged line to the write-back queue, which takes one write of a line.
  -- Comp does not wait for the queue, the release does.
  if !trk[t].written & (trk[t].snp_data | (trk[t].write_mem & !trk[t].req_cancel)) &
     !WbqHolds(l) & WbqRoom() then
    if trk[t].op = WU then
      Write(l, trk[t].agent);
      fresh := true;
    elsif trk[t].req_data & !trk[t].req_cancel then
      fresh := trk[t].req_fresh;
    else
      fresh := trk[t].snp_fresh;
    end;
    -- Comp does not wait for the queue, so the requester may have stored
    -- already. Older data may go to memory while a newer dirty copy exists.
    assert fresh | DirtyCopy(l) "stale line written to memory";
    QueueWrite(t, fresh);
    trk[t].written := true;
  end;

  if trk[t].comp_after then
    if trk[t].excl then
      if trk[t].op = WU & !trk[t].exfail then
        assert xfresh[trk[t].agent] "exclusive store overwrites another agent's store";
      end;
      SendExComp(trk[t].agent, l, t, trk[t].grant, !trk[t].exfail);
    else
      SendRsp(COMP, trk[t].agent, l, t, trk[t].grant);
    end;
    trk[t].comp_after := false;
  end;

  if !trk[t].ack_due & (trk[t].written | !(trk[t].snp_data | (trk[t].write_mem & !trk[t].req_cancel))) then
    Release(t);
  end;
end;

-- Eviction of the line held in the single way
procedure StartEviction();
var victim: Ln;
begin
  victim := sf.line;
  undefine trk[EVT];
  trk[EVT].st := T_RUN; trk[EVT].in_cam := true; trk[EVT].op := BINV; trk[EVT].line := victim;
  trk[EVT].way := false; trk[EVT].comp_after := false; trk[EVT].data_due := false;
  trk[EVT].write_mem := false; trk[EVT].written := false; trk[EVT].ack_due := false;
  trk[EVT].req_cancel := false; trk[EVT].req_data := false; trk[EVT].snp_data := false;
  trk[EVT].moved := false; trk[EVT].read_due := false;
  for c: Cl do
    trk[EVT].snp[c] := sf.pres[c];
    if sf.pres[c] then SendSnoop(SNP_CLEAN_INVALID, c, victim, EVT, 0); end;
  end;
  undefine sf;
  sf.st := DINV;
end;

-- Allocation for a miss: false when the pass has to replay. An invalid way
-- is taken even when an entry marks it busy, because a waiter keeps the way
-- it recorded after a WriteUnique ahead of it has invalidated the line.
function Allocate(self: Tk): boolean;
begin
  if sf.st != DINV & WayBusy(self) then return false; end;
  if sf.st != DINV then
    if trk[EVT].st != T_FREE then return false; end;
    StartEviction();
  end;
  return true;
end;

function ChainTail(t: Tk; l: Ln): Tk;
begin
  for u: Tk do
    if u != t & trk[u].st != T_FREE & trk[u].in_cam & trk[u].line = l &
       !(exists v: Tk do trk[v].st = T_CHAIN & trk[v].behind = u end) then
      return u;
    end;
  end;
  error "chain without tail";
  return 0;
end;

procedure SnoopOthers(t: Tk; a: Ag; l: Ln; except: Ag);
begin
  for c: Cl do
    if c != a & c != except & sf.pres[c] then
      trk[t].snp[c] := true;
      SendSnoop(SNP_INVALID, c, l, t, 0);
    end;
  end;
end;

-- Exclusive monitors

procedure ClearOtherMonitors(a: Ag; l: Ln);
begin
  for b: Ag do
    if b != a & mon_valid[b] & mon_line[b] = l then
      mon_valid[b] := false; undefine mon_line[b];
    end;
  end;
end;

function MonitorHolds(a: Ag; l: Ln): boolean;
begin
  return mon_valid[a] & mon_line[a] = l;
end;

-- Stage D of one pass
procedure Pass(t: Tk);
var a: Ag; l: Ln; f: Cl; o: Op; clear_others: boolean; memory_read: boolean; read_grant: Cst;
begin
  a := trk[t].agent; l := trk[t].line; o := trk[t].op;
  memory_read := false;

  -- hazard chain
  if !trk[t].in_cam & exists u: Tk do u != t & trk[u].st != T_FREE & trk[u].in_cam & trk[u].line = l end then
    trk[t].behind := ChainTail(t, l);
    trk[t].st := T_CHAIN;
    trk[t].in_cam := true;
    trk[t].way := Hit(l);
    if o = WU & !trk[t].ordered & !trk[t].dbid_sent then
      SendRsp(DBID_RESP, a, l, t, CI);
      trk[t].dbid_sent := true; trk[t].data_due := true;
    end;
    return;
  end;

  -- write to memory queued, then read from memory queued
  if WbqHolds(l) | RdqHolds(l) then
    if WbqHolds(l) then trk[t].st := T_WAITWR; else trk[t].st := T_WAITRD; end;
    trk[t].in_cam := true;
    trk[t].way := Hit(l);
    if o = WU & !trk[t].ordered & !trk[t].dbid_sent then
      SendRsp(DBID_RESP, a, l, t, CI);
      trk[t].dbid_sent := true; trk[t].data_due := true;
    end;
    return;
  end;

  -- general requests of the set under rebuild wait for its end
  if rebuild != RB_IDLE & o != WB & o != EV then
    Park(t);
    return;
  end;

  -- a failed exclusive store changes nothing
  if trk[t].excl & (o = CU | o = WU) then
    trk[t].exfail := !MonitorHolds(a, l) | (o = CU & !Present(a, l));
    if trk[t].exfail then
      if o = CU then
        SendExComp(a, l, t, CE, false);
      else
        if !trk[t].dbid_sent then
          SendRsp(DBID_RESP, a, l, t, CI);
          trk[t].dbid_sent := true; trk[t].data_due := true;
        end;
        trk[t].comp_after := true;
      end;
      trk[t].way := trk[t].way | Hit(l);
      trk[t].st := T_RUN;
      trk[t].in_cam := true;
      Advance(t);
      return;
    end;
  end;

  -- monitor changes, applied once the pass is not replayed
  clear_others := o = RU | o = CU | o = WU | (o = WB & Present(a, l)) | (o = RS & !HasOthers(a, l));

  if o = CU & !Present(a, l) then o := RU; trk[t].op := RU; end;

  switch o
  case RS:
    assert !Present(a, l) "ReadShared from a holder";
    if !HasOthers(a, l) then
      if !Hit(l) then
        if !Allocate(t) then trk[t].st := T_REPLAY; return; end;
      end;
      SetUnique(a, l);
      memory_read := true; read_grant := CE;
    else
      f := Forwarder(a);
      if sf.st = DUNIQUE then sf.st := DOWNED; end;
      sf.pres[a] := true;
      trk[t].snp[f] := true; trk[t].fwd_tgt := f;
      trk[t].read_nofwd := true; trk[t].grant := CS;
      SendSnoop(SNP_SHARED_FWD, f, l, t, a);
    end;
    trk[t].ack_due := true;

  case RU:
    assert !Present(a, l) | trk[t].op = RU "ReadUnique from a holder";
    if !HasOthers(a, l) then
      if !Hit(l) then
        if !Allocate(t) then trk[t].st := T_REPLAY; return; end;
      end;
      SetUnique(a, l);
      memory_read := true; read_grant := CE;
    else
      f := Forwarder(a);
      trk[t].read_nofwd := true; trk[t].grant := CE;
      if OtherCount(a, l) = 1 then
        trk[t].snp[f] := true; trk[t].fwd_tgt := f;
        SendSnoop(SNP_UNIQUE_FWD, f, l, t, a);
      else
        SnoopOthers(t, a, l, f);
        trk[t].phase2 := f;
      end;
      SetUnique(a, l);
    end;
    trk[t].ack_due := true;

  case CU:
    if HasOthers(a, l) then
      SnoopOthers(t, a, l, a);
      trk[t].comp_after := true; trk[t].grant := CE;
    elsif trk[t].excl then
      SendExComp(a, l, t, CE, true);
    else
      SendRsp(COMP, a, l, t, CE);
    end;
    SetUnique(a, l);
    trk[t].ack_due := true;

  case RO:
    if !Hit(l) then
      memory_read := true; read_grant := CI;
    elsif trk[t].excl & sf.st = DUNIQUE then
      -- an exclusive read leaves nobody unique
      f := sf.owner;
      sf.st := DOWNED;
      trk[t].snp[f] := true; trk[t].fwd_tgt := f;
      trk[t].read_nofwd := true; trk[t].grant := CI;
      SendSnoop(SNP_SHARED_FWD, f, l, t, a);
    else
      f := Forwarder(a);
      trk[t].snp[f] := true; trk[t].fwd_tgt := f;
      trk[t].read_nofwd := true; trk[t].grant := CI;
      SendSnoop(SNP_ONCE_FWD, f, l, t, a);
    end;

  case WB:
    -- a quarantined set counts the requester as present
    trk[t].write_mem := Present(a, l) | rebuild != RB_IDLE;
    if Present(a, l) then RemoveHolder(a); end;
    SendRsp(COMP_DBID_RESP, a, l, t, CI);
    trk[t].data_due := true;

  case EV:
    if Present(a, l) then RemoveHolder(a); end;
    SendRsp(COMP, a, l, t, CI);

  case WU:
    if !trk[t].dbid_sent then
      SendRsp(DBID_RESP, a, l, t, CI);
      trk[t].dbid_sent := true; trk[t].data_due := true;
    end;
    if Hit(l) then
      SnoopOthers(t, a, l, a);
      undefine sf;
      sf.st := DINV;
    end;
    trk[t].write_mem := true;
    trk[t].comp_after := true;
    trk[t].ack_due := trk[t].ordered;
  else
    error "bad pass";
  end;

  if clear_others then ClearOtherMonitors(a, l); end;
  if trk[t].excl then
    mon_valid[a] := (o = RS | o = RO);
    if o = RS | o = RO then mon_line[a] := l; else undefine mon_line[a]; end;
  end;

  trk[t].way := trk[t].way | Hit(l) | (o = WU & SnoopsDue(t));
  trk[t].st := T_RUN;
  trk[t].in_cam := true;
  if memory_read then MoveRead(t, read_grant); end;
  Advance(t);
end;

-- Accepting a request flit
procedure Accept(m: Msg);
var c: Cls; t: Tk; found: boolean;
begin
  if m.op = WB | m.op = EV then c := CPB; else c := GEN; end;

  buffered := buffered - 1;
  if m.allow & m.urgent then
    assert Unpromised() > 0 "urgent request without its promised tracker";
  elsif m.allow then
    if !Admit(c) then
      assert RetriesOut(c) < RETRY_BOUND "held request taken from the buffer";
      SendCredit(RETRY_ACK, m.agent, m.line, c);
      owed[m.agent][c] := owed[m.agent][c] + 1;
      return;
    end;
  else
    assert m.cls = c "grant used for another class";
    assert reserved[c] > 0 "resend without a reserved tracker";
    reserved[c] := reserved[c] - 1;
  end;

  found := false;
  for u: ReqTk do
    if !found & trk[u].st = T_FREE then t := u; found := true; end;
  end;
  assert found "no free tracker";

  undefine trk[t];
  trk[t].st := T_RUN; trk[t].in_cam := false;
  trk[t].op := m.op; trk[t].agent := m.agent; trk[t].line := m.line; trk[t].cls := c;
  trk[t].ordered := (m.op = WU & m.ordered);
  for u: Cl do trk[t].snp[u] := false; end;
  trk[t].read_nofwd := false; trk[t].comp_after := false; trk[t].data_due := false;
  trk[t].req_data := false; trk[t].req_cancel := false; trk[t].snp_data := false;
  trk[t].write_mem := false; trk[t].written := false; trk[t].ack_due := false;
  trk[t].dbid_sent := false; trk[t].way := false;
  trk[t].excl := !isundefined(m.excl);
  trk[t].exfail := false;
  trk[t].moved := false; trk[t].read_due := false;
  Pass(t);
end;

-- Set rebuild

-- every tracker of the set is a copy-back, a parked request or free
function SetQuiet(): boolean;
begin
  return (forall t: Tk do
            trk[t].st = T_FREE | trk[t].st = T_PARK | trk[t].op = WB | trk[t].op = EV
          end) &
         (forall q: Rq do rdq[q].st = Q_FREE end) &
         (forall q: Wq do wbq[q].st = W_FREE end);
end;

procedure SetAnswer(c: Cl);
begin
  assert rebuild = RB_ANSWERS & answer_due[c] "unexpected answer to SnpCleanInvSet";
  answer_due[c] := false;
  if exists d: Cl do answer_due[d] end then return; end;

  -- the scrub pass that empties the set
  assert forall d: Cl do forall l: Ln do cache[d][l] = CI end end
    "a cluster keeps a line of the rebuilt set";
  undefine sf;
  sf.st := DINV;
  rebuild := RB_IDLE;
  for t: Tk do
    if trk[t].st = T_PARK then trk[t].st := T_REPLAY; end;
  end;
end;

-- Flits that reach the home
procedure HomeReceive(m: Msg);
var t: Tk; q: Rq;
begin
  if m.flit = REQ then Accept(m); return; end;
  if m.flit = SNP_RESP & isundefined(m.trk) then SetAnswer(m.agent); return; end;

  -- a read-queue entry takes only its CompAck
  if m.trk > NTRK then
    q := m.trk - NTRK - 1;
    assert m.flit = COMP_ACK "flit for a read-queue entry";
    assert rdq[q].st != Q_FREE "CompAck for a read-queue entry that has ended";
    assert rdq[q].agent = m.agent & rdq[q].line = m.line "CompAck of another read";
    assert rdq[q].st = Q_ACK & rdq[q].ack "unexpected CompAck";
    RdqEnd(q);
    return;
  end;

  t := m.trk;
  assert trk[t].st != T_FREE "flit for a free tracker";
  assert trk[t].line = m.line "flit for another line";

  switch m.flit
  case SNP_RESP, SNP_RESP_FWDED, SNP_RESP_DATA:
    assert trk[t].st = T_RUN & trk[t].snp[m.agent] "unexpected snoop response";
    trk[t].snp[m.agent] := false;
    if m.flit = SNP_RESP_DATA then
      assert isundefined(trk[t].fwd_tgt) | trk[t].fwd_tgt != m.agent "data returned for a forward";
      FillLine(t);
      trk[t].snp_data := true;
      trk[t].snp_fresh := m.fresh;
    elsif m.flit = SNP_RESP_FWDED then
      assert !isundefined(trk[t].fwd_tgt) & trk[t].fwd_tgt = m.agent "forward without a forwarding snoop";
    elsif !isundefined(trk[t].fwd_tgt) & trk[t].fwd_tgt = m.agent then
      -- the holder lost the line before the forward arrived
      trk[t].read_due := true;
    end;
  case COMP_ACK:
    assert trk[t].ack_due & trk[t].agent = m.agent "unexpected CompAck";
    assert trk[t].st = T_RUN & !trk[t].comp_after "CompAck before Comp";
    trk[t].ack_due := false;
  case CB_WR_DATA, CB_WR_CANCEL:
    assert trk[t].op = WB & trk[t].data_due & trk[t].agent = m.agent "unexpected copy-back data";
    trk[t].data_due := false;
    trk[t].req_data := true;
    trk[t].req_cancel := (m.flit = CB_WR_CANCEL);
    if m.flit = CB_WR_DATA then
      FillLine(t);
      trk[t].req_fresh := m.fresh;
      assert trk[t].write_mem "copy-back data from a dropped holder not cancelled";
    end;
  case NCB_WR_DATA:
    assert trk[t].op = WU & trk[t].data_due & trk[t].agent = m.agent "unexpected write data";
    FillLine(t);
    trk[t].data_due := false;
    trk[t].req_data := true;
    trk[t].req_cancel := false;
  else
    error "unexpected flit at the home";
  end;
  Advance(t);
end;

-- Flits that reach an agent

procedure ClusterSnoop(m: Msg);
var c: Cl; l: Ln; s: Cst; dirty: boolean; fresh: boolean; in_wb: boolean;
begin
  c := m.agent; l := m.line; s := cache[c][l];
  assert isundefined(set_cpb[c][l].op) "snoop during a set copy-back";
  in_wb := !isundefined(pend[c][l].op) & pend[c][l].op = WB & !pend[c][l].wb_cancel;
  if in_wb then
    assert s = CI "write-back buffer and cache both hold the line";
    s := pend[c][l].wb_state; fresh := pend[c][l].wb_fresh;
  elsif s != CI then
    fresh := cfresh[c][l];
  end;
  dirty := (s = CM | s = CO);

  if s = CI then
    SendToHome(SNP_RESP, c, l, m.trk);
    return;
  end;

  switch m.flit
  case SNP_SHARED_FWD:
    SendCompData(m.fwd, l, m.trk, CS, fresh);
    SendToHome(SNP_RESP_FWDED, c, l, m.trk);
    if !in_wb then
      if s = CE then cache[c][l] := CS; end;
      if s = CM then cache[c][l] := CO; end;
    end;
  case SNP_ONCE_FWD:
    SendCompData(m.fwd, l, m.trk, CI, fresh);
    SendToHome(SNP_RESP_FWDED, c, l, m.trk);
  case SNP_UNIQUE_FWD:
    if dirty then
      SendCompData(m.fwd, l, m.trk, CM, fresh);
    else
      SendCompData(m.fwd, l, m.trk, CE, fresh);
    end;
    SendToHome(SNP_RESP_FWDED, c, l, m.trk);
    if in_wb then
      pend[c][l].wb_cancel := true;
    else
      cache[c][l] := CI; undefine cfresh[c][l];
    end;
  case SNP_INVALID, SNP_CLEAN_INVALID:
    if dirty then
      SendDataToHome(SNP_RESP_DATA, c, l, m.trk, fresh);
    else
      SendToHome(SNP_RESP, c, l, m.trk);
    end;
    if in_wb then
      pend[c][l].wb_cancel := true;
    else
      cache[c][l] := CI; undefine cfresh[c][l];
    end;
  else
    error "bad snoop";
  end;
end;

procedure ClearPend(a: Ag; l: Ln);
begin
  undefine pend[a][l];
  if a = IO then
    for k: Ln do
      if !isundefined(pend[IO][k].op) & pend[IO][k].op = WU & pend[IO][k].ordered then
        pend[IO][k].older := false;
      end;
    end;
  end;
end;

procedure AgentReceive(m: Msg);
var a: Ag; l: Ln; p: Pend; c: Cls;
begin
  a := m.agent;
  switch m.flit
  case SNP_CLEAN_INV_SET:
    assert a != IO & !set_snooped[a] "unexpected SnpCleanInvSet";
    set_snooped[a] := true;
    return;

  case SNP_SHARED_FWD, SNP_UNIQUE_FWD, SNP_ONCE_FWD, SNP_INVALID, SNP_CLEAN_INVALID:
    assert a != IO "snoop to the I/O agent";
    ClusterSnoop(m);
    return;

  case RETRY_ACK:
    l := m.line;
    if a != IO & m.cls = CPB & !isundefined(set_cpb[a][l].op) then
      assert !set_cpb[a][l].retried "unexpected RetryAck";
      set_cpb[a][l].retried := true;
      return;
    end;
    p := pend[a][l];
    assert !isundefined(p.op) & !p.retried "unexpected RetryAck";
    if p.op = WB | p.op = EV then c := CPB; else c := GEN; end;
    assert c = m.cls "RetryAck of another class";
    pend[a][l].retried := true;
    return;

  case PCRD_GRANT:
    assert exists k: Ln do
      (!isundefined(pend[a][k].op) & ((pend[a][k].op = WB | pend[a][k].op = EV) = (m.cls = CPB))) |
      (a != IO & m.cls = CPB & !isundefined(set_cpb[a][k].op)) end "PCrdGrant with no request of its class";
    credits[a][m.cls] := credits[a][m.cls] + 1;
    return;
  else
  end;

  l := m.line;

  -- a parked CleanUnique gets nothing before the rebuild ends
  if a != IO & !isundefined(set_cpb[a][l].op) then
    p := set_cpb[a][l];
    assert !p.retried "response to a retried request";
    if m.flit = COMP then
      assert p.op = EV "unexpected Comp";
    elsif m.flit = COMP_DBID_RESP then
      assert p.op = WB "unexpected CompDBIDResp";
      if p.wb_cancel then
        SendDataToHome(CB_WR_CANCEL, a, l, m.trk, false);
      else
        SendDataToHome(CB_WR_DATA, a, l, m.trk, p.wb_fresh);
      end;
    else
      error "unexpected response during a set copy-back";
    end;
    undefine set_cpb[a][l];
    return;
  end;

  p := pend[a][l];
  assert !isundefined(p.op) "response with no request outstanding";
  assert isundefined(p.retried) | !p.retried "response to a retried request";

  switch m.flit
  case COMP_DATA:
    if !isundefined(p.excl) then
      xline[a] := l; xfresh[a] := m.fresh;
    end;
    if a = IO then
      assert p.op = RO "unexpected CompData";
      ClearPend(a, l);
    else
      assert (p.op = RS | p.op = RU | p.op = CU) & cache[a][l] = CI "unexpected CompData";
      assert m.fresh "stale CompData";
      cache[a][l] := m.state; cfresh[a][l] := m.fresh;
      SendToHome(COMP_ACK, a, l, m.trk);
      ClearPend(a, l);
    end;

  case COMP:
    if !isundefined(p.excl) & (p.op = CU | p.op = WU) then
      assert !isundefined(m.exok) "exclusive store without a status";
      if m.exok & p.op = CU then
        assert xfresh[a] "exclusive store overwrites another agent's store";
      end;
      undefine xline[a]; undefine xfresh[a];
    end;
    if a = IO then
      assert p.op = WU & p.dbid & !p.comp "unexpected Comp";
      if p.ordered then
        pend[a][l].comp := true;
      else
        ClearPend(a, l);
      end;
    elsif p.op = EV then
      ClearPend(a, l);
    elsif !isundefined(p.excl) & !m.exok then
      -- failed exclusive store: the line stays as it was, no CompAck
      assert p.op = CU "unexpected Comp";
      ClearPend(a, l);
    else
      assert p.op = CU & (cache[a][l] = CS | cache[a][l] = CO) "unexpected Comp";
      if !isundefined(p.excl) then
        -- the exclusive store itself
        Write(l, a);
        cache[a][l] := CM; cfresh[a][l] := true;
      elsif cache[a][l] = CO then cache[a][l] := CM; else cache[a][l] := CE; end;
      SendToHome(COMP_ACK, a, l, m.trk);
      ClearPend(a, l);
    end;

  case DBID_RESP:
    assert a = IO & p.op = WU & !p.dbid "unexpected DBIDResp";
    pend[a][l].dbid := true;
    pend[a][l].trk := m.trk;
    SendDataToHome(NCB_WR_DATA, a, l, m.trk, true);

  case COMP_DBID_RESP:
    assert a != IO & p.op = WB "unexpected CompDBIDResp";
    if p.wb_cancel then
      SendDataToHome(CB_WR_CANCEL, a, l, m.trk, false);
    else
      SendDataToHome(CB_WR_DATA, a, l, m.trk, p.wb_fresh);
    end;
    ClearPend(a, l);
  else
    error "unexpected flit at an agent";
  end;
end;

function ToHome(f: Flit): boolean;
begin
  return f = REQ | f = SNP_RESP | f = SNP_RESP_FWDED | f = COMP_ACK | f = SNP_RESP_DATA |
         f = CB_WR_DATA | f = CB_WR_CANCEL | f = NCB_WR_DATA;
end;

procedure NewPend(a: Ag; l: Ln; o: Op);
begin
  budget := budget - 1;
  undefine pend[a][l];
  pend[a][l].op := o;
  pend[a][l].retried := false;
end;

function Quiet(): boolean;
begin
  return (forall s: Slot do isundefined(net[s].flit) end) &
         (forall t: Tk do trk[t].st = T_FREE end) &
         (forall a: Ag do forall l: Ln do isundefined(pend[a][l].op) end end) &
         (forall c: Cl do forall l: Ln do isundefined(set_cpb[c][l].op) end end) &
         (forall q: Rq do rdq[q].st = Q_FREE end) &
         (forall q: Wq do wbq[q].st = W_FREE end);
end;

startstate
var taken: array [Bl] of boolean; placed: boolean;
begin
  for c: Cl do
    for l: Ln do
      cache[c][l] := CI;
      undefine cfresh[c][l];
    end;
  end;
  for a: Ag do
    for l: Ln do undefine pend[a][l]; end;
    for k: Cls do credits[a][k] := 0; owed[a][k] := 0; end;
  end;
  for k: Cls do reserved[k] := 0; end;
  for a: Ag do
    mon_valid[a] := false; undefine mon_line[a];
    undefine xline[a]; undefine xfresh[a];
  end;
  budget := BURST;
  rebuilt := false;
  buffered := 0;
  gen_due := false;
  rebuild := RB_IDLE;
  for c: Cl do
    answer_due[c] := false;
    set_snooped[c] := false;
    for l: Ln do undefine set_cpb[c][l]; end;
  end;
  undefine sf;
  sf.st := DINV;
  for t: Tk do
    undefine trk[t];
    trk[t].st := T_FREE;
  end;
  undefine net;
  for l: Ln do
    mem_fresh[l] := true;
  end;
  for q: Rq do
    undefine rdq[q];
    rdq[q].st := Q_FREE;
  end;
  arids := 0;
  for q: Wq do
    undefine wbq[q];
    wbq[q].st := W_FREE;
  end;
  -- every tracker and every queue entry owns a line, and the last is spare
  for b: Bl do unread[b] := false; taken[b] := false; end;
  for t: Tk do
    placed := false;
    for b: Bl do
      if !placed & !taken[b] then trk_bl[t] := b; taken[b] := true; placed := true; end;
    end;
  end;
  for q: Wq do
    placed := false;
    for b: Bl do
      if !placed & !taken[b] then wbq_bl[q] := b; taken[b] := true; placed := true; end;
    end;
  end;
  for b: Bl do
    if !taken[b] then spare := b; end;
  end;
end;

-- Cluster requests and stores

-- the last cluster only shares line 0, so that ReadUnique can find two other holders
function Sharer(c: Cl): boolean;
begin
  return c = NCL - 1;
end;

ruleset c: Cl; l: Ln do
  rule "ReadShared"
    (!Sharer(c) | l = 0) & !(CL_EXCL & c = 0 & l = 0) & budget > 0 & CanSend(GEN, true) & isundefined(pend[c][l].op) & cache[c][l] = CI
  ==> begin
    NewPend(c, l, RS);
    SendReq(c, l, RS, true, GEN, false);
  end;

  rule "ReadUnique"
    READ_UNIQUE & !Sharer(c) & budget > 0 & CanSend(GEN, true) & isundefined(pend[c][l].op) & cache[c][l] = CI
  ==> begin
    NewPend(c, l, RU);
    SendReq(c, l, RU, true, GEN, false);
  end;

  rule "CleanUnique"
    !Sharer(c) & !(CL_EXCL & c = 0 & l = 0 & !isundefined(xline[c])) & budget > 0 & CanSend(GEN, true) & isundefined(pend[c][l].op) & (cache[c][l] = CS | cache[c][l] = CO)
  ==> begin
    NewPend(c, l, CU);
    SendReq(c, l, CU, true, GEN, false);
  end;

  rule "Evict"
    (!Sharer(c) | l = 0) & budget > 0 & CanSend(CPB, true) & isundefined(pend[c][l].op) & (cache[c][l] = CS | cache[c][l] = CE)
  ==> begin
    NewPend(c, l, EV);
    cache[c][l] := CI; undefine cfresh[c][l];
    SendReq(c, l, EV, true, CPB, false);
  end;

  rule "WriteBack"
    !Sharer(c) & budget > 0 & CanSend(CPB, true) & isundefined(pend[c][l].op) & (cache[c][l] = CM | cache[c][l] = CO)
  ==> begin
    NewPend(c, l, WB);
    pend[c][l].wb_state := cache[c][l];
    pend[c][l].wb_fresh := cfresh[c][l];
    pend[c][l].wb_cancel := false;
    cache[c][l] := CI; undefine cfresh[c][l];
    SendReq(c, l, WB, true, CPB, false);
  end;

  rule "exclusive ReadShared"
    CL_EXCL & c = 0 & l = 0 & budget > 0 & CanSend(GEN, true) & isundefined(pend[c][l].op) & cache[c][l] = CI
  ==> begin
    NewPend(c, l, RS);
    pend[c][l].excl := true;
    SendReqX(c, l, RS, true, GEN, false, true);
  end;

  rule "exclusive CleanUnique"
    CL_EXCL & c = 0 & l = 0 & budget > 0 & CanSend(GEN, true) & isundefined(pend[c][l].op) & (cache[c][l] = CS | cache[c][l] = CO) &
    !isundefined(xline[c]) & xline[c] = l
  ==> begin
    NewPend(c, l, CU);
    pend[c][l].excl := true;
    SendReqX(c, l, CU, true, GEN, false, true);
  end;

  rule "store"
    !Sharer(c) & cache[c][l] = CE
  ==> begin
    Write(l, c);
    cache[c][l] := CM;
    cfresh[c][l] := true;
  end;
end;

-- I/O agent requests

ruleset l: Ln do
  rule "ReadOnce"
    (l != 0 | !IO_EXCL) & budget > 0 & CanSend(GEN, true) & isundefined(pend[IO][l].op)
  ==> begin
    NewPend(IO, l, RO);
    SendReq(IO, l, RO, true, GEN, false);
  end;

  rule "exclusive ReadOnce"
    IO_EXCL & l = 0 & budget > 0 & CanSend(GEN, true) & isundefined(pend[IO][l].op)
  ==> begin
    NewPend(IO, l, RO);
    pend[IO][l].excl := true;
    SendReqX(IO, l, RO, true, GEN, false, true);
  end;

  rule "exclusive WriteUnique"
    IO_EXCL & l = 0 & budget > 0 & CanSend(GEN, true) & isundefined(pend[IO][l].op) & !isundefined(xline[IO]) & xline[IO] = l
  ==> begin
    NewPend(IO, l, WU);
    pend[IO][l].excl := true;
    pend[IO][l].ordered := false; pend[IO][l].dbid := false; pend[IO][l].comp := false;
    SendReqX(IO, l, WU, true, GEN, false, true);
  end;

  rule "WriteUnique"
    IO_WRITES & !(l = 0 & !isundefined(xline[IO])) & budget > 0 & CanSend(GEN, true) & isundefined(pend[IO][l].op)
  ==> begin
    NewPend(IO, l, WU);
    pend[IO][l].ordered := false; pend[IO][l].dbid := false; pend[IO][l].comp := false;
    SendReq(IO, l, WU, true, GEN, false);
  end;

  -- the previous ordered write must have its DBIDResp
  rule "ordered WriteUnique"
    ORDERED & budget > 0 & CanSend(GEN, true) & isundefined(pend[IO][l].op) &
    !(exists k: Ln do !isundefined(pend[IO][k].op) & pend[IO][k].op = WU &
        pend[IO][k].ordered & !pend[IO][k].dbid end)
  ==> begin
    NewPend(IO, l, WU);
    pend[IO][l].ordered := true; pend[IO][l].dbid := false; pend[IO][l].comp := false;
    pend[IO][l].older := exists k: Ln do k != l & !isundefined(pend[IO][k].op) &
                           pend[IO][k].op = WU & pend[IO][k].ordered end;
    SendReq(IO, l, WU, true, GEN, true);
  end;

  rule "ordered CompAck"
    !isundefined(pend[IO][l].op) & pend[IO][l].op = WU & pend[IO][l].ordered &
    pend[IO][l].comp & !pend[IO][l].older
  ==> begin
    SendToHome(COMP_ACK, IO, l, pend[IO][l].trk);
    ClearPend(IO, l);
  end;
end;

-- Retried requests go again with a grant of their class

ruleset a: Ag; l: Ln do
  rule "resend with PCrdGrant"
    !isundefined(pend[a][l].op) & pend[a][l].retried &
    credits[a][(pend[a][l].op = WB | pend[a][l].op = EV) ? CPB : GEN] > 0 & CanSend(GEN, false)
  ==> var c: Cls;
  begin
    if pend[a][l].op = WB | pend[a][l].op = EV then c := CPB; else c := GEN; end;
    credits[a][c] := credits[a][c] - 1;
    pend[a][l].retried := false;
    SendReqX(a, l, pend[a][l].op, false, c, !isundefined(pend[a][l].ordered) & pend[a][l].ordered,
             !isundefined(pend[a][l].excl));
  end;
end;

ruleset c: Cl; l: Ln do
  rule "resend copy-back with PCrdGrant"
    !isundefined(set_cpb[c][l].op) & set_cpb[c][l].retried & credits[c][CPB] > 0 & CanSend(CPB, false)
  ==> begin
    credits[c][CPB] := credits[c][CPB] - 1;
    set_cpb[c][l].retried := false;
    SendReq(c, l, set_cpb[c][l].op, false, CPB, false);
  end;
end;

-- Clusters give up the set

procedure SetCopyBack(c: Cl; l: Ln; o: Op);
var p: Pend;
begin
  undefine p;
  p.op := o;
  p.retried := false;
  if o = WB then
    p.wb_state := cache[c][l];
    p.wb_fresh := cfresh[c][l];
    p.wb_cancel := false;
  end;
  if isundefined(pend[c][l].op) then
    pend[c][l] := p;
  else
    assert pend[c][l].op = CU "two requests for one line";
    set_cpb[c][l] := p;
  end;
  cache[c][l] := CI; undefine cfresh[c][l];
  SendReq(c, l, o, true, CPB, false);
end;

ruleset c: Cl; l: Ln do
  rule "Evict for SnpCleanInvSet"
    set_snooped[c] & CanSend(CPB, true) & (cache[c][l] = CS | cache[c][l] = CE)
  ==> begin
    SetCopyBack(c, l, EV);
  end;

  rule "WriteBack for SnpCleanInvSet"
    set_snooped[c] & CanSend(CPB, true) & (cache[c][l] = CO | cache[c][l] = CM)
  ==> begin
    SetCopyBack(c, l, WB);
  end;
end;

ruleset c: Cl do
  rule "answer SnpCleanInvSet"
    set_snooped[c] &
    forall l: Ln do
      cache[c][l] = CI & isundefined(set_cpb[c][l].op) &
      (isundefined(pend[c][l].op) | (pend[c][l].op != WB & pend[c][l].op != EV))
    end
  ==> var m: Msg;
  begin
    set_snooped[c] := false;
    undefine m;
    m.flit := SNP_RESP; m.agent := c;
    Send(m);
  end;
end;

-- A lost transaction keeps the slice from ever going quiet, so the verifier's
-- deadlock check catches it once the burst is spent.
rule "next burst"
  (budget < BURST | rebuilt) & Quiet()
==> begin
  budget := BURST;
  rebuilt := false;
end;

-- Home

-- a grant in the choice cycle is counted before the choice, so none
-- follows it
ruleset a: Ag; c: Cls do
  rule "PCrdGrant"
    owed[a][c] > 0 & GrantRoom(c) & !InChoice()
  ==> begin
    owed[a][c] := owed[a][c] - 1;
    reserved[c] := reserved[c] + 1;
    if c = GEN then gen_due := false; end;
    SendCredit(PCRD_GRANT, a, 0, c);
  end;
end;

-- Steps are not cycles, so the general grant may fall due at any step while
-- a general retry is owed, which covers every count. The flag is a register,
-- so it does not move inside the choice cycle.
rule "general grant due"
  !gen_due & Owed(GEN) > 0 & !InChoice() & (rebuild = RB_IDLE | HOLD_IN_REBUILD)
==> begin
  gen_due := true;
end;

-- One rebuild per burst, with room for the requests that park behind it.
-- Each request sent before the error takes one from that room.
rule "uncorrectable tag"
  REBUILD & rebuild = RB_IDLE & !rebuilt & budget + ERROR_WINDOW >= BURST
==> begin
  rebuilt := true;
  if !HOLD_IN_REBUILD then gen_due := false; end;
  budget := budget + REBUILD_BURST - (BURST - budget);
  undefine sf;
  sf.st := DINV;
  rebuild := RB_QUIET;
end;

rule "SnpCleanInvSet"
  rebuild = RB_QUIET & SetQuiet()
==> var m: Msg;
begin
  for c: Cl do
    answer_due[c] := true;
    undefine m;
    m.flit := SNP_CLEAN_INV_SET; m.agent := c;
    Send(m);
  end;
  rebuild := RB_ANSWERS;
end;

-- a replay that may read memory holds a read ID and an entry at issue
ruleset t: Tk do
  rule "replay"
    trk[t].st = T_REPLAY & (!MayRead(trk[t].op) | ReadRoom()) &
    PassAllowed(false, false, GEN, MayRead(trk[t].op))
  ==> begin
    for r: Slot do
      if WaitRises(r) then net[r].wait := net[r].wait + 1; end;
    end;
    Pass(t);
    undefine choice_hold;
  end;

  rule "late AR"
    trk[t].st = T_RUN & trk[t].read_due & ReadRoom()
  ==> begin
    trk[t].read_due := false;
    MoveRead(t, trk[t].grant);
    Advance(t);
  end;
end;

-- Memory

-- The ID goes back with the last R beat. With the CompAck still due the
-- entry stays, and the line with it.
ruleset q: Rq do
  rule "R beats"
    rdq[q].st = Q_READ
  ==> begin
    arids := arids - 1;
    SendCompData(rdq[q].agent, rdq[q].line, NTRK + 1 + q, rdq[q].grant, mem_fresh[rdq[q].line]);
    if !rdq[q].ack | RDQ_END_AT_R then
      RdqEnd(q);
    else
      rdq[q].st := Q_ACK;
    end;
  end;
end;

-- The W beats are read from the entry's line before its B, which is one
-- step here
ruleset q: Wq do
  rule "W beats and B"
    wbq[q].st = W_QUEUED
  ==> var l: Ln;
  begin
    assert unread[wbq_bl[q]] "W beats read from a line with no write";
    unread[wbq_bl[q]] := false;
    l := wbq[q].line;
    mem_fresh[l] := wbq[q].fresh;
    undefine wbq[q];
    wbq[q].st := W_FREE;
    for t: Tk do
      if trk[t].st = T_WAITWR & trk[t].line = l then trk[t].st := T_REPLAY; end;
    end;
    for t: Tk do
      if trk[t].st = T_RUN then Advance(t); end;
    end;
  end;
end;

-- Delivery in any order

-- A refused first send is held in the buffer while its class has all its
-- retries out. The buffer is a bag, so one agent's order is not kept.
function Issuable(m: Msg): boolean;
var c: Cls;
begin
  if MayRead(m.op) & !ReadRoom() then return false; end;
  if !m.allow | m.urgent then return true; end;
  if m.op = WB | m.op = EV then c := CPB; else c := GEN; end;
  return Admit(c) | RetriesOut(c) < RETRY_BOUND;
end;

-- RetryAck goes beside the pass, and this model keeps it out of the choice
-- cycle
function MayDeliver(m: Msg): boolean;
begin
  if m.flit != REQ then return true; end;
  if !Issuable(m) then return false; end;
  if InHand(m) then
    return PassAllowed(m.urgent, m.allow, ReqClass(m.op), MayRead(m.op));
  end;
  return !InChoice();
end;

ruleset s: Slot do
  rule "deliver"
    !isundefined(net[s].flit) & MayDeliver(net[s])
  ==> var m: Msg;
  begin
    m := net[s];
    if m.flit = REQ & InHand(m) then
      for r: Slot do
        if r != s & WaitRises(r) then net[r].wait := net[r].wait + 1; end;
      end;
    end;
    undefine net[s];
    if ToHome(m.flit) then
      HomeReceive(m);
    else
      AgentReceive(m);
    end;
    if m.flit = REQ then undefine choice_hold; end;
  end;
end;

-- The choice takes any due entry in hand, which covers every position of
-- the rotating pointer. An urgent first send without margin for its class
-- holds the first sends that could take its tracker before the promise
-- counts.
ruleset u: Slot do
  rule "choose the urgent request"
    IsReq(u) & !UrgentExists() & net[u].wait = DUE & InHand(net[u])
  ==> begin
    net[u].urgent := true;
    if !net[u].allow | Margin(ReqClass(net[u].op)) then
      choice_hold := HOLD_NONE;
    elsif ReqClass(net[u].op) = GEN then
      choice_hold := HOLD_ALL;
    else
      choice_hold := HOLD_CPB;
    end;
  end;
end;

rule "choice cycle without a pass"
  InChoice()
==> begin
  undefine choice_hold;
end;

-- Properties

function ReadsOut(): 0..NRDQ;
var n: 0..NRDQ;
begin
  n := 0;
  for q: Rq do
    if rdq[q].st = Q_READ then n := n + 1; end;
  end;
  return n;
end;

function Owners(b: Bl): 0..NTRK+NWBQ+2;
var n: 0..NTRK+NWBQ+2;
begin
  n := 0;
  for t: Tk do
    if trk_bl[t] = b then n := n + 1; end;
  end;
  for q: Wq do
    if wbq_bl[q] = b then n := n + 1; end;
  end;
  return n;
end;

invariant "one writer or many readers"
  forall l: Ln do forall c: Cl do forall d: Cl do
    c != d & (cache[c][l] = CE | cache[c][l] = CM) -> cache[d][l] = CI
  end end end;

invariant "one dirty copy"
  forall l: Ln do forall c: Cl do forall d: Cl do
    c != d & cache[c][l] = CO -> cache[d][l] != CO
  end end end;

invariant "every cached line has a snoop-filter entry"
  forall c: Cl do forall l: Ln do
    cache[c][l] != CI & rebuild = RB_IDLE ->
      ((sf.st != DINV & sf.line = l & sf.pres[c]) |
       (exists t: Tk do trk[t].st != T_FREE & trk[t].line = l &
          (trk[t].snp[c] | (!isundefined(trk[t].phase2) & trk[t].phase2 = c)) end))
  end end;

invariant "every cached copy is the latest value"
  forall c: Cl do forall l: Ln do
    cache[c][l] != CI -> cfresh[c][l]
  end end;

invariant "a general grant is due only while one is owed"
  gen_due -> Owed(GEN) > 0;

invariant "no grant hold during a rebuild"
  gen_due & !HOLD_IN_REBUILD -> rebuild = RB_IDLE;

invariant "promised trackers exist"
  reserved[GEN] + reserved[CPB] + Promised() <= FreeTrackers();

invariant "one urgent request"
  forall s: Slot do forall r: Slot do
    s != r & IsReq(s) & IsReq(r) & net[s].urgent -> !net[r].urgent
  end end;

invariant "one read-queue entry per line"
  forall q: Rq do forall r: Rq do
    q != r & rdq[q].st != Q_FREE & rdq[r].st != Q_FREE -> rdq[q].line != rdq[r].line
  end end;

invariant "one read ID per read in flight"
  arids = ReadsOut();

invariant "every read waiter has a queued read of its line"
  forall t: Tk do
    trk[t].st = T_WAITRD -> RdqHolds(trk[t].line)
  end;

invariant "every write waiter has a queued write of its line"
  forall t: Tk do
    trk[t].st = T_WAITWR -> WbqHolds(trk[t].line)
  end;

invariant "every buffer line but the spare has exactly one owner"
  forall b: Bl do
    Owners(b) = ((b = spare) ? 0 : 1)
  end;

-- Urgent requests of every kind, each choice-cycle hold, and the rooms hold

function UrgentFirstSend(c: Cls): boolean;
begin
  return !InChoice() &
         exists s: Slot do IsReq(s) & net[s].urgent & net[s].allow & ReqClass(net[s].op) = c end;
end;

cover "an urgent general first send holds its promise"
  !COVER_URGENT | UrgentFirstSend(GEN);

cover "an urgent copy-back first send holds its promise"
  !COVER_URGENT | UrgentFirstSend(CPB);

cover "an urgent resend"
  !COVER_URGENT | exists s: Slot do IsReq(s) & net[s].urgent & !net[s].allow end;

cover "the choice cycle holds every first send"
  !COVER_URGENT | (InChoice() & choice_hold = HOLD_ALL);

cover "the choice cycle holds copy-back first sends"
  !COVER_URGENT | (InChoice() & choice_hold = HOLD_CPB);

cover "the choice cycle holds nothing"
  !COVER_URGENT | (InChoice() & choice_hold = HOLD_NONE);

cover "the urgent request waits for a read reservation"
  !COVER_URGENT | (UrgentReads() & !UrgentCanIssue());

-- The grant hold refuses a copy-back first send that its own bound admits,
-- and keeps back a copy-back grant that has room

function HoldRefuses(s: Slot): boolean;
begin
  return IsReq(s) & net[s].allow & !net[s].urgent & ReqClass(net[s].op) = CPB & gen_due &
         !Admit(CPB) & Unpromised() > Least(RETRY_BOUND, Owed(CPB)) &
         RetriesOut(CPB) < RETRY_BOUND & MayDeliver(net[s]);
end;

cover "a general grant is due"
  !COVER_HOLD | gen_due;

cover "the hold refuses a copy-back first send"
  !COVER_HOLD | exists s: Slot do HoldRefuses(s) end;

cover "the hold keeps back a copy-back grant"
  !COVER_HOLD | (gen_due & Owed(CPB) > 0 & Unpromised() > 0 & !InChoice());

liveness "the urgent request is accepted"
  !UrgentExists();
