-- Babbler-LLC message protocol model

const
  WORDS: 2;
  DEPTH: 2;
  RETRY_LIMIT: 2;
  MAX_VERSION: 2;
  BUDGET: 4;

  CPU: 0;
  CU: 1;
  ACC: 2;
  HOME: 3;
  NONE: 3;

  -- Old rules, each set true only to replay its counterexample
  OLD_VICTIM_EXEMPT: false;
  OLD_AMO_MERGE: false;
  OLD_WB_APPLIES_WTFWD: false;
  OLD_WB_COPY_ANSWERS: false;
  OLD_INV_WAITS: false;

type
  Word: scalarset(WORDS);
  Agent: 0..2;
  Node: 0..3;
  OwnerId: 0..3;
  Version: 0..MAX_VERSION;
  Mask: array [Word] of boolean;
  Data: array [Word] of Version;
  Plane: enum { P_REQ, P_FWD, P_RSP };
  ChanId: 0..17;
  Slot: 0..DEPTH-1;
  Fill: 0..DEPTH;
  Retry: 0..RETRY_LIMIT;
  Pending: 0..3;

  MsgType: enum {
    ReqV, ReqS, ReqWT, ReqWTdata, ReqO, ReqOdata, ReqWB, ReqWTfwd,
    FwdReqV, FwdReqS, FwdReqO, FwdReqOdata, FwdInv, FwdRvkO, FwdWBAck, FwdWTfwd,
    RspV, RspS, RspO, RspOdata, RspInvAck, RspNack, RspRvkO, RspWT, RspWTdata
  };

  Message: record
    kind: MsgType;
    req: Agent;
    mask: Mask;
    data: Data;
  end;

  Channel: record
    count: Fill;
    queue: array [Slot] of Message;
  end;

  Request: record
    kind: MsgType;
    src: Agent;
    mask: Mask;
    data: Data;
  end;

  Entry: record
    busy: boolean;
    evict: boolean;
    waitMem: boolean;
    req: Request;
    homeMask: Mask;
    count: Pending;
    got: Mask;
    data: Data;
  end;

  CpuState: enum { C_I, C_IS, C_S, C_IM, C_SM, C_M, C_MI };
  CuOp: enum { U_IDLE, U_LOAD, U_LOAD_S, U_STORE, U_STORE_FWD, U_AMO };
  AccWord: enum { A_I, A_O, A_WB, A_WBX };
  AccOp: enum { X_IDLE, X_LOAD, X_LOAD_O, X_OWN, X_OWN_DATA, X_STORE, X_STORE_FWD, X_WB };

  Deferred: record
    valid: boolean;
    kind: MsgType;
    req: Agent;
    mask: Mask;
  end;

var
  ch: array [ChanId] of Channel;

  -- Versions current when each agent's load was issued, which the load must reach
  latest: Data;
  floor: array [Agent] of Data;
  budget: 0..BUDGET;

  present: boolean;
  hval: Data;
  owner: array [Word] of OwnerId;
  sharer: array [Agent] of boolean;
  mem: Data;
  tsb: Entry;
  waiters: record
    count: Pending;
    queue: array [0..2] of Request;
  end;

  cpu: record
    state: CpuState;
    data: Data;
    got: Mask;
    invalidated: boolean;
    storeWord: Word;
    surrendered: boolean;
    defer: Deferred;
  end;

  cu: record
    op: CuOp;
    mask: Mask;
    got: Mask;
    nacked: Mask;
    retry: Retry;
  end;

  acc: record
    state: array [Word] of AccWord;
    data: Data;
    op: AccOp;
    mask: Mask;
    got: Mask;
    nacked: Mask;
    retry: Retry;
    storeWord: Word;
    defer: Deferred;
  end;

-- Mask helpers

function FullMask(): Mask;
var m: Mask;
begin
  for w: Word do m[w] := true; endfor;
  return m;
end;

function NoMask(): Mask;
var m: Mask;
begin
  for w: Word do m[w] := false; endfor;
  return m;
end;

function OneWord(w: Word): Mask;
var m: Mask;
begin
  for x: Word do m[x] := (x = w); endfor;
  return m;
end;

function IsEmpty(m: Mask): boolean;
begin
  return forall w: Word do !m[w] endforall;
end;

function Minus(a: Mask; b: Mask): Mask;
var m: Mask;
begin
  for w: Word do m[w] := a[w] & !b[w]; endfor;
  return m;
end;

function Overlaps(a: Mask; b: Mask): boolean;
begin
  return exists w: Word do a[w] & b[w] endexists;
end;

-- Versions

procedure Write(w: Word; var v: Version);
begin
  if latest[w] < MAX_VERSION then
    latest[w] := latest[w] + 1;
  endif;
  v := latest[w];
end;

-- Channels

function HasChan(p: Plane; s: Node; d: Node): boolean;
begin
  if s = d then return false; endif;
  switch p
  case P_REQ:
    return d = HOME;
  case P_FWD:
    return s = HOME | (s = CU & d = ACC) | (s = ACC & d = CPU);
  case P_RSP:
    return s = HOME | d = HOME | (s = CPU & (d = CU | d = ACC)) | (s = ACC & (d = CPU | d = CU));
  endswitch;
  return false;
end;

function ChanOf(p: Plane; s: Node; d: Node): ChanId;
begin
  switch p
  case P_REQ:
    if d = HOME & s != HOME then return s; endif;
  case P_FWD:
    if s = HOME & d != HOME then return 3 + d; endif;
    if s = CU & d = ACC then return 6; endif;
    if s = ACC & d = CPU then return 7; endif;
  case P_RSP:
    if d = HOME & s != HOME then return 8 + s; endif;
    if s = HOME & d != HOME then return 11 + d; endif;
    if s = CPU & d = CU then return 14; endif;
    if s = CPU & d = ACC then return 15; endif;
    if s = ACC & d = CPU then return 16; endif;
    if s = ACC & d = CU then return 17; endif;
  endswitch;
  error "no link between these nodes";
  return 0;
end;

function Room(p: Plane; s: Node; d: Node): Fill;
begin
  return DEPTH - ch[ChanOf(p, s, d)].count;
end;

procedure Send(p: Plane; s: Node; d: Node; msg: Message);
var c: ChanId;
begin
  c := ChanOf(p, s, d);
  assert ch[c].count < DEPTH "link overflow";
  ch[c].queue[ch[c].count] := msg;
  ch[c].count := ch[c].count + 1;
end;

procedure Pop(c: ChanId);
begin
  for i: 0..DEPTH-2 do
    ch[c].queue[i] := ch[c].queue[i + 1];
  endfor;
  undefine ch[c].queue[DEPTH - 1];
  ch[c].count := ch[c].count - 1;
end;

procedure Build(var msg: Message; k: MsgType; m: Mask);
begin
  undefine msg;
  msg.kind := k;
  msg.mask := m;
end;

procedure Load(var msg: Message; d: Data);
begin
  for w: Word do
    if msg.mask[w] then msg.data[w] := d[w]; endif;
  endfor;
end;

procedure SendMask(p: Plane; s: Node; d: Node; k: MsgType; m: Mask);
var msg: Message;
begin
  Build(msg, k, m);
  Send(p, s, d, msg);
end;

procedure SendData(p: Plane; s: Node; d: Node; k: MsgType; m: Mask; v: Data);
var msg: Message;
begin
  Build(msg, k, m);
  Load(msg, v);
  Send(p, s, d, msg);
end;

procedure SendFwd(s: Node; d: Node; k: MsgType; m: Mask; r: Agent);
var msg: Message;
begin
  Build(msg, k, m);
  msg.req := r;
  Send(P_FWD, s, d, msg);
end;

-- Home

function OwnedBy(o: OwnerId; m: Mask): Mask;
var r: Mask;
begin
  for w: Word do r[w] := m[w] & owner[w] = o; endfor;
  return r;
end;

function HomeRoom(): boolean;
begin
  return forall a: Agent do
    Room(P_FWD, HOME, a) > 0 & Room(P_RSP, HOME, a) > 0
  endforall;
end;

procedure ClearEntry();
begin
  undefine tsb;
  tsb.busy := false;
end;

procedure OpenEntry(r: Request);
begin
  undefine tsb;
  tsb.busy := true;
  tsb.evict := false;
  tsb.waitMem := false;
  tsb.req := r;
  tsb.count := 0;
  tsb.got := NoMask();
  tsb.homeMask := NoMask();
end;

procedure InvalidateSharers(exempt: OwnerId; keep: boolean);
begin
  for a: Agent do
    if sharer[a] & a != exempt then
      SendMask(P_FWD, HOME, a, FwdInv, FullMask());
      tsb.count := tsb.count + 1;
      sharer[a] := false;
    elsif !keep then
      sharer[a] := false;
    endif;
  endfor;
end;

procedure MergeRevoked(keep: Mask);
begin
  for w: Word do
    if tsb.got[w] then
      owner[w] := NONE;
      if !keep[w] then hval[w] := tsb.data[w]; endif;
    endif;
  endfor;
end;

procedure Complete();
var r: Request;
    cpuOwned: boolean;
    old: Data;
    keep: Mask;
begin
  r := tsb.req;

  -- Write the victim to memory
  if tsb.evict then
    assert forall w: Word do owner[w] != NONE -> tsb.got[w] endforall "victim recalled without every owned word";
    MergeRevoked(NoMask());
    mem := hval;
    undefine hval;
    present := false;
    ClearEntry();
    return;
  endif;

  switch r.kind
  case ReqS:
    assert forall w: Word do owner[w] != NONE -> tsb.got[w] endforall "shared read completed with an owner left";
    cpuOwned := exists w: Word do owner[w] = CPU endexists;
    MergeRevoked(NoMask());
    sharer[r.src] := true;
    if cpuOwned then sharer[CPU] := true; endif;

  case ReqWT, ReqWTdata, ReqWTfwd:
    if OLD_AMO_MERGE then keep := r.mask; else keep := NoMask(); endif;
    MergeRevoked(keep);
    assert forall w: Word do tsb.homeMask[w] -> owner[w] = NONE endforall "write-through applied under an owner";
    undefine old;
    for w: Word do
      if tsb.homeMask[w] then
        if r.kind = ReqWTdata then
          assert hval[w] = latest[w] "atomic read a stale old value";
          old[w] := hval[w];
        endif;
        Write(w, hval[w]);
      endif;
    endfor;
    if !IsEmpty(tsb.homeMask) then
      if r.kind = ReqWTdata then
        SendData(P_RSP, HOME, r.src, RspWTdata, tsb.homeMask, old);
      else
        SendMask(P_RSP, HOME, r.src, RspWT, tsb.homeMask);
      endif;
    endif;

  case ReqO, ReqOdata:
    MergeRevoked(NoMask());
    if !IsEmpty(tsb.homeMask) then
      if r.kind = ReqO then
        SendMask(P_RSP, HOME, r.src, RspO, tsb.homeMask);
      else
        SendData(P_RSP, HOME, r.src, RspOdata, tsb.homeMask, hval);
      endif;
    endif;

  else
    error "completion of a request that holds no entry";
  endswitch;

  ClearEntry();
end;

procedure Process(r: Request);
var words: Mask;
    rest: Mask;
    k: MsgType;
begin
  cover "home serves ReqV" r.kind = ReqV;
  cover "home serves ReqS" r.kind = ReqS;
  cover "home serves ReqWT" r.kind = ReqWT;
  cover "home serves ReqWTdata" r.kind = ReqWTdata;
  cover "home serves ReqO" r.kind = ReqO;
  cover "home serves ReqOdata" r.kind = ReqOdata;
  cover "home serves ReqWB" r.kind = ReqWB;
  cover "home serves ReqWTfwd" r.kind = ReqWTfwd;

  switch r.kind
  case ReqV:
    words := OwnedBy(NONE, r.mask);
    if !IsEmpty(words) then
      SendData(P_RSP, HOME, r.src, RspV, words, hval);
    endif;
    for o: Agent do
      words := OwnedBy(o, r.mask);
      if !IsEmpty(words) then
        assert o != r.src "valid read of a word the requester owns";
        SendFwd(HOME, o, FwdReqV, words, r.src);
      endif;
    endfor;

  case ReqS:
    OpenEntry(r);
    words := OwnedBy(NONE, FullMask());
    if !IsEmpty(words) then
      SendData(P_RSP, HOME, r.src, RspS, words, hval);
    endif;
    for o: Agent do
      words := OwnedBy(o, FullMask());
      if !IsEmpty(words) then
        assert o != r.src "shared read by an owner";
        SendFwd(HOME, o, FwdReqS, words, r.src);
        tsb.count := tsb.count + 1;
      endif;
    endfor;
    if tsb.count = 0 then Complete(); endif;

  case ReqWT, ReqWTdata, ReqWTfwd:
    OpenEntry(r);
    InvalidateSharers(r.src, true);
    tsb.homeMask := r.mask;
    for o: Agent do
      words := OwnedBy(o, r.mask);
      if !IsEmpty(words) then
        assert o != r.src "write-through by an owner";
        if r.kind = ReqWTfwd & o = ACC then
          cover "home forwards a write-through to the owner" true;
          SendFwd(HOME, o, FwdWTfwd, words, r.src);
          tsb.homeMask := Minus(tsb.homeMask, words);
        else
          SendFwd(HOME, o, FwdRvkO, words, r.src);
          tsb.count := tsb.count + 1;
        endif;
      endif;
    endfor;
    if tsb.count = 0 then Complete(); endif;

  case ReqO, ReqOdata:
    OpenEntry(r);
    InvalidateSharers(r.src, false);
    tsb.homeMask := OwnedBy(NONE, r.mask);
    if r.kind = ReqO then k := FwdReqO; else k := FwdReqOdata; endif;
    for o: Agent do
      words := OwnedBy(o, r.mask);
      if !IsEmpty(words) then
        assert o != r.src "ownership request by an owner";
        SendFwd(HOME, o, k, words, r.src);
        rest := Minus(OwnedBy(o, FullMask()), r.mask);
        if o = CPU & !IsEmpty(rest) then
          tsb.count := tsb.count + 1;
        endif;
      endif;
    endfor;
    for w: Word do
      if r.mask[w] then owner[w] := r.src; endif;
    endfor;
    if tsb.count = 0 then Complete(); endif;

  case ReqWB:
    for w: Word do
      if r.mask[w] & owner[w] = r.src then
        hval[w] := r.data[w];
        owner[w] := NONE;
      endif;
    endfor;
    SendMask(P_FWD, HOME, r.src, FwdWBAck, r.mask);

  else
    error "request type unknown to the home";
  endswitch;
end;

procedure HomeResponse(s: Agent; msg: Message);
begin
  switch msg.kind
  case RspInvAck:
    assert tsb.busy & tsb.count > 0 "invalidation ack with nothing waiting";
    tsb.count := tsb.count - 1;
  case RspRvkO:
    assert tsb.busy & tsb.count > 0 "revoked data with nothing waiting";
    for w: Word do
      if msg.mask[w] then
        assert !tsb.got[w] "revoked word arrived twice";
        assert owner[w] = s "revoked word from an agent the home does not name";
        tsb.got[w] := true;
        tsb.data[w] := msg.data[w];
      endif;
    endfor;
    tsb.count := tsb.count - 1;
  else
    error "response the home does not expect";
  endswitch;
end;

-- MESI translation unit and its L2

function CpuOwnerRoom(k: MsgType; r: Agent): boolean;
begin
  if Room(P_RSP, CPU, HOME) = 0 then return false; endif;
  if k != FwdRvkO & Room(P_RSP, CPU, r) = 0 then return false; endif;
  return true;
end;

procedure CpuAnswerOwner(k: MsgType; r: Agent; m: Mask);
var rest: Mask;
begin
  switch k
  case FwdReqS:
    SendData(P_RSP, CPU, r, RspS, m, cpu.data);
    SendData(P_RSP, CPU, HOME, RspRvkO, FullMask(), cpu.data);
  case FwdReqO, FwdReqOdata:
    if k = FwdReqO then
      SendMask(P_RSP, CPU, r, RspO, m);
    else
      SendData(P_RSP, CPU, r, RspOdata, m, cpu.data);
    endif;
    rest := Minus(FullMask(), m);
    if !IsEmpty(rest) then
      SendData(P_RSP, CPU, HOME, RspRvkO, rest, cpu.data);
    endif;
  case FwdRvkO:
    SendData(P_RSP, CPU, HOME, RspRvkO, FullMask(), cpu.data);
  endswitch;

  -- Leave M, or mark the write-back copy as given away
  if cpu.state = C_M then
    if k = FwdReqS then
      cpu.state := C_S;
    else
      cpu.state := C_I;
      undefine cpu.data;
    endif;
  else
    cpu.surrendered := true;
  endif;
end;

function CpuForwardRoom(s: Node; msg: Message): boolean;
begin
  switch msg.kind
  case FwdInv:
    return Room(P_RSP, CPU, HOME) > 0;
  case FwdReqV, FwdWTfwd:
    return Room(P_RSP, CPU, msg.req) > 0;
  case FwdReqS, FwdReqO, FwdReqOdata, FwdRvkO:
    return CpuOwnerRoom(msg.kind, msg.req);
  else
    return true;
  endswitch;
end;

procedure CpuForward(s: Node; msg: Message);
begin
  switch msg.kind
  case FwdInv:
    SendMask(P_RSP, CPU, HOME, RspInvAck, msg.mask);
    switch cpu.state
    case C_IS:
      cover "FwdInv during Invalid-to-Shared" true;
      cpu.invalidated := true;
    case C_S:
      cpu.state := C_I;
      undefine cpu.data;
    case C_SM:
      cover "FwdInv during an upgrade" true;
      cpu.state := C_IM;
      for w: Word do
        if !cpu.got[w] then undefine cpu.data[w]; endif;
      endfor;
    case C_M:
      error "invalidation of a line the cpu owns";
    else
      -- A write-back window that answered FwdReqS leaves the cpu listed as a sharer
    endswitch;

  case FwdReqV:
    if cpu.state = C_M | (cpu.state = C_MI & (s = HOME | OLD_WB_COPY_ANSWERS)) then
      cover "predicted read answered by the cpu" s != HOME;
      SendData(P_RSP, CPU, msg.req, RspV, msg.mask, cpu.data);
    else
      SendMask(P_RSP, CPU, msg.req, RspNack, msg.mask);
    endif;

  case FwdWTfwd:
    assert s != HOME "home forwarded a write-through to a line-granular owner";
    SendMask(P_RSP, CPU, msg.req, RspNack, msg.mask);

  case FwdReqS, FwdReqO, FwdReqOdata, FwdRvkO:
    assert s = HOME "owner forward from an agent";
    switch cpu.state
    case C_M:
      CpuAnswerOwner(msg.kind, msg.req, msg.mask);
    case C_MI:
      cover "write-back copy answers an owner forward" true;
      assert !cpu.surrendered "second owner forward in the write-back window";
      CpuAnswerOwner(msg.kind, msg.req, msg.mask);
    case C_IM, C_SM:
      cover "cpu defers an owner forward" true;
      assert !cpu.defer.valid "second deferred forward";
      cpu.defer.valid := true;
      cpu.defer.kind := msg.kind;
      cpu.defer.req := msg.req;
      cpu.defer.mask := msg.mask;
    else
      error "owner forward to a cpu that owns nothing";
    endswitch;

  case FwdWBAck:
    assert cpu.state = C_MI "write-back ack without a write-back";
    cpu.state := C_I;
    undefine cpu.data;
    undefine cpu.surrendered;

  else
    error "forward the cpu does not expect";
  endswitch;
end;

procedure CpuResponse(s: Node; msg: Message);
begin
  switch msg.kind
  case RspS:
    assert cpu.state = C_IS "shared data without a shared read";
  case RspOdata:
    assert cpu.state = C_IM | cpu.state = C_SM "owned data without an ownership request";
  else
    error "response the cpu does not expect";
  endswitch;
  for w: Word do
    if msg.mask[w] then
      assert !cpu.got[w] "cpu word arrived twice";
      cpu.got[w] := true;
      cpu.data[w] := msg.data[w];
    endif;
  endfor;
end;

-- Shared issue helpers

procedure SendFwdOrReq(a: Agent; k: MsgType; m: Mask);
var msg: Message;
begin
  Build(msg, k, m);
  msg.req := a;
  if k = FwdReqV | k = FwdWTfwd then
    if a = CU then Send(P_FWD, CU, ACC, msg); else Send(P_FWD, ACC, CPU, msg); endif;
  else
    undefine msg.req;
    Send(P_REQ, a, HOME, msg);
  endif;
end;

-- Compute unit

procedure CuIssue(op: CuOp; k: MsgType; m: Mask);
begin
  cu.op := op;
  cu.mask := m;
  cu.got := NoMask();
  cu.nacked := NoMask();
  SendFwdOrReq(CU, k, m);
end;

procedure CuForward(s: Node; msg: Message);
begin
  assert s = HOME "forward to the compute unit from an agent";
  switch msg.kind
  case FwdInv:
    SendMask(P_RSP, CU, HOME, RspInvAck, msg.mask);
  else
    error "forward the compute unit does not expect";
  endswitch;
end;

procedure CuResponse(s: Node; msg: Message);
begin
  switch msg.kind
  case RspV:
    assert cu.op = U_LOAD "valid data without a valid read";
  case RspS:
    assert cu.op = U_LOAD_S "shared data without a shared read";
  case RspNack:
    assert cu.op = U_LOAD | cu.op = U_STORE_FWD "escalated request refused";
  case RspWT:
    assert cu.op = U_STORE | cu.op = U_STORE_FWD "write ack without a write";
  case RspWTdata:
    assert cu.op = U_AMO "atomic result without an atomic";
  else
    error "response the compute unit does not expect";
  endswitch;
  for w: Word do
    if msg.mask[w] then
      assert cu.mask[w] & !cu.got[w] "compute unit word answered twice";
      cu.got[w] := true;
      switch msg.kind
      case RspNack:
        cu.nacked[w] := true;
      case RspV, RspS, RspWTdata:
        assert msg.data[w] >= floor[CU][w] "compute unit load returned a value older than its issue";
      endswitch;
    endif;
  endfor;
end;

-- Accelerator cache

function AccServes(s: Node; w: Word): boolean;
begin
  return acc.state[w] = A_O
    | ((acc.state[w] = A_WB | acc.state[w] = A_WBX) & (s = HOME | OLD_WB_COPY_ANSWERS));
end;

function AccPendingOwner(m: Mask): boolean;
begin
  return (acc.op = X_OWN | acc.op = X_OWN_DATA | acc.op = X_LOAD_O) & Overlaps(acc.mask, m);
end;

procedure AccAnswerOwner(k: MsgType; r: Agent; m: Mask);
begin
  assert forall w: Word do m[w] -> (acc.state[w] = A_O | acc.state[w] = A_WB) endforall
    "owner forward for a word the accelerator does not own";
  switch k
  case FwdRvkO:
    SendData(P_RSP, ACC, HOME, RspRvkO, m, acc.data);
  case FwdReqS:
    SendData(P_RSP, ACC, r, RspS, m, acc.data);
    SendData(P_RSP, ACC, HOME, RspRvkO, m, acc.data);
  case FwdReqO:
    SendMask(P_RSP, ACC, r, RspO, m);
  case FwdReqOdata:
    SendData(P_RSP, ACC, r, RspOdata, m, acc.data);
  endswitch;

  -- Give the words up
  for w: Word do
    if m[w] then
      if acc.state[w] = A_O then
        acc.state[w] := A_I;
        undefine acc.data[w];
      else
        acc.state[w] := A_WBX;
      endif;
    endif;
  endfor;
end;

function AccOwnerRoom(k: MsgType; r: Agent): boolean;
begin
  if k != FwdRvkO & Room(P_RSP, ACC, r) = 0 then return false; endif;
  if (k = FwdRvkO | k = FwdReqS) & Room(P_RSP, ACC, HOME) = 0 then return false; endif;
  return true;
end;

function AccForwardRoom(s: Node; msg: Message): boolean;
var good: Mask;
begin
  switch msg.kind
  case FwdInv:
    return Room(P_RSP, ACC, HOME) > 0;
  case FwdReqV, FwdWTfwd:
    for w: Word do
      if msg.kind = FwdReqV then
        good[w] := msg.mask[w] & AccServes(s, w);
      else
        good[w] := msg.mask[w] & (acc.state[w] = A_O | (acc.state[w] = A_WB & OLD_WB_APPLIES_WTFWD));
      endif;
    endfor;
    if !IsEmpty(good) & !IsEmpty(Minus(msg.mask, good)) then
      return Room(P_RSP, ACC, msg.req) >= 2;
    endif;
    return Room(P_RSP, ACC, msg.req) >= 1;
  case FwdReqS, FwdReqO, FwdReqOdata, FwdRvkO:
    return AccOwnerRoom(msg.kind, msg.req);
  else
    return true;
  endswitch;
end;

procedure AccForward(s: Node; msg: Message);
var good: Mask;
    bad: Mask;
begin
  switch msg.kind
  case FwdReqV:
    for w: Word do good[w] := msg.mask[w] & AccServes(s, w); endfor;
    bad := Minus(msg.mask, good);
    cover "predicted read answered by the accelerator" !IsEmpty(good) & s != HOME;
    if !IsEmpty(good) then SendData(P_RSP, ACC, msg.req, RspV, good, acc.data); endif;
    if !IsEmpty(bad) then SendMask(P_RSP, ACC, msg.req, RspNack, bad); endif;

  case FwdWTfwd:
    for w: Word do
      good[w] := msg.mask[w] & (acc.state[w] = A_O | (acc.state[w] = A_WB & OLD_WB_APPLIES_WTFWD));
      if good[w] then Write(w, acc.data[w]); endif;
    endfor;
    bad := Minus(msg.mask, good);
    cover "owner applies a predicted write-through" !IsEmpty(good) & s != HOME;
    cover "owner applies a forwarded write-through" !IsEmpty(good) & s = HOME;
    cover "write-through nacked in the write-back window"
      exists w: Word do bad[w] & acc.state[w] = A_WB endexists;
    if !IsEmpty(good) then SendMask(P_RSP, ACC, msg.req, RspWT, good); endif;
    if !IsEmpty(bad) then SendMask(P_RSP, ACC, msg.req, RspNack, bad); endif;

  case FwdReqS, FwdReqO, FwdReqOdata, FwdRvkO:
    assert s = HOME "owner forward from an agent";
    if AccPendingOwner(msg.mask) then
      cover "accelerator defers an owner forward" true;
      assert !acc.defer.valid "second deferred forward";
      acc.defer.valid := true;
      acc.defer.kind := msg.kind;
      acc.defer.req := msg.req;
      acc.defer.mask := msg.mask;
    else
      AccAnswerOwner(msg.kind, msg.req, msg.mask);
    endif;

  case FwdWBAck:
    assert acc.op = X_WB & msg.mask = acc.mask "write-back ack without a write-back";
    for w: Word do
      if msg.mask[w] then
        acc.state[w] := A_I;
        undefine acc.data[w];
      endif;
    endfor;
    acc.op := X_IDLE;
    undefine acc.mask;

  else
    error "forward the accelerator does not expect";
  endswitch;
end;

procedure AccResponse(s: Node; msg: Message);
begin
  switch msg.kind
  case RspV:
    assert acc.op = X_LOAD "valid data without a valid read";
  case RspNack:
    assert acc.op = X_LOAD | acc.op = X_STORE_FWD "escalated request refused";
  case RspO:
    assert acc.op = X_OWN "ownership without an ownership request";
  case RspOdata:
    assert acc.op = X_OWN_DATA | acc.op = X_LOAD_O "owned data without an ownership request";
  case RspWT:
    assert acc.op = X_STORE | acc.op = X_STORE_FWD "write ack without a write";
  else
    error "response the accelerator does not expect";
  endswitch;
  for w: Word do
    if msg.mask[w] then
      assert acc.mask[w] & !acc.got[w] "accelerator word answered twice";
      acc.got[w] := true;
      switch msg.kind
      case RspNack:
        acc.nacked[w] := true;
      case RspV:
        assert msg.data[w] >= floor[ACC][w] "accelerator load returned a value older than its issue";
      case RspOdata:
        acc.data[w] := msg.data[w];
      endswitch;
    endif;
  endfor;
end;

procedure AccIssue(op: AccOp; k: MsgType; m: Mask);
begin
  acc.op := op;
  acc.mask := m;
  acc.got := NoMask();
  acc.nacked := NoMask();
  undefine acc.defer;
  acc.defer.valid := false;
  SendFwdOrReq(ACC, k, m);
end;

-- Delivery

procedure Deliver(p: Plane; s: Node; d: Node; msg: Message);
var r: Request;
begin
  if d = HOME then
    if p = P_REQ then
      assert waiters.count < 3 "more requests than agents";
      r.kind := msg.kind;
      r.src := s;
      r.mask := msg.mask;
      r.data := msg.data;
      waiters.queue[waiters.count] := r;
      waiters.count := waiters.count + 1;
    else
      HomeResponse(s, msg);
    endif;
  elsif d = CPU then
    if p = P_FWD then CpuForward(s, msg); else CpuResponse(s, msg); endif;
  elsif d = CU then
    if p = P_FWD then CuForward(s, msg); else CuResponse(s, msg); endif;
  else
    if p = P_FWD then AccForward(s, msg); else AccResponse(s, msg); endif;
  endif;
end;

function CanDeliver(p: Plane; s: Node; d: Node; msg: Message): boolean;
begin
  if p != P_FWD then return true; endif;
  if OLD_INV_WAITS & d = CPU & msg.kind = FwdInv
     & (cpu.state = C_IS | cpu.state = C_SM) then
    return false;
  endif;
  if d = CPU then return CpuForwardRoom(s, msg); endif;
  if d = CU then return Room(P_RSP, CU, HOME) > 0; endif;
  if d = ACC then return AccForwardRoom(s, msg); endif;
  return true;
end;

ruleset p: Plane; s: Node; d: Node do
  rule "deliver"
    HasChan(p, s, d) & ch[ChanOf(p, s, d)].count > 0
    & CanDeliver(p, s, d, ch[ChanOf(p, s, d)].queue[0])
  ==>
  var msg: Message;
  begin
    msg := ch[ChanOf(p, s, d)].queue[0];
    Pop(ChanOf(p, s, d));
    Deliver(p, s, d, msg);
  endrule;
endruleset;

-- Home rules

rule "home issues the oldest waiter"
  waiters.count > 0 & !tsb.busy & HomeRoom()
==>
var r: Request;
begin
  r := waiters.queue[0];
  for i: 0..1 do waiters.queue[i] := waiters.queue[i + 1]; endfor;
  undefine waiters.queue[2];
  waiters.count := waiters.count - 1;
  if present then
    Process(r);
  else
    OpenEntry(r);
    tsb.waitMem := true;
  endif;
endrule;

rule "memory fills the line"
  tsb.busy & tsb.waitMem & HomeRoom()
==>
var r: Request;
begin
  present := true;
  hval := mem;
  for w: Word do owner[w] := NONE; endfor;
  r := tsb.req;
  ClearEntry();
  Process(r);
endrule;

rule "home completes its entry"
  tsb.busy & !tsb.waitMem & tsb.count = 0 & HomeRoom()
==>
begin
  Complete();
endrule;

ruleset e: Agent do
  rule "home evicts the line for a miss"
    present & !tsb.busy & HomeRoom() & (OLD_VICTIM_EXEMPT | e = CPU)
  ==>
  var words: Mask;
  begin
    undefine tsb;
    tsb.busy := true;
    tsb.evict := true;
    tsb.waitMem := false;
    tsb.count := 0;
    tsb.got := NoMask();
    cover "victim with sharers" exists a: Agent do sharer[a] endexists;
    if OLD_VICTIM_EXEMPT then
      InvalidateSharers(e, false);
    else
      InvalidateSharers(NONE, false);
    endif;
    for o: Agent do
      words := OwnedBy(o, FullMask());
      if !IsEmpty(words) then
        cover "victim recalled from an owner" true;
        SendFwd(HOME, o, FwdRvkO, words, o);
        tsb.count := tsb.count + 1;
      endif;
    endfor;
    if tsb.count = 0 then Complete(); endif;
  endrule;
endruleset;

-- CPU rules

rule "cpu load miss"
  budget > 0 & cpu.state = C_I & Room(P_REQ, CPU, HOME) > 0
==>
begin
  budget := budget - 1;
  SendMask(P_REQ, CPU, HOME, ReqS, FullMask());
  floor[CPU] := latest;
  cpu.state := C_IS;
  cpu.got := NoMask();
  cpu.invalidated := false;
  cpu.defer.valid := false;
endrule;

ruleset w: Word do
  rule "cpu store miss"
    budget > 0 & (cpu.state = C_I | cpu.state = C_S) & Room(P_REQ, CPU, HOME) > 0
  ==>
  begin
    budget := budget - 1;
    SendMask(P_REQ, CPU, HOME, ReqOdata, FullMask());
    if cpu.state = C_I then cpu.state := C_IM; else cpu.state := C_SM; endif;
    cpu.got := NoMask();
    cpu.storeWord := w;
    cpu.defer.valid := false;
  endrule;

endruleset;

rule "cpu drops a shared line"
  cpu.state = C_S
==>
begin
  cpu.state := C_I;
  undefine cpu.data;
endrule;

rule "cpu writes back"
  budget > 0 & cpu.state = C_M & Room(P_REQ, CPU, HOME) > 0
==>
var msg: Message;
begin
  budget := budget - 1;
  Build(msg, ReqWB, FullMask());
  Load(msg, cpu.data);
  Send(P_REQ, CPU, HOME, msg);
  cpu.state := C_MI;
  cpu.surrendered := false;
endrule;

rule "cpu finishes a miss"
  (cpu.state = C_IS | cpu.state = C_IM | cpu.state = C_SM) & cpu.got = FullMask()
  & (!cpu.defer.valid | CpuOwnerRoom(cpu.defer.kind, cpu.defer.req))
==>
begin
  if cpu.state = C_IS then
    for w: Word do
      assert cpu.data[w] >= floor[CPU][w] "cpu load returned a value older than its issue";
    endfor;
    undefine floor[CPU];
    if cpu.invalidated then
      cpu.state := C_I;
      undefine cpu.data;
    else
      cpu.state := C_S;
    endif;
  else
    Write(cpu.storeWord, cpu.data[cpu.storeWord]);
    cpu.state := C_M;
    if cpu.defer.valid then
      CpuAnswerOwner(cpu.defer.kind, cpu.defer.req, cpu.defer.mask);
    endif;
  endif;
  undefine cpu.got;
  undefine cpu.invalidated;
  undefine cpu.storeWord;
  undefine cpu.defer;
endrule;

-- Compute unit rules

ruleset w: Word do
  rule "cu loads from the home"
    budget > 0 & cu.op = U_IDLE & Room(P_REQ, CU, HOME) > 0
  ==>
  begin
    budget := budget - 1;
    cu.retry := 0;
    floor[CU] := latest;
    CuIssue(U_LOAD, ReqV, OneWord(w));
  endrule;

  rule "cu loads from the predicted owner"
    budget > 0 & cu.op = U_IDLE & Room(P_FWD, CU, ACC) > 0
  ==>
  begin
    budget := budget - 1;
    cu.retry := 0;
    floor[CU] := latest;
    CuIssue(U_LOAD, FwdReqV, OneWord(w));
  endrule;

  rule "cu writes through"
    budget > 0 & cu.op = U_IDLE & Room(P_REQ, CU, HOME) > 0
  ==>
  begin
    budget := budget - 1;
    CuIssue(U_STORE, ReqWT, OneWord(w));
  endrule;

  rule "cu writes through the owner"
    budget > 0 & cu.op = U_IDLE & Room(P_REQ, CU, HOME) > 0
  ==>
  begin
    budget := budget - 1;
    cu.retry := 0;
    CuIssue(U_STORE_FWD, ReqWTfwd, OneWord(w));
  endrule;

  rule "cu writes to the predicted owner"
    budget > 0 & cu.op = U_IDLE & Room(P_FWD, CU, ACC) > 0
  ==>
  begin
    budget := budget - 1;
    cu.retry := 0;
    CuIssue(U_STORE_FWD, FwdWTfwd, OneWord(w));
  endrule;

  rule "cu atomic add"
    budget > 0 & cu.op = U_IDLE & Room(P_REQ, CU, HOME) > 0
  ==>
  begin
    budget := budget - 1;
    floor[CU] := latest;
    CuIssue(U_AMO, ReqWTdata, OneWord(w));
  endrule;
endruleset;

rule "cu retires or retries"
  cu.op != U_IDLE & cu.got = cu.mask & Room(P_REQ, CU, HOME) > 0
==>
var m: Mask;
begin
  if IsEmpty(cu.nacked) then
    cu.op := U_IDLE;
    undefine floor[CU];
    undefine cu.mask;
    undefine cu.got;
    undefine cu.nacked;
    undefine cu.retry;
  else
    m := cu.nacked;
    cu.retry := cu.retry + 1;
    if cu.retry < RETRY_LIMIT then
      if cu.op = U_LOAD then
        CuIssue(U_LOAD, ReqV, m);
      else
        CuIssue(U_STORE_FWD, ReqWTfwd, m);
      endif;
    else
      cover "compute unit escalates a read" cu.op = U_LOAD;
      cover "compute unit escalates a write" cu.op = U_STORE_FWD;
      if cu.op = U_LOAD then
        CuIssue(U_LOAD_S, ReqS, FullMask());
      else
        CuIssue(U_STORE, ReqWT, m);
      endif;
    endif;
  endif;
endrule;

-- Accelerator rules

ruleset w: Word do
  rule "acc loads from the home"
    budget > 0 & acc.op = X_IDLE & acc.state[w] = A_I & Room(P_REQ, ACC, HOME) > 0
  ==>
  begin
    budget := budget - 1;
    acc.retry := 0;
    floor[ACC] := latest;
    AccIssue(X_LOAD, ReqV, OneWord(w));
  endrule;

  rule "acc loads from the predicted owner"
    budget > 0 & acc.op = X_IDLE & acc.state[w] = A_I & Room(P_FWD, ACC, CPU) > 0
  ==>
  begin
    budget := budget - 1;
    acc.retry := 0;
    floor[ACC] := latest;
    AccIssue(X_LOAD, FwdReqV, OneWord(w));
  endrule;

  rule "acc asks for ownership"
    budget > 0 & acc.op = X_IDLE & acc.state[w] = A_I & Room(P_REQ, ACC, HOME) > 0
  ==>
  begin
    budget := budget - 1;
    acc.state[w] := A_I;
    undefine acc.data[w];
    acc.storeWord := w;
    AccIssue(X_OWN, ReqO, OneWord(w));
  endrule;

  rule "acc asks for ownership with data"
    budget > 0 & acc.op = X_IDLE & acc.state[w] = A_I & Room(P_REQ, ACC, HOME) > 0
  ==>
  begin
    budget := budget - 1;
    acc.state[w] := A_I;
    undefine acc.data[w];
    acc.storeWord := w;
    AccIssue(X_OWN_DATA, ReqOdata, OneWord(w));
  endrule;

  rule "acc writes back a word"
    budget > 0 & acc.op = X_IDLE & acc.state[w] = A_O & Room(P_REQ, ACC, HOME) > 0
  ==>
  var msg: Message;
  begin
    budget := budget - 1;
    Build(msg, ReqWB, OneWord(w));
    Load(msg, acc.data);
    Send(P_REQ, ACC, HOME, msg);
    acc.state[w] := A_WB;
    acc.op := X_WB;
    acc.mask := OneWord(w);
  endrule;
endruleset;

rule "acc retires or retries"
  acc.op != X_IDLE & acc.op != X_WB & acc.got = acc.mask
  & Room(P_REQ, ACC, HOME) > 0
  & (!acc.defer.valid | AccOwnerRoom(acc.defer.kind, acc.defer.req))
==>
var m: Mask;
    finished: boolean;
begin
  finished := true;
  if !IsEmpty(acc.nacked) then
    m := acc.nacked;
    acc.retry := acc.retry + 1;
    finished := false;
    if acc.retry < RETRY_LIMIT then
      if acc.op = X_LOAD then
        AccIssue(X_LOAD, ReqV, m);
      else
        AccIssue(X_STORE_FWD, ReqWTfwd, m);
      endif;
    else
      cover "accelerator escalates a read" acc.op = X_LOAD;
      if acc.op = X_LOAD then
        AccIssue(X_LOAD_O, ReqOdata, m);
      else
        AccIssue(X_STORE, ReqWT, m);
      endif;
    endif;
  else
    switch acc.op
    case X_LOAD_O:
      for w: Word do
        if acc.mask[w] then acc.state[w] := A_O; endif;
      endfor;
    case X_OWN, X_OWN_DATA:
      acc.state[acc.storeWord] := A_O;
      Write(acc.storeWord, acc.data[acc.storeWord]);
    endswitch;
    if acc.defer.valid then
      AccAnswerOwner(acc.defer.kind, acc.defer.req, acc.defer.mask);
    endif;
  endif;

  if finished then
    undefine floor[ACC];
    acc.op := X_IDLE;
    undefine acc.mask;
    undefine acc.got;
    undefine acc.nacked;
    undefine acc.retry;
    undefine acc.storeWord;
    undefine acc.defer;
  endif;
endrule;

-- Drain check

function Quiescent(): boolean;
begin
  return (forall c: ChanId do ch[c].count = 0 endforall)
    & !tsb.busy & waiters.count = 0
    & (cpu.state = C_I | cpu.state = C_S | cpu.state = C_M)
    & cu.op = U_IDLE & acc.op = X_IDLE;
end;

rule "every request has retired"
  budget = 0 & Quiescent()
==>
begin
endrule;

-- Start

startstate "reset"
begin
  for c: ChanId do
    ch[c].count := 0;
    undefine ch[c].queue;
  endfor;
  for w: Word do
    latest[w] := 0;
    mem[w] := 0;
    owner[w] := NONE;
  endfor;
  for a: Agent do
    undefine floor[a];
    sharer[a] := false;
  endfor;
  budget := BUDGET;
  present := false;
  undefine hval;
  ClearEntry();
  waiters.count := 0;
  undefine waiters.queue;

  undefine cpu;
  cpu.state := C_I;

  undefine cu;
  cu.op := U_IDLE;

  undefine acc;
  acc.op := X_IDLE;
  for w: Word do acc.state[w] := A_I; endfor;
end;

-- Properties


invariant "at most one owner per word"
  forall w: Word do !(cpu.state = C_M & acc.state[w] = A_O) endforall;

invariant "an owner holds the latest version"
  forall w: Word do
    (cpu.state = C_M -> cpu.data[w] = latest[w])
    & (acc.state[w] = A_O -> acc.data[w] = latest[w])
  endforall;

invariant "a word the home owns has no owner elsewhere"
  forall w: Word do
    (!tsb.busy & (!present | owner[w] = NONE))
    -> (cpu.state != C_M & acc.state[w] != A_O)
  endforall;

invariant "a line is never shared and owned at once"
  !((exists a: Agent do sharer[a] endexists) & (exists w: Word do owner[w] != NONE endexists));

invariant "no released write is lost"
  Quiescent() ->
  forall w: Word do
    (present & owner[w] = NONE -> hval[w] = latest[w])
    & (!present -> mem[w] = latest[w])
    & (present & owner[w] = CPU -> cpu.state = C_M)
    & (present & owner[w] = ACC -> acc.state[w] = A_O)
    & (present & owner[w] = CU -> false)
  endforall;

invariant "a shared copy holds the latest version"
  forall w: Word do
    cpu.state = C_S -> cpu.data[w] = latest[w]
  endforall;
