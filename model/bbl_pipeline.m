-- Babbler-LLC directory pipeline model

const
  ENTRIES: 3;
  DEPTH: 2;
  FWD_DEPTH: 3;
  MAX_VERSION: 1;

  -- Old rules, each set true only to replay its counterexample
  OLD_HAZARD: false;
  OLD_SET_WAITER_SLEEPS: false;
  OLD_SET_WAKEUP_IF_NO_LINE_WAITER: false;
  OLD_VICTIM_WAITER_SLEEPS: false;

type
  Line: scalarset(3);
  Way: scalarset(2);
  Agent: scalarset(2);
  Version: 0..MAX_VERSION;
  EntryId: 0..ENTRIES-1;
  Rank: 0..ENTRIES-1;
  Stage: 1..4;

  ReqType: enum { ReqO, ReqWT, ReqWTdata, ReqWB };
  OpKind: enum { OP_REQ, OP_WAKE, OP_DONE, OP_AMO };
  EntryKind: enum { E_RESERVED, E_OWNER, E_LINE_WAITER, E_SET_WAITER };
  MsgType: enum { FwdReqOdata, FwdRvkO, FwdWBAck, RspOdata, RspWT, RspWTdata, RspRvkO };
  AgentLine: enum { L_I, L_P, L_O, L_WB };
  AgentOp: enum { G_IDLE, G_OWN, G_WT, G_AMO, G_WB };

  Request: record
    kind: ReqType;
    src: Agent;
    line: Line;
    data: Version;
  end;

  Op: record
    valid: boolean;
    kind: OpKind;
    req: Request;
    entry: EntryId;
    tagValid: array [Way] of boolean;
    tagLine: array [Way] of Line;
    match: boolean;
    hit: boolean;
    setFull: boolean;
    way: Way;
    victimValid: boolean;
    victim: Line;
    dirOwned: boolean;
    dirOwner: Agent;
  end;

  Entry: record
    valid: boolean;
    kind: EntryKind;
    rank: Rank;
    ready: boolean;
    inPipe: boolean;
    req: Request;
    way: Way;
    miss: boolean;
    victimValid: boolean;
    victim: Line;
    victimData: Version;
    count: 0..1;
    waitMem: boolean;
    fill: Version;
    revoked: boolean;
    revokedData: Version;
    amo: boolean;
    old: Version;
  end;

  Message: record
    kind: MsgType;
    line: Line;
    req: Agent;
    data: Version;
  end;

  Queue: record
    count: 0..FWD_DEPTH;
    item: array [0..FWD_DEPTH-1] of Message;
  end;

var
  pipe: array [Stage] of Op;
  tsb: array [EntryId] of Entry;

  permitted: array [Way] of boolean;
  tagValid: array [Way] of boolean;
  tagLine: array [Way] of Line;
  dirOwned: array [Way] of boolean;
  dirOwner: array [Way] of Agent;
  dataArray: array [Way] of Version;
  mem: array [Line] of Version;
  latest: array [Line] of Version;

  ingress: array [Agent] of record
    valid: boolean;
    req: Request;
  end;

  toAgentFwd: array [Agent] of Queue;
  toAgentRsp: array [Agent] of Queue;
  toHomeRsp: array [Agent] of Queue;
  peerRsp: array [Agent] of Queue;

  stopped: boolean;

  agent: array [Agent] of record
    state: array [Line] of AgentLine;
    data: array [Line] of Version;
    op: AgentOp;
    line: Line;
    deferred: boolean;
    deferType: MsgType;
    deferReq: Agent;
  end;

-- Queues

procedure Push(var q: Queue; m: Message; limit: 1..FWD_DEPTH);
begin
  assert q.count < limit "link overflow";
  q.item[q.count] := m;
  q.count := q.count + 1;
end;

procedure PopQueue(var q: Queue);
begin
  for i: 0..FWD_DEPTH-2 do
    q.item[i] := q.item[i + 1];
  endfor;
  undefine q.item[FWD_DEPTH - 1];
  q.count := q.count - 1;
end;

procedure Write(l: Line; var v: Version);
begin
  if latest[l] < MAX_VERSION then
    latest[l] := latest[l] + 1;
  endif;
  v := latest[l];
end;

-- Transient-state buffer

function FreeEntries(): 0..ENTRIES;
var n: 0..ENTRIES;
begin
  n := 0;
  for e: EntryId do
    if !tsb[e].valid then n := n + 1; endif;
  endfor;
  return n;
end;

function Holds(e: EntryId; l: Line): boolean;
begin
  return tsb[e].valid & tsb[e].kind = E_OWNER
    & (tsb[e].req.line = l | (tsb[e].victimValid & tsb[e].victim = l));
end;

function HeldWay(w: Way): boolean;
begin
  return exists e: EntryId do tsb[e].valid & tsb[e].kind = E_OWNER & tsb[e].way = w endexists;
end;

procedure Allocate(var e: EntryId);
var found: boolean;
begin
  found := false;
  for x: EntryId do
    if !found & !tsb[x].valid then
      e := x;
      found := true;
    endif;
  endfor;
  assert found "no free entry to reserve";
  undefine tsb[e];
  tsb[e].valid := true;
  tsb[e].kind := E_RESERVED;
  tsb[e].rank := ENTRIES - FreeEntries() - 1;
  tsb[e].inPipe := true;
end;

procedure Free(e: EntryId);
var r: Rank;
begin
  r := tsb[e].rank;
  undefine tsb[e];
  tsb[e].valid := false;
  for x: EntryId do
    if tsb[x].valid & tsb[x].rank > r then
      tsb[x].rank := tsb[x].rank - 1;
    endif;
  endfor;
end;

procedure WakeOldest(kind: EntryKind; l: Line; anyLine: boolean; var woke: boolean);
var best: EntryId;
    found: boolean;
begin
  found := false;
  for x: EntryId do
    if tsb[x].valid & tsb[x].kind = kind & !tsb[x].ready & (anyLine | tsb[x].req.line = l) then
      if !found | tsb[x].rank < tsb[best].rank then
        best := x;
        found := true;
      endif;
    endif;
  endfor;
  if found then
    tsb[best].ready := true;
  endif;
  woke := found;
end;

-- Retire an entry and wake whoever waits for what it held
procedure Retire(e: EntryId);
var l: Line;
    v: Line;
    hadVictim: boolean;
    woke: boolean;
begin
  l := tsb[e].req.line;
  hadVictim := tsb[e].kind = E_OWNER & tsb[e].victimValid;
  if hadVictim then v := tsb[e].victim; endif;
  Free(e);

  WakeOldest(E_LINE_WAITER, l, false, woke);
  if !OLD_SET_WAITER_SLEEPS & (!woke | !OLD_SET_WAKEUP_IF_NO_LINE_WAITER) then
    WakeOldest(E_SET_WAITER, l, true, woke);
  endif;
  if hadVictim & !OLD_VICTIM_WAITER_SLEEPS then
    WakeOldest(E_LINE_WAITER, v, false, woke);
  endif;
end;

-- Hazard check in S0

function Held(r: Request): boolean;
begin
  if !OLD_HAZARD then
    return exists s: Stage do pipe[s].valid endexists;
  endif;
  return exists s: Stage do
    pipe[s].valid
    & (pipe[s].req.line = r.line
       | (!pipe[s].match & !pipe[s].hit & !pipe[s].setFull & pipe[s].req.kind != ReqWB))
  endexists;
end;

-- S0 candidates, completions first, then atomics, wakeups and new requests

function DoneReady(e: EntryId): boolean;
begin
  return tsb[e].valid & tsb[e].kind = E_OWNER & !tsb[e].inPipe
    & !tsb[e].amo & tsb[e].count = 0 & !tsb[e].waitMem;
end;

function AmoReady(e: EntryId): boolean;
begin
  return tsb[e].valid & tsb[e].kind = E_OWNER & !tsb[e].inPipe & tsb[e].amo;
end;

function WakeReady(e: EntryId): boolean;
begin
  return tsb[e].valid & (tsb[e].kind = E_LINE_WAITER | tsb[e].kind = E_SET_WAITER)
    & tsb[e].ready & !tsb[e].inPipe;
end;

function Internal(e: EntryId): boolean;
begin
  return DoneReady(e) | AmoReady(e) | WakeReady(e);
end;

function Priority(e: EntryId): 0..2;
begin
  if DoneReady(e) then return 0; endif;
  if AmoReady(e) then return 1; endif;
  return 2;
end;

function BestInternal(e: EntryId): boolean;
begin
  return Internal(e) & !Held(tsb[e].req)
    & forall x: EntryId do
        (Internal(x) & !Held(tsb[x].req) & x != e)
        -> (Priority(x) > Priority(e) | (Priority(x) = Priority(e) & tsb[x].rank > tsb[e].rank))
      endforall;
end;

function AnyInternal(): boolean;
begin
  return exists e: EntryId do Internal(e) & !Held(tsb[e].req) endexists;
end;

function RequestReady(a: Agent): boolean;
begin
  return ingress[a].valid & FreeEntries() > 0 & !Held(ingress[a].req);
end;

-- S1 tag compare, TSB lookup and victim choice

procedure LookupS1(var op: Op; pick: Way);
var hitWay: Way;
    free: Way;
    anyFree: boolean;
    anyInvalid: boolean;
    pickAllowed: boolean;
begin
  op.match := exists e: EntryId do
    Holds(e, op.req.line)
    | (op.kind = OP_REQ & tsb[e].valid & tsb[e].kind = E_LINE_WAITER & tsb[e].req.line = op.req.line)
  endexists;
  if op.kind = OP_DONE | op.kind = OP_AMO then
    op.match := false;
  endif;

  op.hit := false;
  for w: Way do
    if op.tagValid[w] & op.tagLine[w] = op.req.line then
      op.hit := true;
      hitWay := w;
    endif;
  endfor;

  op.setFull := false;
  if op.kind = OP_DONE | op.kind = OP_AMO then
    op.way := tsb[op.entry].way;
  elsif op.hit then
    op.way := hitWay;
  elsif !op.match & op.req.kind != ReqWB then
    anyInvalid := exists w: Way do permitted[w] & !op.tagValid[w] & !HeldWay(w) endexists;
    anyFree := exists w: Way do permitted[w] & !HeldWay(w) endexists;
    pickAllowed := permitted[pick] & !HeldWay(pick) & (!anyInvalid | !op.tagValid[pick]);
    if !anyFree then
      op.setFull := true;
    else
      assert pickAllowed "victim choice not allowed";
      op.way := pick;
      op.victimValid := op.tagValid[pick];
      if op.victimValid then op.victim := op.tagLine[pick]; endif;
    endif;
  endif;
  undefine op.tagValid;
  undefine op.tagLine;
end;

function PickValid(op: Op; pick: Way): boolean;
var anyInvalid: boolean;
begin
  if !op.valid | op.kind = OP_DONE | op.kind = OP_AMO | op.req.kind = ReqWB then return true; endif;
  if exists w: Way do op.tagValid[w] & op.tagLine[w] = op.req.line endexists then return true; endif;
  if !exists w: Way do permitted[w] & !HeldWay(w) endexists then return true; endif;
  anyInvalid := exists w: Way do permitted[w] & !op.tagValid[w] & !HeldWay(w) endexists;
  return permitted[pick] & !HeldWay(pick) & (!anyInvalid | !op.tagValid[pick]);
end;

-- S4 array writes, TSB updates and messages

procedure SendAgent(var q: Queue; t: MsgType; l: Line; r: Agent; d: Version; limit: 1..FWD_DEPTH);
var m: Message;
begin
  undefine m;
  m.kind := t;
  m.line := l;
  if t = FwdReqOdata then m.req := r; endif;
  if t = RspOdata | t = RspWTdata then m.data := d; endif;
  Push(q, m, limit);
end;

-- Perform a request on a line present in its way with no owner left to ask
procedure ServeHit(e: EntryId; r: Request; w: Way; owned: boolean; owner: Agent; var keep: boolean);
begin
  keep := false;
  tsb[e].req := r;
  switch r.kind
  case ReqO:
    if owned then
      assert owner != r.src "ownership request by the owner";
      SendAgent(toAgentFwd[owner], FwdReqOdata, r.line, r.src, 0, FWD_DEPTH);
    else
      SendAgent(toAgentRsp[r.src], RspOdata, r.line, r.src, dataArray[w], DEPTH);
    endif;
    dirOwned[w] := true;
    dirOwner[w] := r.src;

  case ReqWT, ReqWTdata:
    if owned then
      assert owner != r.src "write-through by the owner";
      tsb[e].kind := E_OWNER;
      tsb[e].way := w;
      tsb[e].miss := false;
      tsb[e].victimValid := false;
      tsb[e].count := 1;
      tsb[e].waitMem := false;
      tsb[e].revoked := false;
      tsb[e].amo := false;
      SendAgent(toAgentFwd[owner], FwdRvkO, r.line, r.src, 0, FWD_DEPTH);
      keep := true;
    elsif r.kind = ReqWT then
      Write(r.line, dataArray[w]);
      SendAgent(toAgentRsp[r.src], RspWT, r.line, r.src, 0, DEPTH);
    else
      if tsb[e].kind != E_OWNER then
        tsb[e].victimValid := false;
      endif;
      tsb[e].kind := E_OWNER;
      tsb[e].way := w;
      tsb[e].miss := false;
      tsb[e].count := 0;
      tsb[e].waitMem := false;
      tsb[e].revoked := false;
      tsb[e].amo := true;
      tsb[e].old := dataArray[w];
      keep := true;
    endif;

  case ReqWB:
    if owned & owner = r.src then
      dataArray[w] := r.data;
      dirOwned[w] := false;
      undefine dirOwner[w];
    endif;
    SendAgent(toAgentFwd[r.src], FwdWBAck, r.line, r.src, 0, FWD_DEPTH);
  endswitch;
end;

procedure ExecuteS4(op: Op);
var e: EntryId;
    keep: boolean;
    r: Request;
begin
  e := op.entry;
  r := op.req;

  switch op.kind
  case OP_DONE:
    -- Write back the victim and install the fill
    if tsb[e].miss then
      if tsb[e].victimValid then
        if tsb[e].revoked then
          mem[tsb[e].victim] := tsb[e].revokedData;
        else
          mem[tsb[e].victim] := tsb[e].victimData;
        endif;
      endif;
      tagValid[op.way] := true;
      tagLine[op.way] := r.line;
      dataArray[op.way] := tsb[e].fill;
    else
      assert tsb[e].revoked "completion without revoked data";
      dataArray[op.way] := tsb[e].revokedData;
    endif;
    dirOwned[op.way] := false;
    undefine dirOwner[op.way];
    tsb[e].inPipe := false;
    ServeHit(e, r, op.way, false, r.src, keep);
    if !keep then Retire(e); endif;

  case OP_AMO:
    assert dataArray[op.way] = tsb[e].old "atomic result overwrote a younger write";
    assert tsb[e].old = latest[r.line] "atomic read a stale value";
    Write(r.line, dataArray[op.way]);
    SendAgent(toAgentRsp[r.src], RspWTdata, r.line, r.src, tsb[e].old, DEPTH);
    Retire(e);

  else
    tsb[e].inPipe := false;
    if op.match then
      tsb[e].kind := E_LINE_WAITER;
      tsb[e].req := r;
      tsb[e].ready := false;
    elsif op.hit then
      ServeHit(e, r, op.way, op.dirOwned, op.dirOwner, keep);
      if !keep then
        if op.kind = OP_REQ then Free(e); else Retire(e); endif;
      endif;
    elsif r.kind = ReqWB then
      SendAgent(toAgentFwd[r.src], FwdWBAck, r.line, r.src, 0, FWD_DEPTH);
      if op.kind = OP_REQ then Free(e); else Retire(e); endif;
    elsif op.setFull then
      tsb[e].kind := E_SET_WAITER;
      tsb[e].req := r;
      tsb[e].ready := false;
    else
      -- Recall the victim and fetch the line
      tsb[e].kind := E_OWNER;
      tsb[e].req := r;
      tsb[e].ready := false;
      tsb[e].way := op.way;
      tsb[e].miss := true;
      tsb[e].victimValid := op.victimValid;
      tsb[e].waitMem := true;
      tsb[e].revoked := false;
      tsb[e].amo := false;
      tsb[e].count := 0;
      if op.victimValid then
        tsb[e].victim := op.victim;
        tsb[e].victimData := dataArray[op.way];
        if op.dirOwned then
          SendAgent(toAgentFwd[op.dirOwner], FwdRvkO, op.victim, op.dirOwner, 0, FWD_DEPTH);
          tsb[e].count := 1;
        endif;
      endif;
    endif;
  endswitch;
end;

-- The clock

function Busy(): boolean;
begin
  return (exists s: Stage do pipe[s].valid endexists)
    | AnyInternal()
    | (exists a: Agent do RequestReady(a) endexists);
end;

ruleset first: Agent; pick: Way do
  rule "clock"
    Busy() & PickValid(pipe[1], pick)
  ==>
  var op: Op;
      chosen: boolean;
      e: EntryId;
      a: Agent;
  begin
    -- S1 looks up the tags read last cycle and issues the directory read
    if pipe[1].valid then
      LookupS1(pipe[1], pick);
      if !isundefined(pipe[1].way) then
        for s: Stage do
          if s > 1 & pipe[s].valid & !isundefined(pipe[s].way) then
            assert pipe[s].way != pipe[1].way | pipe[s].match
              "directory read while an older lookup still has to write that way";
          endif;
        endfor;
        pipe[1].dirOwned := dirOwned[pipe[1].way];
        if pipe[1].dirOwned then pipe[1].dirOwner := dirOwner[pipe[1].way]; endif;
      endif;
    endif;

    -- Select the operation for S0
    undefine op;
    op.valid := false;
    chosen := false;
    for x: EntryId do
      if !chosen & BestInternal(x) then
        chosen := true;
        op.valid := true;
        op.entry := x;
        op.req := tsb[x].req;
        if DoneReady(x) then
          op.kind := OP_DONE;
        elsif AmoReady(x) then
          op.kind := OP_AMO;
          tsb[x].amo := false;
        else
          op.kind := OP_WAKE;
        endif;
        tsb[x].inPipe := true;
      endif;
    endfor;
    if !chosen then
      if RequestReady(first) then
        a := first;
        chosen := true;
      else
        for y: Agent do
          if !chosen & RequestReady(y) then
            a := y;
            chosen := true;
          endif;
        endfor;
      endif;
      if chosen then
        op.valid := true;
        op.kind := OP_REQ;
        op.req := ingress[a].req;
        ingress[a].valid := false;
        undefine ingress[a].req;
        Allocate(e);
        op.entry := e;
      endif;
    endif;

    -- S0 reads the tags
    if op.valid then
      op.tagValid := tagValid;
      for w: Way do
        if tagValid[w] then op.tagLine[w] := tagLine[w]; endif;
      endfor;
    endif;

    -- S4 writes
    if pipe[4].valid then
      ExecuteS4(pipe[4]);
    endif;

    -- Advance
    pipe[4] := pipe[3];
    pipe[3] := pipe[2];
    pipe[2] := pipe[1];
    pipe[1] := op;
    if !op.valid then undefine pipe[1]; pipe[1].valid := false; endif;
  endrule;
endruleset;

-- Responses into the TSB, fills from memory

ruleset a: Agent do
  rule "home sinks a response"
    toHomeRsp[a].count > 0
  ==>
  var m: Message;
      found: boolean;
  begin
    m := toHomeRsp[a].item[0];
    PopQueue(toHomeRsp[a]);
    assert m.kind = RspRvkO "response the home does not expect";
    found := false;
    for e: EntryId do
      if Holds(e, m.line) & tsb[e].count > 0 then
        assert !found "two entries wait for one line";
        found := true;
        tsb[e].count := 0;
        tsb[e].revoked := true;
        tsb[e].revokedData := m.data;
      endif;
    endfor;
    assert found "revoked data with no entry waiting";
  endrule;
endruleset;

ruleset e: EntryId do
  rule "memory returns a fill"
    tsb[e].valid & tsb[e].kind = E_OWNER & tsb[e].waitMem
  ==>
  begin
    tsb[e].fill := mem[tsb[e].req.line];
    tsb[e].waitMem := false;
  endrule;
endruleset;

-- Requesters

procedure Answer(a: Agent; t: MsgType; l: Line; r: Agent);
var m: Message;
begin
  undefine m;
  m.line := l;
  m.data := agent[a].data[l];
  if t = FwdRvkO then
    m.kind := RspRvkO;
    Push(toHomeRsp[a], m, DEPTH);
  else
    m.kind := RspOdata;
    Push(peerRsp[r], m, DEPTH);
  endif;
  if agent[a].state[l] = L_O then
    agent[a].state[l] := L_I;
    undefine agent[a].data[l];
  endif;
end;

function AnswerRoom(a: Agent; m: Message): boolean;
begin
  if m.kind = FwdRvkO then return toHomeRsp[a].count < DEPTH; endif;
  return peerRsp[m.req].count < DEPTH;
end;

procedure TakeResponse(a: Agent; var q: Queue);
var m: Message;
begin
  m := q.item[0];
  PopQueue(q);
  switch m.kind
  case RspOdata:
    assert agent[a].op = G_OWN & agent[a].line = m.line "owned data without a request";
    agent[a].state[m.line] := L_O;
    agent[a].data[m.line] := m.data;
    Write(m.line, agent[a].data[m.line]);
    if !agent[a].deferred then
      agent[a].op := G_IDLE;
      undefine agent[a].line;
      undefine agent[a].deferred;
    endif;
  case RspWT:
    assert agent[a].op = G_WT & agent[a].line = m.line "write ack without a write";
    agent[a].op := G_IDLE;
    undefine agent[a].line;
  case RspWTdata:
    assert agent[a].op = G_AMO & agent[a].line = m.line "atomic result without an atomic";
    agent[a].op := G_IDLE;
    undefine agent[a].line;
  else
    error "response the requester does not expect";
  endswitch;
end;

ruleset a: Agent; l: Line do
  rule "requester asks for ownership"
    !stopped & agent[a].op = G_IDLE & agent[a].state[l] = L_I & !ingress[a].valid
  ==>
  begin
    ingress[a].valid := true;
    ingress[a].req.kind := ReqO;
    ingress[a].req.src := a;
    ingress[a].req.line := l;
    agent[a].op := G_OWN;
    agent[a].line := l;
    agent[a].state[l] := L_P;
    agent[a].deferred := false;
  endrule;

  rule "requester writes through"
    !stopped & agent[a].op = G_IDLE & agent[a].state[l] = L_I & !ingress[a].valid
  ==>
  begin
    ingress[a].valid := true;
    ingress[a].req.kind := ReqWT;
    ingress[a].req.src := a;
    ingress[a].req.line := l;
    agent[a].op := G_WT;
    agent[a].line := l;
  endrule;

  rule "requester sends an atomic"
    !stopped & agent[a].op = G_IDLE & agent[a].state[l] = L_I & !ingress[a].valid
  ==>
  begin
    ingress[a].valid := true;
    ingress[a].req.kind := ReqWTdata;
    ingress[a].req.src := a;
    ingress[a].req.line := l;
    agent[a].op := G_AMO;
    agent[a].line := l;
  endrule;

  rule "requester writes back"
    !stopped & agent[a].op = G_IDLE & agent[a].state[l] = L_O & !ingress[a].valid
  ==>
  begin
    ingress[a].valid := true;
    ingress[a].req.kind := ReqWB;
    ingress[a].req.src := a;
    ingress[a].req.line := l;
    ingress[a].req.data := agent[a].data[l];
    agent[a].op := G_WB;
    agent[a].line := l;
    agent[a].state[l] := L_WB;
  endrule;

  rule "requester writes its owned line"
    !stopped & agent[a].state[l] = L_O & latest[l] < MAX_VERSION
  ==>
  begin
    Write(l, agent[a].data[l]);
  endrule;
endruleset;

ruleset a: Agent do
  rule "requester takes a forward"
    toAgentFwd[a].count > 0
    & (toAgentFwd[a].item[0].kind = FwdWBAck
       | agent[a].state[toAgentFwd[a].item[0].line] = L_P
       | AnswerRoom(a, toAgentFwd[a].item[0]))
  ==>
  var m: Message;
  begin
    m := toAgentFwd[a].item[0];
    PopQueue(toAgentFwd[a]);
    switch m.kind
    case FwdWBAck:
      assert agent[a].op = G_WB & agent[a].line = m.line "write-back ack without a write-back";
      agent[a].state[m.line] := L_I;
      undefine agent[a].data[m.line];
      agent[a].op := G_IDLE;
      undefine agent[a].line;
    case FwdRvkO, FwdReqOdata:
      switch agent[a].state[m.line]
      case L_O, L_WB:
        if m.kind = FwdRvkO then
          Answer(a, FwdRvkO, m.line, a);
        else
          Answer(a, FwdReqOdata, m.line, m.req);
        endif;
      case L_P:
        assert !agent[a].deferred "second deferred forward";
        agent[a].deferred := true;
        agent[a].deferType := m.kind;
        if m.kind = FwdReqOdata then agent[a].deferReq := m.req; endif;
      else
        error "owner forward to a requester that owns nothing";
      endswitch;
    else
      error "forward the requester does not expect";
    endswitch;
  endrule;

  rule "requester takes a response from the home"
    toAgentRsp[a].count > 0
  ==>
  begin
    TakeResponse(a, toAgentRsp[a]);
  endrule;

  rule "requester takes a response from the old owner"
    peerRsp[a].count > 0
  ==>
  begin
    TakeResponse(a, peerRsp[a]);
  endrule;


  rule "requester answers a deferred forward"
    agent[a].op = G_OWN & agent[a].state[agent[a].line] = L_O & agent[a].deferred
    & ((agent[a].deferType = FwdRvkO & toHomeRsp[a].count < DEPTH)
       | (agent[a].deferType = FwdReqOdata & peerRsp[agent[a].deferReq].count < DEPTH))
  ==>
  begin
    if agent[a].deferType = FwdRvkO then
      Answer(a, FwdRvkO, agent[a].line, a);
    else
      Answer(a, FwdReqOdata, agent[a].line, agent[a].deferReq);
    endif;
    agent[a].op := G_IDLE;
    undefine agent[a].line;
    undefine agent[a].deferred;
    undefine agent[a].deferType;
    undefine agent[a].deferReq;
  endrule;
endruleset;

-- Drain check

function Quiescent(): boolean;
begin
  return (forall s: Stage do !pipe[s].valid endforall)
    & (forall e: EntryId do !tsb[e].valid endforall)
    & (forall a: Agent do
         !ingress[a].valid & agent[a].op = G_IDLE
         & toAgentFwd[a].count = 0 & toAgentRsp[a].count = 0
         & toHomeRsp[a].count = 0 & peerRsp[a].count = 0
       endforall);
end;


rule "requesters stop issuing"
  !stopped
==>
begin
  stopped := true;
endrule;

rule "every request has retired"
  stopped & Quiescent()
==>
begin
endrule;

-- Start

ruleset narrow: boolean; only: Way do
startstate "reset"
begin
  for s: Stage do
    undefine pipe[s];
    pipe[s].valid := false;
  endfor;
  for e: EntryId do
    undefine tsb[e];
    tsb[e].valid := false;
  endfor;
  for w: Way do
    permitted[w] := !narrow | w = only;
    tagValid[w] := false;
    undefine tagLine[w];
    dirOwned[w] := false;
    undefine dirOwner[w];
    undefine dataArray[w];
  endfor;
  for l: Line do
    mem[l] := 0;
    latest[l] := 0;
  endfor;
  stopped := false;
  for a: Agent do
    ingress[a].valid := false;
    undefine ingress[a].req;
    undefine toAgentFwd[a];
    toAgentFwd[a].count := 0;
    undefine toAgentRsp[a];
    toAgentRsp[a].count := 0;
    undefine toHomeRsp[a];
    toHomeRsp[a].count := 0;
    undefine peerRsp[a];
    peerRsp[a].count := 0;
    undefine agent[a];
    for l: Line do agent[a].state[l] := L_I; endfor;
    agent[a].op := G_IDLE;
  endfor;
end;
endruleset;

-- Properties


invariant "one owner entry per line"
  forall l: Line do
    forall e: EntryId do
      forall f: EntryId do
        (Holds(e, l) & Holds(f, l)) -> e = f
      endforall
    endforall
  endforall;

invariant "a way holds at most one line"
  forall v: Way do
    forall w: Way do
      (v != w & tagValid[v] & tagValid[w]) -> tagLine[v] != tagLine[w]
    endforall
  endforall;

invariant "at most one owner per line"
  forall l: Line do
    forall a: Agent do
      forall b: Agent do
        (agent[a].state[l] = L_O & agent[b].state[l] = L_O) -> a = b
      endforall
    endforall
  endforall;

invariant "an owner holds the latest version"
  forall l: Line do
    forall a: Agent do
      agent[a].state[l] = L_O -> agent[a].data[l] = latest[l]
    endforall
  endforall;

invariant "no update is lost"
  Quiescent() ->
  forall l: Line do
    (exists w: Way do tagValid[w] & tagLine[w] = l & !dirOwned[w] & dataArray[w] != latest[l] endexists)
    | (!(exists w: Way do tagValid[w] & tagLine[w] = l endexists) & mem[l] != latest[l])
    | (exists w: Way do tagValid[w] & tagLine[w] = l & dirOwned[w] & agent[dirOwner[w]].state[l] != L_O endexists)
    | (exists a: Agent do agent[a].state[l] = L_O
         & !(exists w: Way do tagValid[w] & tagLine[w] = l & dirOwned[w] & dirOwner[w] = a endexists) endexists)
    -> false
  endforall;
