-- Carrizozo-DIR two-socket coherence, message level

const
  CACHES: 2;                 -- caches per socket
  LINES: 2;
  VALUES: 2;
  MAX_ACKS: 2;
  LINE1_USED: 1;             -- 0 leaves line 1 idle, and with it every victim
  LINE1_CACHE0: 2;           -- the cache of socket 0 that loads line 1 (2 for none)
  LINE1_CACHE1: 0;           -- the cache of socket 1 that loads line 1 (2 for none)
  USERS0: 2;                 -- caches 0 to USERS0-1 of socket 0 use line 0
  USERS1: 2;                 -- the same for socket 1
  STORERS0: 1;               -- caches 0 to STORERS0-1 of socket 0 store to line 0
  STORERS1: 1;               -- the same for socket 1
  AMO_CACHES1: 0;            -- caches 0 to AMO_CACHES1-1 of socket 1 send AMOs on line 0
  RESETS: false;             -- socket 1 may reset and restart
  DROPS: false;              -- the link may go down with both sockets running
  DOWN_REQUESTS: true;       -- the L2s also send requests while STATE does not read UP

type
  -- Socket 0 homes both lines. Socket 1 reaches them through its proxy home.
  Socket: 0..1;
  Cache: 0..CACHES-1;
  -- Node CACHES is the bridge tile: the proxy agent in socket 0, where it
  -- is the remote socket's requester, and the proxy home in socket 1.
  Node: 0..CACHES;
  Line: 0..LINES-1;
  Value: 0..VALUES-1;
  AckCount: 0..MAX_ACKS;
  AckBalance: -MAX_ACKS..MAX_ACKS;
  RecallCount: 0..CACHES+1;

  MsgType: enum {
    -- class Q
    GetS, GetM, Upgrade, PutE, PutM, Downgrade, AMO,
    -- class F
    FwdGetS, FwdGetM, Inv, Recall, MemRead, MemWrite,
    -- class R
    Data, Grant, InvAck, RecallAck, RecallData, CopyBack, PutAck, Unblock,
    MemWriteAck, NoCopy, AmoResult,
    -- link REQ
    RemoteGetS, RemoteGetM, RemoteUpgrade, RemotePutE, RemotePutM, RemoteAMO,
    -- link RSP
    RemoteData, RemoteGrant, RemoteAck, RemoteAmoResult
  };

  GrantKind: enum { GrantS, GrantE, GrantM };

  -- Every channel holds one message and delivers in any order, as in the
  -- one-socket model. Sending into a full channel is an error.
  Msg: record
    mtype: MsgType;
    req: Node;
    grant: GrantKind;
    acks: AckCount;
    owner: boolean;
    dirty: boolean;
    val: Value;
    err: boolean;
    home: boolean;       -- a MemRead whose Data goes to home
    by_snoop: boolean;   -- a proxy home Recall of the snoop tracker, and its answer
    line: Line;          -- snoops and their answers only
  end;

  CopyState: enum { CopyI, CopyS, CopyE, CopyM };
  Pending: enum { PendNone, PendGetS, PendGetM, PendUpgrade, PendAmo };
  WbState: enum { WbNone, WbE, WbM, WbServed };

  AgentLine: record
    copy: CopyState;
    val: Value;
    poisoned: boolean;     -- installed by an error fill, val undefined
    stale: boolean;        -- socket 1 held it across a link drop
    pend: Pending;
    have: boolean;
    granted: boolean;
    grant: GrantKind;
    dval: Value;
    err: boolean;
    acks: AckBalance;
    wb: WbState;
    wbval: Value;
  end;

  -- Global home
  HomeState: enum { HomeO, HomeS };

  HomeEntry: record
    valid: boolean;
    line: Line;
    state: HomeState;
    owner: Node;
    sh: array [Node] of boolean;   -- node CACHES is the freed tag bit
  end;

  HomeTracker: record
    busy: boolean;
    victim: boolean;
    req: Node;
    wait_unblock: boolean;
    wait_copyback: boolean;
    wait_memack: boolean;
    remote_fwd: boolean;   -- a forward to the remote socket is open
    recalls: RecallCount;
    amo: boolean;
    wait_data: boolean;    -- the AMO's line is still to come
    base: Value;
    written: boolean;      -- the AMO's MemWrite is out
  end;

  -- Proxy home
  ProxyState: enum { ProxyO, ProxyS, ProxyEmpty };

  ProxyEntry: record
    valid: boolean;
    line: Line;
    state: ProxyState;
    owner: Cache;
    sh: array [Cache] of boolean;
  end;

  ProxyKind: enum {
    KindLocal,     -- served with the socket's own permission
    KindRemote,    -- first pass done, waiting for the combined response
    KindSecond,    -- second pass done, waiting for the requester's Unblock
    KindRecall,    -- victim or PutE, recalling the local copies
    KindGiveUp,    -- RemotePutE, RemotePutM or Downgrade waiting for RemoteAck
    KindError      -- error completion, waiting for the Unblock and the take-back
  };

  ProxyTracker: record
    busy: boolean;
    kind: ProxyKind;
    rtype: MsgType;
    req: Cache;
    wait_unblock: boolean;
    wait_copyback: boolean;
    downgrade: boolean;    -- a Downgrade follows the local FwdGetS
    put_ack: boolean;      -- a PutE waits for its PutAck until the recall
    recalls: RecallCount;
    buf: boolean;          -- the line buffer holds the line
    dirty: boolean;
    val: Value;
    served: boolean;       -- the buffer's data went to a snoop
  end;

  SnoopState: enum { SnoopNone, SnoopWait, SnoopActive };

  ProxySnoop: record
    state: SnoopState;
    m: Msg;
    recalls: RecallCount;
    wait_data: boolean;
    wait_copyback: boolean;
    have: boolean;
    dirty: boolean;
    val: Value;
  end;

  -- Proxy agent
  ProxyAgentKind: enum { PaNone, PaRequest, PaGiveUp };

  ProxyAgentTracker: record
    kind: ProxyAgentKind;
    have: boolean;
    granted: boolean;
    grant: GrantKind;
    val: Value;
    acks: AckBalance;
  end;

var
  -- inside each socket
  q: array [Socket] of array [Node] of array [Line] of Msg;
  f: array [Socket] of array [Cache] of array [Line] of Msg;
  r: array [Socket] of array [Node] of array [Line] of Msg;
  acks_in: array [Socket] of array [Node] of array [Line] of AckCount;
  hr: array [Socket] of array [Node] of array [Line] of Msg;
  copyback: array [Socket] of array [Line] of Msg;
  to_mem_read: array [Line] of Msg;
  to_mem_write: array [Line] of Msg;
  memack: array [Line] of boolean;
  to_home_memdata: array [Line] of Msg;

  -- the link and the proxy agent's snoop queue entry of the one slice
  link_up: boolean;
  snoop: Msg;
  snoop_sent: boolean;

  agent: array [Socket] of array [Cache] of array [Line] of AgentLine;
  gdir: HomeEntry;
  gtrk: array [Line] of HomeTracker;
  pdir: ProxyEntry;
  ptrk: array [Line] of ProxyTracker;
  psnoop: ProxySnoop;
  pa: array [Line] of ProxyAgentTracker;
  pa_unblock: array [Line] of boolean;   -- a tracker waits for RemoteUnblock
  mem: array [Line] of Value;
  last_write: array [Line] of Value;
  link_lost: boolean;  -- the link has gone down at least once
  closing: boolean;    -- the proxy home's close of a dropped link is running
  draining: boolean;   -- no new L2 activity until every transaction ends

-- Helpers

function Uses(s: Socket; c: Cache; l: Line): boolean;
begin
  return l = 0 & (s = 0 & c < USERS0 | s = 1 & c < USERS1)
         | l = 1 & LINE1_USED = 1 & (s = 0 & c = LINE1_CACHE0 | s = 1 & c = LINE1_CACHE1);
end;

function Stores(s: Socket; c: Cache; l: Line): boolean;
begin
  return l = 0 & (s = 0 & c < STORERS0 | s = 1 & c < STORERS1);
end;

function SendsAmo(s: Socket; c: Cache; l: Line): boolean;
begin
  return s = 1 & l = 0 & c < AMO_CACHES1;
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

procedure SendData(s: Socket; dst: Node; l: Line; g: GrantKind; a: AckCount; v: Value);
var m: Msg;
begin
  m := NewMsg(Data);
  m.grant := g;
  m.acks := a;
  m.val := v;
  m.err := false;
  Post(r[s][dst][l], m);
end;

procedure SendInvAck(s: Socket; dst: Node; l: Line);
begin
  assert acks_in[s][dst][l] < MAX_ACKS "InvAck channel overflow";
  acks_in[s][dst][l] := acks_in[s][dst][l] + 1;
end;

procedure SendLocalFwd(s: Socket; t: MsgType; dst: Cache; l: Line; req: Node);
var m: Msg;
begin
  m := NewMsg(t);
  m.req := req;
  Post(f[s][dst][l], m);
end;

procedure SendLocalRecall(s: Socket; dst: Cache; l: Line; own: boolean; by_snoop: boolean);
var m: Msg;
begin
  m := NewMsg(Recall);
  m.owner := own;
  m.by_snoop := by_snoop;
  Post(f[s][dst][l], m);
end;

procedure SendMemRead(l: Line; req: Node; g: GrantKind; a: AckCount);
var m: Msg;
begin
  m := NewMsg(MemRead);
  m.req := req;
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
  Post(to_mem_write[l], m);
end;

-- Agents, the same in both sockets

procedure ClearPending(s: Socket; c: Cache; l: Line);
begin
  agent[s][c][l].pend := PendNone;
  undefine agent[s][c][l].have;
  undefine agent[s][c][l].granted;
  undefine agent[s][c][l].grant;
  undefine agent[s][c][l].dval;
  undefine agent[s][c][l].err;
  undefine agent[s][c][l].acks;
end;

procedure DropCopy(s: Socket; c: Cache; l: Line);
begin
  agent[s][c][l].copy := CopyI;
  undefine agent[s][c][l].val;
  agent[s][c][l].poisoned := false;
  agent[s][c][l].stale := false;
end;

-- Copies a value that an error fill may have left undefined
procedure CopyValue(var dst: Value; var src: Value);
begin
  if isundefined(src) then
    undefine dst;
  else
    dst := src;
  endif;
end;

procedure StartPending(s: Socket; c: Cache; l: Line; p: Pending);
begin
  agent[s][c][l].pend := p;
  agent[s][c][l].have := false;
  agent[s][c][l].acks := 0;
end;

procedure ResetAgent(s: Socket; c: Cache; l: Line);
begin
  undefine agent[s][c][l];
  agent[s][c][l].copy := CopyI;
  agent[s][c][l].poisoned := false;
  agent[s][c][l].stale := false;
  agent[s][c][l].pend := PendNone;
  agent[s][c][l].wb := WbNone;
end;

-- A forward or an owner Recall is served from the L2 copy, or from a
-- writeback buffer that has not yet given its data away. The data of an
-- error fill, and socket 1's data from before a link drop, are undefined,
-- so any use of them fails the check.
procedure AgentForward(s: Socket; c: Cache; l: Line; m: Msg);
var d: boolean; owned: boolean; from_wb: boolean; a: Msg; b: Msg;
begin
  assert agent[s][c][l].pend = PendNone | !agent[s][c][l].have "probe after data";
  owned := agent[s][c][l].copy = CopyE | agent[s][c][l].copy = CopyM;
  from_wb := !owned & (agent[s][c][l].wb = WbE | agent[s][c][l].wb = WbM);

  if m.mtype = FwdGetS | m.mtype = FwdGetM | (m.mtype = Recall & m.owner) then
    if m.mtype = FwdGetS then
      a := NewMsg(CopyBack);
    elsif m.mtype = FwdGetM then
      a := NewMsg(Data);
    else
      a := NewMsg(RecallData);
    endif;
    if owned then
      CopyValue(a.val, agent[s][c][l].val);
      d := agent[s][c][l].copy = CopyM;
      if m.mtype = FwdGetS then
        agent[s][c][l].copy := CopyS;
      else
        DropCopy(s, c, l);
      endif;
    elsif from_wb then
      CopyValue(a.val, agent[s][c][l].wbval);
      d := agent[s][c][l].wb = WbM;
      agent[s][c][l].wb := WbServed;
      undefine agent[s][c][l].wbval;
    else
      error "forward or owner Recall without an owned copy";
    endif;
    if m.mtype = FwdGetS then
      b := NewMsg(Data);
      b.grant := GrantS;
      b.acks := 0;
      b.err := false;
      CopyValue(b.val, a.val);
      Post(r[s][m.req][l], b);
      a.dirty := d;
      Post(copyback[s][l], a);
    elsif m.mtype = FwdGetM then
      a.grant := GrantM;
      a.acks := 0;
      a.err := false;
      Post(r[s][m.req][l], a);
    else
      a.dirty := d;
      a.by_snoop := m.by_snoop;
      Post(hr[s][c][l], a);
    endif;

  elsif m.mtype = Inv then
    assert !owned "Inv to an owner";
    DropCopy(s, c, l);
    SendInvAck(s, m.req, l);

  elsif m.mtype = Recall then
    -- a writeback buffer never answers a Recall without the owner bit
    assert !owned "non-owner Recall to an owner";
    DropCopy(s, c, l);
    a := NewMsg(RecallAck);
    a.by_snoop := m.by_snoop;
    Post(hr[s][c][l], a);

  else
    error "unexpected F message at agent";
  endif;
end;

procedure AgentResponse(s: Socket; c: Cache; l: Line; m: Msg);
begin
  if m.mtype = Data then
    assert agent[s][c][l].pend != PendNone & !agent[s][c][l].have "unexpected Data";
    agent[s][c][l].have := true;
    agent[s][c][l].granted := false;
    agent[s][c][l].err := m.err;
    if m.err then
      agent[s][c][l].acks := 0;
    else
      if agent[s][c][l].pend = PendGetS then
        assert m.grant != GrantM "GetS granted M";
      else
        assert m.grant = GrantM "GetM or Upgrade not granted M";
      endif;
      agent[s][c][l].grant := m.grant;
      if !isundefined(m.val) then
        agent[s][c][l].dval := m.val;
      endif;
      agent[s][c][l].acks := agent[s][c][l].acks + m.acks;
    endif;
  elsif m.mtype = Grant then
    assert agent[s][c][l].pend = PendUpgrade & !agent[s][c][l].have "unexpected Grant";
    assert agent[s][c][l].copy = CopyS "Grant after the copy was invalidated";
    agent[s][c][l].have := true;
    agent[s][c][l].granted := true;
    agent[s][c][l].err := false;
    agent[s][c][l].grant := GrantM;
    agent[s][c][l].acks := agent[s][c][l].acks + m.acks;
  elsif m.mtype = AmoResult then
    assert agent[s][c][l].pend = PendAmo "unexpected AmoResult";
    ClearPending(s, c, l);
  elsif m.mtype = PutAck then
    assert agent[s][c][l].wb != WbNone "unexpected PutAck";
    agent[s][c][l].wb := WbNone;
    undefine agent[s][c][l].wbval;
  else
    error "unexpected R message at agent";
  endif;
end;

-- Global home, socket 0

procedure FreeHomeTracker(l: Line);
begin
  undefine gtrk[l];
  gtrk[l].busy := false;
end;

procedure StartHomeTracker(l: Line; victim: boolean);
begin
  undefine gtrk[l];
  gtrk[l].busy := true;
  gtrk[l].victim := victim;
  gtrk[l].wait_unblock := false;
  gtrk[l].wait_copyback := false;
  gtrk[l].wait_memack := false;
  gtrk[l].remote_fwd := false;
  gtrk[l].recalls := 0;
  gtrk[l].amo := false;
  gtrk[l].wait_data := false;
end;

procedure MaybeRetireHome(l: Line);
begin
  if gtrk[l].busy & !gtrk[l].wait_unblock & !gtrk[l].wait_copyback
     & !gtrk[l].wait_memack & gtrk[l].recalls = 0 & !gtrk[l].wait_data
     & (!gtrk[l].amo | gtrk[l].written) then
    FreeHomeTracker(l);
  endif;
end;

-- F messages to the remote socket go to the proxy agent's snoop queue,
-- which holds one per slice until its answer has passed back.
procedure SendHomeF(t: MsgType; dst: Node; l: Line; req: Node; own: boolean);
var m: Msg;
begin
  m := NewMsg(t);
  if t = Recall then
    m.owner := own;
    m.by_snoop := false;
  else
    m.req := req;
  endif;
  if dst = CACHES then
    m.line := l;
    Post(snoop, m);
    snoop_sent := false;
  else
    Post(f[0][dst][l], m);
  endif;
end;

function HomeNames(n: Node): boolean;
begin
  return gdir.valid & (gdir.state = HomeO & gdir.owner = n
                       | gdir.state = HomeS & gdir.sh[n]);
end;

-- Does the request need an F message to the remote socket
function HomeNeedsSnoop(t: MsgType; l: Line; req: Node): boolean;
begin
  if t = PutE | t = PutM | t = Downgrade | !gdir.valid then
    return false;
  endif;
  if t = AMO then
    return gdir.line = l & HomeNames(CACHES);
  endif;
  if gdir.line != l then
    return HomeNames(CACHES);
  endif;
  if req = CACHES then
    return false;
  endif;
  if gdir.state = HomeO then
    return gdir.owner = CACHES;
  endif;
  return t != GetS & gdir.sh[CACHES];
end;

function HomeCanTake(t: MsgType; l: Line; req: Node): boolean;
begin
  if gtrk[l].busy then
    return false;
  endif;
  if t = PutE | t = PutM | t = Downgrade then
    return true;
  endif;
  -- a miss in a full set needs a way whose line has no tracker
  if t != AMO & gdir.valid & gdir.line != l & gtrk[gdir.line].busy then
    return false;
  endif;
  -- a second F message to the remote socket waits for the first's answer
  if HomeNeedsSnoop(t, l, req) & !Empty(snoop) then
    return false;
  endif;
  return true;
end;

procedure HomeSetOwner(l: Line; n: Node);
begin
  gdir.valid := true;
  gdir.line := l;
  gdir.state := HomeO;
  gdir.owner := n;
  undefine gdir.sh;
end;

procedure HomeSetShared(l: Line);
begin
  gdir.valid := true;
  gdir.line := l;
  gdir.state := HomeS;
  undefine gdir.owner;
  for k: Node do
    gdir.sh[k] := false;
  end;
end;

procedure HomeStartVictim(v: Line);
var count: RecallCount;
begin
  StartHomeTracker(v, true);
  count := 0;
  if gdir.state = HomeO then
    SendHomeF(Recall, gdir.owner, v, 0, true);
    count := 1;
  else
    for k: Node do
      if gdir.sh[k] then
        SendHomeF(Recall, k, v, 0, false);
        count := count + 1;
      endif;
    end;
  endif;
  gtrk[v].recalls := count;
  undefine gdir;
  gdir.valid := false;
  MaybeRetireHome(v);
end;

-- An AMO recalls every copy, the requester's own included, and leaves the
-- entry invalid. It takes the line from the owner's RecallData or from
-- memory, and AmoResult goes with the MemWrite.
procedure HomeAmoWrite(l: Line);
var m: Msg;
begin
  if gtrk[l].busy & gtrk[l].amo & !gtrk[l].written & gtrk[l].recalls = 0
     & !gtrk[l].wait_data then
    assert gtrk[l].base = last_write[l] "AMO applied to a stale line";
    last_write[l] := (gtrk[l].base + 1) % VALUES;
    SendMemWrite(l, last_write[l]);
    gtrk[l].wait_memack := true;
    gtrk[l].written := true;
    m := NewMsg(AmoResult);
    m.val := gtrk[l].base;
    m.err := false;
    Post(r[0][gtrk[l].req][l], m);
  endif;
end;

procedure HomeMemReadForAmo(l: Line);
var m: Msg;
begin
  m := NewMsg(MemRead);
  m.home := true;
  Post(to_mem_read[l], m);
end;

procedure HomeAmo(l: Line; req: Node);
var count: RecallCount; owned: boolean;
begin
  StartHomeTracker(l, false);
  gtrk[l].req := req;
  gtrk[l].amo := true;
  gtrk[l].wait_data := true;
  gtrk[l].written := false;
  count := 0;
  owned := false;
  if gdir.valid & gdir.line = l then
    if gdir.state = HomeO then
      SendHomeF(Recall, gdir.owner, l, 0, true);
      count := 1;
      owned := true;
    else
      for k: Node do
        if gdir.sh[k] then
          SendHomeF(Recall, k, l, 0, false);
          count := count + 1;
        endif;
      end;
    endif;
    undefine gdir;
    gdir.valid := false;
  endif;
  gtrk[l].recalls := count;
  if !owned then
    HomeMemReadForAmo(l);
  endif;
end;

procedure HomeGetM(l: Line; req: Node; hit: boolean);
var count: AckCount;
begin
  StartHomeTracker(l, false);
  gtrk[l].req := req;
  gtrk[l].wait_unblock := true;
  if !hit then
    SendMemRead(l, req, GrantM, 0);
  elsif gdir.state = HomeO then
    SendHomeF(FwdGetM, gdir.owner, l, req, false);
    gtrk[l].remote_fwd := gdir.owner = CACHES;
  else
    count := 0;
    for k: Node do
      if gdir.sh[k] & k != req then
        SendHomeF(Inv, k, l, req, false);
        count := count + 1;
      endif;
    end;
    SendMemRead(l, req, GrantM, count);
  endif;
  HomeSetOwner(l, req);
end;

procedure HomeRequest(req: Node; l: Line; m: Msg);
var t: MsgType; hit: boolean; a: Msg; count: AckCount; o: Node;
begin
  t := m.mtype;
  hit := gdir.valid & gdir.line = l;

  if t = AMO then
    HomeAmo(l, req);
    return;
  endif;

  -- writebacks and the Downgrade change the entry only when it names the
  -- sender as owner, and they never take a way
  if t = PutE | t = PutM | t = Downgrade then
    if hit & gdir.state = HomeO & gdir.owner = req then
      if t = Downgrade then
        HomeSetShared(l);
        gdir.sh[req] := true;
      else
        undefine gdir;
        gdir.valid := false;
      endif;
      if t = PutM | t = Downgrade & m.dirty then
        StartHomeTracker(l, false);
        gtrk[l].req := req;
        gtrk[l].wait_memack := true;
        SendMemWrite(l, m.val);
      endif;
    endif;
    Post(r[0][req][l], NewMsg(PutAck));
    return;
  endif;

  -- a request of the remote socket that finds the entry naming it as
  -- owner: the remote socket lost the line in a reset or a link drop
  if hit & gdir.state = HomeO & gdir.owner = req then
    assert req = CACHES & link_lost "request from the owner";
    last_write[l] := mem[l];
    undefine gdir;
    gdir.valid := false;
    hit := false;
  endif;

  -- a miss takes the way, recalling its old line
  if !hit & gdir.valid then
    HomeStartVictim(gdir.line);
  endif;

  if t = GetS then
    StartHomeTracker(l, false);
    gtrk[l].req := req;
    gtrk[l].wait_unblock := true;
    if !hit then
      SendMemRead(l, req, GrantE, 0);
      HomeSetOwner(l, req);
    elsif gdir.state = HomeO then
      o := gdir.owner;
      SendHomeF(FwdGetS, o, l, req, false);
      gtrk[l].wait_copyback := true;
      gtrk[l].remote_fwd := o = CACHES;
      HomeSetShared(l);
      gdir.sh[o] := true;
      gdir.sh[req] := true;
    else
      SendMemRead(l, req, GrantS, 0);
      gdir.sh[req] := true;
    endif;
  elsif t = Upgrade & hit & gdir.state = HomeS & gdir.sh[req] then
    -- the entry names the requester, so its copy is still valid
    StartHomeTracker(l, false);
    gtrk[l].req := req;
    gtrk[l].wait_unblock := true;
    count := 0;
    for k: Node do
      if gdir.sh[k] & k != req then
        SendHomeF(Inv, k, l, req, false);
        count := count + 1;
      endif;
    end;
    a := NewMsg(Grant);
    a.acks := count;
    Post(r[0][req][l], a);
    HomeSetOwner(l, req);
  else
    HomeGetM(l, req, hit);
  endif;
end;

-- Global home: class R. The remote socket's answers come through the
-- proxy agent as node CACHES.
procedure HomeResponse(n: Node; l: Line; m: Msg);
begin
  if m.mtype = Unblock then
    assert gtrk[l].busy & !gtrk[l].victim & gtrk[l].wait_unblock & gtrk[l].req = n
      "unexpected Unblock";
    gtrk[l].wait_unblock := false;
  elsif m.mtype = CopyBack then
    assert gtrk[l].busy & !gtrk[l].victim & gtrk[l].wait_copyback "unexpected CopyBack";
    gtrk[l].wait_copyback := false;
    gtrk[l].remote_fwd := false;
    if m.dirty then
      SendMemWrite(l, m.val);
      gtrk[l].wait_memack := true;
    endif;
  elsif m.mtype = RecallAck | m.mtype = RecallData then
    assert gtrk[l].busy & gtrk[l].recalls > 0
      & (gtrk[l].victim | gtrk[l].amo & !gtrk[l].written) "unexpected recall answer";
    gtrk[l].recalls := gtrk[l].recalls - 1;
    if gtrk[l].amo then
      if m.mtype = RecallData then
        gtrk[l].base := m.val;
        gtrk[l].wait_data := false;
      endif;
      HomeAmoWrite(l);
    elsif m.mtype = RecallData & m.dirty then
      SendMemWrite(l, m.val);
      gtrk[l].wait_memack := true;
    endif;
  elsif m.mtype = NoCopy then
    -- The remote socket lost the line in a reset or a link drop. Home
    -- logs the line and reads memory where data was needed, and the model
    -- takes memory's value as the line's from here on.
    assert n = CACHES & link_lost "unexpected NoCopy";
    last_write[l] := mem[l];
    if gtrk[l].busy & gtrk[l].victim then
      assert gtrk[l].recalls > 0 "unexpected NoCopy";
      gtrk[l].recalls := gtrk[l].recalls - 1;
    elsif gtrk[l].busy & gtrk[l].amo then
      assert gtrk[l].recalls > 0 & gtrk[l].wait_data "unexpected NoCopy";
      gtrk[l].recalls := gtrk[l].recalls - 1;
      HomeMemReadForAmo(l);
    else
      assert gtrk[l].busy & gtrk[l].remote_fwd "unexpected NoCopy";
      gtrk[l].remote_fwd := false;
      if gtrk[l].wait_copyback then
        gtrk[l].wait_copyback := false;
        SendMemRead(l, gtrk[l].req, GrantS, 0);
      else
        SendMemRead(l, gtrk[l].req, GrantM, 0);
      endif;
    endif;
  else
    error "unexpected message at home";
  endif;
  MaybeRetireHome(l);
end;

-- Proxy agent, socket 0

procedure FreeProxyAgent(l: Line);
begin
  undefine pa[l];
  pa[l].kind := PaNone;
end;

procedure ProxyAgentRequest(l: Line; m: Msg);
var t: MsgType; a: Msg;
begin
  assert pa[l].kind = PaNone "second remote request for one line";
  t := m.mtype;
  if t = RemoteGetS then
    a := NewMsg(GetS);
  elsif t = RemoteGetM then
    a := NewMsg(GetM);
  elsif t = RemoteUpgrade then
    a := NewMsg(Upgrade);
  elsif t = RemotePutE then
    a := NewMsg(PutE);
  elsif t = RemotePutM then
    a := NewMsg(PutM);
    a.val := m.val;
  elsif t = RemoteAMO then
    a := NewMsg(AMO);
  elsif t = Downgrade then
    a := NewMsg(Downgrade);
    a.dirty := m.dirty;
    if m.dirty then
      a.val := m.val;
    endif;
  else
    error "unexpected REQ message";
  endif;
  Post(q[0][CACHES][l], a);
  if t = RemotePutE | t = RemotePutM | t = Downgrade then
    pa[l].kind := PaGiveUp;
  else
    pa[l].kind := PaRequest;
    pa[l].have := false;
    pa[l].acks := 0;
  endif;
end;

-- The answer to a snoop goes to its targets inside socket 0
procedure RelaySnoopAnswer(m: Msg);
var l: Line; a: Msg;
begin
  l := snoop.line;
  assert m.line = l "snoop answer for another line";
  if m.mtype = InvAck then
    assert snoop.mtype = Inv "unexpected InvAck over RSP";
    SendInvAck(0, snoop.req, l);
  elsif m.mtype = CopyBack then
    assert snoop.mtype = FwdGetS "unexpected CopyBack over RSP";
    SendData(0, snoop.req, l, GrantS, 0, m.val);
    a := NewMsg(CopyBack);
    a.dirty := m.dirty;
    a.val := m.val;
    Post(copyback[0][l], a);
  elsif m.mtype = Data then
    assert snoop.mtype = FwdGetM "unexpected Data over RSP";
    SendData(0, snoop.req, l, GrantM, 0, m.val);
  else
    assert m.mtype = RecallAck & snoop.mtype = Recall & !snoop.owner
         | m.mtype = RecallData & snoop.mtype = Recall & snoop.owner
         | m.mtype = NoCopy & snoop.mtype != Inv & !(snoop.mtype = Recall & !snoop.owner)
      "unexpected snoop answer over RSP";
    a := m;
    undefine a.line;
    Post(hr[0][CACHES][l], a);
  endif;
  undefine snoop;
  snoop_sent := false;
end;

-- Proxy home, socket 1

procedure FreeProxyTracker(l: Line);
begin
  undefine ptrk[l];
  ptrk[l].busy := false;
end;

procedure StartProxyTracker(l: Line; k: ProxyKind; c: Cache);
begin
  undefine ptrk[l];
  ptrk[l].busy := true;
  ptrk[l].kind := k;
  ptrk[l].req := c;
  ptrk[l].wait_unblock := false;
  ptrk[l].wait_copyback := false;
  ptrk[l].downgrade := false;
  ptrk[l].put_ack := false;
  ptrk[l].recalls := 0;
  ptrk[l].buf := false;
end;

procedure ProxySetOwner(l: Line; c: Cache);
begin
  pdir.valid := true;
  pdir.line := l;
  pdir.state := ProxyO;
  pdir.owner := c;
  undefine pdir.sh;
end;

procedure ProxySetShared(l: Line);
begin
  pdir.valid := true;
  pdir.line := l;
  pdir.state := ProxyS;
  undefine pdir.owner;
  for k: Cache do
    pdir.sh[k] := false;
  end;
end;

procedure ProxyClearEntry(l: Line);
begin
  if ptrk[l].busy & ptrk[l].kind = KindRemote then
    pdir.state := ProxyEmpty;
    undefine pdir.owner;
    undefine pdir.sh;
  else
    undefine pdir;
    pdir.valid := false;
  endif;
end;

procedure ProxyErrorData(c: Cache; l: Line);
var m: Msg;
begin
  m := NewMsg(Data);
  m.err := true;
  Post(r[1][c][l], m);
end;

-- an error fill of socket 1 is still installed
function ErrorFillHeld(l: Line): boolean;
begin
  return exists c: Cache do agent[1][c][l].poisoned end;
end;

-- The L2 installs an error fill in the state it grants, and the entry
-- does not name it. So after the Unblock the line stays busy while the
-- requester's copy is invalidated, and the answer is dropped.
procedure ProxyTakeBackErrorFill(l: Line);
begin
  if ptrk[l].rtype = GetS then
    SendLocalFwd(1, Inv, ptrk[l].req, l, CACHES);
  else
    SendLocalRecall(1, ptrk[l].req, l, true, false);
  endif;
  ptrk[l].recalls := 1;
end;

-- A remote transaction closed by the link drop ends with an error
procedure ProxyCloseRemote(l: Line);
var a: Msg;
begin
  if ptrk[l].rtype = AMO then
    a := NewMsg(AmoResult);
    a.err := true;
    Post(r[1][ptrk[l].req][l], a);
    FreeProxyTracker(l);
  else
    ptrk[l].kind := KindError;
    ptrk[l].wait_unblock := true;
    ProxyErrorData(ptrk[l].req, l);
  endif;
end;

-- RemotePutE, RemotePutM and Downgrade keep the line in the buffer until
-- RemoteAck, and every request for the line waits until then.
procedure ProxyGiveUp(l: Line; t: MsgType);
var m: Msg;
begin
  assert link_up "give-up with the link down";
  ptrk[l].kind := KindGiveUp;
  ptrk[l].served := false;
  m := NewMsg(t);
  m.dirty := ptrk[l].dirty;
  if t = RemotePutM | t = Downgrade & ptrk[l].dirty then
    m.val := ptrk[l].val;
  endif;
  ProxyAgentRequest(l, m);
end;

procedure ProxyStep(l: Line);
begin
  if ptrk[l].kind = KindLocal then
    if !ptrk[l].wait_unblock & !ptrk[l].wait_copyback then
      if ptrk[l].downgrade & link_up then
        ProxyGiveUp(l, Downgrade);
      else
        FreeProxyTracker(l);
      endif;
    endif;
  elsif ptrk[l].kind = KindSecond then
    if !ptrk[l].wait_unblock then
      if link_up then
        assert pa_unblock[l] "RemoteUnblock without a waiting tracker";
        pa_unblock[l] := false;
        Post(hr[0][CACHES][l], NewMsg(Unblock));
      endif;
      FreeProxyTracker(l);
    endif;
  elsif ptrk[l].kind = KindError then
    if !ptrk[l].wait_unblock & ptrk[l].recalls = 0 then
      FreeProxyTracker(l);
    endif;
  elsif ptrk[l].kind = KindRecall then
    if ptrk[l].recalls = 0 then
      if ptrk[l].buf then
        if ptrk[l].put_ack then
          Post(r[1][ptrk[l].req][l], NewMsg(PutAck));
        endif;
        if link_up then
          ProxyGiveUp(l, ptrk[l].dirty ? RemotePutM : RemotePutE);
        else
          FreeProxyTracker(l);
        endif;
      else
        FreeProxyTracker(l);
      endif;
    endif;
  endif;
end;

-- A proxy victim recalls the local copies and gives up an owned line
procedure ProxyStartVictim(v: Line);
var count: RecallCount;
begin
  StartProxyTracker(v, KindRecall, 0);
  count := 0;
  if pdir.state = ProxyO then
    SendLocalRecall(1, pdir.owner, v, true, false);
    count := 1;
  elsif pdir.state = ProxyS then
    for k: Cache do
      if pdir.sh[k] then
        SendLocalRecall(1, k, v, false, false);
        count := count + 1;
      endif;
    end;
  endif;
  ptrk[v].recalls := count;
  undefine pdir;
  pdir.valid := false;
  ProxyStep(v);
end;

function ProxyCanTake(t: MsgType; l: Line): boolean;
begin
  if ptrk[l].busy then
    return false;
  endif;
  -- local requests that arrive after a snoop wait behind it
  if psnoop.state != SnoopNone & psnoop.m.line = l then
    return false;
  endif;
  if t = PutE | t = PutM | t = AMO then
    return true;
  endif;
  -- a miss that goes remote needs a way whose line has no tracker, and
  -- with the link down it takes none
  if link_up & pdir.valid & pdir.line != l
     & (ptrk[pdir.line].busy | psnoop.state != SnoopNone & psnoop.m.line = pdir.line) then
    return false;
  endif;
  return true;
end;

procedure ProxyRequest(c: Cache; l: Line; m: Msg);
var t: MsgType; hit: boolean; o: Cache; a: Msg;
begin
  t := m.mtype;
  hit := pdir.valid & pdir.line = l;
  assert !ErrorFillHeld(l) "request served beside an error fill";

  if t = PutE | t = PutM then
    if hit & pdir.state = ProxyO & pdir.owner = c then
      undefine pdir;
      pdir.valid := false;
      if t = PutM & !link_up then
        Post(r[1][c][l], NewMsg(PutAck));
      elsif t = PutM then
        StartProxyTracker(l, KindGiveUp, c);
        ptrk[l].buf := true;
        ptrk[l].dirty := true;
        ptrk[l].val := m.val;
        Post(r[1][c][l], NewMsg(PutAck));
        ProxyGiveUp(l, RemotePutM);
      else
        -- a PutE has no data, so take it from the writeback buffer
        StartProxyTracker(l, KindRecall, c);
        ptrk[l].put_ack := true;
        ptrk[l].recalls := 1;
        SendLocalRecall(1, c, l, true, false);
      endif;
    else
      Post(r[1][c][l], NewMsg(PutAck));
    endif;
    return;
  endif;

  -- every AMO goes to the global home, which recalls the local copies
  if t = AMO then
    if link_up then
      StartProxyTracker(l, KindRemote, c);
      ptrk[l].rtype := AMO;
      ProxyAgentRequest(l, NewMsg(RemoteAMO));
    else
      a := NewMsg(AmoResult);
      a.err := true;
      Post(r[1][c][l], a);
    endif;
    return;
  endif;

  -- served with the socket's own permission
  if hit & pdir.state = ProxyO then
    o := pdir.owner;
    assert o != c "request from the owner";
    StartProxyTracker(l, KindLocal, c);
    ptrk[l].wait_unblock := true;
    if t = GetS then
      SendLocalFwd(1, FwdGetS, o, l, c);
      ptrk[l].wait_copyback := true;
      ptrk[l].downgrade := true;
      ProxySetShared(l);
      pdir.sh[o] := true;
      pdir.sh[c] := true;
    else
      SendLocalFwd(1, FwdGetM, o, l, c);
      ProxySetOwner(l, c);
    endif;
    return;
  endif;

  -- anything else goes to the global home
  if !link_up then
    StartProxyTracker(l, KindError, c);
    ptrk[l].rtype := (t = GetS ? GetS : GetM);
    ptrk[l].wait_unblock := true;
    ProxyErrorData(c, l);
    return;
  endif;
  if !hit & pdir.valid then
    ProxyStartVictim(pdir.line);
  endif;
  if !hit then
    undefine pdir;
    pdir.valid := true;
    pdir.line := l;
    pdir.state := ProxyEmpty;
  endif;
  StartProxyTracker(l, KindRemote, c);
  if t = GetS then
    ptrk[l].rtype := GetS;
    a := NewMsg(RemoteGetS);
  elsif t = Upgrade & pdir.state = ProxyS & pdir.sh[c] then
    ptrk[l].rtype := Upgrade;
    a := NewMsg(RemoteUpgrade);
  else
    ptrk[l].rtype := GetM;
    a := NewMsg(RemoteGetM);
  endif;
  ProxyAgentRequest(l, a);
end;

-- Second pass: the entry is read again and only now are local copies
-- invalidated and the requester filled
procedure ProxySecondPass(l: Line; m: Msg);
var c: Cache; count: AckCount; a: Msg;
begin
  assert pdir.valid & pdir.line = l "second pass without its way";
  c := ptrk[l].req;
  ptrk[l].kind := KindSecond;
  ptrk[l].wait_unblock := true;
  if ptrk[l].rtype = GetS then
    assert m.mtype = RemoteData & m.grant != GrantM "GetS not answered with S or E data";
    if pdir.state = ProxyEmpty then
      if m.grant = GrantE then
        ProxySetOwner(l, c);
      else
        ProxySetShared(l);
        pdir.sh[c] := true;
      endif;
    else
      assert pdir.state = ProxyS & m.grant = GrantS "E granted beside local sharers";
      pdir.sh[c] := true;
    endif;
    SendData(1, c, l, m.grant, 0, m.val);
  else
    assert pdir.state != ProxyO "remote GetM for a line the socket owns";
    count := 0;
    if pdir.state = ProxyS then
      for k: Cache do
        if pdir.sh[k] & k != c then
          SendLocalFwd(1, Inv, k, l, c);
          count := count + 1;
        endif;
      end;
    endif;
    if m.mtype = RemoteGrant then
      assert ptrk[l].rtype = Upgrade & pdir.state = ProxyS & pdir.sh[c]
        "RemoteGrant for a requester without a copy";
      a := NewMsg(Grant);
      a.acks := count;
      Post(r[1][c][l], a);
    else
      assert m.mtype = RemoteData & m.grant = GrantM "GetM not answered with M data";
      SendData(1, c, l, GrantM, count, m.val);
    endif;
    ProxySetOwner(l, c);
  endif;
end;

-- Snoops at the proxy home. One waits behind a purely local transaction,
-- and is served at once against a transaction that waits on the link.
function ProxySnoopReady(): boolean;
var l: Line;
begin
  l := psnoop.m.line;
  return !ptrk[l].busy | ptrk[l].kind = KindRemote | ptrk[l].kind = KindGiveUp;
end;

function NeedsData(m: Msg): boolean;
begin
  return m.mtype = FwdGetS | m.mtype = FwdGetM | m.mtype = Recall & m.owner;
end;

procedure ProxySnoopFinish();
var m: Msg; a: Msg; l: Line;
begin
  if psnoop.state = SnoopActive & psnoop.recalls = 0 & !psnoop.wait_data
     & !psnoop.wait_copyback then
    m := psnoop.m;
    l := m.line;
    if m.mtype = Inv then
      a := NewMsg(InvAck);
    elsif m.mtype = Recall & !m.owner then
      a := NewMsg(RecallAck);
    elsif !psnoop.have then
      a := NewMsg(NoCopy);
    elsif m.mtype = FwdGetS then
      a := NewMsg(CopyBack);
      a.dirty := psnoop.dirty;
      CopyValue(a.val, psnoop.val);
    elsif m.mtype = FwdGetM then
      a := NewMsg(Data);
      CopyValue(a.val, psnoop.val);
    else
      a := NewMsg(RecallData);
      a.dirty := psnoop.dirty;
      CopyValue(a.val, psnoop.val);
    endif;
    a.line := l;
    undefine psnoop;
    psnoop.state := SnoopNone;
    if link_up then
      RelaySnoopAnswer(a);
    elsif ptrk[l].busy & ptrk[l].kind = KindRemote then
      ProxyCloseRemote(l);
    endif;
  endif;
end;

procedure ProxySnoopStart();
var m: Msg; l: Line; hit: boolean; o: Cache;
begin
  m := psnoop.m;
  l := m.line;
  psnoop.state := SnoopActive;
  psnoop.recalls := 0;
  psnoop.wait_data := false;
  psnoop.wait_copyback := false;
  psnoop.have := false;
  hit := pdir.valid & pdir.line = l;
  assert !ErrorFillHeld(l) "snoop served beside an error fill";

  if hit & pdir.state = ProxyO then
    assert NeedsData(m) "non-owner snoop to a line the socket owns";
    o := pdir.owner;
    if m.mtype = FwdGetS then
      -- the owner keeps an S copy, and sends its Data and CopyBack here
      SendLocalFwd(1, FwdGetS, o, l, CACHES);
      psnoop.wait_data := true;
      psnoop.wait_copyback := true;
      ProxySetShared(l);
      pdir.sh[o] := true;
    else
      SendLocalRecall(1, o, l, true, true);
      psnoop.recalls := 1;
      ProxyClearEntry(l);
    endif;
  else
    if NeedsData(m) then
      if ptrk[l].busy & ptrk[l].kind = KindGiveUp & !ptrk[l].served then
        psnoop.have := true;
        psnoop.dirty := ptrk[l].dirty;
        psnoop.val := ptrk[l].val;
        ptrk[l].served := true;
      else
        -- after a reset or a link drop the socket may be named for a line
        -- it does not hold
        assert link_lost "snoop for data the socket does not hold";
      endif;
    endif;
    if hit & pdir.state = ProxyS & m.mtype != FwdGetS then
      for k: Cache do
        if pdir.sh[k] then
          SendLocalRecall(1, k, l, false, true);
          psnoop.recalls := psnoop.recalls + 1;
        endif;
      end;
      ProxyClearEntry(l);
    endif;
  endif;
  ProxySnoopFinish();
end;

-- Local class R at the proxy home
procedure ProxyResponse(c: Cache; l: Line; m: Msg);
begin
  if m.mtype = Unblock then
    assert ptrk[l].busy & ptrk[l].wait_unblock & ptrk[l].req = c "unexpected Unblock";
    ptrk[l].wait_unblock := false;
    if ptrk[l].kind = KindError then
      ProxyTakeBackErrorFill(l);
    endif;
    ProxyStep(l);
  elsif m.mtype = RecallAck | m.mtype = RecallData then
    if m.by_snoop then
      assert psnoop.state = SnoopActive & psnoop.m.line = l & psnoop.recalls > 0
        "unexpected recall answer at the proxy home";
      psnoop.recalls := psnoop.recalls - 1;
      if m.mtype = RecallData then
        psnoop.have := true;
        psnoop.dirty := m.dirty;
        if !isundefined(m.val) then
          psnoop.val := m.val;
        endif;
      endif;
      ProxySnoopFinish();
    elsif ptrk[l].busy & ptrk[l].kind = KindError then
      assert ptrk[l].recalls > 0 & ptrk[l].rtype != GetS & !ptrk[l].wait_unblock
        "unexpected recall answer at the proxy home";
      ptrk[l].recalls := 0;
      ProxyStep(l);
    else
      assert ptrk[l].busy & ptrk[l].kind = KindRecall & ptrk[l].recalls > 0
        "unexpected recall answer at the proxy home";
      ptrk[l].recalls := ptrk[l].recalls - 1;
      if m.mtype = RecallData then
        ptrk[l].buf := true;
        ptrk[l].dirty := m.dirty;
        if !isundefined(m.val) then
          ptrk[l].val := m.val;
        endif;
      endif;
      ProxyStep(l);
    endif;
  else
    error "unexpected message at the proxy home";
  endif;
end;

procedure ProxyCopyBack(l: Line; m: Msg);
begin
  if psnoop.state = SnoopActive & psnoop.m.line = l & psnoop.wait_copyback then
    psnoop.wait_copyback := false;
    psnoop.dirty := m.dirty;
    ProxySnoopFinish();
  else
    assert ptrk[l].busy & ptrk[l].kind = KindLocal & ptrk[l].wait_copyback
      "unexpected CopyBack at the proxy home";
    ptrk[l].wait_copyback := false;
    ptrk[l].buf := true;
    ptrk[l].dirty := m.dirty;
    if !isundefined(m.val) then
      ptrk[l].val := m.val;
    endif;
    ProxyStep(l);
  endif;
end;

procedure ProxyLinkResponse(l: Line; m: Msg);
var a: Msg;
begin
  if m.mtype = RemoteAck then
    assert ptrk[l].busy & ptrk[l].kind = KindGiveUp "unexpected RemoteAck";
    FreeProxyTracker(l);
  elsif m.mtype = RemoteAmoResult then
    assert ptrk[l].busy & ptrk[l].kind = KindRemote & ptrk[l].rtype = AMO
      "unexpected RemoteAmoResult";
    assert !(pdir.valid & pdir.line = l & pdir.state != ProxyEmpty)
      "local copies after a remote AMO";
    a := NewMsg(AmoResult);
    a.val := m.val;
    a.err := m.err;
    Post(r[1][ptrk[l].req][l], a);
    FreeProxyTracker(l);
  else
    assert ptrk[l].busy & ptrk[l].kind = KindRemote "unexpected combined response";
    ProxySecondPass(l, m);
  endif;
end;

-- Proxy agent responses

-- One combined response over RSP once the data or grant and every
-- acknowledgement are in. With the link down the tracker closes instead.
procedure ProxyAgentStep(l: Line);
var m: Msg;
begin
  if pa[l].kind = PaRequest & pa[l].have & pa[l].acks = 0 then
    if link_up then
      if pa[l].granted then
        m := NewMsg(RemoteGrant);
      else
        m := NewMsg(RemoteData);
        m.grant := pa[l].grant;
        m.val := pa[l].val;
      endif;
      assert !pa_unblock[l] "second tracker waiting for RemoteUnblock";
      pa_unblock[l] := true;
      FreeProxyAgent(l);
      ProxyLinkResponse(l, m);
    else
      Post(hr[0][CACHES][l], NewMsg(Unblock));
      FreeProxyAgent(l);
    endif;
  endif;
end;

procedure ProxyAgentResponse(l: Line; m: Msg);
var a: Msg;
begin
  if m.mtype = Data then
    assert pa[l].kind = PaRequest & !pa[l].have "unexpected Data at the proxy agent";
    pa[l].have := true;
    pa[l].granted := false;
    pa[l].grant := m.grant;
    pa[l].val := m.val;
    pa[l].acks := pa[l].acks + m.acks;
  elsif m.mtype = Grant then
    assert pa[l].kind = PaRequest & !pa[l].have "unexpected Grant at the proxy agent";
    pa[l].have := true;
    pa[l].granted := true;
    pa[l].acks := pa[l].acks + m.acks;
  elsif m.mtype = AmoResult then
    assert pa[l].kind = PaRequest & !pa[l].have "unexpected AmoResult at the proxy agent";
    FreeProxyAgent(l);
    if link_up then
      a := NewMsg(RemoteAmoResult);
      a.val := m.val;
      a.err := m.err;
      ProxyLinkResponse(l, a);
    endif;
  elsif m.mtype = PutAck then
    assert pa[l].kind = PaGiveUp "unexpected PutAck at the proxy agent";
    FreeProxyAgent(l);
    if link_up then
      ProxyLinkResponse(l, NewMsg(RemoteAck));
    endif;
  else
    error "unexpected R message at the proxy agent";
  endif;
  ProxyAgentStep(l);
end;

-- Socket 1 resets: its caches, proxy home and everything on the link are
-- lost, and the link goes down
procedure ResetSocket1();
begin
  for c: Cache do
    for l: Line do
      ResetAgent(1, c, l);
    end;
  end;
  for n: Node do
    for l: Line do
      undefine q[1][n][l];
      undefine r[1][n][l];
      undefine hr[1][n][l];
      acks_in[1][n][l] := 0;
    end;
  end;
  undefine f[1];
  undefine copyback[1];
  undefine pdir;
  pdir.valid := false;
  for l: Line do
    FreeProxyTracker(l);
  end;
  undefine psnoop;
  psnoop.state := SnoopNone;
  snoop_sent := false;
  link_up := false;
  link_lost := true;
  closing := false;
end;

-- The link goes down with both sockets running. Socket 1 keeps its
-- copies until the flush, but they no longer count at the global home.
-- Every give-up is freed as if acknowledged, and every remote transaction
-- gets its error completion. One whose line has a snoop still recalling
-- local copies waits until the snoop ends, because the snoop's Recall
-- could otherwise reach the requester after the error fill.
procedure DropLink();
begin
  -- socket 1's data of the old session is never checked again, so the
  -- model forgets it
  for c: Cache do
    for l: Line do
      if agent[1][c][l].copy != CopyI then
        agent[1][c][l].stale := true;
        undefine agent[1][c][l].val;
      endif;
      undefine agent[1][c][l].wbval;
      undefine agent[1][c][l].dval;
    end;
  end;
  for n: Node do
    for l: Line do
      undefine q[1][n][l].val;
      undefine r[1][n][l].val;
      undefine hr[1][n][l].val;
    end;
  end;
  for l: Line do
    undefine copyback[1][l].val;
    undefine ptrk[l].val;
  end;
  undefine psnoop.val;

  -- close the proxy home's trackers
  for l: Line do
    if ptrk[l].busy & ptrk[l].kind = KindRemote
       & !(psnoop.state = SnoopActive & psnoop.m.line = l) then
      ProxyCloseRemote(l);
    elsif ptrk[l].busy & ptrk[l].kind = KindGiveUp then
      FreeProxyTracker(l);
    endif;
  end;

  link_up := false;
  link_lost := true;
  closing := true;
end;

-- flushed, with no tracker or snoop open
function ProxyClosed(): boolean;
begin
  return !pdir.valid & psnoop.state = SnoopNone
         & forall l: Line do !ptrk[l].busy end;
end;

-- LINK_STATUS.STATE of socket 1 reads UP once the link is up and no error
-- completion is open, its fill and take-back included. The proxy home
-- takes and decides a request in one step here, so none is half decided.
function StatusUp(): boolean;
begin
  return link_up & forall l: Line do !(ptrk[l].busy & ptrk[l].kind = KindError) end;
end;

-- Firmware sends requests only while STATE reads UP. Socket 0 has no
-- proxy home in the model, so its STATE follows the link.
function MayRequest(s: Socket): boolean;
begin
  return DOWN_REQUESTS | (s = 0 ? link_up : StatusUp());
end;

function Quiet(): boolean;
begin
  return link_up & Empty(snoop)
         & forall l: Line do
             !gtrk[l].busy & !ptrk[l].busy & pa[l].kind = PaNone & !pa_unblock[l]
             & Empty(q[0][CACHES][l])
             & forall s: Socket do
                 forall c: Cache do
                   agent[s][c][l].pend = PendNone & agent[s][c][l].wb = WbNone
                   & Empty(q[s][c][l])
                 end
               end
           end;
end;

startstate
begin
  undefine q;
  undefine f;
  undefine r;
  undefine hr;
  undefine copyback;
  undefine to_mem_read;
  undefine to_mem_write;
  undefine to_home_memdata;
  undefine snoop;
  for s: Socket do
    for n: Node do
      for l: Line do
        acks_in[s][n][l] := 0;
      end;
    end;
    for c: Cache do
      for l: Line do
        ResetAgent(s, c, l);
      end;
    end;
  end;
  for l: Line do
    memack[l] := false;
    FreeHomeTracker(l);
    FreeProxyTracker(l);
    FreeProxyAgent(l);
    pa_unblock[l] := false;
    mem[l] := 0;
    last_write[l] := 0;
  end;
  undefine gdir;
  gdir.valid := false;
  undefine pdir;
  pdir.valid := false;
  undefine psnoop;
  psnoop.state := SnoopNone;
  snoop_sent := false;
  link_up := true;
  link_lost := false;
  closing := false;
  draining := false;
end;

-- L2 and agent

ruleset s: Socket; c: Cache; l: Line do

  rule "load miss"
    MayRequest(s) & Uses(s, c, l) & !draining & agent[s][c][l].copy = CopyI
    & agent[s][c][l].pend = PendNone & agent[s][c][l].wb = WbNone
  ==>
  begin
    StartPending(s, c, l, PendGetS);
    Post(q[s][c][l], NewMsg(GetS));
  end;

  rule "store miss"
    MayRequest(s) & Stores(s, c, l) & !draining & agent[s][c][l].copy = CopyI
    & agent[s][c][l].pend = PendNone & agent[s][c][l].wb = WbNone
  ==>
  begin
    StartPending(s, c, l, PendGetM);
    Post(q[s][c][l], NewMsg(GetM));
  end;

  rule "store to shared"
    MayRequest(s) & Stores(s, c, l) & !draining & agent[s][c][l].copy = CopyS
    & agent[s][c][l].pend = PendNone
  ==>
  begin
    StartPending(s, c, l, PendUpgrade);
    Post(q[s][c][l], NewMsg(Upgrade));
  end;

  -- Software trusts every copy once STATE reads UP, so a store of socket 1
  -- then counts even on an error fill or an old copy. The data checks
  -- catch it if the take-back drops it.
  rule "store hit"
    Stores(s, c, l) & !draining
    & (agent[s][c][l].copy = CopyE | agent[s][c][l].copy = CopyM)
  ==>
  begin
    agent[s][c][l].copy := CopyM;
    if !agent[s][c][l].poisoned & !agent[s][c][l].stale | s = 1 & StatusUp() then
      last_write[l] := (last_write[l] + 1) % VALUES;
      agent[s][c][l].val := last_write[l];
    endif;
  end;

  rule "AMO"
    MayRequest(s) & SendsAmo(s, c, l) & !draining & agent[s][c][l].pend = PendNone
    & agent[s][c][l].wb = WbNone
  ==>
  begin
    StartPending(s, c, l, PendAmo);
    Post(q[s][c][l], NewMsg(AMO));
  end;

  -- the L2 keeps an S line while its Upgrade is pending
  rule "silent S eviction"
    Uses(s, c, l) & !draining & agent[s][c][l].copy = CopyS
    & agent[s][c][l].pend = PendNone
  ==>
  begin
    DropCopy(s, c, l);
  end;

  rule "E eviction"
    Uses(s, c, l) & !draining & agent[s][c][l].copy = CopyE
    & agent[s][c][l].pend = PendNone
  ==>
  begin
    agent[s][c][l].wb := WbE;
    CopyValue(agent[s][c][l].wbval, agent[s][c][l].val);
    DropCopy(s, c, l);
    Post(q[s][c][l], NewMsg(PutE));
  end;

  rule "M eviction"
    Uses(s, c, l) & !draining & agent[s][c][l].copy = CopyM
    & agent[s][c][l].pend = PendNone
  ==>
  var m: Msg;
  begin
    agent[s][c][l].wb := WbM;
    CopyValue(agent[s][c][l].wbval, agent[s][c][l].val);
    m := NewMsg(PutM);
    CopyValue(m.val, agent[s][c][l].val);
    Post(q[s][c][l], m);
    DropCopy(s, c, l);
  end;

  -- Unblock follows the L2's acceptance of the fill. An error fill is
  -- installed in the state it grants, S for a GetS and M otherwise, as the
  -- L2 does, with its data undefined.
  rule "fill"
    agent[s][c][l].pend != PendNone & agent[s][c][l].have & agent[s][c][l].acks = 0
  ==>
  begin
    if agent[s][c][l].err then
      agent[s][c][l].copy := (agent[s][c][l].pend = PendGetS ? CopyS : CopyM);
      undefine agent[s][c][l].val;
      agent[s][c][l].poisoned := true;
    else
      if agent[s][c][l].pend = PendGetS then
        agent[s][c][l].copy := (agent[s][c][l].grant = GrantE ? CopyE : CopyS);
        CopyValue(agent[s][c][l].val, agent[s][c][l].dval);
        agent[s][c][l].poisoned := false;
        agent[s][c][l].stale := false;
      elsif !agent[s][c][l].granted then
        agent[s][c][l].copy := CopyM;
        CopyValue(agent[s][c][l].val, agent[s][c][l].dval);
        agent[s][c][l].poisoned := false;
        agent[s][c][l].stale := false;
      else
        agent[s][c][l].copy := CopyM;
      endif;
      -- a fill of socket 1 after a link drop comes from the old session
      if s = 1 & !link_up then
        agent[s][c][l].stale := true;
        undefine agent[s][c][l].val;
      else
        assert agent[s][c][l].val = last_write[l] "fill with stale data";
      endif;
    endif;
    ClearPending(s, c, l);
    Post(hr[s][c][l], NewMsg(Unblock));
  end;

  -- Delivery

  rule "home takes request"
    !Empty(q[s][c][l])
    & (s = 0 & HomeCanTake(q[s][c][l].mtype, l, c)
       | s = 1 & ProxyCanTake(q[s][c][l].mtype, l))
  ==>
  var m: Msg;
  begin
    m := q[s][c][l];
    undefine q[s][c][l];
    if s = 0 then
      HomeRequest(c, l, m);
    else
      ProxyRequest(c, l, m);
    endif;
  end;

  rule "home takes response"
    !Empty(hr[s][c][l])
  ==>
  var m: Msg;
  begin
    m := hr[s][c][l];
    undefine hr[s][c][l];
    if s = 0 then
      HomeResponse(c, l, m);
    else
      ProxyResponse(c, l, m);
    endif;
  end;

  rule "agent takes F"
    !Empty(f[s][c][l])
  ==>
  var m: Msg;
  begin
    m := f[s][c][l];
    undefine f[s][c][l];
    AgentForward(s, c, l, m);
  end;

  rule "agent takes R"
    !Empty(r[s][c][l])
  ==>
  var m: Msg;
  begin
    m := r[s][c][l];
    undefine r[s][c][l];
    AgentResponse(s, c, l, m);
  end;

  rule "agent takes InvAck"
    acks_in[s][c][l] > 0
  ==>
  begin
    assert agent[s][c][l].pend = PendGetM | agent[s][c][l].pend = PendUpgrade
      "unexpected InvAck";
    acks_in[s][c][l] := acks_in[s][c][l] - 1;
    agent[s][c][l].acks := agent[s][c][l].acks - 1;
  end;

end;

ruleset s: Socket; l: Line do

  rule "home takes CopyBack"
    !Empty(copyback[s][l])
  ==>
  var m: Msg;
  begin
    m := copyback[s][l];
    undefine copyback[s][l];
    if s = 0 then
      HomeResponse(0, l, m);
    else
      ProxyCopyBack(l, m);
    endif;
  end;

end;

-- Memory and the global home's bridge-side channels

ruleset l: Line do

  rule "home takes MemWriteAck"
    memack[l]
  ==>
  begin
    memack[l] := false;
    assert gtrk[l].busy & gtrk[l].wait_memack "unexpected MemWriteAck";
    gtrk[l].wait_memack := false;
    MaybeRetireHome(l);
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
      SendData(0, m.req, l, m.grant, m.acks, mem[l]);
    endif;
  end;

  rule "home takes memory Data"
    !Empty(to_home_memdata[l])
  ==>
  begin
    assert gtrk[l].busy & gtrk[l].amo & gtrk[l].wait_data "unexpected Data at home";
    gtrk[l].base := to_home_memdata[l].val;
    gtrk[l].wait_data := false;
    undefine to_home_memdata[l];
    HomeAmoWrite(l);
    MaybeRetireHome(l);
  end;

  rule "memory takes MemWrite"
    !Empty(to_mem_write[l])
  ==>
  begin
    mem[l] := to_mem_write[l].val;
    undefine to_mem_write[l];
    assert !memack[l] "second MemWriteAck";
    memack[l] := true;
  end;

  rule "home takes proxy agent request"
    !Empty(q[0][CACHES][l]) & HomeCanTake(q[0][CACHES][l].mtype, l, CACHES)
  ==>
  var m: Msg;
  begin
    m := q[0][CACHES][l];
    undefine q[0][CACHES][l];
    HomeRequest(CACHES, l, m);
  end;

  rule "home takes proxy agent response"
    !Empty(hr[0][CACHES][l])
  ==>
  var m: Msg;
  begin
    m := hr[0][CACHES][l];
    undefine hr[0][CACHES][l];
    HomeResponse(CACHES, l, m);
  end;

end;

-- Proxy agent and link

ruleset l: Line do

  rule "proxy agent takes R"
    !Empty(r[0][CACHES][l])
  ==>
  var m: Msg;
  begin
    m := r[0][CACHES][l];
    undefine r[0][CACHES][l];
    ProxyAgentResponse(l, m);
  end;

  rule "proxy agent takes InvAck"
    acks_in[0][CACHES][l] > 0
  ==>
  begin
    assert pa[l].kind = PaRequest "unexpected InvAck at the proxy agent";
    acks_in[0][CACHES][l] := acks_in[0][CACHES][l] - 1;
    pa[l].acks := pa[l].acks - 1;
    ProxyAgentStep(l);
  end;

  -- with the link down, the tracker closes instead of waiting
  rule "proxy agent closes on link down"
    !link_up & pa_unblock[l]
  ==>
  begin
    Post(hr[0][CACHES][l], NewMsg(Unblock));
    pa_unblock[l] := false;
  end;

  rule "proxy home takes InvAck"
    acks_in[1][CACHES][l] > 0
  ==>
  begin
    assert ptrk[l].busy & ptrk[l].kind = KindError & ptrk[l].rtype = GetS
      & ptrk[l].recalls > 0 "unexpected InvAck at the proxy home";
    acks_in[1][CACHES][l] := 0;
    ptrk[l].recalls := 0;
    ProxyStep(l);
  end;

  rule "proxy home takes local Data"
    !Empty(r[1][CACHES][l])
  ==>
  var m: Msg;
  begin
    m := r[1][CACHES][l];
    undefine r[1][CACHES][l];
    assert psnoop.state = SnoopActive & psnoop.m.line = l & psnoop.wait_data
      "unexpected Data at the proxy home";
    psnoop.wait_data := false;
    psnoop.have := true;
    CopyValue(psnoop.val, m.val);
    ProxySnoopFinish();
  end;

end;

rule "proxy home takes snoop"
  !Empty(snoop) & !snoop_sent & link_up & psnoop.state = SnoopNone
==>
begin
  snoop_sent := true;
  psnoop.m := snoop;
  psnoop.state := SnoopWait;
  if ProxySnoopReady() then
    ProxySnoopStart();
  endif;
end;

rule "proxy home serves waiting snoop"
  psnoop.state = SnoopWait & ProxySnoopReady()
==>
begin
  ProxySnoopStart();
end;

-- with the link down, the proxy agent answers every open snoop itself
rule "proxy agent answers snoop on link down"
  !Empty(snoop) & !link_up
==>
var m: Msg; l: Line;
begin
  l := snoop.line;
  if snoop.mtype = Inv then
    SendInvAck(0, snoop.req, l);
  else
    if snoop.mtype = Recall & !snoop.owner then
      m := NewMsg(RecallAck);
    else
      m := NewMsg(NoCopy);
    endif;
    Post(hr[0][CACHES][l], m);
  endif;
  undefine snoop;
  snoop_sent := false;
end;

rule "socket 1 resets"
  RESETS & !draining & link_up
==>
begin
  ResetSocket1();
end;

rule "link drops"
  DROPS & !draining & link_up
==>
begin
  DropLink();
end;

-- The flush sends every proxy entry through the victim path once its line
-- is free
rule "proxy home flushes"
  closing & pdir.valid & !ptrk[pdir.line].busy
  & !(psnoop.state != SnoopNone & psnoop.m.line = pdir.line)
==>
begin
  ProxyStartVictim(pdir.line);
end;

-- The close waits for every error completion given during it, the
-- take-back of the copy included, so none of those copies is left once the
-- link is down.
rule "proxy home ends the close"
  closing & ProxyClosed()
==>
begin
  closing := false;
end;

-- An error completion of a request that came after the close may still be
-- open here. Its line stays busy until the copy is taken back, so nothing
-- else for the line is served beside it, and STATE reads TRAINING until
-- then.
rule "link comes up"
  !link_up & !closing & Empty(snoop)
  & forall l: Line do pa[l].kind = PaNone & !pa_unblock[l] end
==>
begin
  link_up := true;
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

function Owns(s: Socket; c: Cache; l: Line): boolean;
begin
  return agent[s][c][l].copy = CopyE | agent[s][c][l].copy = CopyM;
end;

-- a copy that belongs to the line's coherent value
function Coherent(s: Socket; c: Cache; l: Line): boolean;
begin
  return agent[s][c][l].copy != CopyI & !agent[s][c][l].poisoned
         & !agent[s][c][l].stale;
end;

-- an error fill whose transaction is still open at the proxy home
function ErrorFillOpen(s: Socket; c: Cache; l: Line): boolean;
begin
  return s = 1 & agent[s][c][l].poisoned & ptrk[l].busy & ptrk[l].kind = KindError
         & ptrk[l].req = c;
end;

invariant "single writer across both sockets"
  forall l: Line do
    forall s: Socket do
      forall c: Cache do
        (Coherent(s, c, l) & Owns(s, c, l)) ->
          forall t: Socket do
            forall d: Cache do
              (t != s | d != c) -> !Coherent(t, d, l)
            end
          end
      end
    end
  end;

-- An error fill counts here once its transaction is over, and by then the
-- proxy home must have taken it back.
invariant "single writer in each socket"
  forall l: Line do
    forall s: Socket do
      forall c: Cache do
        (Owns(s, c, l) & !ErrorFillOpen(s, c, l)) ->
          forall d: Cache do
            d != c -> agent[s][d][l].copy = CopyI | ErrorFillOpen(s, d, l)
          end
      end
    end
  end;

invariant "no copy of the old link once the link is up"
  link_up ->
    forall l: Line do
      forall c: Cache do
        !agent[1][c][l].stale
      end
    end;

-- the link inside the bridge, whatever STATE reads
invariant "an error fill at link up belongs to an open transaction"
  link_up ->
    forall l: Line do
      forall c: Cache do
        agent[1][c][l].poisoned -> ErrorFillOpen(1, c, l)
      end
    end;

-- An error fill on its way is one in the L2's channel or one the L2 has
-- taken and not yet installed.
invariant "no error fill while STATE reads UP"
  StatusUp() ->
    forall l: Line do
      forall c: Cache do
        !agent[1][c][l].poisoned
        & !(!Empty(r[1][c][l]) & r[1][c][l].mtype = Data & r[1][c][l].err)
        & !(agent[1][c][l].pend != PendNone & agent[1][c][l].have & agent[1][c][l].err)
      end
    end;

invariant "every copy holds the last write"
  forall l: Line do
    forall s: Socket do
      forall c: Cache do
        Coherent(s, c, l) -> agent[s][c][l].val = last_write[l]
      end
    end
  end;

invariant "memory is current when no socket owns the line"
  forall l: Line do
    (!gtrk[l].busy & !ptrk[l].busy & pa[l].kind = PaNone
     & !(gdir.valid & gdir.line = l & gdir.state = HomeO)
     & forall s: Socket do
         forall c: Cache do
           !(Coherent(s, c, l) & agent[s][c][l].copy = CopyM) & agent[s][c][l].wb != WbM
           & agent[s][c][l].pend = PendNone
         end
       end)
    -> mem[l] = last_write[l]
  end;
