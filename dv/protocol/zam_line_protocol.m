const
  NUM_LINES: 2;
  UNIT_OPS: 4;                  -- ops arriving at the unit, on any line
  CA_ACQUIRES: 1;               -- acquisitions by each caching agent, of any line
  HOME_RECALLS: 2;              -- recalls the home node sends of its own accord
  RECALL_ENTRIES: 2;
  READ_MSHRS: 2;
  PENDING_WRITE_BACKS: 2;
  MAX_VALUE: 6;                 -- UNIT_OPS + 2 * CA_ACQUIRES

  -- Design switches, true in the design. Each one false shows a counterexample.
  RECALL_HOLDS_READ: true;      -- no ReadUnique of a line from recall acceptance to response
  FIRST_PASS_OWED: true;        -- first group after a fill issues even under a recall

type
  LineId: scalarset(NUM_LINES);
  CaId: scalarset(2);
  EntryId: scalarset(RECALL_ENTRIES);
  Count: 0..UNIT_OPS;
  Value: 0..MAX_VALUE;

  SlotState: enum {SlotInvalid, SlotNeedFill, SlotWaitBeat0, SlotWaitLast, SlotValid};
  RecallState: enum {RecallDrain, RecallWaitAck, RecallRespond};
  RecallStatus: enum {NotPresent, WrittenBack};
  DirState: enum {DirFree, DirUnit, DirGrant, DirCa};
  FillState: enum {FillIdle, FillBeat0, FillLast, FillLastSent};
  CaState: enum {CaInvalid, CaRequested, CaModified};

  UnitLine: record
    slot: SlotState;
    data: Value;                -- while the slot is valid
    firstOwed: boolean;
    passed: boolean;            -- an op completed in this acquisition
    recalled: boolean;          -- recall of the held line accepted, not read out yet
    pending: boolean;           -- address in the pending-write-back table
    chain: Count;               -- ops waiting, in arrival order
    requeued: 0..2;             -- recalls that sent the waiting chain back to need-fill
  end;

  RecallEntry: record
    valid: boolean;
    line: LineId;
    state: RecallState;
    status: RecallStatus;
  end;

  HomeLine: record
    memory: Value;
    dir: DirState;
    owner: CaId;                -- DirGrant and DirCa
    unitWaiting: boolean;       -- ReadUnique accepted, fill not started
    fill: FillState;
    caWaiting: boolean;         -- caching-agent request accepted, not granted
    requester: CaId;
    recallOut: boolean;
    fillInRecall: boolean;      -- a ReadUnique was accepted while the recall was out
    snoopOut: boolean;
    ackOwed: boolean;
  end;

  CachingLine: record
    state: CaState;
    data: Value;
  end;

  LineMessage: record
    valid: boolean;
    line: LineId;
  end;

  DataMessage: record
    valid: boolean;
    line: LineId;
    last: boolean;
    data: Value;
  end;

var
  unit: array [LineId] of UnitLine;
  recall: array [EntryId] of RecallEntry;
  home: array [LineId] of HomeLine;
  agent: array [CaId] of array [LineId] of CachingLine;
  done: array [LineId] of Value;          -- updates applied by anyone
  opsLeft: 0..UNIT_OPS;
  homeRecallsLeft: 0..HOME_RECALLS;
  acquiresLeft: array [CaId] of 0..CA_ACQUIRES;

  -- Each valid/ready channel holds one message. A handshake that changes
  -- state on both sides is one rule.
  lrq: LineMessage;
  lrd: DataMessage;
  lwr: DataMessage;
  lwa: LineMessage;
  rcq: LineMessage;
  caReq: array [CaId] of LineMessage;
  caGrant: array [CaId] of DataMessage;
  caSnoop: array [CaId] of LineMessage;
  caSnoopRsp: array [CaId] of DataMessage;

-- HELPERS

procedure ClearLine(var m: LineMessage);
begin
  m.valid := false;
  undefine m.line;
end;

procedure ClearData(var m: DataMessage);
begin
  m.valid := false;
  undefine m.line;
  undefine m.last;
  undefine m.data;
end;

procedure SendData(var m: DataMessage; l: LineId; last: boolean; d: Value);
begin
  m.valid := true;
  m.line := l;
  m.last := last;
  m.data := d;
end;

function RecallOf(l: LineId): boolean;
begin
  for e: EntryId do
    if recall[e].valid & recall[e].line = l then
      return true;
    end;
  end;
  return false;
end;

function ReadsInFlight(): 0..NUM_LINES;
var n: 0..NUM_LINES;
begin
  n := 0;
  for l: LineId do
    if unit[l].slot = SlotWaitBeat0 | unit[l].slot = SlotWaitLast then
      n := n + 1;
    end;
  end;
  return n;
end;

function PendingCount(): 0..NUM_LINES;
var n: 0..NUM_LINES;
begin
  n := 0;
  for l: LineId do
    if unit[l].pending then
      n := n + 1;
    end;
  end;
  return n;
end;

procedure ApplyOp(l: LineId; var d: Value);
begin
  assert d = done[l] "op read a stale value";
  d := d + 1;
  done[l] := done[l] + 1;
end;

-- UNIT

ruleset l: LineId do

  rule "unit op arrives"
    opsLeft > 0
  ==>
  begin
    opsLeft := opsLeft - 1;
    unit[l].chain := unit[l].chain + 1;
    if unit[l].slot = SlotInvalid then
      unit[l].slot := SlotNeedFill;
    end;
  end;

  rule "unit issues ReadUnique"
    unit[l].slot = SlotNeedFill & !unit[l].pending & !lrq.valid
    & ReadsInFlight() < READ_MSHRS
    & (!RECALL_HOLDS_READ | !RecallOf(l))
  ==>
  begin
    lrq.valid := true;
    lrq.line := l;
    unit[l].slot := SlotWaitBeat0;
  end;

  -- One rule issues the head op and completes it.
  rule "unit completes op"
    unit[l].slot = SlotValid & unit[l].chain > 0
    & (!unit[l].recalled | unit[l].firstOwed)
  ==>
  begin
    ApplyOp(l, unit[l].data);
    unit[l].chain := unit[l].chain - 1;
    unit[l].passed := true;
    unit[l].firstOwed := false;
    if unit[l].chain = 0 then
      unit[l].requeued := 0;
    end;
  end;

  -- Victim choice of an idle line, for a miss on another line of the set.
  rule "unit evicts line"
    unit[l].slot = SlotValid & unit[l].chain = 0 & !unit[l].recalled
    & !unit[l].pending & !lwr.valid & PendingCount() < PENDING_WRITE_BACKS
  ==>
  begin
    assert unit[l].passed "acquisition ended without an op";
    SendData(lwr, l, true, unit[l].data);
    unit[l].pending := true;
    unit[l].slot := SlotInvalid;
    undefine unit[l].data;
    unit[l].passed := false;
  end;

end;

ruleset e: EntryId do

  rule "unit accepts recall"
    rcq.valid & !recall[e].valid
  ==>
  var l: LineId;
  begin
    l := rcq.line;
    assert !RecallOf(l) "second recall of a line";
    cover "recall after last fill beat" unit[l].slot = SlotValid & unit[l].firstOwed;
    cover "recall hits pending write-back" unit[l].pending;
    cover "recall while ReadUnique waits on lrq" lrq.valid & lrq.line = l;
    cover "recall while fill in flight" unit[l].slot = SlotWaitBeat0 & home[l].fill != FillIdle;
    recall[e].valid := true;
    recall[e].line := l;
    if unit[l].slot = SlotValid then
      recall[e].state := RecallDrain;
      unit[l].recalled := true;
    elsif unit[l].pending then
      recall[e].state := RecallWaitAck;
    else
      recall[e].state := RecallRespond;
      recall[e].status := NotPresent;
    end;
    ClearLine(rcq);
  end;

  rule "unit reads out recalled line"
    recall[e].valid & recall[e].state = RecallDrain
    & !unit[recall[e].line].firstOwed & !lwr.valid
  ==>
  var l: LineId;
  begin
    l := recall[e].line;
    assert unit[l].passed "acquisition ended without an op";
    assert PendingCount() < PENDING_WRITE_BACKS "pending-write-back table full";
    SendData(lwr, l, true, unit[l].data);
    if unit[l].chain > 0 & unit[l].requeued < 2 then
      unit[l].requeued := unit[l].requeued + 1;
    end;
    cover "second recall against a waiting chain" unit[l].requeued = 2;
    unit[l].pending := true;
    unit[l].recalled := false;
    unit[l].passed := false;
    undefine unit[l].data;
    if unit[l].chain > 0 then
      unit[l].slot := SlotNeedFill;
    else
      unit[l].slot := SlotInvalid;
    end;
    recall[e].state := RecallWaitAck;
  end;

end;

rule "unit accepts fill beat"
  lrd.valid
==>
var l: LineId;
begin
  l := lrd.line;
  if !lrd.last then
    if unit[l].slot != SlotWaitBeat0 then
      error "unexpected first fill beat";
    end;
    unit[l].slot := SlotWaitLast;
  else
    if unit[l].slot != SlotWaitLast | home[l].fill != FillLastSent then
      error "unexpected last fill beat";
    end;
    assert unit[l].chain > 0 "fill without a chain";
    unit[l].slot := SlotValid;
    unit[l].data := lrd.data;
    unit[l].firstOwed := FIRST_PASS_OWED;
    unit[l].passed := false;
    home[l].fill := FillIdle;
    home[l].dir := DirUnit;
  end;
  ClearData(lrd);
end;

rule "unit accepts write-back acknowledge"
  lwa.valid
==>
var l: LineId;
begin
  l := lwa.line;
  if !unit[l].pending then
    error "unexpected write-back acknowledge";
  end;
  unit[l].pending := false;
  for e: EntryId do
    if recall[e].valid & recall[e].line = l & recall[e].state = RecallWaitAck then
      recall[e].state := RecallRespond;
      recall[e].status := WrittenBack;
    end;
  end;
  ClearLine(lwa);
end;

-- HOME NODE AND LLC

ruleset l: LineId do

  rule "home accepts ReadUnique"
    lrq.valid & lrq.line = l
  ==>
  begin
    if home[l].dir = DirUnit | home[l].unitWaiting | home[l].fill != FillIdle then
      error "unexpected ReadUnique";
    end;
    home[l].unitWaiting := true;
    if home[l].recallOut then
      home[l].fillInRecall := true;
    end;
    ClearLine(lrq);
  end;

  rule "home starts fill"
    home[l].unitWaiting & home[l].dir = DirFree & !home[l].snoopOut
  ==>
  begin
    home[l].unitWaiting := false;
    home[l].fill := FillBeat0;
  end;

  rule "home sends first fill beat"
    home[l].fill = FillBeat0 & !lrd.valid
  ==>
  begin
    SendData(lrd, l, false, 0);
    undefine lrd.data;
    home[l].fill := FillLast;
  end;

  rule "home sends last fill beat"
    home[l].fill = FillLast & !lrd.valid
  ==>
  begin
    SendData(lrd, l, true, home[l].memory);
    home[l].fill := FillLastSent;
  end;

  rule "home accepts write-back"
    lwr.valid & lwr.line = l
  ==>
  begin
    if home[l].dir != DirUnit | home[l].ackOwed then
      error "unexpected write-back";
    end;
    cover "write-back crosses recall" home[l].recallOut;
    home[l].memory := lwr.data;
    home[l].dir := DirFree;
    home[l].ackOwed := true;
    ClearData(lwr);
  end;

  rule "home sends write-back acknowledge"
    home[l].ackOwed & !lwa.valid
  ==>
  begin
    lwa.valid := true;
    lwa.line := l;
    home[l].ackOwed := false;
  end;

  rule "home recalls for itself"
    home[l].dir = DirUnit & !home[l].recallOut & !home[l].caWaiting
    & homeRecallsLeft > 0 & !rcq.valid
  ==>
  begin
    rcq.valid := true;
    rcq.line := l;
    home[l].recallOut := true;
    home[l].fillInRecall := false;
    homeRecallsLeft := homeRecallsLeft - 1;
  end;

  rule "home recalls for a caching agent"
    home[l].caWaiting & home[l].dir = DirUnit & !home[l].recallOut & !rcq.valid
  ==>
  begin
    rcq.valid := true;
    rcq.line := l;
    home[l].recallOut := true;
    home[l].fillInRecall := false;
  end;

  -- The home node takes a "written back" response as the release of the
  -- line and does not look at fills it served while the recall was out.
  ruleset e: EntryId do
    rule "home accepts recall response"
      recall[e].valid & recall[e].line = l & recall[e].state = RecallRespond
    ==>
    begin
      if !home[l].recallOut then
        error "unexpected recall response";
      end;
      home[l].recallOut := false;
      cover "not present with a fill served during the recall"
        recall[e].status = NotPresent & home[l].fillInRecall;
      if recall[e].status = WrittenBack then
        home[l].dir := DirFree;
      elsif !home[l].fillInRecall & home[l].dir != DirFree then
        error "not present while the home node sees the unit holding the line";
      end;
      home[l].fillInRecall := false;
      recall[e].valid := false;
      undefine recall[e].line;
      undefine recall[e].state;
      undefine recall[e].status;
    end;
  end;

  ruleset c: CaId do

    rule "home accepts caching-agent request"
      caReq[c].valid & caReq[c].line = l & !home[l].caWaiting
    ==>
    begin
      if (home[l].dir = DirCa | home[l].dir = DirGrant) & home[l].owner = c then
        error "request from the owner";
      end;
      home[l].caWaiting := true;
      home[l].requester := c;
      ClearLine(caReq[c]);
    end;

    rule "home grants caching agent"
      home[l].caWaiting & home[l].requester = c & home[l].dir = DirFree
      & home[l].fill = FillIdle & !home[l].recallOut & !home[l].snoopOut
      & !caGrant[c].valid
    ==>
    begin
      SendData(caGrant[c], l, true, home[l].memory);
      home[l].dir := DirGrant;
      home[l].owner := c;
      home[l].caWaiting := false;
      undefine home[l].requester;
    end;

    rule "home snoops caching agent"
      home[l].dir = DirCa & home[l].owner = c & !home[l].snoopOut
      & (home[l].unitWaiting | home[l].caWaiting) & !caSnoop[c].valid
    ==>
    begin
      caSnoop[c].valid := true;
      caSnoop[c].line := l;
      home[l].snoopOut := true;
    end;

    rule "home accepts snoop response"
      caSnoopRsp[c].valid & caSnoopRsp[c].line = l
    ==>
    begin
      if !home[l].snoopOut | home[l].dir != DirCa | home[l].owner != c then
        error "unexpected snoop response";
      end;
      home[l].memory := caSnoopRsp[c].data;
      home[l].dir := DirFree;
      undefine home[l].owner;
      home[l].snoopOut := false;
      ClearData(caSnoopRsp[c]);
    end;

  end;

end;

-- CACHING AGENTS

ruleset c: CaId; l: LineId do

  rule "agent requests line"
    agent[c][l].state = CaInvalid & acquiresLeft[c] > 0 & !caReq[c].valid
    & !caSnoopRsp[c].valid
  ==>
  begin
    caReq[c].valid := true;
    caReq[c].line := l;
    agent[c][l].state := CaRequested;
    acquiresLeft[c] := acquiresLeft[c] - 1;
  end;

  -- The agent writes the line once when the grant arrives.
  rule "agent accepts grant"
    caGrant[c].valid & caGrant[c].line = l
  ==>
  begin
    if agent[c][l].state != CaRequested | home[l].dir != DirGrant | home[l].owner != c then
      error "unexpected grant";
    end;
    agent[c][l].state := CaModified;
    agent[c][l].data := caGrant[c].data;
    ApplyOp(l, agent[c][l].data);
    home[l].dir := DirCa;
    ClearData(caGrant[c]);
  end;

  rule "agent accepts snoop"
    caSnoop[c].valid & caSnoop[c].line = l & !caSnoopRsp[c].valid
  ==>
  begin
    if agent[c][l].state != CaModified then
      error "unexpected snoop";
    end;
    SendData(caSnoopRsp[c], l, true, agent[c][l].data);
    agent[c][l].state := CaInvalid;
    undefine agent[c][l].data;
    ClearLine(caSnoop[c]);
  end;

end;

-- PROPERTIES

function Writers(l: LineId): 0..3;
var n: 0..3;
begin
  n := 0;
  if unit[l].slot = SlotValid then
    n := n + 1;
  end;
  for c: CaId do
    if agent[c][l].state = CaModified then
      n := n + 1;
    end;
  end;
  return n;
end;

function ChannelsEmpty(): boolean;
begin
  if lrq.valid | lrd.valid | lwr.valid | lwa.valid | rcq.valid then
    return false;
  end;
  for c: CaId do
    if caReq[c].valid | caGrant[c].valid | caSnoop[c].valid | caSnoopRsp[c].valid then
      return false;
    end;
  end;
  for e: EntryId do
    if recall[e].valid then
      return false;
    end;
  end;
  return true;
end;

-- An agent that holds every line is owed nothing.
function AllOpsDone(): boolean;
begin
  if opsLeft > 0 then
    return false;
  end;
  for l: LineId do
    if unit[l].chain > 0 then
      return false;
    end;
  end;
  for c: CaId do
    for l: LineId do
      if agent[c][l].state = CaRequested
         | (acquiresLeft[c] > 0 & agent[c][l].state = CaInvalid) then
        return false;
      end;
    end;
  end;
  return true;
end;

function Quiet(): boolean;
begin
  if !ChannelsEmpty() | !AllOpsDone() then
    return false;
  end;
  for l: LineId do
    if home[l].unitWaiting | home[l].caWaiting | home[l].fill != FillIdle
       | home[l].recallOut | home[l].snoopOut | home[l].ackOwed | unit[l].pending then
      return false;
    end;
  end;
  return true;
end;

function DoneTotal(): 0..MAX_VALUE * NUM_LINES;
var n: 0..MAX_VALUE * NUM_LINES;
begin
  n := 0;
  for l: LineId do
    n := n + done[l];
  end;
  return n;
end;

-- Every acquisition by an agent writes the line once.
function AgentOps(): 0..2 * CA_ACQUIRES;
var n: 0..2 * CA_ACQUIRES;
begin
  n := 0;
  for c: CaId do
    n := n + CA_ACQUIRES - acquiresLeft[c];
  end;
  return n;
end;

function CurrentValue(l: LineId): Value;
begin
  if unit[l].slot = SlotValid then
    return unit[l].data;
  end;
  for c: CaId do
    if agent[c][l].state = CaModified then
      return agent[c][l].data;
    end;
  end;
  return home[l].memory;
end;

rule "quiet"
  Quiet()
==>
begin
end;

invariant "single writer"
  forall l: LineId do Writers(l) <= 1 end;

invariant "home node knows the holder"
  forall l: LineId do
    (unit[l].slot = SlotValid -> home[l].dir = DirUnit)
    & forall c: CaId do
      agent[c][l].state = CaModified -> (home[l].dir = DirCa & home[l].owner = c)
    end
  end;

invariant "held data is current"
  forall l: LineId do
    (unit[l].slot = SlotValid -> unit[l].data = done[l])
    & forall c: CaId do agent[c][l].state = CaModified -> agent[c][l].data = done[l] end
  end;

invariant "final data"
  Quiet() -> (forall l: LineId do CurrentValue(l) = done[l] end)
             & DoneTotal() = UNIT_OPS + AgentOps();

liveness "every op completes"
  AllOpsDone();

startstate
begin
  for l: LineId do
    unit[l].slot := SlotInvalid;
    undefine unit[l].data;
    unit[l].firstOwed := false;
    unit[l].passed := false;
    unit[l].recalled := false;
    unit[l].pending := false;
    unit[l].chain := 0;
    unit[l].requeued := 0;

    home[l].memory := 0;
    home[l].dir := DirFree;
    undefine home[l].owner;
    home[l].unitWaiting := false;
    home[l].fill := FillIdle;
    home[l].caWaiting := false;
    undefine home[l].requester;
    home[l].recallOut := false;
    home[l].fillInRecall := false;
    home[l].snoopOut := false;
    home[l].ackOwed := false;

    done[l] := 0;

    for c: CaId do
      agent[c][l].state := CaInvalid;
      undefine agent[c][l].data;
    end;
  end;

  opsLeft := UNIT_OPS;
  homeRecallsLeft := HOME_RECALLS;
  for c: CaId do
    acquiresLeft[c] := CA_ACQUIRES;
  end;

  for e: EntryId do
    recall[e].valid := false;
    undefine recall[e].line;
    undefine recall[e].state;
    undefine recall[e].status;
  end;

  ClearLine(lrq);
  ClearData(lrd);
  ClearData(lwr);
  ClearLine(lwa);
  ClearLine(rcq);
  for c: CaId do
    ClearLine(caReq[c]);
    ClearData(caGrant[c]);
    ClearLine(caSnoop[c]);
    ClearData(caSnoopRsp[c]);
  end;
end;
