-- Chuxiong-HN directory pipeline, stages I to D, one rule firing per cycle
--
-- Two sets in two banks with one way each. Lines 0 and 1 share set 0 and
-- are the only ones with transactions (three trackers). Line 2 stands for
-- other traffic in set 1, as passes without a tracker. Each cycle picks at
-- most one issue, one tracker event (release, write into the write-back
-- queue, or AR) and one memory event (a B, or the CompAck that ends a
-- read-queue entry), and at most two passes are in flight. Every pass
-- writes its row back.
--
-- A running entry may send its AR in any cycle. In the cycle of a RUN
-- decision for its line that is the pass's first read, and the read queue
-- takes the line at the same edge as the CAM. The tracker is released in a
-- later cycle, and its chain successor then waits for the read-queue
-- entry. A running entry may also put its write into the write-back queue
-- in any cycle and stay until a later release, as an ordered WriteUnique
-- does until its CompAck. Stage D checks the CAM, the write-back queue and
-- the read queue in that order.
--
-- Left out: snoops, data and the transaction plan (a running entry may end
-- in any cycle), request classes and RetryAck, scrub and sweep passes, the
-- quarantine table, ECC and the shadow copy. Issue holds (snp_hold,
-- ar_hold, read IDs and read-queue entries) and the slot skipped for a
-- deferred snoop are covered by idle issue cycles, so the read queue is
-- never full here. Read IDs, R beats and the W beats are not modelled, and
-- a queue entry may end in any cycle after it starts. Buffer-line
-- ownership is checked in the message model.

const
  NTRK: 3;
  NLINE: 3;
  NT: NLINE - 1;
  NSET: 2;
  -- write-back queue entries. Read-queue entries are never short, because
  -- stage I reserves one for every pass that may read.
  NWBQ: 1;
  -- the design keeps six decided rows, but with the bank ring in place the
  -- oldest can never be of the set in M, so five are modelled
  NKEEP: 5;
  RD_AGE: 3;
  MAXFLIGHT: 2;
  -- same-cycle release of a waiter that D links or parks in this cycle
  SEE_SAME_CYCLE: true;
  -- a waiter records the way its line hits and takes over the way of the
  -- entry that releases it, so a line with a CAM entry is never a victim
  WAITER_WAY: true;

type
  Tk: scalarset(NTRK);
  Line: 0..NLINE-1;
  Set: 0..NSET-1;
  -- a pass issued in a cycle is in A (0) in the next one, D is 3
  Stage: 0..3;
  Age: 1..NKEEP;

  TrkSt: enum {T_FREE, T_ISSUED, T_RUN, T_CHAIN, T_REPLAY, T_WAITWR, T_WAITRD};

  Row: record
    holds: boolean;
    line: Line;
    fresh: boolean;
  end;

  Pass: record
    valid: boolean;
    trk: Tk;
    line: Line;
    row: Row;
  end;

  Pending: record
    valid: boolean;
    set: Set;
    row: Row;
  end;

  Trk: record
    st: TrkSt;
    line: Line;
    in_cam: boolean;
    behind: Tk;
    way: boolean;
    evict: boolean;
    -- its read has moved to the read queue
    moved: boolean;
    -- its write has entered the write-back queue
    written: boolean;
  end;

  -- Queue entries are kept by line, at most one of each per line. Which
  -- entry holds a line changes nothing in the pipeline.
  Queued: record
    valid: boolean;
    way: boolean;
  end;

  IssueChoice: enum {ISSUE_NONE, ISSUE_NEW, ISSUE_REPLAY};
  TrackerChoice: enum {TRK_NONE, TRK_RELEASE, TRK_QUEUE_WRITE};

var
  pipe: array [Stage] of Pass;
  pending: array [Age] of Pending;
  ram: array [Set] of Row;
  trk: array [Tk] of Trk;
  rdq: array [Line] of Queued;
  wbq: array [Line] of Queued;


-- Lines 0 and 1 share set 0 (bank 0), line 2 is in set 1 (bank 1)
function SetOf(l: Line): Set;
begin
  if l = 2 then return 1; else return 0; end;
end;

function BankOf(s: Set): Set;
begin
  return s;
end;

procedure StaleSet(s: Set);
begin
  ram[s].fresh := false;
  for a: Age do
    if pending[a].valid & pending[a].set = s then pending[a].row.fresh := false; end;
  end;
  for k: Stage do
    if pipe[k].valid & SetOf(pipe[k].line) = s & !isundefined(pipe[k].row.fresh) then
      pipe[k].row.fresh := false;
    end;
  end;
end;

function Successor(t: Tk; var found: boolean): Tk;
begin
  found := false;
  for u: Tk do
    if trk[u].st = T_CHAIN & trk[u].behind = t then found := true; return u; end;
  end;
  return t;
end;

function LatestRow(s: Set): Row;
begin
  for a: Age do
    if pending[a].valid & pending[a].set = s then return pending[a].row; end;
  end;
  return ram[s];
end;

function Holds(s: Set; l: Line): boolean;
var row: Row;
begin
  row := LatestRow(s);
  return row.holds & row.line = l;
end;

function Waiting(st: TrkSt; l: Line): boolean;
begin
  return exists t: Tk do trk[t].st = st & trk[t].line = l end;
end;

-- one running entry per line, and the replay vector serves one entry of a
-- line at a time
function Entry(st: TrkSt; l: Line): Tk;
begin
  for t: Tk do
    if trk[t].st = st & trk[t].line = l then return t; end;
  end;
  error "no entry";
end;

function FreeTracker(): boolean;
begin
  return exists t: Tk do trk[t].st = T_FREE end;
end;

function RdqHas(l: Line): boolean;
begin
  return rdq[l].valid;
end;

function WbqHas(l: Line): boolean;
begin
  return wbq[l].valid;
end;

function WbqRoom(): boolean;
var n: 0..NLINE;
begin
  n := 0;
  for l: Line do
    if wbq[l].valid then n := n + 1; end;
  end;
  return n < NWBQ;
end;

-- the running entry of the line can still offer a write
function CanWrite(l: Line): boolean;
begin
  return exists t: Tk do
    trk[t].st = T_RUN & trk[t].line = l & !trk[t].moved & !trk[t].written
  end;
end;

startstate
begin
  for k: Stage do undefine pipe[k]; pipe[k].valid := false; end;
  for a: Age do undefine pending[a]; pending[a].valid := false; end;
  for s: Set do
    undefine ram[s];
    ram[s].holds := false;
    ram[s].fresh := true;
  end;
  for t: Tk do undefine trk[t]; trk[t].st := T_FREE; end;
  for l: Line do
    undefine rdq[l]; rdq[l].valid := false;
    undefine wbq[l]; wbq[l].valid := false;
  end;
end;

-- stage I holds a pass whose read slot meets the write of the pass issued
-- seven cycles ago in its bank, or whose set is that of the previous pass
function IssueOk(l: Line): boolean;
var n: 0..4;
begin
  n := 0;
  for k: Stage do
    if pipe[k].valid then n := n + 1; end;
  end;
  return n < MAXFLIGHT &
         !(pending[RD_AGE].valid & BankOf(pending[RD_AGE].set) = BankOf(SetOf(l))) &
         !(pipe[0].valid & SetOf(pipe[0].line) = SetOf(l));
end;

-- Only lines 0 and 1 have trackers, so NT lines take part in the
-- transaction choices.
-- pick: 0 idle, then a new request per line, then a replay per line
-- stop: 0 none, then per line the release of its running entry, its write
-- entering the write-back queue, or an AR. With a RUN decision for the line
-- in D the AR is the pass's first read, otherwise a late read of the
-- running entry.
-- resp: 0 none, then per line a B or the end of its read-queue entry (the
-- CompAck)
ruleset pick: 0..2*NLINE; stop: 0..3*NT; resp: 0..2*NT do
rule "cycle"
  (pick = 0 |
   (pick <= NLINE & (pick = NLINE | FreeTracker()) & IssueOk(pick - 1)) |
   (pick > NLINE & Waiting(T_REPLAY, pick - NLINE - 1) & IssueOk(pick - NLINE - 1))) &
  (stop = 0 |
   (stop <= NT & Waiting(T_RUN, stop - 1)) |
   (stop > NT & stop <= 2*NT & CanWrite(stop - NT - 1) & !WbqHas(stop - NT - 1) & WbqRoom()) |
   (stop > 2*NT & !RdqHas(stop - 2*NT - 1))) &
  (resp = 0 |
   (resp <= NT & WbqHas(resp - 1)) |
   (resp > NT & RdqHas(resp - NT - 1)))
==>
var
  next_trk: array [Tk] of Trk;
  next_rdq: array [Line] of Queued;
  next_wbq: array [Line] of Queued;
  d: Pass;
  dset: Set;
  linked: boolean;
  link_to: Tk;
  parked: boolean;
  parked_rd: boolean;
  ran: boolean;
  new_row: Row;
  decided: boolean;
  t: Tk;
  ev: Tk;
  ev_found: boolean;
  found: boolean;
  succ: Tk;
  l: Line;
  s: Set;
  alloc: Tk;
  new_pass: Pass;
  merged: boolean;
  issue: IssueChoice;
  issue_line: Line;
  issue_trk: Tk;
  event: TrackerChoice;
  event_trk: Tk;
  b_valid: boolean;
  b_line: Line;
  rd_end: boolean;
  rd_end_line: Line;
  handover: boolean;
  mover: Tk;
  move_found: boolean;
  move: 0..NT;
begin
  issue := ISSUE_NONE; issue_line := 0;
  if pick > NLINE then
    issue := ISSUE_REPLAY; issue_trk := Entry(T_REPLAY, pick - NLINE - 1);
  elsif pick > 0 then
    issue := ISSUE_NEW; issue_line := pick - 1;
  end;
  event := TRK_NONE; move := 0;
  if stop > 2*NT then
    move := stop - 2*NT;
  elsif stop > NT then
    event := TRK_QUEUE_WRITE; event_trk := Entry(T_RUN, stop - NT - 1);
  elsif stop > 0 then
    event := TRK_RELEASE; event_trk := Entry(T_RUN, stop - 1);
  end;
  b_valid := resp > 0 & resp <= NT; b_line := 0;
  if b_valid then b_line := resp - 1; end;
  rd_end := resp > NT; rd_end_line := 0;
  if rd_end then rd_end_line := resp - NT - 1; end;

  next_trk := trk;
  next_rdq := rdq;
  next_wbq := wbq;

  -- ingress takes the lowest free entry, and D never evicts into it
  found := false;
  for v: Tk do
    if !found & trk[v].st = T_FREE then alloc := v; found := true; end;
  end;
  linked := false;
  parked := false;
  parked_rd := false;
  ran := false;
  decided := false;

  -- stage D: compares against the tables as registered at the end of the last
  -- cycle, in the order CAM, write-back queue, read queue
  d := pipe[3];
  if d.valid then
    l := d.line; dset := SetOf(l);
    assert d.row.fresh "pass decided on a stale row";
    new_row := d.row;
    decided := true;
  end;

  if d.valid & !isundefined(d.trk) then
    t := d.trk;
    if !trk[t].in_cam & exists v: Tk do trk[v].st != T_FREE & trk[v].in_cam & trk[v].line = l end then
      -- join the chain behind its tail
      for v: Tk do
        if trk[v].st != T_FREE & trk[v].in_cam & trk[v].line = l then
          succ := Successor(v, found);
          if !found then link_to := v; end;
        end;
      end;
      next_trk[t].st := T_CHAIN;
      next_trk[t].behind := link_to;
      next_trk[t].in_cam := true;
      next_trk[t].way := WAITER_WAY & d.row.holds & d.row.line = l;
      linked := true;
    elsif WbqHas(l) | RdqHas(l) then
      if WbqHas(l) then
        next_trk[t].st := T_WAITWR;
        parked := true;
      else
        next_trk[t].st := T_WAITRD;
        parked_rd := true;
      end;
      next_trk[t].in_cam := true;
      next_trk[t].way := WAITER_WAY & d.row.holds & d.row.line = l;
      undefine next_trk[t].behind;
    elsif d.row.holds & d.row.line = l then
      next_trk[t].st := T_RUN;
      next_trk[t].in_cam := true;
      next_trk[t].way := true;
      undefine next_trk[t].behind;
      ran := true;
    else
      -- miss: allocate the way, evicting its line if it holds one. Queue
      -- entries keep their ways busy.
      ev_found := false;
      if d.row.holds then
        for v: Tk do
          if !ev_found & trk[v].st = T_FREE & !(issue = ISSUE_NEW & v = alloc) then
            ev := v; ev_found := true;
          end;
        end;
      end;
      if (exists v: Tk do trk[v].st != T_FREE & trk[v].way & SetOf(trk[v].line) = dset end) |
         (exists k: Line do rdq[k].valid & rdq[k].way & SetOf(k) = dset end) |
         (exists k: Line do wbq[k].valid & wbq[k].way & SetOf(k) = dset end) |
         (d.row.holds & !ev_found) then
        next_trk[t].st := T_REPLAY;
        undefine next_trk[t].behind;
      else
        if d.row.holds then
          next_trk[ev].st := T_RUN;
          next_trk[ev].line := d.row.line;
          next_trk[ev].in_cam := true;
          next_trk[ev].way := false;
          next_trk[ev].evict := true;
          next_trk[ev].moved := false;
          next_trk[ev].written := false;
          undefine next_trk[ev].behind;
        end;
        new_row.holds := true;
        new_row.line := l;
        next_trk[t].st := T_RUN;
        next_trk[t].in_cam := true;
        next_trk[t].way := true;
        undefine next_trk[t].behind;
        ran := true;
      end;
    end;
  end;

  -- AR: a first read moves at the decision, a late read from its running entry
  move_found := false;
  if move > 0 then
    if ran & l = move - 1 then
      mover := d.trk; move_found := true;
    else
      for v: Tk do
        if trk[v].st = T_RUN & trk[v].line = move - 1 & !trk[v].moved & !trk[v].written &
           !trk[v].evict then
          mover := v; move_found := true;
        end;
      end;
    end;
  end;
  if move_found then
    next_rdq[move - 1].valid := true;
    next_rdq[move - 1].way := next_trk[mover].way;
    next_trk[mover].moved := true;
  end;

  -- transaction end: frees the entry, drops its CAM entry and releases the
  -- next waiter. A released head whose read is still queued hands the entry
  -- over, unless the entry ends in this cycle.
  if event = TRK_RELEASE then
    t := event_trk;
    l := trk[t].line;
    handover := trk[t].moved & RdqHas(l) & !(rd_end & rd_end_line = l);
    succ := Successor(t, found);
    if found then
      if handover then next_trk[succ].st := T_WAITRD; else next_trk[succ].st := T_REPLAY; end;
      next_trk[succ].way := WAITER_WAY & (trk[succ].way | trk[t].way);
      undefine next_trk[succ].behind;
    end;
    if SEE_SAME_CYCLE & linked & d.trk != t & next_trk[d.trk].behind = t then
      if handover then next_trk[d.trk].st := T_WAITRD; else next_trk[d.trk].st := T_REPLAY; end;
      next_trk[d.trk].way := WAITER_WAY & (next_trk[d.trk].way | trk[t].way);
      undefine next_trk[d.trk].behind;
    end;
    undefine next_trk[t];
    next_trk[t].st := T_FREE;
  end;

  -- the write enters the write-back queue, and the tracker stays until its
  -- release
  if event = TRK_QUEUE_WRITE then
    t := event_trk;
    next_wbq[trk[t].line].valid := true;
    next_wbq[trk[t].line].way := trk[t].way & !trk[t].evict;
    next_trk[t].written := true;
  end;

  -- B: every write waiter of the line wakes
  if b_valid then
    undefine next_wbq[b_line];
    next_wbq[b_line].valid := false;
    for v: Tk do
      if trk[v].st = T_WAITWR & trk[v].line = b_line then next_trk[v].st := T_REPLAY; end;
    end;
    if SEE_SAME_CYCLE & parked & d.line = b_line then
      next_trk[d.trk].st := T_REPLAY;
    end;
  end;

  -- read-queue entry end at its CompAck, which wakes its read waiters
  if rd_end then
    undefine next_rdq[rd_end_line];
    next_rdq[rd_end_line].valid := false;
    for v: Tk do
      if trk[v].st = T_WAITRD & trk[v].line = rd_end_line then next_trk[v].st := T_REPLAY; end;
      if next_trk[v].st != T_FREE & next_trk[v].line = rd_end_line & next_trk[v].moved then
        next_trk[v].moved := false;
      end;
    end;
    if SEE_SAME_CYCLE & parked_rd & d.line = rd_end_line then
      next_trk[d.trk].st := T_REPLAY;
    end;
  end;

  -- stage M: youngest row of the set decided in an earlier cycle
  if pipe[2].valid then
    s := SetOf(pipe[2].line);
    merged := false;
    for a: Age do
      if !merged & pending[a].valid & pending[a].set = s then
        pipe[2].row := pending[a].row;
        merged := true;
      end;
    end;
  end;

  -- the decided row makes every older copy of its set stale
  if decided then
    StaleSet(dset);
    new_row.fresh := true;
  end;

  -- stage I: the rule guard has applied the bank ring and same-set check
  undefine new_pass;
  new_pass.valid := false;
  if issue = ISSUE_NEW & issue_line = NLINE - 1 then
    new_pass.valid := true;
    new_pass.line := issue_line;
  elsif issue = ISSUE_NEW & next_trk[alloc].st = T_FREE then
    new_pass.valid := true;
    new_pass.line := issue_line;
    new_pass.trk := alloc;
    next_trk[alloc].st := T_ISSUED;
    next_trk[alloc].line := issue_line;
    next_trk[alloc].in_cam := false;
    next_trk[alloc].way := false;
    next_trk[alloc].evict := false;
    next_trk[alloc].moved := false;
    next_trk[alloc].written := false;
  elsif issue = ISSUE_REPLAY then
    new_pass.valid := true;
    new_pass.line := trk[issue_trk].line;
    new_pass.trk := issue_trk;
    next_trk[issue_trk].st := T_ISSUED;
  end;
  if new_pass.valid then
    -- the read samples the RAM before this cycle's write
    new_pass.row := ram[SetOf(new_pass.line)];
  else
    undefine new_pass;
    new_pass.valid := false;
  end;

  -- compared row write of the pass issued seven cycles ago
  if pending[RD_AGE].valid then
    ram[pending[RD_AGE].set] := pending[RD_AGE].row;
  end;

  -- clock edge
  for a := NKEEP - 1 to 1 by -1 do
    pending[a + 1] := pending[a];
  end;
  if decided then
    pending[1].valid := true;
    pending[1].set := dset;
    pending[1].row := new_row;
  else
    undefine pending[1];
    pending[1].valid := false;
  end;
  pipe[3] := pipe[2];
  pipe[2] := pipe[1];
  pipe[1] := pipe[0];
  pipe[0] := new_pass;
  trk := next_trk;
  rdq := next_rdq;
  wbq := next_wbq;
end;
end;

-- Properties

invariant "every waiter is linked behind a live entry of its line"
  forall t: Tk do
    trk[t].st = T_CHAIN ->
      (trk[trk[t].behind].st != T_FREE & trk[trk[t].behind].in_cam &
       trk[trk[t].behind].line = trk[t].line)
  end;

invariant "every write waiter has a write in flight"
  forall t: Tk do
    trk[t].st = T_WAITWR -> WbqHas(trk[t].line)
  end;

invariant "every read waiter has a queued read"
  forall t: Tk do
    trk[t].st = T_WAITRD -> RdqHas(trk[t].line)
  end;

invariant "a running transaction owns its line"
  forall t: Tk do
    trk[t].st = T_RUN ->
      (trk[t].moved | !RdqHas(trk[t].line)) & (trk[t].written | !WbqHas(trk[t].line))
  end;

invariant "a queued read or write keeps its way"
  forall k: Line do
    (rdq[k].valid & rdq[k].way -> Holds(SetOf(k), k)) &
    (wbq[k].valid & wbq[k].way -> Holds(SetOf(k), k))
  end;

invariant "one head per line"
  forall t: Tk do forall u: Tk do
    t != u & trk[t].st != T_FREE & trk[u].st != T_FREE & trk[t].in_cam & trk[u].in_cam &
    trk[t].line = trk[u].line -> (trk[t].st = T_CHAIN | trk[u].st = T_CHAIN)
  end end;

invariant "one successor per entry"
  forall t: Tk do forall u: Tk do forall v: Tk do
    u != v & trk[u].st = T_CHAIN & trk[v].st = T_CHAIN & trk[u].behind = t -> trk[v].behind != t
  end end end;

invariant "a running transaction keeps its way"
  forall t: Tk do
    trk[t].st = T_RUN & trk[t].way -> Holds(SetOf(trk[t].line), trk[t].line)
  end;
