-- Carrizozo-DIR home slice pipeline, cycle by cycle

const
  TRACKERS: 3;
  LINE_BUFS: 2;        -- one of them kept for CopyBacks and victim recalls
  LINES: 2;            -- both lines map to the one modelled set
  RECHECK: true;       -- cycle 4 recheck against victims chosen since cycle 1
  HELD_ROW: true;      -- a replay after a corrected error uses the held row
  SPIN_LIMIT: 12;      -- drain cycles allowed with no tracker retiring or starting

type
  TrkId: 0..TRACKERS-1;
  TrkOpt: 0..TRACKERS;           -- TRACKERS means none
  Line: 0..LINES-1;
  BufCount: 0..LINE_BUFS;

  ReqKind: enum { KindGetS, KindGetM, KindPutOwner, KindPutStale };
  NewReq: 0..LINES*4;          -- 0 means no request

  TrkState: enum {
    TrkFree,
    TrkReserved,       -- released tracker held for a request that needs a victim
    TrkPipe,           -- in the pipeline
    TrkReplay,         -- woken, waiting for cycle 1
    TrkSleepLine,      -- behind the youngest tracker of its line
    TrkSleepRes,       -- waiting for a victim tracker, a line buffer or a way
    TrkActive,         -- request transaction running
    TrkVictim          -- victim recall running
  };

  Truth: enum { TruthI, TruthS, TruthO };
  EntryState: enum { EntryO, EntryS };
  RamErr: enum { ErrNone, ErrSingle, ErrDouble };

  Row: record
    valid: boolean;
    retired: boolean;
    line: Line;
    state: EntryState;
  end;

  Tracker: record
    st: TrkState;
    line: Line;
    kind: ReqKind;
    behind: TrkId;
    buf: boolean;
    resv: TrkOpt;
    need_victim: boolean;
    use_held: boolean;
  end;

  Stage: record
    valid: boolean;
    trk: TrkId;
    row: Row;
    err: RamErr;
    write: boolean;
  end;

var
  ni_valid: boolean;
  ni_line: Line;
  ni_kind: ReqKind;

  st_addr: Stage;      -- cycle 1
  st_read: Stage;      -- cycle 2
  st_cmp: Stage;       -- cycle 3
  st_dec: Stage;       -- cycle 4
  st_wr: Stage;        -- cycle 5

  trk: array [TrkId] of Tracker;
  bufs_free: BufCount;

  ram: Row;
  ram_err: RamErr;
  stuck: boolean;      -- a stuck bit: every read shows a single-bit error
  dbe_done: boolean;

  held_valid: boolean;
  held_owner: TrkId;
  held_row: Row;

  truth: array [Line] of Truth;

  draining: boolean;   -- no new requests until the home is idle
  spin: 0..SPIN_LIMIT;
  progress: boolean;

-- Helpers

function Holds(j: TrkId; l: Line): boolean;
begin
  return trk[j].st != TrkFree & trk[j].st != TrkReserved & trk[j].line = l;
end;

function Working(j: TrkId; l: Line): boolean;
begin
  return (trk[j].st = TrkActive | trk[j].st = TrkVictim | trk[j].st = TrkPipe)
         & trk[j].line = l;
end;

function FreeCount(): TrkOpt;
var n: TrkOpt;
begin
  n := 0;
  for j: TrkId do
    if trk[j].st = TrkFree then
      n := n + 1;
    endif;
  end;
  return n;
end;

function FirstFree(): TrkOpt;
begin
  for j: TrkId do
    if trk[j].st = TrkFree then
      return j;
    endif;
  end;
  return TRACKERS;
end;

-- youngest tracker of a line: one that nobody sleeps behind
function Tail(l: Line; self: TrkOpt): TrkOpt;
var followed: boolean;
begin
  for j: TrkId do
    if j != self & Holds(j, l) then
      followed := false;
      for i: TrkId do
        if i != self & trk[i].st = TrkSleepLine & trk[i].behind = j then
          followed := true;
        endif;
      end;
      if !followed then
        return j;
      endif;
    endif;
  end;
  return TRACKERS;
end;

procedure ClearTracker(j: TrkId);
begin
  undefine trk[j];
  trk[j].st := TrkFree;
end;

procedure SleepBehind(k: TrkId; j: TrkId);
begin
  trk[k].st := TrkSleepLine;
  trk[k].behind := j;
end;

procedure SleepRes(k: TrkId; victim: boolean);
begin
  trk[k].st := TrkSleepRes;
  trk[k].need_victim := victim;
end;

procedure DropReservation(k: TrkId);
begin
  if trk[k].resv != TRACKERS then
    ClearTracker(trk[k].resv);
    trk[k].resv := TRACKERS;
  endif;
end;

-- A released tracker goes first to a request waiting for a victim
-- tracker. Every sleeper waiting on this tracker or on a resource wakes.
procedure Retire(k: TrkId);
var given: boolean;
begin
  progress := true;
  if trk[k].st = TrkVictim then
    truth[trk[k].line] := TruthI;
  endif;
  if trk[k].buf then
    bufs_free := bufs_free + 1;
  endif;
  DropReservation(k);
  ClearTracker(k);

  given := false;
  for i: TrkId do
    if trk[i].st = TrkSleepLine & trk[i].behind = k then
      trk[i].st := TrkReplay;
      undefine trk[i].behind;
    elsif trk[i].st = TrkSleepRes then
      if trk[i].need_victim & trk[i].resv = TRACKERS & !given then
        trk[k].st := TrkReserved;
        trk[i].resv := k;
        given := true;
      endif;
      trk[i].st := TrkReplay;
      undefine trk[i].need_victim;
    endif;
  end;
end;

procedure ClearStage(var s: Stage);
begin
  undefine s;
  s.valid := false;
end;

-- Cycle 4: hit or victim select and next state
procedure Decide(var s: Stage; var next_row: Row);
var k: TrkId; l: Line; hit: boolean; t: TrkOpt; v: Line; j: TrkOpt;
begin
  k := s.trk;
  l := trk[k].line;
  s.write := false;

  -- corrected error: write the corrected row back and replay
  if s.err = ErrSingle then
    s.write := true;
    next_row := s.row;
    trk[k].st := TrkReplay;
    if HELD_ROW & !held_valid then
      held_valid := true;
      held_owner := k;
      held_row := s.row;
      trk[k].use_held := true;
    endif;
    return;
  endif;

  -- double-bit error: retire the way
  if s.err = ErrDouble then
    undefine s.row;
    s.row.valid := false;
    s.row.retired := true;
    s.write := true;
  endif;

  -- recheck against victims chosen since cycle 1
  if RECHECK then
    for i: TrkId do
      if i != k & Working(i, l) then
        t := Tail(l, k);
        DropReservation(k);
        SleepBehind(k, t);
        next_row := s.row;
        return;
      endif;
    end;
  endif;
  for i: TrkId do
    assert !(i != k & (trk[i].st = TrkActive | trk[i].st = TrkVictim) & trk[i].line = l)
      "two trackers work on one line";
  end;

  hit := s.row.valid & s.row.line = l;
  next_row := s.row;

  -- writebacks
  if trk[k].kind = KindPutOwner & hit & s.row.state = EntryO then
    assert truth[l] = TruthO "owner writeback of a line nobody owns";
    undefine next_row;
    next_row.valid := false;
    next_row.retired := false;
    s.write := true;
    truth[l] := TruthI;
    DropReservation(k);
    trk[k].st := TrkActive;
    progress := true;
    return;
  endif;
  if trk[k].kind = KindPutOwner | trk[k].kind = KindPutStale then
    Retire(k);
    return;
  endif;

  if hit then
    if trk[k].kind = KindGetS & s.row.state = EntryO then
      if bufs_free = 0 then
        SleepRes(k, false);
        return;
      endif;
      bufs_free := bufs_free - 1;
      trk[k].buf := true;
      next_row.state := EntryS;
      truth[l] := TruthS;
    elsif trk[k].kind = KindGetS then
      truth[l] := TruthS;
    else
      next_row.state := EntryO;
      truth[l] := TruthO;
    endif;
    s.write := s.write | next_row != s.row;
    DropReservation(k);
    trk[k].st := TrkActive;
    progress := true;
    return;
  endif;

  -- a miss in a set with a retired way is answered with an error
  if s.row.retired then
    DropReservation(k);
    Retire(k);
    return;
  endif;

  assert truth[l] = TruthI "directory lost a line";

  if s.row.valid then
    v := s.row.line;
    for i: TrkId do
      if i != k & Holds(i, v) then
        DropReservation(k);
        SleepRes(k, false);
        return;
      endif;
    end;
    if trk[k].resv != TRACKERS then
      j := trk[k].resv;
    else
      j := FirstFree();
    endif;
    if j = TRACKERS then
      SleepRes(k, true);
      return;
    endif;
    if s.row.state = EntryO then
      if bufs_free = 0 then
        SleepRes(k, false);
        return;
      endif;
      bufs_free := bufs_free - 1;
      trk[j].buf := true;
    else
      trk[j].buf := false;
    endif;
    trk[j].st := TrkVictim;
    trk[j].line := v;
    trk[j].resv := TRACKERS;
    trk[k].resv := TRACKERS;
  endif;
  DropReservation(k);

  undefine next_row;
  next_row.valid := true;
  next_row.retired := false;
  next_row.line := l;
  next_row.state := EntryO;
  s.write := true;
  truth[l] := TruthO;
  trk[k].st := TrkActive;
  progress := true;
end;

function Idle(): boolean;
begin
  return !ni_valid & !st_addr.valid & !st_read.valid & !st_cmp.valid & !st_dec.valid
         & !st_wr.valid & forall j: TrkId do trk[j].st = TrkFree end;
end;

-- One clock cycle. The environment chooses the request at the head of the
-- ejection VC, which transaction completes and which RAM error appears.
procedure Cycle(nr: NewReq; done: TrkOpt; fault: 0..3);
var next_row: Row; wrote: boolean; read_stall: boolean; k: TrkOpt;
    adm_free: TrkOpt; adm_tail: TrkOpt; tail_gone: boolean; nk: NewReq;
begin
  progress := false;
  -- completions (class F and R progress)
  if done != TRACKERS then
    if trk[done].st = TrkActive | trk[done].st = TrkVictim then
      Retire(done);
    endif;
  endif;

  -- the cycle 1 match sees the trackers as registered at the start of
  -- the cycle
  adm_free := FreeCount();
  if ni_valid then
    adm_tail := Tail(ni_line, TRACKERS);
  else
    adm_tail := TRACKERS;
  endif;

  -- RAM faults
  if fault = 1 & ram_err = ErrNone then
    ram_err := ErrSingle;
  elsif fault = 2 & !stuck then
    stuck := true;
    ram_err := ErrSingle;
  elsif fault = 3 & !dbe_done & ram.valid then
    dbe_done := true;
    ram_err := ErrDouble;
  endif;

  -- cycle 5: row write, bypassed into cycles 3 and 4 and the held row
  wrote := false;
  if st_wr.valid & st_wr.write then
    ram := st_wr.row;
    ram_err := (stuck ? ErrSingle : ErrNone);
    wrote := true;
    if st_dec.valid then
      st_dec.row := st_wr.row;
      st_dec.err := ErrNone;
    endif;
    if st_cmp.valid then
      st_cmp.row := st_wr.row;
      st_cmp.err := ErrNone;
    endif;
    if held_valid then
      held_row := st_wr.row;
    endif;
  endif;
  ClearStage(st_wr);

  -- cycle 4
  if st_dec.valid then
    Decide(st_dec, next_row);
    if st_dec.write then
      st_wr.valid := true;
      st_wr.trk := st_dec.trk;
      st_wr.write := true;
      st_wr.row := next_row;
    endif;
  endif;
  ClearStage(st_dec);

  -- cycle 3: the syndrome travels with the row
  st_dec := st_cmp;
  ClearStage(st_cmp);

  -- cycle 2: a read waits one cycle for a row write in its bank
  read_stall := false;
  if st_read.valid then
    if trk[st_read.trk].use_held & held_valid & held_owner = st_read.trk then
      st_read.row := held_row;
      st_read.err := ErrNone;
      held_valid := false;
      undefine held_owner;
      undefine held_row;
      trk[st_read.trk].use_held := false;
    elsif wrote then
      read_stall := true;
    else
      st_read.row := ram;
      st_read.err := ram_err;
      trk[st_read.trk].use_held := false;
    endif;
  endif;
  if !read_stall then
    st_cmp := st_read;
    ClearStage(st_read);
    st_read := st_addr;
    ClearStage(st_addr);
  endif;

  -- cycle 1: a woken tracker first, else the ejection VC head
  if !st_addr.valid then
    k := TRACKERS;
    for j: TrkId do
      if k = TRACKERS & trk[j].st = TrkReplay then
        k := j;
      endif;
    end;
    if k != TRACKERS then
      trk[k].st := TrkPipe;
      st_addr.valid := true;
      st_addr.trk := k;
    elsif ni_valid & adm_free >= 2
          & (ni_kind = KindGetS | ni_kind = KindGetM | bufs_free >= 2) then
      tail_gone := adm_tail != TRACKERS
                   & (trk[adm_tail].st = TrkFree | trk[adm_tail].st = TrkReserved);
      k := FirstFree();
      undefine trk[k];
      trk[k].line := ni_line;
      trk[k].kind := ni_kind;
      trk[k].resv := TRACKERS;
      trk[k].use_held := false;
      trk[k].buf := false;
      if ni_kind = KindPutOwner | ni_kind = KindPutStale then
        bufs_free := bufs_free - 1;
        trk[k].buf := true;
      endif;
      -- a match with a tracker that retired in this same cycle wakes at once
      if tail_gone then
        trk[k].st := TrkReplay;
      elsif adm_tail != TRACKERS then
        SleepBehind(k, adm_tail);
      else
        trk[k].st := TrkPipe;
        st_addr.valid := true;
        st_addr.trk := k;
        endif;
      ni_valid := false;
      undefine ni_line;
      undefine ni_kind;
    endif;
  endif;

  -- while draining, the home must keep retiring or starting trackers
  if draining then
    if progress | Idle() | exists j: TrkId do trk[j].st = TrkActive | trk[j].st = TrkVictim end then
      spin := 0;
    else
      assert spin < SPIN_LIMIT - 1 "home stopped making progress";
      spin := spin + 1;
    endif;
  endif;
  progress := false;

  -- a new request reaches the head of the ejection VC
  if !ni_valid & nr != 0 then
    nk := nr - 1;
    ni_valid := true;
    ni_line := nk / 4;
    switch nk % 4
      case 0: ni_kind := KindGetS;
      case 1: ni_kind := KindGetM;
      case 2: ni_kind := KindPutOwner;
      else ni_kind := KindPutStale;
    endswitch;
  endif;
end;

startstate
begin
  ni_valid := false;
  undefine ni_line;
  undefine ni_kind;
  ClearStage(st_addr);
  ClearStage(st_read);
  ClearStage(st_cmp);
  ClearStage(st_dec);
  ClearStage(st_wr);
  for j: TrkId do
    ClearTracker(j);
  end;
  bufs_free := LINE_BUFS;
  undefine ram;
  ram.valid := false;
  ram.retired := false;
  ram_err := ErrNone;
  stuck := false;
  dbe_done := false;
  held_valid := false;
  undefine held_owner;
  undefine held_row;
  for l: Line do
    truth[l] := TruthI;
  end;
  draining := false;
  spin := 0;
  progress := false;
end;

ruleset nr: NewReq; done: TrkOpt; fault: 0..3 do
  rule "cycle"
    (nr = 0 | (!ni_valid & !draining))
    & (done = TRACKERS | trk[done].st = TrkActive | trk[done].st = TrkVictim)
  ==>
  begin
    Cycle(nr, done, fault);
  end;
end;

invariant "at most one working tracker per line"
  forall l: Line do
    forall i: TrkId do
      forall j: TrkId do
        (i != j & (trk[i].st = TrkActive | trk[i].st = TrkVictim) & trk[i].line = l)
        -> !((trk[j].st = TrkActive | trk[j].st = TrkVictim) & trk[j].line = l)
      end
    end
  end;

function BufsHeld(): BufCount;
var n: BufCount;
begin
  n := 0;
  for j: TrkId do
    if trk[j].st != TrkFree & trk[j].st != TrkReserved & trk[j].buf then
      n := n + 1;
    endif;
  end;
  return n;
end;

invariant "line buffers are conserved"
  bufs_free + BufsHeld() = LINE_BUFS;

-- Drain: with no new requests the home must go idle, so a hang shows as
-- a deadlock and a replay loop as a failed assertion

rule "start drain"
  !draining
==>
begin
  draining := true;
  spin := 0;
end;

rule "end drain"
  draining & Idle()
==>
begin
  draining := false;
  spin := 0;
end;
