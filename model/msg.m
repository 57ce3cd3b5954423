-- Carrizozo-DIR coherence protocol, message level

const
  NODES: 4;                  -- node 3 is a dead tile in coarse group 1
  CACHES: 3;
  LINES: 2;
  VALUES: 2;
  MAX_ACKS: 2;
  LINE1_CACHE: 0;            -- the one cache that loads line 1
  LINE1_USED: 1;             -- 0 leaves line 1 idle, and with it every victim
  PTRS: 1;                   -- sharer pointers before an entry turns coarse
  STORERS: 3;                -- caches 0 to STORERS-1 store to line 0
  AMO_CACHES: 0;             -- caches 0 to AMO_CACHES-1 send AMOs on line 0
  IOP_LINES: 0;              -- the I/O port uses lines 0 to IOP_LINES-1
  IOP_READS: true;           -- the I/O port sends ReadOnce
  IOP_LINE_WRITES: true;     -- the I/O port sends WriteLine
  IOP_PARTIAL_WRITES: true;  -- the I/O port sends WritePartial

type
  Node: 0..NODES-1;
  Cache: 0..CACHES-1;
  Line: 0..LINES-1;
  Value: 0..VALUES-1;
  Group: 0..1;
  AckCount: 0..MAX_ACKS;
  AckBalance: -MAX_ACKS..MAX_ACKS;
  RecallCount: 0..CACHES;

  MsgType: enum {
    -- class Q
    GetS, GetM, Upgrade, PutE, PutM, AMO, ReadOnce, WriteLine, WritePartial,
    -- class F
    FwdGetS, FwdGetM, FwdReadOnce, Inv, Recall, MemRead, MemWrite,
    -- class R
    Data, Grant, InvAck, RecallAck, RecallData, CopyBack, PutAck, Unblock,
    MemWriteAck, AmoResult, WriteDone
  };

  GrantKind: enum { GrantS, GrantE, GrantM };

  -- The network is a set of channels, one message each, delivered in any
  -- order. The blocking home bounds every channel to one message (InvAck
  -- is a count), and an attempt to send into a full channel is an error.
  Msg: record
    mtype: MsgType;
    req: Cache;
    grant: GrantKind;
    acks: AckCount;
    owner: boolean;
    dirty: boolean;
    val: Value;
    iop: boolean;        -- the data goes to the I/O port (req unused)
    home: boolean;       -- a MemRead whose Data goes to home
    partial: boolean;    -- a MemWrite merged under a byte mask
  end;

  CopyState: enum { CopyI, CopyS, CopyE, CopyM };
  Pending: enum { PendNone, PendGetS, PendGetM, PendUpgrade, PendAmo };
  IopPending: enum { IopNone, IopRead, IopWrite };
  TrackerKind: enum { KindCache, KindAmo, KindReadOnce, KindWriteLine, KindWritePartial };
  WbState: enum { WbNone, WbE, WbM, WbServed };

  AgentLine: record
    copy: CopyState;
    val: Value;
    pend: Pending;
    have: boolean;
    granted: boolean;
    grant: GrantKind;
    dval: Value;
    acks: AckBalance;
    wb: WbState;
    wbval: Value;
  end;

  DirState: enum { DirO, DirS, DirC };

  DirEntry: record
    valid: boolean;
    line: Line;
    state: DirState;
    owner: Cache;
    sh: array [Cache] of boolean;     -- the sharer pointers, as a set
    vec: array [Group] of boolean;
  end;

  Tracker: record
    busy: boolean;
    victim: boolean;
    req: Cache;
    wait_unblock: boolean;
    wait_copyback: boolean;
    wait_memack: boolean;
    recalls: RecallCount;
    kind: TrackerKind;
    wait_data: boolean;  -- AMO or ReadOnce line still to come
    merged: boolean;     -- WritePartial has dirty owner data to merge
    base: Value;         -- line an AMO or a merge starts from
    written: boolean;    -- the MemWrite of an AMO or DMA write is out
  end;

  IopLine: record
    pend: IopPending;
    have: boolean;
  end;

var
  -- class Q, agent to home
  to_home_q: array [Cache] of array [Line] of Msg;
  -- class F, home to agent and home to memory
  to_agent_f: array [Cache] of array [Line] of Msg;
  to_mem_read: array [Line] of Msg;
  to_mem_write: array [Line] of Msg;
  -- class R
  to_agent_r: array [Cache] of array [Line] of Msg;
  to_agent_invacks: array [Cache] of array [Line] of AckCount;
  to_home_r: array [Cache] of array [Line] of Msg;
  to_home_copyback: array [Line] of Msg;
  to_home_memack: array [Line] of boolean;
  -- I/O port and memory data for home
  to_home_iop_q: array [Line] of Msg;
  to_home_iop_unblock: array [Line] of boolean;
  to_iop: array [Line] of Msg;
  to_home_memdata: array [Line] of Msg;
  iop: array [Line] of IopLine;

  agent: array [Cache] of array [Line] of AgentLine;
  dir: DirEntry;
  trk: array [Line] of Tracker;
  mem: array [Line] of Value;
  last_write: array [Line] of Value;
  draining: boolean;   -- no new L2 activity until every transaction ends

-- Helpers

function GroupOf(n: Node): Group;
begin
  return n / 2;
end;

function Live(n: Node): boolean;
begin
  return n < CACHES;
end;

-- Line 0 is used by every cache. Line 1 is only loaded, by one cache, so
-- that each line's misses take the other's way.
function Uses(c: Cache; l: Line): boolean;
begin
  return l = 0 | c = LINE1_CACHE & LINE1_USED = 1;
end;

function Stores(c: Cache; l: Line): boolean;
begin
  return l = 0 & c < STORERS;
end;

function SendsAmo(c: Cache; l: Line): boolean;
begin
  return l = 0 & c < AMO_CACHES;
end;

function IopReads(l: Line): boolean;
begin
  return l < IOP_LINES & IOP_READS;
end;

function IopLineWrites(l: Line): boolean;
begin
  return l < IOP_LINES & IOP_LINE_WRITES;
end;

function IopPartialWrites(l: Line): boolean;
begin
  return l < IOP_LINES & IOP_PARTIAL_WRITES;
end;

function Quiet(): boolean;
begin
  return forall l: Line do
           !trk[l].busy
           & forall c: Cache do
               agent[c][l].pend = PendNone & agent[c][l].wb = WbNone
               & isundefined(to_home_q[c][l].mtype)
             end
           & iop[l].pend = IopNone & isundefined(to_home_iop_q[l].mtype)
         end;
end;

function Empty(m: Msg): boolean;
begin
  return isundefined(m.mtype);
end;

function NewMsg(t: MsgType): Msg;
var m: Msg;
begin
  undefine m;
  m.mtype := t;
  return m;
end;

procedure Post(var slot: Msg; m: Msg);
begin
  assert Empty(slot) "second message in one channel";
  slot := m;
end;

procedure SendData(dst: Cache; l: Line; g: GrantKind; a: AckCount; v: Value);
var m: Msg;
begin
  m := NewMsg(Data);
  m.grant := g;
  m.acks := a;
  m.val := v;
  Post(to_agent_r[dst][l], m);
end;

procedure SendFwd(t: MsgType; dst: Cache; l: Line; r: Cache);
var m: Msg;
begin
  m := NewMsg(t);
  m.req := r;
  Post(to_agent_f[dst][l], m);
end;

procedure SendRecall(dst: Cache; l: Line; own: boolean);
var m: Msg;
begin
  m := NewMsg(Recall);
  m.owner := own;
  Post(to_agent_f[dst][l], m);
end;

procedure SendMemRead(l: Line; r: Cache; g: GrantKind; a: AckCount);
var m: Msg;
begin
  m := NewMsg(MemRead);
  m.req := r;
  m.grant := g;
  m.acks := a;
  m.home := false;
  Post(to_mem_read[l], m);
end;

procedure SendMemWrite(l: Line; v: Value);
var m: Msg;
begin
  m := NewMsg(MemWrite);
  m.val := v;
  m.partial := false;
  Post(to_mem_write[l], m);
end;

procedure SendInvAck(dst: Cache; l: Line);
begin
  assert to_agent_invacks[dst][l] < MAX_ACKS "InvAck channel overflow";
  to_agent_invacks[dst][l] := to_agent_invacks[dst][l] + 1;
end;

procedure ClearPending(c: Cache; l: Line);
begin
  agent[c][l].pend := PendNone;
  undefine agent[c][l].have;
  undefine agent[c][l].granted;
  undefine agent[c][l].grant;
  undefine agent[c][l].dval;
  undefine agent[c][l].acks;
end;

procedure DropCopy(c: Cache; l: Line);
begin
  agent[c][l].copy := CopyI;
  undefine agent[c][l].val;
end;

procedure StartPending(c: Cache; l: Line; p: Pending);
begin
  agent[c][l].pend := p;
  agent[c][l].have := false;
  agent[c][l].acks := 0;
end;

procedure FreeTracker(l: Line);
begin
  undefine trk[l];
  trk[l].busy := false;
end;

procedure MaybeRetire(l: Line);
begin
  if trk[l].busy & !trk[l].wait_unblock & !trk[l].wait_copyback
     & !trk[l].wait_memack & trk[l].recalls = 0 & !trk[l].wait_data
     & (trk[l].kind = KindCache | trk[l].kind = KindReadOnce | trk[l].written) then
    FreeTracker(l);
  endif;
end;

procedure StartTracker(l: Line; victim: boolean);
begin
  undefine trk[l];
  trk[l].busy := true;
  trk[l].victim := victim;
  trk[l].wait_unblock := false;
  trk[l].wait_copyback := false;
  trk[l].wait_memack := false;
  trk[l].recalls := 0;
  trk[l].kind := KindCache;
  trk[l].wait_data := false;
  trk[l].merged := false;
  trk[l].written := false;
end;

function SharerCount(): 0..CACHES;
var n: 0..CACHES;
begin
  n := 0;
  for c: Cache do
    if dir.sh[c] then
      n := n + 1;
    endif;
  end;
  return n;
end;

-- A sharer past the last free pointer turns the entry coarse
procedure AddSharer(r: Cache);
begin
  if dir.state = DirC then
    dir.vec[GroupOf(r)] := true;
  elsif !dir.sh[r] & SharerCount() < PTRS then
    dir.sh[r] := true;
  elsif !dir.sh[r] then
    for g: Group do
      dir.vec[g] := GroupOf(r) = g;
    end;
    for c: Cache do
      if dir.sh[c] then
        dir.vec[GroupOf(c)] := true;
      endif;
    end;
    dir.state := DirC;
    undefine dir.sh;
  endif;
end;

procedure SetSharers(a: Cache; b: Cache);
begin
  dir.state := DirS;
  undefine dir.owner;
  undefine dir.vec;
  for c: Cache do
    dir.sh[c] := c = a;
  end;
  AddSharer(b);
end;

procedure SetOwner(l: Line; r: Cache);
begin
  dir.valid := true;
  dir.line := l;
  dir.state := DirO;
  dir.owner := r;
  undefine dir.sh;
  undefine dir.vec;
end;

-- Home: directory victim
-- The victim's way goes to the new line at once, and a tracker of its own
-- recalls every live copy of the old line.
-- Recall every live copy that the entry names, the owner with its data
procedure RecallEntry(v: Line; var count: RecallCount; var owned: boolean);
begin
  count := 0;
  owned := false;
  if dir.state = DirO then
    SendRecall(dir.owner, v, true);
    count := 1;
    owned := true;
  elsif dir.state = DirS then
    for c: Cache do
      if dir.sh[c] then
        SendRecall(c, v, false);
        count := count + 1;
      endif;
    end;
  else
    for n: Node do
      if Live(n) & dir.vec[GroupOf(n)] then
        SendRecall(n, v, false);
        count := count + 1;
      endif;
    end;
  endif;
end;

procedure StartVictim(v: Line);
var count: RecallCount; owned: boolean;
begin
  StartTracker(v, true);
  RecallEntry(v, count, owned);
  trk[v].recalls := count;
  MaybeRetire(v);
end;

-- Home: the write of an AMO or a DMA write, once every copy is recalled
-- and an AMO has its line. AmoResult and WriteDone go with the MemWrite,
-- and the line stays busy until MemWriteAck.
procedure HomeWrite(l: Line);
var m: Msg; a: Msg; nv: Value;
begin
  if trk[l].busy & !trk[l].victim & trk[l].kind != KindCache
     & trk[l].kind != KindReadOnce & !trk[l].written & trk[l].recalls = 0
     & !trk[l].wait_data then
    trk[l].written := true;
    m := NewMsg(MemWrite);
    m.partial := false;
    if trk[l].kind = KindAmo then
      assert trk[l].base = last_write[l] "AMO applied to a stale line";
      nv := (trk[l].base + 1) % VALUES;
      m.val := nv;
      a := NewMsg(AmoResult);
      a.val := trk[l].base;
      Post(to_agent_r[trk[l].req][l], a);
    else
      if trk[l].kind = KindWriteLine then
        nv := (last_write[l] + 1) % VALUES;
        m.val := nv;
      elsif trk[l].merged then
        -- dirty owner data merged under the byte mask, full line written
        nv := (trk[l].base + 1) % VALUES;
        m.val := nv;
      else
        -- memory merges the new bytes into its own copy
        nv := (last_write[l] + 1) % VALUES;
        m.partial := true;
      endif;
      Post(to_iop[l], NewMsg(WriteDone));
    endif;
    last_write[l] := nv;
    Post(to_mem_write[l], m);
    trk[l].wait_memack := true;
  endif;
end;

-- Home: AMO, WriteLine and WritePartial recall every copy, the requester's
-- own included, and leave the entry invalid. A miss takes the way.
procedure HomeRecallRequest(l: Line; k: TrackerKind; r: Cache);
var hit: boolean; count: RecallCount; owned: boolean; m: Msg;
begin
  hit := dir.valid & dir.line = l;
  if !hit & dir.valid then
    StartVictim(dir.line);
  endif;
  StartTracker(l, false);
  trk[l].kind := k;
  if k = KindAmo then
    trk[l].req := r;
  endif;
  count := 0;
  owned := false;
  if hit then
    RecallEntry(l, count, owned);
  endif;
  trk[l].recalls := count;
  if k = KindAmo then
    trk[l].wait_data := true;
    if !owned then
      m := NewMsg(MemRead);
      m.home := true;
      Post(to_mem_read[l], m);
    endif;
  endif;
  undefine dir;
  dir.valid := false;
  HomeWrite(l);
end;

-- Home: ReadOnce is forwarded to an owner, which keeps its state, and is
-- otherwise read from memory through home. The entry is unchanged.
procedure HomeReadOnce(l: Line);
var hit: boolean; m: Msg;
begin
  hit := dir.valid & dir.line = l;
  StartTracker(l, false);
  trk[l].kind := KindReadOnce;
  trk[l].wait_unblock := true;
  if hit & dir.state = DirO then
    m := NewMsg(FwdReadOnce);
    m.iop := true;
    Post(to_agent_f[dir.owner][l], m);
  else
    if !hit & dir.valid then
      StartVictim(dir.line);
      undefine dir;
      dir.valid := false;
    endif;
    trk[l].wait_data := true;
    m := NewMsg(MemRead);
    m.home := true;
    Post(to_mem_read[l], m);
  endif;
end;

-- Home: can the request be taken now, or must it sleep
function HomeCanTake(t: MsgType; l: Line): boolean;
begin
  if trk[l].busy then
    return false;
  endif;
  if t = PutE | t = PutM then
    return true;
  endif;
  -- a miss in a full set needs a way whose line has no tracker
  if dir.valid & dir.line != l & trk[dir.line].busy then
    return false;
  endif;
  return true;
end;

-- GetM, and any Upgrade that a pointer does not name
procedure HomeGetM(l: Line; r: Cache; hit: boolean);
var count: AckCount;
begin
  StartTracker(l, false);
  trk[l].req := r;
  trk[l].wait_unblock := true;
  if !hit then
    SendMemRead(l, r, GrantM, 0);
  elsif dir.state = DirO then
    assert dir.owner != r "GetM from the owner";
    SendFwd(FwdGetM, dir.owner, l, r);
  elsif dir.state = DirS then
    count := 0;
    for c: Cache do
      if dir.sh[c] & c != r then
        SendFwd(Inv, c, l, r);
        count := count + 1;
      endif;
    end;
    SendMemRead(l, r, GrantM, count);
  else
    count := 0;
    for n: Node do
      if Live(n) & n != r & dir.vec[GroupOf(n)] then
        SendFwd(Inv, n, l, r);
        count := count + 1;
      endif;
    end;
    SendMemRead(l, r, GrantM, count);
  endif;
  SetOwner(l, r);
end;

procedure HomeRequest(r: Cache; l: Line; m: Msg);
var t: MsgType; hit: boolean; a: Msg;
begin
  t := m.mtype;
  hit := dir.valid & dir.line = l;

  if t = AMO then
    HomeRecallRequest(l, KindAmo, r);
    return;
  endif;

  -- writebacks: only the owner's Put changes the entry, and a Put that
  -- misses takes no way
  if t = PutE | t = PutM then
    if hit & dir.state = DirO & dir.owner = r then
      undefine dir;
      dir.valid := false;
      if t = PutM then
        StartTracker(l, false);
        trk[l].req := r;
        trk[l].wait_memack := true;
        SendMemWrite(l, m.val);
      endif;
    endif;
    Post(to_agent_r[r][l], NewMsg(PutAck));
    return;
  endif;

  -- a miss takes the way, recalling its old line
  if !hit & dir.valid then
    StartVictim(dir.line);
  endif;

  if t = GetS then
    StartTracker(l, false);
    trk[l].req := r;
    trk[l].wait_unblock := true;
    if !hit then
      SendMemRead(l, r, GrantE, 0);
      SetOwner(l, r);
    elsif dir.state = DirO then
      assert dir.owner != r "GetS from the owner";
      SendFwd(FwdGetS, dir.owner, l, r);
      trk[l].wait_copyback := true;
      SetSharers(dir.owner, r);
    else
      SendMemRead(l, r, GrantS, 0);
      AddSharer(r);
    endif;
  elsif t = Upgrade & hit & dir.state = DirS & dir.sh[r] then
    -- a pointer names the requester, so its copy is still valid
    StartTracker(l, false);
    trk[l].req := r;
    trk[l].wait_unblock := true;
    a := NewMsg(Grant);
    a.acks := 0;
    for c: Cache do
      if dir.sh[c] & c != r then
        SendFwd(Inv, c, l, r);
        a.acks := a.acks + 1;
      endif;
    end;
    Post(to_agent_r[r][l], a);
    SetOwner(l, r);
  else
    HomeGetM(l, r, hit);
  endif;
end;

-- Home: class R from agents
procedure HomeResponse(c: Cache; l: Line; m: Msg);
begin
  if m.mtype = Unblock then
    assert trk[l].busy & !trk[l].victim & trk[l].wait_unblock & trk[l].req = c
      "unexpected Unblock";
    trk[l].wait_unblock := false;
  elsif m.mtype = CopyBack then
    assert trk[l].busy & !trk[l].victim & trk[l].wait_copyback "unexpected CopyBack";
    trk[l].wait_copyback := false;
    if m.dirty then
      SendMemWrite(l, m.val);
      trk[l].wait_memack := true;
    endif;
  elsif m.mtype = RecallAck | m.mtype = RecallData then
    assert trk[l].busy & trk[l].recalls > 0 & !trk[l].written
      & (trk[l].victim | trk[l].kind = KindAmo | trk[l].kind = KindWriteLine
         | trk[l].kind = KindWritePartial) "unexpected recall answer";
    trk[l].recalls := trk[l].recalls - 1;
    if m.mtype = RecallData then
      if trk[l].victim then
        if m.dirty then
          SendMemWrite(l, m.val);
          trk[l].wait_memack := true;
        endif;
      elsif trk[l].kind = KindAmo then
        trk[l].base := m.val;
        trk[l].wait_data := false;
      elsif trk[l].kind = KindWritePartial & m.dirty then
        trk[l].base := m.val;
        trk[l].merged := true;
      endif;
      -- WriteLine discards the owner's data
    endif;
    HomeWrite(l);
  else
    error "unexpected message at home";
  endif;
  MaybeRetire(l);
end;

-- Agent: class F
-- A forward or an owner Recall is served from the L2 copy, or from a
-- writeback buffer that has not yet given its data away.
procedure AgentForward(c: Cache; l: Line; m: Msg);
var v: Value; d: boolean; owned: boolean; from_wb: boolean; a: Msg;
begin
  assert agent[c][l].pend = PendNone | !agent[c][l].have "probe after data";
  owned := agent[c][l].copy = CopyE | agent[c][l].copy = CopyM;
  from_wb := !owned & (agent[c][l].wb = WbE | agent[c][l].wb = WbM);

  if m.mtype = FwdGetS | m.mtype = FwdGetM | (m.mtype = Recall & m.owner) then
    if owned then
      v := agent[c][l].val;
      d := agent[c][l].copy = CopyM;
      if m.mtype = FwdGetS then
        agent[c][l].copy := CopyS;
      else
        DropCopy(c, l);
      endif;
    elsif from_wb then
      v := agent[c][l].wbval;
      d := agent[c][l].wb = WbM;
      agent[c][l].wb := WbServed;
      undefine agent[c][l].wbval;
    else
      error "forward or owner Recall without an owned copy";
    endif;
    if m.mtype = FwdGetS then
      SendData(m.req, l, GrantS, 0, v);
      a := NewMsg(CopyBack);
      a.dirty := d;
      a.val := v;
      Post(to_home_copyback[l], a);
    elsif m.mtype = FwdGetM then
      SendData(m.req, l, GrantM, 0, v);
    else
      a := NewMsg(RecallData);
      a.dirty := d;
      a.val := v;
      Post(to_home_r[c][l], a);
    endif;

  elsif m.mtype = FwdReadOnce then
    -- the owner keeps its state, a writeback buffer keeps its data
    if owned then
      v := agent[c][l].val;
    elsif from_wb then
      v := agent[c][l].wbval;
    else
      error "FwdReadOnce without an owned copy";
    endif;
    assert v = last_write[l] "ReadOnce served stale data";
    a := NewMsg(Data);
    a.val := v;
    Post(to_iop[l], a);

  elsif m.mtype = Inv then
    -- a coarse Inv can reach a writeback that home has already taken, so
    -- the buffer is left alone
    assert !owned "Inv to an owner";
    DropCopy(c, l);
    SendInvAck(m.req, l);

  elsif m.mtype = Recall then
    -- a writeback buffer never answers a Recall without the owner bit
    assert !owned "non-owner Recall to an owner";
    DropCopy(c, l);
    Post(to_home_r[c][l], NewMsg(RecallAck));

  else
    error "unexpected F message at agent";
  endif;
end;

-- Agent: class R
procedure AgentResponse(c: Cache; l: Line; m: Msg);
begin
  if m.mtype = Data then
    assert agent[c][l].pend != PendNone & !agent[c][l].have "unexpected Data";
    if agent[c][l].pend = PendGetS then
      assert m.grant != GrantM "GetS granted M";
    else
      assert m.grant = GrantM "GetM or Upgrade not granted M";
    endif;
    agent[c][l].have := true;
    agent[c][l].granted := false;
    agent[c][l].grant := m.grant;
    agent[c][l].dval := m.val;
    agent[c][l].acks := agent[c][l].acks + m.acks;
  elsif m.mtype = Grant then
    assert agent[c][l].pend = PendUpgrade & !agent[c][l].have "unexpected Grant";
    assert agent[c][l].copy = CopyS "Grant after the copy was invalidated";
    agent[c][l].have := true;
    agent[c][l].granted := true;
    agent[c][l].grant := GrantM;
    agent[c][l].acks := agent[c][l].acks + m.acks;
  elsif m.mtype = AmoResult then
    assert agent[c][l].pend = PendAmo "unexpected AmoResult";
    ClearPending(c, l);
  elsif m.mtype = PutAck then
    assert agent[c][l].wb != WbNone "unexpected PutAck";
    agent[c][l].wb := WbNone;
    undefine agent[c][l].wbval;
  else
    error "unexpected R message at agent";
  endif;
end;

startstate
begin
  undefine to_home_q;
  undefine to_agent_f;
  undefine to_mem_read;
  undefine to_mem_write;
  undefine to_agent_r;
  undefine to_home_r;
  undefine to_home_copyback;
  undefine to_home_iop_q;
  undefine to_iop;
  undefine to_home_memdata;
  for l: Line do
    to_home_memack[l] := false;
    to_home_iop_unblock[l] := false;
    undefine iop[l];
    iop[l].pend := IopNone;
    for c: Cache do
      to_agent_invacks[c][l] := 0;
      undefine agent[c][l];
      agent[c][l].copy := CopyI;
      agent[c][l].pend := PendNone;
      agent[c][l].wb := WbNone;
    end;
    undefine trk[l];
    trk[l].busy := false;
    mem[l] := 0;
    last_write[l] := 0;
  end;
  undefine dir;
  dir.valid := false;
  draining := false;
end;

-- L2 and agent

ruleset c: Cache; l: Line do

  rule "load miss"
    Uses(c, l) & !draining &
    agent[c][l].copy = CopyI & agent[c][l].pend = PendNone & agent[c][l].wb = WbNone
  ==>
  begin
    StartPending(c, l, PendGetS);
    Post(to_home_q[c][l], NewMsg(GetS));
  end;

  rule "store miss"
    Stores(c, l) & !draining &
    agent[c][l].copy = CopyI & agent[c][l].pend = PendNone & agent[c][l].wb = WbNone
  ==>
  begin
    StartPending(c, l, PendGetM);
    Post(to_home_q[c][l], NewMsg(GetM));
  end;

  rule "store to shared"
    Stores(c, l) & !draining &
    agent[c][l].copy = CopyS & agent[c][l].pend = PendNone
  ==>
  begin
    StartPending(c, l, PendUpgrade);
    Post(to_home_q[c][l], NewMsg(Upgrade));
  end;

  rule "store hit"
    Stores(c, l) & !draining &
    agent[c][l].copy = CopyE | agent[c][l].copy = CopyM
  ==>
  begin
    agent[c][l].copy := CopyM;
    agent[c][l].val := (agent[c][l].val + 1) % VALUES;
    last_write[l] := agent[c][l].val;
  end;

  rule "AMO"
    SendsAmo(c, l) & !draining &
    agent[c][l].pend = PendNone & agent[c][l].wb = WbNone
  ==>
  begin
    StartPending(c, l, PendAmo);
    agent[c][l].have := false;
    Post(to_home_q[c][l], NewMsg(AMO));
  end;

  -- the L2 keeps an S line while its Upgrade is pending
  rule "silent S eviction"
    Uses(c, l) & !draining &
    agent[c][l].copy = CopyS & agent[c][l].pend = PendNone
  ==>
  begin
    DropCopy(c, l);
  end;

  rule "E eviction"
    Uses(c, l) & !draining &
    agent[c][l].copy = CopyE & agent[c][l].pend = PendNone
  ==>
  begin
    agent[c][l].wb := WbE;
    agent[c][l].wbval := agent[c][l].val;
    DropCopy(c, l);
    Post(to_home_q[c][l], NewMsg(PutE));
  end;

  rule "M eviction"
    Uses(c, l) & !draining &
    agent[c][l].copy = CopyM & agent[c][l].pend = PendNone
  ==>
  var m: Msg;
  begin
    agent[c][l].wb := WbM;
    agent[c][l].wbval := agent[c][l].val;
    m := NewMsg(PutM);
    m.val := agent[c][l].val;
    Post(to_home_q[c][l], m);
    DropCopy(c, l);
  end;

  -- Unblock follows the L2's acceptance of the fill
  rule "fill"
    agent[c][l].pend != PendNone & agent[c][l].have & agent[c][l].acks = 0
  ==>
  begin
    if agent[c][l].pend = PendGetS then
      agent[c][l].copy := (agent[c][l].grant = GrantE ? CopyE : CopyS);
      agent[c][l].val := agent[c][l].dval;
    elsif !agent[c][l].granted then
      agent[c][l].copy := CopyM;
      agent[c][l].val := agent[c][l].dval;
    else
      agent[c][l].copy := CopyM;
    endif;
    assert agent[c][l].val = last_write[l] "fill with stale data";
    ClearPending(c, l);
    Post(to_home_r[c][l], NewMsg(Unblock));
  end;

  -- Delivery

  rule "home takes request"
    !Empty(to_home_q[c][l]) & HomeCanTake(to_home_q[c][l].mtype, l)
  ==>
  var m: Msg;
  begin
    m := to_home_q[c][l];
    undefine to_home_q[c][l];
    HomeRequest(c, l, m);
  end;

  rule "home takes response"
    !Empty(to_home_r[c][l])
  ==>
  var m: Msg;
  begin
    m := to_home_r[c][l];
    undefine to_home_r[c][l];
    HomeResponse(c, l, m);
  end;

  rule "agent takes F"
    !Empty(to_agent_f[c][l])
  ==>
  var m: Msg;
  begin
    m := to_agent_f[c][l];
    undefine to_agent_f[c][l];
    AgentForward(c, l, m);
  end;

  rule "agent takes R"
    !Empty(to_agent_r[c][l])
  ==>
  var m: Msg;
  begin
    m := to_agent_r[c][l];
    undefine to_agent_r[c][l];
    AgentResponse(c, l, m);
  end;

  rule "agent takes InvAck"
    to_agent_invacks[c][l] > 0
  ==>
  begin
    assert agent[c][l].pend = PendGetM | agent[c][l].pend = PendUpgrade "unexpected InvAck";
    to_agent_invacks[c][l] := to_agent_invacks[c][l] - 1;
    agent[c][l].acks := agent[c][l].acks - 1;
  end;

end;

ruleset l: Line do

  rule "home takes CopyBack"
    !Empty(to_home_copyback[l])
  ==>
  var m: Msg;
  begin
    m := to_home_copyback[l];
    undefine to_home_copyback[l];
    HomeResponse(0, l, m);
  end;

  rule "home takes MemWriteAck"
    to_home_memack[l]
  ==>
  begin
    to_home_memack[l] := false;
    assert trk[l].busy & trk[l].wait_memack "unexpected MemWriteAck";
    trk[l].wait_memack := false;
    MaybeRetire(l);
  end;

  rule "memory takes MemRead"
    !Empty(to_mem_read[l])
  ==>
  var m: Msg; d: Msg;
  begin
    m := to_mem_read[l];
    undefine to_mem_read[l];
    if m.home then
      d := NewMsg(Data);
      d.val := mem[l];
      Post(to_home_memdata[l], d);
    else
      SendData(m.req, l, m.grant, m.acks, mem[l]);
    endif;
  end;

  rule "memory takes MemWrite"
    !Empty(to_mem_write[l])
  ==>
  begin
    if to_mem_write[l].partial then
      mem[l] := (mem[l] + 1) % VALUES;
    else
      mem[l] := to_mem_write[l].val;
    endif;
    undefine to_mem_write[l];
    assert !to_home_memack[l] "second MemWriteAck";
    to_home_memack[l] := true;
  end;

end;

-- I/O port

ruleset l: Line do

  rule "DMA read"
    IopReads(l) & !draining & iop[l].pend = IopNone
  ==>
  begin
    iop[l].pend := IopRead;
    iop[l].have := false;
    Post(to_home_iop_q[l], NewMsg(ReadOnce));
  end;

  rule "DMA line write"
    IopLineWrites(l) & !draining & iop[l].pend = IopNone
  ==>
  begin
    iop[l].pend := IopWrite;
    Post(to_home_iop_q[l], NewMsg(WriteLine));
  end;

  rule "DMA partial write"
    IopPartialWrites(l) & !draining & iop[l].pend = IopNone
  ==>
  begin
    iop[l].pend := IopWrite;
    Post(to_home_iop_q[l], NewMsg(WritePartial));
  end;

  rule "home takes DMA request"
    !Empty(to_home_iop_q[l]) & HomeCanTake(to_home_iop_q[l].mtype, l)
  ==>
  var t: MsgType;
  begin
    t := to_home_iop_q[l].mtype;
    undefine to_home_iop_q[l];
    if t = ReadOnce then
      HomeReadOnce(l);
    elsif t = WriteLine then
      HomeRecallRequest(l, KindWriteLine, 0);
    else
      HomeRecallRequest(l, KindWritePartial, 0);
    endif;
  end;

  -- the port sends Unblock as soon as its read data is in
  rule "I/O port takes reply"
    !Empty(to_iop[l])
  ==>
  var m: Msg;
  begin
    m := to_iop[l];
    undefine to_iop[l];
    if m.mtype = Data then
      assert iop[l].pend = IopRead & !iop[l].have "unexpected Data at the I/O port";
      assert !to_home_iop_unblock[l] "second I/O port Unblock";
      to_home_iop_unblock[l] := true;
    else
      assert m.mtype = WriteDone & iop[l].pend = IopWrite "unexpected WriteDone";
    endif;
    undefine iop[l];
    iop[l].pend := IopNone;
  end;

  rule "home takes DMA Unblock"
    to_home_iop_unblock[l]
  ==>
  begin
    to_home_iop_unblock[l] := false;
    assert trk[l].busy & trk[l].kind = KindReadOnce & trk[l].wait_unblock
      "unexpected I/O port Unblock";
    trk[l].wait_unblock := false;
    MaybeRetire(l);
  end;

  rule "home takes memory Data"
    !Empty(to_home_memdata[l])
  ==>
  var m: Msg; d: Msg;
  begin
    m := to_home_memdata[l];
    undefine to_home_memdata[l];
    assert trk[l].busy & !trk[l].victim & trk[l].wait_data "unexpected Data at home";
    trk[l].wait_data := false;
    if trk[l].kind = KindReadOnce then
      assert m.val = last_write[l] "ReadOnce read stale memory";
      d := NewMsg(Data);
      d.val := m.val;
      Post(to_iop[l], d);
    else
      trk[l].base := m.val;
      HomeWrite(l);
    endif;
    MaybeRetire(l);
  end;

end;

-- Drain: with no new L2 activity every transaction must end, so a hang
-- shows as a deadlock

rule "start drain"
  !draining
==>
begin
  draining := true;
end;

rule "end drain"
  draining & Quiet()
==>
begin
  draining := false;
end;

-- Properties

invariant "single writer"
  forall l: Line do
    forall a: Cache do
      (agent[a][l].copy = CopyE | agent[a][l].copy = CopyM) ->
        forall b: Cache do
          b != a -> agent[b][l].copy = CopyI
        end
    end
  end;

invariant "every copy holds the last write"
  forall l: Line do
    forall c: Cache do
      agent[c][l].copy != CopyI -> agent[c][l].val = last_write[l]
    end
  end;

invariant "memory is current when no cache owns the line"
  forall l: Line do
    (!trk[l].busy
     & forall c: Cache do
         agent[c][l].copy != CopyM & agent[c][l].wb != WbM & agent[c][l].pend = PendNone
       end)
    -> mem[l] = last_write[l]
  end;
