const
  TRACKER_COUNT: 3;
  LINE_COUNT: 4;
  SET_ZERO_LINES: 2;
  SET_COUNT: 3;
  WAY_COUNT: 1;
  ROW_COUNT: 2;
  ENTRY_COUNT: 2;

  PLAN_ISSUE_RULE: false;
  TAG_GAP: PLAN_ISSUE_RULE ? 2 : 3;
  DIRECTORY_GAP: PLAN_ISSUE_RULE ? 1 : 3;
  FORWARD_UNCHECKED: PLAN_ISSUE_RULE;
  DRAIN_CHECK: false;

  READ_AGE: 1;
  DECODE_AGE: 2;
  COMPARE_AGE: 3;
  DECIDE_AGE: 4;
  CHECK_AGE: 5;
  WRITE_AGE: 6;
  HISTORY_AGE: 7;

type
  TrackerId: scalarset(TRACKER_COUNT);
  LineId: scalarset(LINE_COUNT);
  WayId: scalarset(WAY_COUNT);
  EntryId: scalarset(ENTRY_COUNT);
  Rank: 0..TRACKER_COUNT-1;
  SetId: 0..SET_COUNT-1;
  RowId: 0..ROW_COUNT-1;
  Age: 0..HISTORY_AGE;

  Phase: enum { Idle, Waiting, Ready, Piped, Victim, Done };
  Kind: enum { Read, Evict };
  Outcome: enum { Hit, Install, Drop, Release };
  Place: enum { Memory, Cache, Buffer };

  -- an undefined element is an empty way or entry
  TagRow: array [WayId] of LineId;
  DirectoryRow: array [EntryId] of LineId;

  Tracker: record
    phase: Phase;
    kind: Kind;
    line: LineId;
    rank: Rank;
    age: Age;
    tags: TagRow;
    entries: DirectoryRow;
    outcome: Outcome;
    way: WayId;
    entry: EntryId;
    victim: LineId;
    lockWay: WayId;
    lockEntry: EntryId;
    second: LineId;
  end;

var
  home: array [LineId] of SetId;
  tagRam: array [SetId] of TagRow;
  directoryRam: array [RowId] of DirectoryRow;
  tracker: array [TrackerId] of Tracker;
  allocated: boolean;
  place: array [LineId] of Place;
  placeWay: array [LineId] of WayId;
  held: array [LineId] of boolean;

-- sets 0 and 2 share directory row 0 and bank 0, set 1 has row 1 and bank 1
function RowOf(s: SetId): RowId;
begin
  return s % ROW_COUNT;
end;

function SetOf(t: TrackerId): SetId;
begin
  return home[tracker[t].line];
end;

function Active(t: TrackerId): boolean;
begin
  return tracker[t].phase != Idle & tracker[t].phase != Waiting;
end;

function AtAge(t: TrackerId; a: Age): boolean;
begin
  return tracker[t].phase = Piped & tracker[t].age = a;
end;

function Same(a: LineId; b: LineId): boolean;
begin
  return !isundefined(a) & !isundefined(b) & a = b;
end;

function OnLine(t: TrackerId; l: LineId): boolean;
begin
  return tracker[t].line = l | Same(tracker[t].second, l);
end;

-- the line compare: every allocated tracker, waiting ones included
function Compared(l: LineId; self: TrackerId): boolean;
begin
  return exists t: TrackerId do
    t != self & tracker[t].phase != Idle & OnLine(t, l)
  endexists;
end;

function Claims(t: TrackerId): boolean;
begin
  return AtAge(t, CHECK_AGE) | AtAge(t, WRITE_AGE);
end;

-- recorded locations of trackers past their check, and those claimed by older operations
function WayLocked(s: SetId; w: WayId; self: TrackerId): boolean;
begin
  return exists t: TrackerId do
    t != self & Active(t) & SetOf(t) = s
    & ((!isundefined(tracker[t].lockWay) & tracker[t].lockWay = w)
       | (Claims(t) & !isundefined(tracker[t].way) & tracker[t].way = w))
  endexists;
end;

function EntryLocked(r: RowId; e: EntryId; self: TrackerId): boolean;
begin
  return exists t: TrackerId do
    t != self & Active(t) & RowOf(SetOf(t)) = r
    & ((!isundefined(tracker[t].lockEntry) & tracker[t].lockEntry = e)
       | (Claims(t) & !isundefined(tracker[t].entry) & tracker[t].entry = e))
  endexists;
end;

function HasWay(row: TagRow; l: LineId): boolean;
begin
  return exists w: WayId do Same(row[w], l) endexists;
end;

function WayOf(row: TagRow; l: LineId): WayId;
begin
  for w: WayId do
    if Same(row[w], l) then
      return w;
    endif;
  endfor;
  error "line not in row";
end;

function HasEntry(row: DirectoryRow; l: LineId): boolean;
begin
  return exists e: EntryId do Same(row[e], l) endexists;
end;

function EntryIn(row: DirectoryRow; l: LineId): EntryId;
begin
  for e: EntryId do
    if Same(row[e], l) then
      return e;
    endif;
  endfor;
  error "line not in row";
end;

-- issue

function TooClose(t: TrackerId; o: TrackerId): boolean;
begin
  if tracker[o].phase != Piped then
    return false;
  endif;
  if SetOf(o) = SetOf(t) & tracker[o].age < TAG_GAP then
    return true;
  endif;
  if RowOf(SetOf(o)) = RowOf(SetOf(t)) & tracker[o].age < DIRECTORY_GAP then
    return true;
  endif;
  -- its write would land on the read edge of the new operation
  return RowOf(SetOf(o)) = RowOf(SetOf(t)) & tracker[o].age = WRITE_AGE - READ_AGE;
end;

function Eligible(t: TrackerId): boolean;
begin
  return tracker[t].phase = Ready & forall o: TrackerId do !TooClose(t, o) endforall;
end;

function Picked(t: TrackerId): boolean;
begin
  return Eligible(t)
         & forall o: TrackerId do !Eligible(o) | tracker[o].rank >= tracker[t].rank endforall;
end;

-- decision

function EntryUsable(t: TrackerId; e: EntryId): boolean;
begin
  if !isundefined(tracker[t].lockEntry) then
    return tracker[t].lockEntry = e;
  endif;
  return !EntryLocked(RowOf(SetOf(t)), e, t);
end;

function FreeEntryExists(t: TrackerId): boolean;
begin
  return exists e: EntryId do
    isundefined(tracker[t].entries[e]) & EntryUsable(t, e)
  endexists;
end;

function FreeEntry(t: TrackerId): EntryId;
begin
  for e: EntryId do
    if isundefined(tracker[t].entries[e]) & EntryUsable(t, e) then
      return e;
    endif;
  endfor;
  error "no free entry";
end;

function NeedsDrop(t: TrackerId): boolean;
begin
  return tracker[t].kind = Read
         & !HasEntry(tracker[t].entries, tracker[t].line)
         & !FreeEntryExists(t);
end;

function DropLegal(t: TrackerId; e: EntryId): boolean;
begin
  return !isundefined(tracker[t].entries[e]) & !EntryLocked(RowOf(SetOf(t)), e, t);
end;

function NeedsWay(t: TrackerId): boolean;
begin
  return tracker[t].kind = Read & !NeedsDrop(t) & !HasWay(tracker[t].tags, tracker[t].line);
end;

function WayUsable(t: TrackerId; w: WayId): boolean;
begin
  return !WayLocked(SetOf(t), w, t);
end;

function WayLegal(t: TrackerId; w: WayId): boolean;
begin
  return WayUsable(t, w)
         & (isundefined(tracker[t].tags[w])
            | forall o: WayId do !WayUsable(t, o) | !isundefined(tracker[t].tags[o]) endforall);
end;

-- a decision without a legal victim is dropped and replayed, so any choice stands for none
function ChoiceLegal(w: WayId; e: EntryId): boolean;
begin
  return forall t: TrackerId do
    !AtAge(t, DECIDE_AGE)
    | (NeedsDrop(t) & (DropLegal(t, e) | !exists o: EntryId do DropLegal(t, o) endexists))
    | (NeedsWay(t) & (WayLegal(t, w) | !exists o: WayId do WayLegal(t, o) endexists))
    | (!NeedsDrop(t) & !NeedsWay(t))
  endforall;
end;

procedure Leave(t: TrackerId);
begin
  undefine tracker[t].age;
  undefine tracker[t].tags;
  undefine tracker[t].entries;
  undefine tracker[t].outcome;
  undefine tracker[t].way;
  undefine tracker[t].entry;
  undefine tracker[t].victim;
end;

procedure Replay(t: TrackerId);
begin
  Leave(t);
  tracker[t].phase := Ready;
end;

procedure Decide(t: TrackerId; w: WayId; e: EntryId);
var x: LineId; own: EntryId;
begin
  alias k: tracker[t] do
    x := k.line;

    if k.kind = Evict then
      k.outcome := Release;
      if HasEntry(k.entries, x) then
        k.entry := EntryIn(k.entries, x);
        undefine k.entries[k.entry];
      endif;
      return;
    endif;

    if NeedsDrop(t) then
      if !DropLegal(t, e) then
        Replay(t);
        return;
      endif;
      k.outcome := Drop;
      k.victim := k.entries[e];
      undefine k.entries[e];
      k.entry := e;
      return;
    endif;

    if !HasEntry(k.entries, x) then
      own := FreeEntry(t);
      k.entries[own] := x;
      k.entry := own;
    endif;

    if HasWay(k.tags, x) then
      assert place[x] = Cache & placeWay[x] = WayOf(k.tags, x) "hit on a line that is not there";
      k.outcome := Hit;
      return;
    endif;

    if !WayLegal(t, w) then
      Replay(t);
      return;
    endif;
    k.outcome := Install;
    k.way := w;
    if !isundefined(k.tags[w]) then
      k.victim := k.tags[w];
      if HasEntry(k.entries, k.victim) then
        undefine k.entries[EntryIn(k.entries, k.victim)];
      endif;
    endif;
    k.tags[w] := x;
  endalias;
end;

-- forwarding into the compare stage from the youngest older operation on the row
procedure Forward(t: TrackerId);
var low: Age; tagsFrom: Age; entriesFrom: Age;
begin
  if FORWARD_UNCHECKED then
    low := CHECK_AGE;
  else
    low := WRITE_AGE;
  endif;
  tagsFrom := 0;
  entriesFrom := 0;
  for o: TrackerId do
    if tracker[o].phase = Piped & tracker[o].age >= low then
      if SetOf(o) = SetOf(t) & (tagsFrom = 0 | tracker[o].age < tagsFrom) then
        tagsFrom := tracker[o].age;
        tracker[t].tags := tracker[o].tags;
      endif;
      if RowOf(SetOf(o)) = RowOf(SetOf(t)) & (entriesFrom = 0 | tracker[o].age < entriesFrom) then
        entriesFrom := tracker[o].age;
        tracker[t].entries := tracker[o].entries;
      endif;
    endif;
  endfor;
end;

-- the victim check, one cycle after the decision
procedure Check(t: TrackerId);
begin
  alias k: tracker[t] do
    if !isundefined(k.victim) & Compared(k.victim, t) then
      Replay(t);
      return;
    endif;
    switch k.outcome
    case Hit, Install:
      k.lockWay := WayOf(k.tags, k.line);
      k.lockEntry := EntryIn(k.entries, k.line);
      if !isundefined(k.victim) then
        k.second := k.victim;
      endif;
    case Drop:
      k.lockEntry := k.entry;
      k.second := k.victim;
    case Release:
      undefine k.lockEntry;
    endswitch;
  endalias;
end;

procedure Commit(t: TrackerId);
var x: LineId;
begin
  alias k: tracker[t] do
    x := k.line;
    tagRam[SetOf(t)] := k.tags;
    directoryRam[RowOf(SetOf(t))] := k.entries;
    switch k.outcome
    case Hit:
      held[x] := true;
    case Install:
      if !isundefined(k.victim) then
        place[k.victim] := Buffer;
        undefine placeWay[k.victim];
        held[k.victim] := false;
      endif;
      place[x] := Cache;
      placeWay[x] := k.way;
      held[x] := true;
    case Drop:
      held[k.victim] := false;
    case Release:
      held[x] := false;
    endswitch;
  endalias;
end;

procedure Finish(t: TrackerId);
begin
  if tracker[t].outcome = Drop then
    tracker[t].phase := Victim;
  else
    tracker[t].phase := Done;
  endif;
  Leave(t);
end;

procedure Free(t: TrackerId);
var r: Rank;
begin
  r := tracker[t].rank;
  undefine tracker[t];
  tracker[t].phase := Idle;
  for o: TrackerId do
    if tracker[o].phase != Idle & tracker[o].rank > r then
      tracker[o].rank := tracker[o].rank - 1;
    endif;
  endfor;
end;

-- one clock cycle of the tag pipeline

ruleset w: WayId; e: EntryId do
  rule "clock"
    ChoiceLegal(w, e)
  ==>
  var picked: boolean;
  begin
    -- The row read at the edge ending u+1 is decoded and registered in u+2, before the write
    -- that lands on the edge ending u+2.
    for t: TrackerId do
      if AtAge(t, DECODE_AGE) then
        tracker[t].tags := tagRam[SetOf(t)];
        tracker[t].entries := directoryRam[RowOf(SetOf(t))];
      endif;
    endfor;

    for t: TrackerId do
      if AtAge(t, COMPARE_AGE) then
        Forward(t);
      endif;
    endfor;

    for t: TrackerId do
      if AtAge(t, DECIDE_AGE) then
        Decide(t, w, e);
      endif;
    endfor;

    for t: TrackerId do
      if AtAge(t, CHECK_AGE) then
        Check(t);
      endif;
    endfor;

    for t: TrackerId do
      if AtAge(t, WRITE_AGE) then
        Commit(t);
      endif;
    endfor;

    for t: TrackerId do
      if AtAge(t, READ_AGE) then
        assert !exists o: TrackerId do
          AtAge(o, WRITE_AGE) & RowOf(SetOf(o)) = RowOf(SetOf(t))
        endexists "read and write of one bank on one edge";
      endif;
    endfor;

    -- age the pipeline, then issue
    for t: TrackerId do
      if tracker[t].phase = Piped then
        if tracker[t].age = HISTORY_AGE then
          Finish(t);
        else
          tracker[t].age := tracker[t].age + 1;
        endif;
      endif;
    endfor;

    picked := false;
    for t: TrackerId do
      if !picked & Picked(t) then
        tracker[t].phase := Piped;
        tracker[t].age := 0;
        picked := true;
      endif;
    endfor;

    allocated := false;
  end;
endruleset;

-- requests and completions between clock edges

ruleset t: TrackerId; l: LineId; k: Kind do
  rule "request arrives"
    !allocated & tracker[t].phase = Idle & (k = Read | held[l])
  ==>
  var count: 0..TRACKER_COUNT;
  begin
    count := 0;
    for o: TrackerId do
      if tracker[o].phase != Idle then
        count := count + 1;
      endif;
    endfor;
    tracker[t].kind := k;
    tracker[t].line := l;
    tracker[t].rank := count;
    if Compared(l, t) then
      tracker[t].phase := Waiting;
    else
      tracker[t].phase := Ready;
    endif;
    allocated := true;
  end;
endruleset;

ruleset t: TrackerId do

  -- waiters on one line are released oldest first
  rule "waiter takes line"
    tracker[t].phase = Waiting
    & !exists o: TrackerId do
        o != t
        & ((Active(o) & OnLine(o, tracker[t].line))
           | (tracker[o].phase = Waiting & tracker[o].line = tracker[t].line
              & tracker[o].rank < tracker[t].rank))
      endexists
  ==>
  begin
    tracker[t].phase := Ready;
  end;

  rule "victim holders answer"
    tracker[t].phase = Victim
  ==>
  begin
    undefine tracker[t].second;
    tracker[t].phase := Ready;
  end;

  -- the write-back of an llc victim ends with the response, to keep the state space small
  rule "response delivered"
    tracker[t].phase = Done
  ==>
  begin
    if !isundefined(tracker[t].second) then
      place[tracker[t].second] := Memory;
    endif;
    Free(t);
  end;

endruleset;

startstate
var count: 0..LINE_COUNT;
begin
  count := 0;
  for l: LineId do
    if count < SET_ZERO_LINES then
      home[l] := 0;
    elsif count = SET_ZERO_LINES then
      home[l] := 2;
    else
      home[l] := 1;
    endif;
    count := count + 1;
    place[l] := Memory;
    undefine placeWay[l];
    held[l] := false;
  endfor;
  undefine tagRam;
  undefine directoryRam;
  for t: TrackerId do
    undefine tracker[t];
    tracker[t].phase := Idle;
  endfor;
  allocated := false;
end;

invariant "no lost line"
  forall l: LineId do
    place[l] != Cache | Same(tagRam[home[l]][placeWay[l]], l)
  endforall;

invariant "single reach"
  forall s: SetId do
    forall w: WayId do
      isundefined(tagRam[s][w])
      | (home[tagRam[s][w]] = s & place[tagRam[s][w]] = Cache & placeWay[tagRam[s][w]] = w)
    endforall
  endforall;

invariant "directory matches holders"
  forall l: LineId do
    held[l] = HasEntry(directoryRam[RowOf(home[l])], l)
    & forall a: EntryId do
        forall b: EntryId do
          a = b | !Same(directoryRam[RowOf(home[l])][a], l)
          | !Same(directoryRam[RowOf(home[l])][b], l)
        endforall
      endforall
  endforall;

invariant "holders have an llc copy"
  forall l: LineId do
    !held[l] | place[l] = Cache
  endforall;

invariant "one agent per line"
  forall a: TrackerId do
    forall b: TrackerId do
      a = b | !Active(a) | !Active(b)
      | (!OnLine(b, tracker[a].line) & (isundefined(tracker[a].second) | !OnLine(b, tracker[a].second)))
    endforall
  endforall;

liveness "trackers drain"
  !DRAIN_CHECK | forall t: TrackerId do tracker[t].phase = Idle endforall;
