const
  NUM_WAYS: 2;
  NUM_LINES: 3;
  UNIT_OPS: 4;                  -- requests arriving at the unit
  HOME_RECALLS: 2;              -- recalls the home node sends
  OTHER_WRITES: 1;              -- writes by another agent between recall and reacquire
  RECALL_ENTRIES: 1;
  READ_MSHRS: 2;
  PENDING_WRITE_BACKS: 2;
  MAX_VALUE: 5;                 -- UNIT_OPS + OTHER_WRITES

  -- Design switches, true in the design. Each one false shows a counterexample.
  RECALL_HOLDS_READ: true;      -- no ReadUnique of a line from recall acceptance to response
  FIRST_PASS_OWED: true;        -- first group after a fill issues even under a recall
  OWED_AT_LAST_BEAT: true;      -- owed bit set at the last fill beat, not at slot valid
  PASSES_MAKE_WAY_BUSY: true;   -- passes in flight block victim choice and readout
  FILL_WAITS_FOR_READOUT: true; -- fill words wait for the victim readout
  VICTIM_ENTERS_TABLE: true;    -- victim address enters the table at choice, not at readout
  RELEASE_CLASH_RETRIES: true;  -- a hit on a slot released without refill does not move to A3
  REFILL_AT_RELEASE: true;      -- refill from the busy state of the release cycle
  ISSUE_WAITS_FOR_RELEASE: true; -- a handed-over slot issues nothing until its release
  CHOICE_BEFORE_RECALL: true;   -- a victim choice in a recall's acceptance cycle evicts first
  ACK_SEES_NEW_RECALL: true;    -- an acknowledge completes a recall accepted in its cycle

  -- Pipeline stages from issue: bank read, execute, write.
  STAGE_READ: 0;
  STAGE_EXECUTE: 1;
  STAGE_WRITE: 2;

  -- Home-side events
  HOME_IDLE: 0;
  HOME_RECALL: 1;               -- + line
  HOME_RESPONSE: HOME_RECALL + NUM_LINES;   -- + recall entry
  HOME_OTHER: HOME_RESPONSE + RECALL_ENTRIES;  -- + line
  HOME_EVENTS: HOME_OTHER + NUM_LINES;

  -- Line-port events and requests
  PORT_IDLE: 0;
  PORT_LAST_BEAT: 1;            -- + MSHR
  PORT_WRITE_BACK: PORT_LAST_BEAT + READ_MSHRS;  -- + line, write-back reaches the LLC
  PORT_ACK: PORT_WRITE_BACK + NUM_LINES;         -- + line
  PORT_ARRIVE: PORT_ACK + NUM_LINES;             -- + line, request at A2
  PORT_EVENTS: PORT_ARRIVE + NUM_LINES;

  -- Bank ports taken by other traffic
  BANKS_FREE: 0;
  BANKS_NO_READOUT: 1;
  BANKS_NO_FILL: 2;

type
  WayId: 0..NUM_WAYS - 1;
  LineId: 0..NUM_LINES - 1;
  EntryId: 0..RECALL_ENTRIES - 1;
  MshrId: 0..READ_MSHRS - 1;
  StageId: 0..2;
  Count: 0..UNIT_OPS;
  Value: 0..MAX_VALUE;
  HomeEvent: 0..HOME_EVENTS - 1;
  PortEvent: 0..PORT_EVENTS - 1;

  -- Data carries the line it belongs to so that misplaced words are seen.
  Word: record
    line: LineId;
    value: Value;
  end;

  SlotState: enum {SlotInvalid, SlotNeedFill, SlotFilling, SlotStaged, SlotValid};
  Table: enum {TableFree, TableVictim, TableRecall};
  RecallState: enum {RecallDrain, RecallWaitAck, RecallRespond};
  RecallStatus: enum {NotPresent, WrittenBack};
  DirState: enum {DirFree, DirUnit};

  Slot: record
    state: SlotState;
    tag: LineId;
    bank: Word;                 -- line data in the banks
    staged: Word;               -- fill staging, from the last beat to the fill write
    victimOut: boolean;         -- victim readout still owed
    victim: LineId;
    passes: 0..3;               -- passes between issue and the write stage
    firstOwed: boolean;
    passed: boolean;            -- a pass completed in this acquisition
  end;

  Pass: record
    valid: boolean;
    way: WayId;
    line: LineId;
    seq: Count;
    result: Word;               -- from execute on
  end;

  Mshr: record
    valid: boolean;
    way: WayId;
    line: LineId;
  end;

  RecallEntry: record
    valid: boolean;
    line: LineId;
    state: RecallState;
    way: WayId;                 -- RecallDrain
    status: RecallStatus;       -- RecallRespond
  end;

  HomeLine: record
    memory: Value;
    dir: DirState;
    recallOut: boolean;
    fillInRecall: boolean;
    writeBack: boolean;         -- write-back on its way to the LLC
    carried: Word;
    ackOwed: boolean;
  end;

var
  slot: array [WayId] of Slot;
  pipe: array [StageId] of Pass;
  mshr: array [MshrId] of Mshr;
  recall: array [EntryId] of RecallEntry;
  table: array [LineId] of Table;
  home: array [LineId] of HomeLine;

  appended: array [LineId] of Count;    -- ops linked into a chain
  issued: array [LineId] of Count;
  held: boolean;                         -- op waiting in A2
  heldLine: LineId;
  linking: boolean;                      -- op in A3, linked at the end of the cycle
  linkLine: LineId;
  linkWay: WayId;
  rcqValid: boolean;
  rcqLine: LineId;
  releasing: boolean;                    -- release in the cycle after the handoff
  releaseWay: WayId;
  releaseRefill: boolean;                -- taken at the handoff without REFILL_AT_RELEASE

  opsLeft: 0..UNIT_OPS;
  recallsLeft: 0..HOME_RECALLS;
  othersLeft: 0..OTHER_WRITES;
  done: array [LineId] of Value;        -- updates applied by anyone
  resting: boolean;
  homeEvent: HomeEvent;                 -- home-side event of the coming cycle
  banks: BANKS_FREE..BANKS_NO_FILL;     -- bank ports of the coming cycle

-- QUERIES

function ChainLength(w: WayId): Count;
begin
  if slot[w].state = SlotInvalid then
    return 0;
  end;
  return appended[slot[w].tag] - issued[slot[w].tag];
end;

function InFlight(l: LineId): 0..3;
var n: 0..3;
begin
  n := 0;
  for s: StageId do
    if pipe[s].valid & pipe[s].line = l then
      n := n + 1;
    end;
  end;
  return n;
end;

function NotExecuted(l: LineId): 0..2;
var n: 0..2;
begin
  n := 0;
  for s: StageId do
    if s != STAGE_WRITE & pipe[s].valid & pipe[s].line = l then
      n := n + 1;
    end;
  end;
  return n;
end;

function Holds(w: WayId; l: LineId): boolean;
begin
  return (slot[w].state = SlotStaged | slot[w].state = SlotValid) & slot[w].tag = l;
end;

function UnitHolds(l: LineId): boolean;
begin
  for w: WayId do
    if Holds(w, l) then
      return true;
    end;
  end;
  return false;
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

function DrainOn(w: WayId): boolean;
begin
  for e: EntryId do
    if recall[e].valid & recall[e].state = RecallDrain & recall[e].way = w then
      return true;
    end;
  end;
  return false;
end;

function FreeEntry(): boolean;
begin
  for e: EntryId do
    if !recall[e].valid then
      return true;
    end;
  end;
  return false;
end;

function VictimEntries(): 0..NUM_LINES;
var n: 0..NUM_LINES;
begin
  n := 0;
  for l: LineId do
    if table[l] = TableVictim then
      n := n + 1;
    end;
  end;
  for w: WayId do
    if slot[w].victimOut & table[slot[w].victim] = TableFree then
      n := n + 1;
    end;
  end;
  return n;
end;

function TableEntries(): 0..NUM_LINES;
var n: 0..NUM_LINES;
begin
  n := 0;
  for l: LineId do
    if table[l] != TableFree then
      n := n + 1;
    end;
  end;
  return n;
end;

function Filling(l: LineId): boolean;
begin
  for m: MshrId do
    if mshr[m].valid & mshr[m].line = l then
      return true;
    end;
  end;
  return false;
end;

-- A slot issues while its head group is ready. A recall blocks it unless
-- the first pass is still owed.
function Ready(w: WayId): boolean;
begin
  if slot[w].state != SlotValid | ChainLength(w) = 0 then
    return false;
  end;
  if DrainOn(w) & !(FIRST_PASS_OWED & slot[w].firstOwed) then
    return false;
  end;
  if ISSUE_WAITS_FOR_RELEASE & releasing & releaseWay = w then
    return false;
  end;
  return true;
end;

function Lookup(l: LineId; var w: WayId): boolean;
begin
  for v: WayId do
    if slot[v].state != SlotInvalid & slot[v].tag = l then
      w := v;
      return true;
    end;
  end;
  return false;
end;

-- A way is busy while it has a chain, a pass in flight, a fill, a recall or
-- a readout, and until its recall release. The op in A3 counts as a chain of
-- its slot.
function Busy(w: WayId): boolean;
begin
  return slot[w].state = SlotNeedFill | slot[w].state = SlotFilling
         | slot[w].state = SlotStaged | ChainLength(w) > 0
         | (linking & linkWay = w)
         | (PASSES_MAKE_WAY_BUSY & slot[w].passes > 0)
         | DrainOn(w) | (releasing & releaseWay = w) | slot[w].victimOut;
end;

-- Recall readout of a drained slot. Without the owed bit the slot must be
-- valid and drained.
function ReadoutReady(e: EntryId): boolean;
var w: WayId;
begin
  if !recall[e].valid | recall[e].state != RecallDrain then
    return false;
  end;
  w := recall[e].way;
  if slot[w].passes > 0 then
    return false;
  end;
  if FIRST_PASS_OWED then
    return !slot[w].firstOwed;
  end;
  return slot[w].state = SlotValid;
end;

function HomeLegal(h: HomeEvent): boolean;
var l: LineId;
var e: EntryId;
begin
  if h = HOME_IDLE then
    return true;
  elsif h < HOME_RESPONSE then
    l := h - HOME_RECALL;
    return !rcqValid & home[l].dir = DirUnit & !home[l].recallOut & recallsLeft > 0;
  elsif h < HOME_OTHER then
    e := h - HOME_RESPONSE;
    return recall[e].valid & recall[e].state = RecallRespond;
  else
    l := h - HOME_OTHER;
    return othersLeft > 0 & home[l].dir = DirFree & !home[l].recallOut & !Filling(l);
  end;
end;

function PortLegal(p: PortEvent): boolean;
var l: LineId;
var m: MshrId;
begin
  if p = PORT_IDLE then
    return true;
  elsif p < PORT_WRITE_BACK then
    m := p - PORT_LAST_BEAT;
    return mshr[m].valid;
  elsif p < PORT_ACK then
    l := p - PORT_WRITE_BACK;
    return home[l].writeBack;
  elsif p < PORT_ARRIVE then
    l := p - PORT_ACK;
    return home[l].ackOwed;
  else
    return opsLeft > 0 & !held;
  end;
end;

function Bubble(): boolean;
begin
  for e: EntryId do
    if ReadoutReady(e) & pipe[STAGE_READ].valid then
      return true;
    end;
  end;
  for w: WayId do
    if DrainOn(w) & (slot[w].state = SlotStaged | slot[w].victimOut) then
      return true;
    end;
  end;
  return false;
end;

-- iw names the issue winner. The owed slot wins.
function IssueLegal(iw: WayId): boolean;
var anyReady: boolean;
var anyOwed: boolean;
begin
  anyReady := false;
  anyOwed := false;
  for w: WayId do
    if Ready(w) then
      anyReady := true;
      if slot[w].firstOwed then
        anyOwed := true;
      end;
    end;
  end;
  if !anyReady | Bubble() then
    return iw = 0;
  end;
  return Ready(iw) & (!anyOwed | slot[iw].firstOwed);
end;

function DrainWay(l: LineId; var w: WayId): boolean;
begin
  if table[l] != TableFree then
    return false;
  end;
  if !Lookup(l, w) then
    return false;
  end;
  return Holds(w, l);
end;

-- The op in A2 misses and finds a way it may take.
function Allocates(p: PortEvent; var w: WayId): boolean;
var l: LineId;
var v: WayId;
var found: boolean;
begin
  if held then
    l := heldLine;
  elsif p >= PORT_ARRIVE then
    l := p - PORT_ARRIVE;
  else
    return false;
  end;
  if Lookup(l, v) then
    return false;
  end;
  found := false;
  for x: WayId do
    if !found & !Busy(x) then
      found := true;
      w := x;
    end;
  end;
  if !found then
    return false;
  end;
  return true;
end;

-- vw names the way victim choice takes.
function VictimLegal(vw: WayId; p: PortEvent): boolean;
var w: WayId;
begin
  if !Allocates(p, w) then
    return vw = 0;
  end;
  return !Busy(vw);
end;

-- HELPERS

procedure ClearWord(var d: Word);
begin
  undefine d.line;
  undefine d.value;
end;

procedure ClearPass(var p: Pass);
begin
  p.valid := false;
  undefine p.way;
  undefine p.line;
  undefine p.seq;
  undefine p.result;
end;

procedure FreeSlot(w: WayId);
begin
  slot[w].state := SlotInvalid;
  undefine slot[w].tag;
  ClearWord(slot[w].bank);
  slot[w].firstOwed := false;
  slot[w].passed := false;
end;

procedure SendWriteBack(l: LineId; d: Word);
begin
  if !isundefined(d.line) then
    if d.line != l | d.value != done[l] then
      error "write-back carries stale or foreign data";
    end;
  else
    error "write-back of a slot without line data";
  end;
  assert !home[l].writeBack "second write-back of a line";
  home[l].writeBack := true;
  home[l].carried := d;
end;

-- ONE CLOCK CYCLE

-- The recall readout reads all banks in a cycle without a pass at the read
-- stage. Issue gives it a bubble when it is ready.
function RecallReadNow(var e: EntryId): boolean;
begin
  for x: EntryId do
    if ReadoutReady(x) & !pipe[STAGE_READ].valid then
      e := x;
      return true;
    end;
  end;
  return false;
end;

-- Victim readout and fill writes use bank ports the pipeline leaves free.
function VictimReadNow(w: WayId): boolean;
var e: EntryId;
begin
  return slot[w].victimOut & !RecallReadNow(e) & !pipe[STAGE_READ].valid
         & (!PASSES_MAKE_WAY_BUSY | slot[w].passes = 0);
end;

function FillNow(w: WayId): boolean;
begin
  return slot[w].state = SlotStaged & !pipe[STAGE_WRITE].valid
         & (!FILL_WAITS_FOR_READOUT | !slot[w].victimOut);
end;

-- Passes to other lines of the slice may take the ports a victim readout or
-- fill write would use, except under a recall, which forces them through.
-- Only a choice that holds one back is offered, so that a stuck state stays
-- a stuttering one.
function BanksLegal(b: BANKS_FREE..BANKS_NO_FILL): boolean;
begin
  if b = BANKS_FREE then
    return true;
  end;
  for w: WayId do
    if !DrainOn(w) & (b = BANKS_NO_READOUT & VictimReadNow(w)
                      | b = BANKS_NO_FILL & FillNow(w)) then
      return true;
    end;
  end;
  return false;
end;

-- The home node and the LLC are the environment. In each cycle at most one
-- home-side event happens, chosen here, and one line-port event or request,
-- chosen by the cycle itself.
ruleset h: HomeEvent; b: BANKS_FREE..BANKS_NO_FILL do
rule "before cycle"
  homeEvent = HOME_IDLE & banks = BANKS_FREE & (h != HOME_IDLE | b != BANKS_FREE)
  & HomeLegal(h) & BanksLegal(b)
==>
begin
  homeEvent := h;
  banks := b;
end;
end;

ruleset p: PortEvent; iw: WayId; vw: WayId do
rule "cycle"
  PortLegal(p) & IssueLegal(iw) & VictimLegal(vw, p)
==>
var
  h: HomeEvent;
  l: LineId;
  w: WayId;
  e: EntryId;
  m: MshrId;
  hit: boolean;
  doIssue: boolean;
  readEntry: EntryId;
  doRecallRead: boolean;
  recallData: Word;
  victimWay: WayId;
  doVictimRead: boolean;
  victimData: Word;
  fillWay: WayId;
  doFill: boolean;
  appendValid: boolean;
  appendLine: LineId;
  allocate: boolean;
  hitWay: WayId;
  refill: boolean;
  clash: boolean;
  acceptRecall: boolean;
  newEntry: EntryId;
  newState: RecallState;
  newWay: WayId;
  old: Word;
  takeWay: array [MshrId] of WayId;
  take: array [MshrId] of boolean;
  claimed: array [WayId] of boolean;
begin
  h := homeEvent;
  homeEvent := HOME_IDLE;

  -- BANK PORT USERS
  -- Readouts see the banks as they are at the start of the cycle.
  doRecallRead := RecallReadNow(readEntry);
  if doRecallRead then
    recallData := slot[recall[readEntry].way].bank;
  end;

  doVictimRead := false;
  for x: WayId do
    if !doVictimRead & VictimReadNow(x) & (banks != BANKS_NO_READOUT | DrainOn(x)) then
      doVictimRead := true;
      victimWay := x;
      victimData := slot[x].bank;
    end;
  end;

  doFill := false;
  for x: WayId do
    if !doFill & FillNow(x) & (banks != BANKS_NO_FILL | DrainOn(x)) then
      doFill := true;
      fillWay := x;
    end;
  end;

  banks := BANKS_FREE;

  doIssue := !Bubble() & Ready(iw);
  clash := false;

  -- RECALL ACCEPTANCE
  -- The lookup sees the state at the start of the cycle.
  if h >= HOME_RECALL & h < HOME_RESPONSE then
    rcqValid := true;
    rcqLine := h - HOME_RECALL;
    home[rcqLine].recallOut := true;
    home[rcqLine].fillInRecall := false;
    recallsLeft := recallsLeft - 1;
  end;
  acceptRecall := false;
  if rcqValid & FreeEntry() then
    acceptRecall := true;
    l := rcqLine;
    assert !RecallOf(l) "second recall of a line";
    for x: EntryId do
      if !recall[x].valid then
        newEntry := x;
      end;
    end;
    if table[l] != TableFree then
      newState := RecallWaitAck;
    elsif DrainWay(l, newWay) then
      newState := RecallDrain;
    else
      newState := RecallRespond;
    end;
    cover "recall hits pending write-back" newState = RecallWaitAck;
    cover "recall of victim before readout" newState = RecallWaitAck & !home[l].writeBack
                                            & !home[l].ackOwed;
    cover "recall while fill in flight" newState = RecallRespond & Filling(l);
    if newState = RecallDrain then
      cover "recall of staged fill" slot[newWay].state = SlotStaged;
      cover "recall with victim readout owed" slot[newWay].victimOut;
      cover "recall with passes in flight" slot[newWay].passes > 0;
    end;
  end;

  -- A2
  appendValid := false;
  if held then
    appendValid := true;
    appendLine := heldLine;
  elsif p >= PORT_ARRIVE then
    appendValid := true;
    appendLine := p - PORT_ARRIVE;
    opsLeft := opsLeft - 1;
  end;
  hit := false;
  allocate := false;
  if appendValid then
    hit := Lookup(appendLine, hitWay);
    if !hit & Allocates(p, w) then
      allocate := slot[vw].state != SlotValid
                  | VictimEntries() < PENDING_WRITE_BACKS - RECALL_ENTRIES;
    end;
  end;

  -- READ MSHRS
  -- A freed MSHR takes the next need-fill slot in the following cycle.
  for x: WayId do
    claimed[x] := false;
  end;
  for y: MshrId do
    take[y] := false;
    if !mshr[y].valid then
      for x: WayId do
        if !take[y] & !claimed[x] & slot[x].state = SlotNeedFill
           & table[slot[x].tag] = TableFree
           & (!RECALL_HOLDS_READ | !RecallOf(slot[x].tag)) then
          take[y] := true;
          takeWay[y] := x;
          claimed[x] := true;
        end;
      end;
    end;
  end;

  -- RMW PIPELINE
  if pipe[STAGE_WRITE].valid then
    w := pipe[STAGE_WRITE].way;
    slot[w].bank := pipe[STAGE_WRITE].result;
    slot[w].passes := slot[w].passes - 1;
    slot[w].passed := true;
  end;
  if pipe[STAGE_EXECUTE].valid then
    w := pipe[STAGE_EXECUTE].way;
    l := pipe[STAGE_EXECUTE].line;
    if pipe[STAGE_WRITE].valid & pipe[STAGE_WRITE].way = w then
      old := pipe[STAGE_WRITE].result;
    else
      old := slot[w].bank;
    end;
    if isundefined(old.line) then
      error "pass on a slot without line data";
    end;
    if old.line != l then
      error "pass read another line's data";
    end;
    if old.value != done[l] then
      error "pass read a stale value";
    end;
    if pipe[STAGE_EXECUTE].seq != issued[l] - NotExecuted(l) + 1 then
      error "ops on a line out of arrival order";
    end;
    done[l] := done[l] + 1;
    pipe[STAGE_EXECUTE].result.line := l;
    pipe[STAGE_EXECUTE].result.value := done[l];
  end;
  pipe[STAGE_WRITE] := pipe[STAGE_EXECUTE];
  pipe[STAGE_EXECUTE] := pipe[STAGE_READ];
  ClearPass(pipe[STAGE_READ]);
  if !pipe[STAGE_WRITE].valid then
    ClearPass(pipe[STAGE_WRITE]);
  end;
  if doIssue then
    l := slot[iw].tag;
    issued[l] := issued[l] + 1;
    pipe[STAGE_READ].valid := true;
    pipe[STAGE_READ].way := iw;
    pipe[STAGE_READ].line := l;
    pipe[STAGE_READ].seq := issued[l];
    slot[iw].passes := slot[iw].passes + 1;
    cover "owed pass under recall" DrainOn(iw) & slot[iw].firstOwed;
    slot[iw].firstOwed := false;
  end;

  -- RECALL RELEASE
  -- The slot handed over in the previous cycle is released now. The refill
  -- is taken from the busy state of this cycle, which counts an op that hit
  -- the slot in A2 in the handoff cycle and is now in A3. An op in A2 that
  -- hits the slot now is dropped from it when there is no refill.
  if releasing then
    w := releaseWay;
    if REFILL_AT_RELEASE then
      refill := ChainLength(w) > 0 | (linking & linkWay = w)
                | slot[w].passes > 0 | slot[w].firstOwed;
    else
      refill := releaseRefill;
    end;
    cover "op in A3 alone refills its slot at the release"
      linking & linkWay = w & ChainLength(w) = 0 & refill;
    if appendValid & hit & hitWay = w then
      cover "op in A2 hits a slot refilled in its release cycle" refill;
      cover "op in A2 loses its slot to the release" !refill;
      clash := RELEASE_CLASH_RETRIES & !refill;
    end;
    cover "recall release refills the slot" refill;
    if refill then
      slot[w].state := SlotNeedFill;
      ClearWord(slot[w].bank);
      ClearWord(slot[w].staged);
      slot[w].firstOwed := false;
      slot[w].passed := false;
    else
      FreeSlot(w);
      ClearWord(slot[w].staged);
    end;
    releasing := false;
    undefine releaseWay;
    undefine releaseRefill;
  end;

  -- READOUTS AND FILL WRITE
  -- The recall readout is the write-back handoff. The slot keeps its line
  -- and stays busy until the release in the next cycle.
  if doRecallRead then
    e := readEntry;
    w := recall[e].way;
    l := recall[e].line;
    SendWriteBack(l, recallData);
    assert slot[w].passed "acquisition ended without a pass";
    assert TableEntries() < PENDING_WRITE_BACKS "no table entry for recall readout";
    cover "op in A3 in the handoff cycle of its slot" linking & linkWay = w;
    cover "op in A2 hits a slot in its handoff cycle" appendValid & hit & hitWay = w;
    table[l] := TableRecall;
    releasing := true;
    releaseWay := w;
    if !REFILL_AT_RELEASE then
      releaseRefill := ChainLength(w) > 0 | (linking & linkWay = w);
    end;
    recall[e].state := RecallWaitAck;
    undefine recall[e].way;
  end;

  if doVictimRead then
    w := victimWay;
    l := slot[w].victim;
    SendWriteBack(l, victimData);
    if table[l] = TableFree then
      table[l] := TableVictim;
    end;
    slot[w].victimOut := false;
    undefine slot[w].victim;
    if slot[w].state != SlotValid then
      ClearWord(slot[w].bank);
    end;
  end;

  if doFill & slot[fillWay].state = SlotStaged then
    w := fillWay;
    slot[w].bank := slot[w].staged;
    ClearWord(slot[w].staged);
    slot[w].state := SlotValid;
    if FIRST_PASS_OWED & !OWED_AT_LAST_BEAT then
      slot[w].firstOwed := true;
    end;
  end;

  -- A3 LINK
  if linking then
    appended[linkLine] := appended[linkLine] + 1;
  end;
  linking := false;
  undefine linkLine;
  undefine linkWay;

  -- A2 TO A3
  -- A clash holds the op, which looks the line up again in the next cycle,
  -- misses and asks for a victim.
  if appendValid then
    if clash then
      held := true;
      heldLine := appendLine;
    elsif hit then
      linking := true;
      linkLine := appendLine;
      linkWay := hitWay;
      held := false;
      undefine heldLine;
    elsif allocate then
      if slot[vw].state = SlotValid then
        l := slot[vw].tag;
        -- A pass in flight completes, because the pipeline never stalls.
        assert slot[vw].passed | slot[vw].passes > 0 "acquisition ended without a pass";
        slot[vw].victimOut := true;
        slot[vw].victim := l;
        if VICTIM_ENTERS_TABLE then
          table[l] := TableVictim;
        end;

        -- The RTL runs the recall lookup two cycles later, so it sees this
        -- choice. The table is checked first, and the way no longer holds
        -- the line.
        if acceptRecall & newState = RecallDrain then
          if newWay = vw then
            cover "victim choice in the cycle of recall acceptance" true;
            if CHOICE_BEFORE_RECALL then
              undefine newWay;
              if table[l] != TableFree then
                newState := RecallWaitAck;
              else
                newState := RecallRespond;
              end;
            end;
          end;
        end;
      else
        ClearWord(slot[vw].bank);
      end;
      slot[vw].state := SlotNeedFill;
      slot[vw].tag := appendLine;
      slot[vw].firstOwed := false;
      slot[vw].passed := false;
      linking := true;
      linkLine := appendLine;
      linkWay := vw;
      held := false;
      undefine heldLine;
    else
      cover "append stage holds" true;
      held := true;
      heldLine := appendLine;
    end;
  end;

  -- NEW RECALL ENTRY
  if acceptRecall then
    recall[newEntry].valid := true;
    recall[newEntry].line := rcqLine;
    recall[newEntry].state := newState;
    if newState = RecallDrain then
      recall[newEntry].way := newWay;
    elsif newState = RecallRespond then
      recall[newEntry].status := NotPresent;
    end;
    rcqValid := false;
    undefine rcqLine;
  end;

  -- READUNIQUE
  for y: MshrId do
    if take[y] & slot[takeWay[y]].state = SlotNeedFill then
      w := takeWay[y];
      l := slot[w].tag;
      if home[l].dir = DirUnit | Filling(l) then
        error "unexpected ReadUnique";
      end;
      if home[l].recallOut then
        home[l].fillInRecall := true;
      end;
      mshr[y].valid := true;
      mshr[y].way := w;
      mshr[y].line := l;
      slot[w].state := SlotFilling;
    end;
  end;

  -- LINE PORT
  if p >= PORT_LAST_BEAT & p < PORT_WRITE_BACK then
    m := p - PORT_LAST_BEAT;
    w := mshr[m].way;
    l := mshr[m].line;
    if slot[w].state != SlotFilling | slot[w].tag != l then
      error "unexpected last fill beat";
    end;
    slot[w].staged.line := l;
    slot[w].staged.value := home[l].memory;
    slot[w].state := SlotStaged;
    slot[w].firstOwed := FIRST_PASS_OWED & OWED_AT_LAST_BEAT;
    slot[w].passed := false;
    home[l].dir := DirUnit;
    mshr[m].valid := false;
    undefine mshr[m].way;
    undefine mshr[m].line;
  elsif p >= PORT_WRITE_BACK & p < PORT_ACK then
    l := p - PORT_WRITE_BACK;
    if home[l].dir != DirUnit | home[l].ackOwed then
      error "unexpected write-back";
    end;
    cover "write-back crosses recall" home[l].recallOut;
    home[l].memory := home[l].carried.value;
    home[l].dir := DirFree;
    home[l].writeBack := false;
    ClearWord(home[l].carried);
    home[l].ackOwed := true;
  elsif p >= PORT_ACK & p < PORT_ARRIVE then
    l := p - PORT_ACK;
    if table[l] = TableFree then
      error "unexpected write-back acknowledge";
    end;
    table[l] := TableFree;
    home[l].ackOwed := false;
    for x: EntryId do
      if recall[x].valid & recall[x].line = l & recall[x].state = RecallWaitAck
         & (ACK_SEES_NEW_RECALL | !(acceptRecall & x = newEntry)) then
        cover "acknowledge in the cycle of recall acceptance" acceptRecall & x = newEntry;
        recall[x].state := RecallRespond;
        recall[x].status := WrittenBack;
      end;
    end;
  end;

  -- RECALL RESPONSE AND OTHER AGENT
  -- The home node takes "written back" as the release of the line.
  if h >= HOME_RESPONSE & h < HOME_OTHER then
    e := h - HOME_RESPONSE;
    l := recall[e].line;
    if !home[l].recallOut then
      error "unexpected recall response";
    end;
    cover "not present with a fill served during the recall"
      recall[e].status = NotPresent & home[l].fillInRecall;
    if recall[e].status = WrittenBack then
      home[l].dir := DirFree;
    elsif !home[l].fillInRecall & home[l].dir != DirFree then
      error "not present while the home node sees the unit holding the line";
    end;
    home[l].recallOut := false;
    home[l].fillInRecall := false;
    recall[e].valid := false;
    undefine recall[e].line;
    undefine recall[e].state;
    undefine recall[e].way;
    undefine recall[e].status;
  elsif h >= HOME_OTHER then
    l := h - HOME_OTHER;
    if UnitHolds(l) then
      error "another agent writes a line the unit holds";
    end;
    assert home[l].memory = done[l] "another agent read a stale line";
    home[l].memory := home[l].memory + 1;
    done[l] := done[l] + 1;
    othersLeft := othersLeft - 1;
  end;
end;
end;

-- PROPERTIES

function AllOpsDone(): boolean;
begin
  if opsLeft > 0 | held | linking then
    return false;
  end;
  for l: LineId do
    if issued[l] != appended[l] | InFlight(l) > 0 then
      return false;
    end;
  end;
  return true;
end;

function Quiet(): boolean;
begin
  if !AllOpsDone() | rcqValid then
    return false;
  end;
  for e: EntryId do
    if recall[e].valid then
      return false;
    end;
  end;
  for m: MshrId do
    if mshr[m].valid then
      return false;
    end;
  end;
  for w: WayId do
    if slot[w].victimOut | slot[w].state = SlotStaged then
      return false;
    end;
  end;
  for l: LineId do
    if home[l].writeBack | home[l].ackOwed then
      return false;
    end;
  end;
  return true;
end;

function CurrentValue(l: LineId): Value;
begin
  for w: WayId do
    if slot[w].state = SlotValid & slot[w].tag = l then
      return slot[w].bank.value;
    end;
  end;
  return home[l].memory;
end;

invariant "one slot per line"
  forall w: WayId do forall v: WayId do
    (w != v & slot[w].state != SlotInvalid & slot[v].state != SlotInvalid)
    -> slot[w].tag != slot[v].tag
  end end;

-- The op in A3 counts as linked to the slot it names.
invariant "a linked op has a slot"
  (forall l: LineId do
     appended[l] != issued[l]
     -> exists w: WayId do slot[w].state != SlotInvalid & slot[w].tag = l end
   end)
  & (linking -> (slot[linkWay].state != SlotInvalid & slot[linkWay].tag = linkLine));

invariant "home node knows the holder"
  forall l: LineId do
    (UnitHolds(l) | home[l].writeBack
     | exists w: WayId do slot[w].victimOut & slot[w].victim = l end)
    -> home[l].dir = DirUnit
  end;

-- A victim choice in the acceptance cycle of a recall is ordered ahead of
-- it, so a draining recall always finds its own line in its way, and a
-- recall that waits for an acknowledge has a write-back of its line to come.
invariant "a draining recall holds its line"
  forall e: EntryId do
    (recall[e].valid & recall[e].state = RecallDrain)
    -> (Holds(recall[e].way, recall[e].line) & table[recall[e].line] = TableFree)
  end;

invariant "a waiting recall has a write-back to come"
  forall e: EntryId do
    (recall[e].valid & recall[e].state = RecallWaitAck)
    -> table[recall[e].line] != TableFree
  end;

-- Without the count of passes there is nothing to assert.
invariant "no readout or fill write under passes"
  PASSES_MAKE_WAY_BUSY -> forall w: WayId do
    slot[w].passes > 0 -> (slot[w].state = SlotValid & !slot[w].victimOut)
  end;

invariant "final data"
  Quiet() -> forall l: LineId do
    CurrentValue(l) = done[l] & issued[l] = appended[l]
  end;

-- Idle cycles leave the state unchanged, so a cycle model never gets stuck.
-- Deadlock is a state in which every cycle repeats the state, whatever the
-- environment does. A finished run toggles this bit to be told apart.
rule "rest"
  Quiet() & homeEvent = HOME_IDLE & banks = BANKS_FREE
==>
begin
  resting := !resting;
end;

startstate
begin
  for w: WayId do
    FreeSlot(w);
    ClearWord(slot[w].staged);
    slot[w].victimOut := false;
    undefine slot[w].victim;
    slot[w].passes := 0;
  end;
  for s: StageId do
    ClearPass(pipe[s]);
  end;
  for m: MshrId do
    mshr[m].valid := false;
    undefine mshr[m].way;
    undefine mshr[m].line;
  end;
  for e: EntryId do
    recall[e].valid := false;
    undefine recall[e].line;
    undefine recall[e].state;
    undefine recall[e].way;
    undefine recall[e].status;
  end;
  for l: LineId do
    table[l] := TableFree;
    home[l].memory := 0;
    home[l].dir := DirFree;
    home[l].recallOut := false;
    home[l].fillInRecall := false;
    home[l].writeBack := false;
    ClearWord(home[l].carried);
    home[l].ackOwed := false;
    appended[l] := 0;
    issued[l] := 0;
    done[l] := 0;
  end;
  held := false;
  undefine heldLine;
  linking := false;
  undefine linkLine;
  undefine linkWay;
  rcqValid := false;
  undefine rcqLine;
  releasing := false;
  undefine releaseWay;
  undefine releaseRefill;
  opsLeft := UNIT_OPS;
  recallsLeft := HOME_RECALLS;
  othersLeft := OTHER_WRITES;
  resting := false;
  homeEvent := HOME_IDLE;
  banks := BANKS_FREE;
end;
