-- the first SET_ZERO_LINES lines live in set 0 and the others in set 1
-- a set without home lines stands for the rest of the slice as relocation space
-- with SLICE_CHANGE, set 2 is the home set of slice 1 and the second line lives there while two slices are active
const
  THREE_LINES: false;
  TWO_WAYS: false;
  SLICE_CHANGE: false;
  MAINTENANCE: false;

  CORE_COUNT: THREE_LINES ? 2 : 3;
  LINE_COUNT: THREE_LINES ? 3 : 2;
  SET_ZERO_LINES: SLICE_CHANGE ? 1 : 2;
  SET_COUNT: (THREE_LINES | SLICE_CHANGE) ? 3 : 2;
  WAY_COUNT: TWO_WAYS ? 2 : 1;
  ENTRY_COUNT: 2;
  TRACKER_COUNT: 2;
  WRITE_COUNT: 1;
  SLICE_ONE_SET: 2;

  SWITCHING: true;
  RETIREMENT: TWO_WAYS;
  MASK_WAYS: TWO_WAYS ? 1 : WAY_COUNT;
  RETIRED_WAY: WAY_COUNT - 1;
  QUIESCE_WAITS_WRITES: true;
  ONE_COMMIT: THREE_LINES;
  LATE_THIRD_LINE: false;
  SURRENDER_ONCE: true;
  KEEP_ENTRY: true;
  COMPARE_WRITES: true;
  DRAIN_CHECK: false;
  QUEUED_ACKS: true;
  TAKE_HOLDS_LINE: true;

type
  Policy: enum { Relocating, Classic, NonInclusive };

const
  FIRST_POLICY: Relocating;
  ONE_COMMIT_POLICY: Classic;

type
  CoreId: scalarset(CORE_COUNT);
  LineId: scalarset(LINE_COUNT);
  WayId: 0..WAY_COUNT-1;
  EntryId: scalarset(ENTRY_COUNT);
  TrackerId: scalarset(TRACKER_COUNT);
  SetId: 0..SET_COUNT-1;
  WriteId: 0..WRITE_COUNT-1;

  CoreState: enum { Invalid, Shared, Exclusive, Modified };
  Request: enum { NoRequest, ReadShared, ReadUnique, Upgrade, Evict, WriteBack, Walk,
                  Evacuate, Flush, CleanLine, InvalidateLine, CleanInvalidateLine };
  Grant: enum { NoGrant, GrantShared, GrantExclusive, GrantUpgrade };
  Snoop: enum { NoSnoop, SnpInvalidate, SnpDowngrade };
  Phase: enum { Idle, Waiting, Ready, Active, Taking };
  FillState: enum { NoFill, FillNow, FillIfClean };
  SecondKind: enum { NoSecond, DirectoryVictim, BackInvalidate };
  SlotKind: enum { SlotIdle, Move, ReturnHome };
  WayClass: enum { Empty, Unheld, Held, Moved };
  Quiesce: enum { Running, Draining, Flushing, Settling };
  SliceId: 0..1;

  CoreLine: record
    state: CoreState;
    latest: boolean;
    pending: Request;
    writeback: boolean;
  end;

  LlcWay: record
    valid: boolean;
    line: LineId;
    dirty: boolean;
    private: boolean;
    relocated: boolean;
    latest: boolean;
  end;

  DirectoryEntry: record
    valid: boolean;
    line: LineId;
    exclusive: boolean;
    sharers: array [CoreId] of boolean;
    absent: boolean;
    pointer: boolean;
    pointerSet: SetId;
    pointerWay: WayId;
    relocatedDirty: boolean;
  end;

  Tracker: record
    phase: Phase;
    kind: Request;
    core: CoreId;
    line: LineId;
    data: boolean;
    dirty: boolean;
    grant: Grant;
    placed: boolean;
    placeSet: SetId;
    placeWay: WayId;
    reserving: boolean;
    reserved: EntryId;
    snooped: array [CoreId] of boolean;
    fill: FillState;
    replay: boolean;
    second: SecondKind;
    secondLine: LineId;
    secondPlaced: boolean;
    secondSet: SetId;
    secondWay: WayId;
    secondSnooped: array [CoreId] of boolean;
    secondData: boolean;
    secondDirty: boolean;
    written: boolean;
  end;

  Slot: record
    kind: SlotKind;
    line: LineId;
    fromSet: SetId;
    fromWay: WayId;
    dirty: boolean;
  end;

  WriteEntry: record
    valid: boolean;
    line: LineId;
    latest: boolean;
    slice: SliceId;
  end;

var
  home: array [LineId] of SetId;
  policy: Policy;
  walking: boolean;
  cache: array [CoreId] of array [LineId] of CoreLine;
  snoop: array [CoreId] of array [LineId] of Snoop;
  llc: array [SetId] of array [WayId] of LlcWay;
  directory: array [EntryId] of DirectoryEntry;
  memory: array [LineId] of boolean;
  tracker: array [TrackerId] of Tracker;
  slot: Slot;
  writes: array [WriteId] of WriteEntry;
  retired: array [WayId] of boolean;
  retiring: boolean;
  quiesce: Quiesce;
  slices: 1..2;
  upper: array [LineId] of boolean;
  acks: array [CoreId] of array [LineId] of boolean;

-- where a line is

function SliceOf(s: SetId): SliceId;
begin
  if SLICE_CHANGE & s = SLICE_ONE_SET then
    return 1;
  endif;
  return 0;
end;

function Retired(w: WayId): boolean;
begin
  return RETIREMENT & retired[w];
end;

-- every line belongs to the one partition, whose mask holds the first MASK_WAYS ways
function InMask(w: WayId): boolean;
begin
  return w < MASK_WAYS;
end;

function HasEntry(l: LineId): boolean;
begin
  return exists e: EntryId do directory[e].valid & directory[e].line = l endexists;
end;

function EntryOf(l: LineId): EntryId;
begin
  for e: EntryId do
    if directory[e].valid & directory[e].line = l then
      return e;
    endif;
  endfor;
  error "line without an entry";
end;

function Holds(s: SetId; w: WayId; l: LineId): boolean;
begin
  return llc[s][w].valid & llc[s][w].line = l;
end;

function AtHome(l: LineId): boolean;
begin
  return exists w: WayId do Holds(home[l], w, l) & !llc[home[l]][w].relocated endexists;
end;

function HomeWay(l: LineId): WayId;
begin
  for w: WayId do
    if Holds(home[l], w, l) & !llc[home[l]][w].relocated then
      return w;
    endif;
  endfor;
  error "line not at home";
end;

function Absent(l: LineId): boolean;
begin
  return HasEntry(l) & directory[EntryOf(l)].absent;
end;

function Pointed(l: LineId): boolean;
begin
  return HasEntry(l) & !directory[EntryOf(l)].absent & directory[EntryOf(l)].pointer;
end;

-- agents on a line: trackers, the slot and the write table

function TrackerOn(t: TrackerId; l: LineId): boolean;
begin
  return tracker[t].phase != Idle & (TAKE_HOLDS_LINE | tracker[t].phase != Taking)
         & (tracker[t].line = l | (tracker[t].second != NoSecond & tracker[t].secondLine = l));
end;

-- a slice compares with its own write table only, since another slice's writes use another AXI master
function OthersOn(l: LineId): boolean;
begin
  return (slot.kind != SlotIdle & slot.line = l)
         | (COMPARE_WRITES
            & exists i: WriteId do
                writes[i].valid & writes[i].line = l & writes[i].slice = SliceOf(home[l])
              endexists);
end;

-- a line in flight anywhere, whatever the compare sees
function Moving(l: LineId): boolean;
begin
  return (slot.kind != SlotIdle & slot.line = l)
         | (exists i: WriteId do writes[i].valid & writes[i].line = l endexists)
         | exists t: TrackerId do TrackerOn(t, l) endexists;
end;

-- the victim compare sees waiting trackers too
function Busy(l: LineId): boolean;
begin
  return OthersOn(l) | exists t: TrackerId do TrackerOn(t, l) endexists;
end;

function HeldByOther(l: LineId; self: TrackerId): boolean;
begin
  return OthersOn(l)
         | exists t: TrackerId do
             t != self & tracker[t].phase != Waiting & TrackerOn(t, l)
           endexists;
end;

function Locked(s: SetId; w: WayId): boolean;
begin
  return (slot.kind != SlotIdle & slot.fromSet = s & slot.fromWay = w)
         | exists t: TrackerId do
             tracker[t].phase != Idle
             & ((tracker[t].placed & tracker[t].placeSet = s & tracker[t].placeWay = w)
                | (tracker[t].second != NoSecond & tracker[t].secondPlaced
                   & tracker[t].secondSet = s & tracker[t].secondWay = w))
           endexists;
end;

function WriteFree(): boolean;
begin
  return exists i: WriteId do !writes[i].valid endexists;
end;

function EntryFree(e: EntryId; self: TrackerId): boolean;
begin
  if tracker[self].reserving then
    return tracker[self].reserved = e;
  endif;
  return !directory[e].valid
         & !exists t: TrackerId do
              tracker[t].phase != Idle & tracker[t].reserving & tracker[t].reserved = e
            endexists;
end;

function HasFreeEntry(self: TrackerId): boolean;
begin
  return exists e: EntryId do EntryFree(e, self) endexists;
end;

function FreeEntry(self: TrackerId): EntryId;
begin
  for e: EntryId do
    if EntryFree(e, self) then
      return e;
    endif;
  endfor;
  error "no free entry";
end;

-- replacement

function ClassOf(s: SetId; w: WayId): WayClass;
begin
  if !llc[s][w].valid then
    return Empty;
  elsif llc[s][w].relocated then
    return Moved;
  elsif llc[s][w].private then
    return Held;
  endif;
  return Unheld;
end;

function HeldLast(c: WayClass): 0..3;
begin
  switch c
  case Empty:
    return 0;
  case Unheld:
    return 1;
  case Held:
    return 2;
  else
    return 3;
  endswitch;
end;

-- classic ranks held and unheld lines alike
function Rank(c: WayClass): 0..3;
begin
  if policy = Classic & c = Held then
    return 1;
  endif;
  return HeldLast(c);
end;

-- a relocated way is never a victim, and a miss without a candidate replays
function Candidate(s: SetId; w: WayId): boolean;
begin
  return !Locked(s, w) & !Retired(w) & InMask(w)
         & (!llc[s][w].valid | (!llc[s][w].relocated & !Busy(llc[s][w].line)));
end;

function VictimLegal(self: TrackerId; s: SetId; w: WayId): boolean;
begin
  if tracker[self].placed then
    return tracker[self].placeSet = s & tracker[self].placeWay = w & !llc[s][w].valid;
  endif;
  return Candidate(s, w)
         & forall o: WayId do
             !Candidate(s, o) | Rank(ClassOf(s, o)) >= Rank(ClassOf(s, w))
           endforall;
end;

-- a writeback that re-allocates an absent line may leave the mask but never takes a relocated way
function ReallocCandidate(s: SetId; w: WayId): boolean;
begin
  return !Locked(s, w) & !Retired(w)
         & (!llc[s][w].valid | (!llc[s][w].relocated & !Busy(llc[s][w].line)));
end;

function ReallocLegal(s: SetId; w: WayId): boolean;
begin
  return ReallocCandidate(s, w)
         & forall o: WayId do
             !ReallocCandidate(s, o) | HeldLast(ClassOf(s, o)) >= HeldLast(ClassOf(s, w))
           endforall;
end;

-- Every way outside the retired ones holds a relocated line that no agent locks, so the
-- written-back line goes to memory instead, because those lines stay while they are held.
function ToMemory(s: SetId): boolean;
begin
  return forall w: WayId do
           Retired(w) | (llc[s][w].valid & llc[s][w].relocated & !Locked(s, w))
         endforall;
end;

function Reallocates(t: TrackerId): boolean;
var e: EntryId;
begin
  if tracker[t].kind != WriteBack | !HasEntry(tracker[t].line) then
    return false;
  endif;
  e := EntryOf(tracker[t].line);
  return directory[e].absent & directory[e].exclusive & directory[e].sharers[tracker[t].core];
end;

function DirectoryVictimLegal(d: EntryId): boolean;
begin
  return directory[d].valid & !Busy(directory[d].line);
end;

-- A placement within the mask keeps a victim of the partition in every set. Sets without home
-- lines are left out, because they stand for the rest of the slice, where 16 ways leave room for it.
function KeepsVictim(s: SetId; w: WayId): boolean;
begin
  return !exists l: LineId do home[l] = s endexists
         | exists v: WayId do
             v != w & InMask(v) & !Retired(v) & !(llc[s][v].valid & llc[s][v].relocated)
           endexists;
end;

function TargetLegal(s: SetId; w: WayId): boolean;
begin
  return !Locked(s, w) & !Retired(w)
         & (!llc[s][w].valid
            | (!llc[s][w].private & !llc[s][w].relocated & !Busy(llc[s][w].line)));
end;

function MaskTarget(s: SetId; w: WayId): boolean;
begin
  return s != slot.fromSet & SliceOf(s) = SliceOf(slot.fromSet)
         & TargetLegal(s, w) & InMask(w) & KeepsVictim(s, w);
end;

-- A move stays in its slice and tries the partition mask under the rule first. Once no such
-- target is left it takes any legal way without the rule, as a placement past the limit does.
function MoveTarget(s: SetId; w: WayId): boolean;
begin
  return MaskTarget(s, w)
         | (s != slot.fromSet & SliceOf(s) = SliceOf(slot.fromSet) & TargetLegal(s, w)
            & !exists r: SetId do exists v: WayId do MaskTarget(r, v) endexists endexists);
end;

function HomeRoom(l: LineId; w: WayId): boolean;
begin
  return TargetLegal(home[l], w) & InMask(w);
end;

function NoneSnooped(t: TrackerId): boolean;
begin
  return forall o: CoreId do !tracker[t].snooped[o] endforall;
end;

function NoneSecondSnooped(t: TrackerId): boolean;
begin
  return forall o: CoreId do !tracker[t].secondSnooped[o] endforall;
end;

function Reads(t: TrackerId): boolean;
begin
  return tracker[t].kind = ReadShared | tracker[t].kind = ReadUnique
         | (tracker[t].kind = Upgrade
            & !(HasEntry(tracker[t].line)
                & directory[EntryOf(tracker[t].line)].sharers[tracker[t].core]));
end;

function Found(l: LineId): boolean;
begin
  return Pointed(l) | AtHome(l);
end;

function NeedsDirectoryVictim(t: TrackerId; w: WayId): boolean;
var l: LineId;
begin
  l := tracker[t].line;
  return !HasEntry(l) & !HasFreeEntry(t)
         & !(!Found(l) & policy = Classic & ClassOf(home[l], w) = Held);
end;

-- filters the victim choices of a lookup, leaving it to reject the rest
function Choice(t: TrackerId; w: WayId; d: EntryId): boolean;
var l: LineId;
begin
  l := tracker[t].line;
  if Reallocates(t) then
    return ReallocLegal(home[l], w) | (w = 0 & ToMemory(home[l]) & WriteFree());
  endif;
  if !Reads(t) then
    return true;
  endif;
  if !Found(l) & !VictimLegal(t, home[l], w) then
    return false;
  endif;
  return !NeedsDirectoryVictim(t, w) | DirectoryVictimLegal(d);
end;

-- state changes

procedure Invalidate(s: SetId; w: WayId);
begin
  undefine llc[s][w];
  llc[s][w].valid := false;
end;

procedure FreeRow(e: EntryId);
begin
  undefine directory[e];
  directory[e].valid := false;
end;

procedure Write(l: LineId; latest: boolean);
var done: boolean;
begin
  done := false;
  for i: WriteId do
    if !done & !writes[i].valid then
      writes[i].valid := true;
      writes[i].line := l;
      writes[i].latest := latest;
      writes[i].slice := SliceOf(home[l]);
      done := true;
    endif;
  endfor;
  assert done "write table full";
end;

procedure SendSnoop(c: CoreId; l: LineId; kind: Snoop);
begin
  assert snoop[c][l] = NoSnoop "second snoop to one core and line";
  assert !acks[c][l] "snoop reached a core before its acknowledgement";
  snoop[c][l] := kind;
end;

procedure FreeTracker(t: TrackerId);
begin
  undefine tracker[t];
  tracker[t].phase := Idle;
end;

procedure ClearSecond(t: TrackerId);
begin
  undefine tracker[t].secondLine;
  undefine tracker[t].secondPlaced;
  undefine tracker[t].secondSet;
  undefine tracker[t].secondWay;
  undefine tracker[t].secondSnooped;
  undefine tracker[t].secondData;
  undefine tracker[t].secondDirty;
  tracker[t].second := NoSecond;
end;

procedure Rest(t: TrackerId);
begin
  undefine tracker[t].grant;
  undefine tracker[t].snooped;
  undefine tracker[t].fill;
  undefine tracker[t].replay;
  ClearSecond(t);
  tracker[t].phase := Ready;
end;

procedure Activate(t: TrackerId);
begin
  tracker[t].phase := Active;
  tracker[t].grant := NoGrant;
  tracker[t].fill := NoFill;
  tracker[t].replay := false;
  for o: CoreId do
    tracker[t].snooped[o] := false;
  endfor;
  tracker[t].second := NoSecond;
end;

procedure StartSecond(t: TrackerId; kind: SecondKind; l: LineId);
begin
  tracker[t].second := kind;
  tracker[t].secondLine := l;
  tracker[t].secondPlaced := false;
  for o: CoreId do
    tracker[t].secondSnooped[o] := false;
  endfor;
end;

procedure Place(t: TrackerId; s: SetId; w: WayId);
begin
  tracker[t].placed := true;
  tracker[t].placeSet := s;
  tracker[t].placeWay := w;
end;

procedure Reserve(t: TrackerId; e: EntryId);
begin
  tracker[t].reserving := true;
  tracker[t].reserved := e;
end;

procedure Unreserve(t: TrackerId);
begin
  tracker[t].reserving := false;
  undefine tracker[t].reserved;
end;

procedure SnoopHolders(t: TrackerId; e: EntryId; l: LineId);
begin
  for o: CoreId do
    if directory[e].sharers[o] then
      SendSnoop(o, l, SnpInvalidate);
      tracker[t].secondSnooped[o] := true;
    endif;
  endfor;
end;

procedure MarkDirty(e: EntryId; s: SetId; w: WayId);
begin
  if llc[s][w].relocated then
    directory[e].relocatedDirty := true;
  else
    llc[s][w].dirty := true;
  endif;
end;

procedure StartReturn(l: LineId; s: SetId; w: WayId; dirty: boolean);
begin
  slot.kind := ReturnHome;
  slot.line := l;
  slot.fromSet := s;
  slot.fromWay := w;
  slot.dirty := dirty;
end;

procedure StartMove(l: LineId; s: SetId; w: WayId);
begin
  slot.kind := Move;
  slot.line := l;
  slot.fromSet := s;
  slot.fromWay := w;
end;

procedure TakeDirectoryVictim(t: TrackerId; d: EntryId);
var victim: LineId; w: WayId;
begin
  victim := directory[d].line;
  Activate(t);
  tracker[t].replay := true;
  StartSecond(t, DirectoryVictim, victim);
  SnoopHolders(t, d, victim);
  tracker[t].secondDirty := false;
  if !directory[d].absent then
    tracker[t].secondPlaced := true;
    if directory[d].pointer then
      tracker[t].secondSet := directory[d].pointerSet;
      tracker[t].secondWay := directory[d].pointerWay;
      tracker[t].secondDirty := directory[d].relocatedDirty | directory[d].exclusive;
    else
      w := HomeWay(victim);
      tracker[t].secondSet := home[victim];
      tracker[t].secondWay := w;
      llc[home[victim]][w].private := false;
      if directory[d].exclusive then
        llc[home[victim]][w].dirty := true;
      endif;
    endif;
  endif;
  FreeRow(d);
  Reserve(t, d);
end;

-- the acknowledgement waits in the slice queue, and the core may take it at any later step
procedure Acknowledge(t: TrackerId);
begin
  if QUEUED_ACKS then
    acks[tracker[t].core][tracker[t].line] := true;
  else
    cache[tracker[t].core][tracker[t].line].pending := NoRequest;
  endif;
  undefine cache[tracker[t].core][tracker[t].line].writeback;
  FreeTracker(t);
end;

-- an absent line written back takes a way in its home set, and that way's line leaves as a victim
procedure Reallocate(t: TrackerId; e: EntryId; w: WayId);
var line: LineId; set: SetId; victim: EntryId;
begin
  line := tracker[t].line;
  set := home[line];
  if llc[set][w].valid then
    if llc[set][w].dirty then
      Write(llc[set][w].line, llc[set][w].latest);
    endif;
    if llc[set][w].private then
      victim := EntryOf(llc[set][w].line);
      directory[victim].absent := true;
    endif;
  endif;
  undefine llc[set][w];
  llc[set][w].valid := true;
  llc[set][w].line := line;
  llc[set][w].dirty := true;
  llc[set][w].private := false;
  llc[set][w].relocated := false;
  llc[set][w].latest := tracker[t].data;
  FreeRow(e);
end;

-- eviction notices and write-backs
procedure Release(t: TrackerId; way: WayId);
var
  core: CoreId;
  line: LineId;
  e: EntryId;
  holder: boolean;
  owner: boolean;
  last: boolean;
  w: WayId;
begin
  core := tracker[t].core;
  line := tracker[t].line;
  holder := HasEntry(line) & directory[EntryOf(line)].sharers[core];
  if !holder then
    Acknowledge(t);
    return;
  endif;

  e := EntryOf(line);
  owner := directory[e].exclusive & tracker[t].kind = WriteBack;
  last := forall o: CoreId do o = core | !directory[e].sharers[o] endforall;
  if owner & directory[e].absent & ToMemory(home[line]) then
    Write(line, tracker[t].data);
    FreeRow(e);
    Acknowledge(t);
    return;
  endif;
  if owner & directory[e].absent then
    if llc[home[line]][way].valid & llc[home[line]][way].dirty & !WriteFree() then
      return;
    endif;
    Reallocate(t, e, way);
    Acknowledge(t);
    return;
  endif;

  if owner then
    if directory[e].pointer then
      llc[directory[e].pointerSet][directory[e].pointerWay].latest := tracker[t].data;
      directory[e].relocatedDirty := true;
    else
      w := HomeWay(line);
      llc[home[line]][w].latest := tracker[t].data;
      llc[home[line]][w].dirty := true;
    endif;
  endif;

  directory[e].sharers[core] := false;
  directory[e].exclusive := false;
  if !last then
    Acknowledge(t);
    return;
  endif;

  -- the last holder of a relocated line keeps its tracker until the take hands the line to the slot
  if !directory[e].absent & directory[e].pointer then
    tracker[t].phase := Taking;
    Place(t, directory[e].pointerSet, directory[e].pointerWay);
    tracker[t].dirty := directory[e].relocatedDirty;
    undefine cache[core][line].writeback;
    FreeRow(e);
    return;
  endif;
  if !directory[e].absent then
    llc[home[line]][HomeWay(line)].private := false;
  endif;
  FreeRow(e);
  Acknowledge(t);
end;

procedure WalkLookup(t: TrackerId);
var e: EntryId;
begin
  if !Absent(tracker[t].line) then
    FreeTracker(t);
    return;
  endif;
  e := EntryOf(tracker[t].line);
  Activate(t);
  tracker[t].dirty := false;
  tracker[t].written := false;
  for o: CoreId do
    if directory[e].sharers[o] then
      SendSnoop(o, tracker[t].line, SnpInvalidate);
      tracker[t].snooped[o] := true;
    endif;
  endfor;
  FreeRow(e);
end;

-- takes the line out of the slice with its holders, its copy and its entry
procedure TakeOut(t: TrackerId);
var l: LineId; e: EntryId; s: SetId; w: WayId; copy: boolean;
begin
  l := tracker[t].line;
  Activate(t);
  tracker[t].dirty := false;
  tracker[t].written := false;
  copy := Pointed(l) | AtHome(l);
  if copy then
    if Pointed(l) then
      e := EntryOf(l);
      s := directory[e].pointerSet;
      w := directory[e].pointerWay;
      tracker[t].dirty := directory[e].relocatedDirty;
    else
      s := home[l];
      w := HomeWay(l);
      tracker[t].dirty := llc[s][w].dirty;
    endif;
    tracker[t].data := llc[s][w].latest;

    -- a relocated copy stays locked in its way until a take after the answers invalidates it
    if Pointed(l) & (tracker[t].kind = InvalidateLine | tracker[t].kind = CleanInvalidateLine) then
      Place(t, s, w);
    else
      Invalidate(s, w);
    endif;
  endif;

  if HasEntry(l) then
    e := EntryOf(l);
    for o: CoreId do
      if directory[e].sharers[o] then
        SendSnoop(o, l, SnpInvalidate);
        tracker[t].snooped[o] := true;
      endif;
    endfor;
    if copy & directory[e].exclusive then
      tracker[t].dirty := true;
    endif;
    FreeRow(e);
  endif;
end;

-- clean downgrades an exclusive holder and keeps the line where it is
procedure CleanLookup(t: TrackerId);
var l: LineId; e: EntryId; s: SetId; w: WayId; copy: boolean;
begin
  l := tracker[t].line;
  Activate(t);
  tracker[t].dirty := false;
  tracker[t].written := false;
  copy := Pointed(l) | AtHome(l);
  if Pointed(l) then
    s := directory[EntryOf(l)].pointerSet;
    w := directory[EntryOf(l)].pointerWay;
  elsif copy then
    s := home[l];
    w := HomeWay(l);
  endif;

  if HasEntry(l) then
    e := EntryOf(l);
    if directory[e].exclusive then
      for o: CoreId do
        if directory[e].sharers[o] then
          SendSnoop(o, l, SnpDowngrade);
          tracker[t].snooped[o] := true;
        endif;
      endfor;
      directory[e].exclusive := false;
      if copy then
        MarkDirty(e, s, w);
      endif;
    endif;
  endif;
  if copy then
    Place(t, s, w);
  endif;
end;

-- retirement walk, per policy
procedure EvacuateLookup(t: TrackerId);
var l: LineId; e: EntryId; s: SetId; w: WayId; dirty: boolean;
begin
  l := tracker[t].line;
  s := tracker[t].placeSet;
  w := tracker[t].placeWay;
  assert Holds(s, w, l) "evacuated line left its way";
  if !llc[s][w].private | policy = Classic then
    TakeOut(t);
    return;
  endif;

  e := EntryOf(l);
  if policy = Relocating then
    if slot.kind != SlotIdle then
      return;
    endif;
    StartMove(l, s, w);
    FreeTracker(t);
    return;
  endif;

  if llc[s][w].relocated then
    dirty := directory[e].relocatedDirty;
  else
    dirty := llc[s][w].dirty;
  endif;
  if dirty then
    if !WriteFree() then
      return;
    endif;
    Write(l, llc[s][w].latest);
  endif;
  directory[e].absent := true;
  directory[e].pointer := false;
  undefine directory[e].pointerSet;
  undefine directory[e].pointerWay;
  undefine directory[e].relocatedDirty;
  Invalidate(s, w);
  FreeTracker(t);
end;

function Internal(kind: Request): boolean;
begin
  return kind = Walk | kind = Evacuate | kind = Flush
         | kind = CleanLine | kind = InvalidateLine | kind = CleanInvalidateLine;
end;

-- snoop data goes to the line buffer rather than to an llc way
function Buffered(t: TrackerId): boolean;
begin
  return Internal(tracker[t].kind) & !(tracker[t].kind = CleanLine & tracker[t].placed);
end;

function CopyDirty(t: TrackerId): boolean;
var s: SetId; w: WayId;
begin
  s := tracker[t].placeSet;
  w := tracker[t].placeWay;
  if llc[s][w].relocated then
    return directory[EntryOf(tracker[t].line)].relocatedDirty;
  endif;
  return llc[s][w].dirty;
end;

function ConcludeReady(t: TrackerId): boolean;
begin
  switch tracker[t].kind
  case InvalidateLine:
    return !tracker[t].placed;
  case CleanInvalidateLine:
    return !tracker[t].placed & (!tracker[t].dirty | WriteFree());
  case CleanLine:
    if tracker[t].placed then
      return !CopyDirty(t) | WriteFree();
    endif;
    return !tracker[t].dirty | WriteFree();
  else
    return !tracker[t].dirty | WriteFree();
  endswitch;
end;

-- invalidate discards dirty data, so memory then holds the line's value by definition
procedure Conclude(t: TrackerId);
var l: LineId; s: SetId; w: WayId;
begin
  l := tracker[t].line;
  switch tracker[t].kind
  case InvalidateLine:
    memory[l] := true;
    FreeTracker(t);
  case CleanLine:
    if tracker[t].placed & CopyDirty(t) then
      s := tracker[t].placeSet;
      w := tracker[t].placeWay;
      Write(l, llc[s][w].latest);
      if llc[s][w].relocated then
        directory[EntryOf(l)].relocatedDirty := false;
      else
        llc[s][w].dirty := false;
      endif;
      tracker[t].written := true;
    elsif !tracker[t].placed & tracker[t].dirty then
      Write(l, tracker[t].data);
      tracker[t].written := true;
    else
      assert memory[l] "clean left memory stale";
      FreeTracker(t);
    endif;
  case CleanInvalidateLine:
    if tracker[t].dirty then
      Write(l, tracker[t].data);
      tracker[t].written := true;
    else
      assert memory[l] "clean and invalidate left memory stale";
      FreeTracker(t);
    endif;
  else
    if tracker[t].dirty then
      Write(l, tracker[t].data);
    endif;
    FreeTracker(t);
  endswitch;
end;

-- a lookup that replays keeps the free entry it counted on, to avoid waiting for one while holding a way
procedure KeepEntry(t: TrackerId; l: LineId);
begin
  if KEEP_ENTRY & !HasEntry(l) & !tracker[t].reserving then
    Reserve(t, FreeEntry(t));
  endif;
end;

procedure Lookup(t: TrackerId; way: WayId; victim: EntryId);
var
  kind: Request;
  core: CoreId;
  line: LineId;
  set: SetId;
  e: EntryId;
  held: EntryId;
  s: SetId;
  w: WayId;
  class: WayClass;
  reuse: boolean;
  installed: boolean;
  absent: boolean;
  owner: boolean;
  others: boolean;
  moved: LineId;
begin
  kind := tracker[t].kind;
  line := tracker[t].line;
  set := home[line];

  switch kind
  case Walk:
    WalkLookup(t);
    return;
  case Evacuate:
    EvacuateLookup(t);
    return;
  case Flush, InvalidateLine, CleanInvalidateLine:
    TakeOut(t);
    return;
  case CleanLine:
    CleanLookup(t);
    return;
  endswitch;
  if kind = Evict | kind = WriteBack then
    Release(t, way);
    return;
  endif;

  core := tracker[t].core;
  if kind = Upgrade & !Reads(t) then
    e := EntryOf(line);
    Activate(t);
    for o: CoreId do
      if o != core & directory[e].sharers[o] then
        SendSnoop(o, line, SnpInvalidate);
        tracker[t].snooped[o] := true;
        directory[e].sharers[o] := false;
      endif;
    endfor;
    directory[e].exclusive := true;
    tracker[t].grant := GrantUpgrade;
    return;
  endif;
  if kind = Upgrade then
    kind := ReadUnique;
  endif;

  -- locate
  installed := false;
  reuse := false;
  if Pointed(line) then
    s := directory[EntryOf(line)].pointerSet;
    w := directory[EntryOf(line)].pointerWay;
  elsif AtHome(line) then
    s := set;
    w := HomeWay(line);
  else
    class := ClassOf(set, way);
    reuse := policy = Classic & class = Held & !HasEntry(line);
  endif;

  -- directory victim first, then replay
  if NeedsDirectoryVictim(t, way) then
    tracker[t].kind := kind;
    TakeDirectoryVictim(t, victim);
    return;
  endif;

  -- llc victim
  if !Found(line) then
    switch class
    case Empty:
    case Unheld:
      if llc[set][way].dirty then
        if !WriteFree() then
          return;
        endif;
        Write(llc[set][way].line, llc[set][way].latest);
      endif;
    case Held:
      moved := llc[set][way].line;
      held := EntryOf(moved);
      switch policy
      case Relocating:
        if slot.kind != SlotIdle then
          return;
        endif;
        StartMove(moved, set, way);
        tracker[t].kind := kind;
        KeepEntry(t, line);
        Place(t, set, way);
        return;
      case Classic:
        Activate(t);
        StartSecond(t, BackInvalidate, moved);
        SnoopHolders(t, held, moved);
        tracker[t].secondData := llc[set][way].latest;
        tracker[t].secondDirty := llc[set][way].dirty | directory[held].exclusive;
        if !reuse then
          FreeRow(held);
        endif;
      case NonInclusive:
        if llc[set][way].dirty then
          if !WriteFree() then
            return;
          endif;
          Write(moved, llc[set][way].latest);
        endif;
        directory[held].absent := true;
      endswitch;
    case Moved:
      error "relocated way chosen as a victim";
    endswitch;

    undefine llc[set][way];
    llc[set][way].valid := true;
    llc[set][way].line := line;
    llc[set][way].dirty := false;
    llc[set][way].private := true;
    llc[set][way].relocated := false;
    s := set;
    w := way;
    installed := true;
  endif;

  if tracker[t].phase != Active then
    Activate(t);
  endif;

  -- directory entry
  if HasEntry(line) then
    e := EntryOf(line);
  else
    if reuse then
      e := held;
    else
      e := FreeEntry(t);
    endif;
    FreeRow(e);
    directory[e].valid := true;
    directory[e].line := line;
    directory[e].exclusive := false;
    for o: CoreId do
      directory[e].sharers[o] := false;
    endfor;
    directory[e].absent := false;
    directory[e].pointer := false;
    llc[s][w].private := true;
  endif;
  Unreserve(t);

  absent := directory[e].absent;
  directory[e].absent := false;
  owner := directory[e].exclusive & !directory[e].sharers[core];
  others := exists o: CoreId do o != core & directory[e].sharers[o] endexists;

  -- coherence
  if kind = ReadShared then
    for o: CoreId do
      if owner & directory[e].sharers[o] then
        SendSnoop(o, line, SnpDowngrade);
        tracker[t].snooped[o] := true;
      endif;
    endfor;
    directory[e].exclusive := !others;
    directory[e].sharers[core] := true;
    if others then
      tracker[t].grant := GrantShared;
    else
      tracker[t].grant := GrantExclusive;
    endif;
  else
    for o: CoreId do
      if o != core & directory[e].sharers[o] then
        SendSnoop(o, line, SnpInvalidate);
        tracker[t].snooped[o] := true;
        directory[e].sharers[o] := false;
      endif;
    endfor;
    directory[e].exclusive := true;
    directory[e].sharers[core] := true;
    tracker[t].grant := GrantExclusive;
  endif;

  if owner then
    MarkDirty(e, s, w);
  endif;
  -- an absent line with snoop targets reads memory only once every answer is clean
  if installed then
    if absent & !NoneSnooped(t) then
      tracker[t].fill := FillIfClean;
    else
      tracker[t].fill := FillNow;
    endif;
  endif;

  tracker[t].kind := kind;
  Place(t, s, w);
end;

function SecondReady(t: TrackerId): boolean;
begin
  if !NoneSecondSnooped(t) then
    return false;
  endif;
  if tracker[t].second = BackInvalidate
     | (tracker[t].second = DirectoryVictim & !tracker[t].secondPlaced) then
    return !tracker[t].secondDirty | WriteFree();
  endif;
  if llc[tracker[t].secondSet][tracker[t].secondWay].relocated then
    return slot.kind = SlotIdle;
  endif;
  return true;
end;

procedure FinishSecond(t: TrackerId);
begin
  alias k: tracker[t] do
    if k.second = BackInvalidate | !k.secondPlaced then
      if k.secondDirty then
        Write(k.secondLine, k.secondData);
      endif;
    elsif llc[k.secondSet][k.secondWay].relocated then
      StartReturn(k.secondLine, k.secondSet, k.secondWay, k.secondDirty);
    endif;
  endalias;
  ClearSecond(t);
end;

-- every copy but the writer's goes stale
procedure Store(c: CoreId; l: LineId);
begin
  for o: CoreId do
    if o != c then
      if cache[o][l].state != Invalid then
        cache[o][l].latest := false;
      endif;
      if !isundefined(cache[o][l].writeback) then
        cache[o][l].writeback := false;
      endif;
    endif;
  endfor;
  for s: SetId do
    for w: WayId do
      if Holds(s, w, l) & !isundefined(llc[s][w].latest) then
        llc[s][w].latest := false;
      endif;
    endfor;
  endfor;
  for t: TrackerId do
    if tracker[t].phase != Idle then
      if tracker[t].line = l & !isundefined(tracker[t].data) then
        tracker[t].data := false;
      endif;
      if tracker[t].second != NoSecond & tracker[t].secondLine = l
         & !isundefined(tracker[t].secondData) then
        tracker[t].secondData := false;
      endif;
    endif;
  endfor;
  for i: WriteId do
    if writes[i].valid & writes[i].line = l then
      writes[i].latest := false;
    endif;
  endfor;
  memory[l] := false;
  cache[c][l].state := Modified;
  cache[c][l].latest := true;
end;

-- the core takes a grant in the step that sends it, as the tracker holds the line until then anyway
procedure Deliver(c: CoreId; l: LineId; kind: Grant; latest: boolean);
var wanted: Request;
begin
  wanted := cache[c][l].pending;
  alias line: cache[c][l] do
    switch wanted
    case ReadShared:
      if kind != GrantShared & kind != GrantExclusive then
        error "unexpected response to ReadShared";
      endif;
    case ReadUnique:
      if kind != GrantExclusive then
        error "unexpected response to ReadUnique";
      endif;
    case Upgrade:
      if kind = GrantUpgrade then
        if line.state != Shared then
          error "dataless grant to a core that lost its copy";
        endif;
      elsif kind != GrantExclusive then
        error "unexpected response to Upgrade";
      endif;
    else
      error "grant without a request";
    endswitch;

    if kind != GrantUpgrade then
      assert latest "read returned stale data";
      line.latest := true;
    endif;
    if kind = GrantShared then
      line.state := Shared;
    else
      line.state := Exclusive;
    endif;
    line.pending := NoRequest;
  endalias;

  -- ownership is asked for to write, so the store is taken with the grant
  if wanted = ReadUnique | wanted = Upgrade then
    Store(c, l);
  endif;
end;

-- internal steps of a tracker that wait on nothing outside it
procedure Advance(t: TrackerId);
var core: CoreId; line: LineId; grant: Grant; latest: boolean;
begin
  alias k: tracker[t] do
    if k.phase != Active then
      return;
    endif;
    if k.fill = FillNow | (k.fill = FillIfClean & NoneSnooped(t)) then
      llc[k.placeSet][k.placeWay].latest := memory[k.line];
      k.fill := NoFill;
    endif;
    if (k.second = DirectoryVictim | k.second = BackInvalidate) & SecondReady(t) then
      FinishSecond(t);
    endif;
    if !NoneSnooped(t) | k.second != NoSecond then
      return;
    endif;
    if Internal(k.kind) then
      if !k.written & ConcludeReady(t) then
        Conclude(t);
      endif;
    elsif k.replay then
      Rest(t);
    elsif k.fill = NoFill then
      core := k.core;
      line := k.line;
      grant := k.grant;
      latest := true;
      if grant != GrantUpgrade then
        latest := llc[k.placeSet][k.placeWay].latest;
      endif;
      FreeTracker(t);
      Deliver(core, line, grant, latest);
    endif;
  endalias;
end;

-- the slice routes an answer to the tracker named in its snoop tag
procedure TakeAnswer(c: CoreId; l: LineId; dirty: boolean; latest: boolean);
var taken: boolean;
begin
  taken := false;
  for t: TrackerId do
    alias k: tracker[t] do
      if k.phase = Active & k.line = l & k.snooped[c] then
        k.snooped[c] := false;
        taken := true;
        if dirty then
          if Buffered(t) then
            k.data := latest;
            k.dirty := true;
          elsif !k.placed then
            error "dirty answer to a dataless upgrade";
          else
            if llc[k.placeSet][k.placeWay].relocated then
              assert directory[EntryOf(l)].relocatedDirty "dirty answer to a line not marked dirty";
            else
              assert llc[k.placeSet][k.placeWay].dirty "dirty answer to a line not marked dirty";
            endif;
            llc[k.placeSet][k.placeWay].latest := latest;
            if k.fill = FillIfClean then
              k.fill := NoFill;
            endif;
          endif;
        endif;
      elsif k.phase = Active & k.second != NoSecond & k.secondLine = l & k.secondSnooped[c] then
        k.secondSnooped[c] := false;
        taken := true;
        if dirty then
          if k.second = BackInvalidate | !k.secondPlaced then
            k.secondData := latest;
            k.secondDirty := true;
          else
            if llc[k.secondSet][k.secondWay].relocated then
              k.secondDirty := true;
            else
              assert llc[k.secondSet][k.secondWay].dirty "dirty answer to a line not marked dirty";
            endif;
            llc[k.secondSet][k.secondWay].latest := latest;
          endif;
        endif;
      endif;
    endalias;
  endfor;
  if !taken then
    error "snoop answer that no tracker expects";
  endif;
  for t: TrackerId do
    Advance(t);
  endfor;
end;

procedure StartInternal(l: LineId; kind: Request);
var done: boolean;
begin
  done := false;
  for t: TrackerId do
    if !done & tracker[t].phase = Idle then
      tracker[t].phase := Waiting;
      tracker[t].kind := kind;
      tracker[t].line := l;
      tracker[t].placed := false;
      tracker[t].reserving := false;
      tracker[t].second := NoSecond;
      if !HeldByOther(l, t) then
        tracker[t].phase := Ready;
      endif;
      done := true;
    endif;
  endfor;
  assert done "no free tracker";
end;

function TrackerFree(): boolean;
begin
  return exists t: TrackerId do tracker[t].phase = Idle endexists;
end;

-- a queued acknowledgement keeps the credit of its request until the core takes it
function CreditFree(): boolean;
var used: 0..TRACKER_COUNT + CORE_COUNT * LINE_COUNT;
begin
  used := 0;
  for t: TrackerId do
    if tracker[t].phase != Idle & !Internal(tracker[t].kind) then
      used := used + 1;
    endif;
  endfor;
  for c: CoreId do
    for l: LineId do
      if acks[c][l] then
        used := used + 1;
      endif;
    endfor;
  endfor;
  return TrackerFree() & used < TRACKER_COUNT;
end;

-- the request takes a tracker as it is sent, so the port queue is not modelled
procedure Issue(c: CoreId; l: LineId; kind: Request);
var done: boolean;
begin
  done := false;
  for t: TrackerId do
    if !done & tracker[t].phase = Idle then
      tracker[t].phase := Waiting;
      tracker[t].kind := kind;
      tracker[t].core := c;
      tracker[t].line := l;
      if kind = WriteBack then
        tracker[t].data := cache[c][l].writeback;
      endif;
      tracker[t].placed := false;
      tracker[t].reserving := false;
      tracker[t].second := NoSecond;
      if !HeldByOther(l, t) then
        tracker[t].phase := Ready;
      endif;
      done := true;
    endif;
  endfor;
  cache[c][l].pending := kind;
end;

-- cores

ruleset c: CoreId; l: LineId do

  rule "core reads shared"
    cache[c][l].state = Invalid & cache[c][l].pending = NoRequest & CreditFree() & quiesce = Running
  ==>
  begin
    Issue(c, l, ReadShared);
  end;

  rule "core reads unique"
    cache[c][l].state = Invalid & cache[c][l].pending = NoRequest & CreditFree() & quiesce = Running
  ==>
  begin
    Issue(c, l, ReadUnique);
  end;

  rule "core upgrades"
    cache[c][l].state = Shared & cache[c][l].pending = NoRequest & CreditFree() & quiesce = Running
  ==>
  begin
    Issue(c, l, Upgrade);
  end;

  rule "core evicts"
    (cache[c][l].state = Shared | cache[c][l].state = Exclusive)
    & cache[c][l].pending = NoRequest & CreditFree() & quiesce = Running
  ==>
  begin
    cache[c][l].state := Invalid;
    undefine cache[c][l].latest;
    Issue(c, l, Evict);
  end;

  rule "core writes back"
    cache[c][l].state = Modified & cache[c][l].pending = NoRequest & CreditFree() & quiesce = Running
  ==>
  begin
    cache[c][l].writeback := cache[c][l].latest;
    cache[c][l].state := Invalid;
    undefine cache[c][l].latest;
    Issue(c, l, WriteBack);
  end;

  rule "core takes acknowledgement"
    acks[c][l]
  ==>
  begin
    acks[c][l] := false;
    cache[c][l].pending := NoRequest;
  end;

  rule "core stores"
    cache[c][l].state = Exclusive
  ==>
  begin
    Store(c, l);
  end;

  -- the slice takes the answer in the same step, because nothing else can touch the line meanwhile
  rule "core answers snoop"
    snoop[c][l] != NoSnoop
  ==>
  var dirty: boolean; latest: boolean;
  begin
    dirty := false;
    latest := false;
    alias line: cache[c][l] do
      if line.state = Modified then
        dirty := true;
        latest := line.latest;
      elsif line.state = Invalid & line.pending = WriteBack & !isundefined(line.writeback) then
        dirty := true;
        latest := line.writeback;
        if SURRENDER_ONCE then
          undefine line.writeback;
        endif;
      endif;
      if snoop[c][l] = SnpInvalidate then
        line.state := Invalid;
        undefine line.latest;
      elsif line.state != Invalid then
        line.state := Shared;
      endif;
    endalias;
    snoop[c][l] := NoSnoop;
    TakeAnswer(c, l, dirty, latest);
  end;

endruleset;

-- slice

ruleset t: TrackerId do

  rule "tracker takes its line"
    tracker[t].phase = Waiting & !HeldByOther(tracker[t].line, t)
  ==>
  begin
    tracker[t].phase := Ready;
  end;

  rule "tracker finishes victim"
    tracker[t].phase = Active
    & (tracker[t].second = DirectoryVictim | tracker[t].second = BackInvalidate)
    & SecondReady(t)
  ==>
  begin
    FinishSecond(t);
    Advance(t);
  end;

  rule "tracker concludes internal request"
    tracker[t].phase = Active & Internal(tracker[t].kind) & NoneSnooped(t)
    & tracker[t].second = NoSecond & !tracker[t].written & ConcludeReady(t)
  ==>
  begin
    Conclude(t);
  end;

  rule "tracker takes relocated copy"
    tracker[t].phase = Active & tracker[t].placed & NoneSnooped(t)
    & (tracker[t].kind = InvalidateLine | tracker[t].kind = CleanInvalidateLine)
  ==>
  begin
    Invalidate(tracker[t].placeSet, tracker[t].placeWay);
    tracker[t].placed := false;
    undefine tracker[t].placeSet;
    undefine tracker[t].placeWay;
    Advance(t);
  end;

  rule "tracker hands relocated line to the slot"
    tracker[t].phase = Taking & slot.kind = SlotIdle
  ==>
  begin
    StartReturn(tracker[t].line, tracker[t].placeSet, tracker[t].placeWay, tracker[t].dirty);
    Acknowledge(t);
  end;

  rule "maintenance completes at the write response"
    tracker[t].phase = Active & Internal(tracker[t].kind) & tracker[t].written
    & !exists i: WriteId do writes[i].valid & writes[i].line = tracker[t].line endexists
  ==>
  begin
    assert memory[tracker[t].line] "maintenance completed before memory was current";
    FreeTracker(t);
  end;

endruleset;

ruleset t: TrackerId; w: WayId; d: EntryId do
  rule "tracker looks up"
    tracker[t].phase = Ready & Choice(t, w, d)
  ==>
  begin
    Lookup(t, w, d);
    Advance(t);
  end;
endruleset;

-- relocation slot

ruleset s: SetId; w: WayId do
  rule "slot moves line"
    slot.kind = Move & MoveTarget(s, w)
    & (!llc[s][w].valid | !llc[s][w].dirty | WriteFree())
  ==>
  var moved: LineId; e: EntryId; dirty: boolean; latest: boolean;
  begin
    moved := slot.line;
    e := EntryOf(moved);
    if llc[slot.fromSet][slot.fromWay].relocated then
      dirty := directory[e].relocatedDirty;
    else
      dirty := llc[slot.fromSet][slot.fromWay].dirty;
    endif;
    latest := llc[slot.fromSet][slot.fromWay].latest;
    if llc[s][w].valid & llc[s][w].dirty then
      Write(llc[s][w].line, llc[s][w].latest);
    endif;

    undefine llc[s][w];
    llc[s][w].valid := true;
    llc[s][w].line := moved;
    llc[s][w].private := true;
    llc[s][w].latest := latest;
    if s = home[moved] then
      llc[s][w].relocated := false;
      llc[s][w].dirty := dirty;
      directory[e].pointer := false;
      undefine directory[e].pointerSet;
      undefine directory[e].pointerWay;
      undefine directory[e].relocatedDirty;
    else
      llc[s][w].relocated := true;
      directory[e].pointer := true;
      directory[e].pointerSet := s;
      directory[e].pointerWay := w;
      directory[e].relocatedDirty := dirty;
    endif;
    Invalidate(slot.fromSet, slot.fromWay);
    undefine slot;
    slot.kind := SlotIdle;
  end;
endruleset;

ruleset w: WayId do
  rule "slot returns line home"
    slot.kind = ReturnHome & HomeRoom(slot.line, w)
    & (!llc[home[slot.line]][w].valid | !llc[home[slot.line]][w].dirty | WriteFree())
  ==>
  var set: SetId;
  begin
    set := home[slot.line];
    if llc[set][w].valid & llc[set][w].dirty then
      Write(llc[set][w].line, llc[set][w].latest);
    endif;
    llc[set][w].valid := true;
    llc[set][w].line := slot.line;
    llc[set][w].private := false;
    llc[set][w].relocated := false;
    llc[set][w].dirty := slot.dirty;
    llc[set][w].latest := llc[slot.fromSet][slot.fromWay].latest;
    Invalidate(slot.fromSet, slot.fromWay);
    undefine slot;
    slot.kind := SlotIdle;
  end;
endruleset;

rule "slot writes line back"
  slot.kind = ReturnHome
  & !exists w: WayId do HomeRoom(slot.line, w) endexists
  & (!slot.dirty | WriteFree())
==>
begin
  if slot.dirty then
    Write(slot.line, llc[slot.fromSet][slot.fromWay].latest);
  endif;
  Invalidate(slot.fromSet, slot.fromWay);
  undefine slot;
  slot.kind := SlotIdle;
end;

-- memory, configuration and walks

ruleset i: WriteId do
  rule "memory completes write"
    writes[i].valid
  ==>
  begin
    memory[writes[i].line] := writes[i].latest;
    undefine writes[i];
    writes[i].valid := false;
  end;
endruleset;

ruleset p: Policy do
  rule "policy commits"
    SWITCHING & !walking & quiesce = Running & p != policy
    & (!ONE_COMMIT | (policy = FIRST_POLICY & p = ONE_COMMIT_POLICY))
  ==>
  begin
    if policy = NonInclusive then
      walking := true;
    endif;
    policy := p;
  end;
endruleset;

ruleset l: LineId; t: TrackerId do
  rule "walk takes line"
    walking & tracker[t].phase = Idle & Absent(l)
    & !exists o: TrackerId do tracker[o].phase != Idle & tracker[o].kind = Walk & tracker[o].line = l endexists
  ==>
  begin
    tracker[t].phase := Waiting;
    tracker[t].kind := Walk;
    tracker[t].line := l;
    tracker[t].placed := false;
    tracker[t].reserving := false;
    tracker[t].second := NoSecond;
  end;
endruleset;

rule "walk completes"
  walking
  & !exists l: LineId do Absent(l) endexists
  & !exists t: TrackerId do tracker[t].phase != Idle & tracker[t].kind = Walk endexists
==>
begin
  walking := false;
end;

-- maintenance by address, one command at a time

function MaintenanceBusy(): boolean;
begin
  return exists t: TrackerId do
           tracker[t].phase != Idle
           & (tracker[t].kind = CleanLine | tracker[t].kind = InvalidateLine
              | tracker[t].kind = CleanInvalidateLine)
         endexists;
end;

ruleset l: LineId do
  rule "software cleans line"
    MAINTENANCE & !MaintenanceBusy() & TrackerFree() & quiesce = Running
  ==>
  begin
    StartInternal(l, CleanLine);
  end;

  rule "software invalidates line"
    MAINTENANCE & !MaintenanceBusy() & TrackerFree() & quiesce = Running
  ==>
  begin
    StartInternal(l, InvalidateLine);
  end;

  rule "software cleans and invalidates line"
    MAINTENANCE & !MaintenanceBusy() & TrackerFree() & quiesce = Running
  ==>
  begin
    StartInternal(l, CleanInvalidateLine);
  end;
endruleset;

-- way retirement

rule "retirement commits"
  RETIREMENT & !retired[RETIRED_WAY] & quiesce = Running
==>
begin
  retired[RETIRED_WAY] := true;
  retiring := true;
end;

ruleset s: SetId; w: WayId do
  rule "walk takes retired way"
    retiring & Retired(w) & llc[s][w].valid & !Locked(s, w) & !Busy(llc[s][w].line)
    & TrackerFree()
  ==>
  var l: LineId;
  begin
    l := llc[s][w].line;
    StartInternal(l, Evacuate);
    for t: TrackerId do
      if tracker[t].phase = Ready & tracker[t].kind = Evacuate & tracker[t].line = l then
        Place(t, s, w);
      endif;
    endfor;
  end;
endruleset;

-- a way locked when the walk passed is visited again, as a replay can still install into it
function RetiredWayEmpty(s: SetId; w: WayId): boolean;
begin
  return !Retired(w) | (!llc[s][w].valid & !Locked(s, w));
end;

rule "retirement walk completes"
  retiring
  & forall s: SetId do forall w: WayId do RetiredWayEmpty(s, w) endforall endforall
  & !exists t: TrackerId do tracker[t].phase != Idle & tracker[t].kind = Evacuate endexists
==>
begin
  retiring := false;
end;

-- slice count change at the full quiesce point

function Flushable(l: LineId): boolean;
begin
  return upper[l]
         & (HasEntry(l)
            | exists s: SetId do exists w: WayId do Holds(s, w, l) endexists endexists);
end;

function TrackersIdle(): boolean;
begin
  return forall t: TrackerId do tracker[t].phase = Idle endforall;
end;

rule "slice count commits"
  SLICE_CHANGE & quiesce = Running & !walking
==>
begin
  quiesce := Draining;
end;

rule "slices drained"
  quiesce = Draining & slot.kind = SlotIdle & TrackersIdle()
==>
begin
  quiesce := Flushing;
end;

ruleset l: LineId do
  rule "flush takes line"
    quiesce = Flushing & Flushable(l) & TrackerFree()
    & !exists t: TrackerId do TrackerOn(t, l) endexists
  ==>
  begin
    StartInternal(l, Flush);
  end;
endruleset;

rule "flush completes"
  quiesce = Flushing & TrackersIdle() & !exists l: LineId do Flushable(l) endexists
==>
begin
  quiesce := Settling;
end;

rule "hash changes"
  quiesce = Settling & (!QUIESCE_WAITS_WRITES | forall i: WriteId do !writes[i].valid endforall)
==>
begin
  slices := 3 - slices;
  for l: LineId do
    if upper[l] then
      if slices = 2 then
        home[l] := SLICE_ONE_SET;
      else
        home[l] := 0;
      endif;
    endif;
  endfor;
  quiesce := Running;
end;

startstate
var count: 0..LINE_COUNT;
begin
  count := 0;
  for l: LineId do
    upper[l] := SLICE_CHANGE & count >= SET_ZERO_LINES;
    if count < SET_ZERO_LINES then
      home[l] := 0;
    elsif SLICE_CHANGE then
      home[l] := SLICE_ONE_SET;
    else
      home[l] := 1;
    endif;
    count := count + 1;
  endfor;
  policy := FIRST_POLICY;
  walking := false;
  for w: WayId do
    retired[w] := false;
  endfor;
  retiring := false;
  quiesce := Running;
  slices := SLICE_CHANGE ? 2 : 1;
  for c: CoreId do
    for l: LineId do
      undefine cache[c][l];
      cache[c][l].state := Invalid;
      cache[c][l].pending := NoRequest;
      snoop[c][l] := NoSnoop;
      acks[c][l] := false;
    endfor;
  endfor;
  for s: SetId do
    for w: WayId do
      Invalidate(s, w);
    endfor;
  endfor;
  for e: EntryId do
    FreeRow(e);
  endfor;
  for l: LineId do
    memory[l] := true;
  endfor;
  for t: TrackerId do
    FreeTracker(t);
  endfor;
  undefine slot;
  slot.kind := SlotIdle;
  for i: WriteId do
    undefine writes[i];
    writes[i].valid := false;
  endfor;
end;

-- a run with one commit follows the new policy only while relocated lines are left, or while a
-- tracker that may have removed the last one is still at work
assume "relocated lines after the commit"
  !ONE_COMMIT | policy = FIRST_POLICY | slot.kind != SlotIdle
  | exists s: SetId do
      exists w: WayId do llc[s][w].valid & llc[s][w].relocated endexists
    endexists
  | (LATE_THIRD_LINE & exists t: TrackerId do tracker[t].phase != Idle & tracker[t].placed endexists);

function Untouched(l: LineId): boolean;
begin
  return !HasEntry(l) & !Moving(l)
         & forall c: CoreId do
             cache[c][l].state = Invalid & cache[c][l].pending = NoRequest
           endforall
         & forall s: SetId do forall w: WayId do !Holds(s, w, l) endforall endforall;
end;

-- a cut run leaves the line homed in set 1 alone until the commit
assume "third line waits for the commit"
  !LATE_THIRD_LINE | policy != FIRST_POLICY
  | forall l: LineId do home[l] = 0 | Untouched(l) endforall;

-- properties

function SingleWriter(l: LineId): boolean;
var owners: 0..CORE_COUNT; copies: 0..CORE_COUNT;
begin
  owners := 0;
  copies := 0;
  for c: CoreId do
    switch cache[c][l].state
    case Invalid:
    case Shared:
      copies := copies + 1;
    else
      owners := owners + 1;
      copies := copies + 1;
    endswitch;
  endfor;
  return owners = 0 | copies = 1;
end;

function Covered(l: LineId; c: CoreId): boolean;
var e: EntryId;
begin
  if !HasEntry(l) then
    return false;
  endif;
  e := EntryOf(l);
  return directory[e].sharers[c] & (cache[c][l].state = Shared | directory[e].exclusive);
end;

function Reached(s: SetId; w: WayId): boolean;
var l: LineId; e: EntryId;
begin
  l := llc[s][w].line;
  if llc[s][w].relocated then
    if s = home[l] | SliceOf(s) != SliceOf(home[l]) | !HasEntry(l) then
      return false;
    endif;
    e := EntryOf(l);
    return !directory[e].absent & directory[e].pointer
           & directory[e].pointerSet = s & directory[e].pointerWay = w & !AtHome(l);
  endif;
  if s != home[l] | !llc[s][w].private = HasEntry(l) then
    return false;
  endif;
  if HasEntry(l) then
    e := EntryOf(l);
    return !directory[e].absent & !directory[e].pointer;
  endif;
  return true;
end;

function PointerGood(e: EntryId): boolean;
begin
  return Holds(directory[e].pointerSet, directory[e].pointerWay, directory[e].line)
         & llc[directory[e].pointerSet][directory[e].pointerWay].relocated
         & llc[directory[e].pointerSet][directory[e].pointerWay].private;
end;

function LatestKept(l: LineId): boolean;
var e: EntryId; w: WayId;
begin
  for c: CoreId do
    if cache[c][l].state = Modified | !isundefined(cache[c][l].writeback) then
      return true;
    endif;
  endfor;
  if AtHome(l) then
    w := HomeWay(l);
    return !isundefined(llc[home[l]][w].latest)
           & llc[home[l]][w].latest & (llc[home[l]][w].dirty | memory[l]);
  endif;
  if Pointed(l) then
    e := EntryOf(l);
    return llc[directory[e].pointerSet][directory[e].pointerWay].latest
           & (directory[e].relocatedDirty | memory[l]);
  endif;
  return memory[l];
end;

invariant "single writer or multiple readers"
  forall l: LineId do SingleWriter(l) endforall;

invariant "every copy holds the latest write"
  forall l: LineId do
    forall c: CoreId do
      cache[c][l].state = Invalid | cache[c][l].latest
    endforall
  endforall;

invariant "directory covers every holder"
  forall l: LineId do
    forall c: CoreId do
      cache[c][l].state = Invalid | Covered(l, c) | Moving(l)
    endforall
  endforall;

invariant "inclusion"
  policy = NonInclusive | walking
  | forall e: EntryId do
      !directory[e].valid
      | (!directory[e].absent & (directory[e].pointer | AtHome(directory[e].line)))
      | Moving(directory[e].line)
    endforall;

invariant "entry has holders"
  forall e: EntryId do
    !directory[e].valid
    | exists c: CoreId do directory[e].sharers[c] endexists
    | Moving(directory[e].line)
  endforall;

invariant "single reach"
  forall s: SetId do
    forall w: WayId do
      !llc[s][w].valid | Reached(s, w) | Locked(s, w) | Moving(llc[s][w].line)
    endforall
  endforall;

invariant "pointer reaches its line"
  forall e: EntryId do
    !directory[e].valid | !directory[e].pointer | PointerGood(e) | Moving(directory[e].line)
  endforall;

invariant "memory or llc holds the latest write"
  forall l: LineId do LatestKept(l) | Moving(l) endforall;

invariant "retired ways stay empty after the walk"
  retiring | forall s: SetId do forall w: WayId do RetiredWayEmpty(s, w) endforall endforall;

liveness "slice drains"
  !DRAIN_CHECK
  | (slot.kind = SlotIdle
     & forall t: TrackerId do tracker[t].phase = Idle endforall
     & forall i: WriteId do !writes[i].valid endforall);
