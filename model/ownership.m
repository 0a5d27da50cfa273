-- Ownership, commit, GC and scrub protocol of one logical block

const
  TAG_COUNT: 3;
  LPN_COUNT: 2;
  PB_COUNT: 5;
  HANDLE_COUNT: 3;
  RESERVE: 1;
  GC_THRESHOLD: 2;
  BATCH_LIMIT: 2;
  WRITE_BUDGET: 3;
  LOOKUP_BUDGET: 1;
  SCRUB_BUDGET: 1;
  VERSION_MAX: WRITE_BUDGET + 1;

type
  TagId: scalarset(TAG_COUNT);
  PbId: scalarset(PB_COUNT);
  HandleId: scalarset(HANDLE_COUNT);
  FifoIndex: 0..TAG_COUNT - 1;
  FifoCount: 0..TAG_COUNT;
  Lpn: 0..LPN_COUNT - 1;
  PbCount: 0..PB_COUNT;
  Version: 0..VERSION_MAX;
  WriteCount: 0..WRITE_BUDGET;
  LookupCount: 0..LOOKUP_BUDGET;
  ScrubCount: 0..SCRUB_BUDGET;
  Stream: enum {HOST, GC, SCRUB};

  -- A PB holds exactly one unit in this model. lpn and version are
  -- undefined while it is erased.
  Block: record
    used: boolean;
    programmed: boolean;
    lpn: Lpn;
    version: Version;
  end;

  Map: array [Lpn] of PbId;

  -- map is undefined while the heap block is free
  Descriptor: record
    live: boolean;
    map: Map;
  end;

  TagState: enum {
    TAG_IDLE,
    LOOKUP_QUEUED,
    LOOKUP_GRANTED,
    LOOKUP_RESPONDED,
    WRITE_SIZE,
    WRITE_HELD,
    WRITE_BATCH,
    WRITE_CLOSED,
    WRITE_PROGRAM,
    WRITE_PROGRAMMED
  };

  -- version: a write's own version, or the oldest one a lookup may return
  Tag: record
    state: TagState;
    lpn: Lpn;
    version: Version;
    blocked: boolean;
    handle: HandleId;
    loc: PbId;
  end;

  ExclusiveState: enum {EX_NONE, EX_WAITING, EX_HELD};
  UpdateState: enum {UP_IDLE, UP_WAIT_LOCK, UP_LOCKED};

  Update: record
    state: UpdateState;
    group: Stream;
  end;

  GcState: enum {
    GC_IDLE,
    GC_LOOKUP,
    GC_PROGRAM,
    GC_COMMIT,
    GC_RESOLVED,
    GC_FENCE
  };

  RelocState: enum {RL_NONE, RL_QUEUED, RL_PROGRAM, RL_PROGRAMMED};

  -- the relocation source is always the victim
  Gc: record
    state: GcState;
    victim: PbId;
    reloc: RelocState;
    lpn: Lpn;
    dest: PbId;
    version: Version;
    fence: array [TagId] of boolean;
  end;

  ScrubState: enum {SC_IDLE, SC_LOOKUP, SC_COPY};

  Scrub: record
    state: ScrubState;
    lpn: Lpn;
  end;

  -- Held: the destination is taken for the LB, the LU not yet looked up.
  -- Wait: looked up, not yet handed. Issued: its program is in flight. Done:
  -- programmed, its group not yet taken by the update engine. Taken: in the
  -- group the update engine holds.
  CopyState: enum {CP_NONE, CP_HELD, CP_WAIT, CP_ISSUED, CP_DONE, CP_TAKEN};

  Copy: record
    state: CopyState;
    src: PbId;
    dest: PbId;
    version: Version;
  end;

var
  tags: array [TagId] of Tag;
  fifo: array [FifoIndex] of TagId;
  fifo_count: FifoCount;
  exclusive: ExclusiveState;
  update: Update;
  directory: HandleId;
  heap: array [HandleId] of Descriptor;
  blocks: array [PbId] of Block;
  gc: Gc;
  scrub: Scrub;
  copies: array [Lpn] of Copy;

  -- ghost state for the checks
  latest: array [Lpn] of Version;
  issued: array [Lpn] of Version;
  writes_left: WriteCount;
  lookups_left: LookupCount;
  scrubs_left: ScrubCount;
  scrub_dropped: boolean;

------------------------------------------------------------------------------
-- helpers

function IsWrite(s: TagState): boolean;
begin
  return s = WRITE_SIZE | s = WRITE_HELD | s = WRITE_BATCH | s = WRITE_CLOSED
       | s = WRITE_PROGRAM | s = WRITE_PROGRAMMED;
end;

function InHostBatch(s: TagState): boolean;
begin
  return s = WRITE_BATCH | s = WRITE_CLOSED | s = WRITE_PROGRAM
       | s = WRITE_PROGRAMMED;
end;

function InFlightBatch(s: TagState): boolean;
begin
  return s = WRITE_CLOSED | s = WRITE_PROGRAM | s = WRITE_PROGRAMMED;
end;

function FreeBlocks(): PbCount;
var n: PbCount;
begin
  n := 0;
  for b: PbId do
    if !blocks[b].used then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- active shared readers: host contexts, GC and scrub lookups
function ReaderActive(): boolean;
begin
  return exists t: TagId do tags[t].state = LOOKUP_GRANTED endexists;
end;

-- units being programmed, or programmed and not yet resolved by a commit
function Pending(b: PbId): boolean;
begin
  return (exists t: TagId do
            (tags[t].state = WRITE_PROGRAM | tags[t].state = WRITE_PROGRAMMED)
            & tags[t].loc = b
          endexists)
       | ((gc.reloc = RL_PROGRAM | gc.reloc = RL_PROGRAMMED) & gc.dest = b)
       | (exists l: Lpn do
            copies[l].state != CP_NONE & copies[l].dest = b
          endexists);
end;

function Valid(b: PbId): boolean;
begin
  return exists l: Lpn do heap[directory].map[l] = b endexists;
end;

function Candidate(b: PbId): boolean;
begin
  return blocks[b].used & !Pending(b);
end;

-- greedy: no candidate holds fewer valid units
function GreedyVictim(b: PbId): boolean;
begin
  return Candidate(b)
       & (Valid(b) -> forall o: PbId do !Candidate(o) | Valid(o) endforall);
end;

-- a write goes to the batch only once no earlier write to its LPN is
-- uncommitted
function EarlierWritePending(t: TagId): boolean;
begin
  return exists o: TagId do
           o != t & IsWrite(tags[o].state) & tags[o].lpn = tags[t].lpn
           & tags[o].version < tags[t].version
         endexists;
end;

function BatchSize(): WriteCount;
var n: WriteCount;
begin
  n := 0;
  for t: TagId do
    if tags[t].state = WRITE_BATCH then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

procedure FifoPush(t: TagId);
begin
  assert fifo_count < TAG_COUNT "lock queue overflow";
  fifo[fifo_count] := t;
  fifo_count := fifo_count + 1;
end;

-- markers leave from any position, lookups from the head
procedure FifoRemove(t: TagId);
var found: boolean;
begin
  found := false;
  for i: FifoIndex do
    if i < fifo_count then
      if found then
        fifo[i - 1] := fifo[i];
      elsif fifo[i] = t then
        found := true;
      endif;
    endif;
  endfor;
  assert found "lock queue entry missing";
  fifo_count := fifo_count - 1;
  undefine fifo[fifo_count];
end;

procedure SetWaitingLookupsBlocked(value: boolean);
begin
  for t: TagId do
    if tags[t].state = LOOKUP_QUEUED then
      tags[t].blocked := value;
    endif;
  endfor;
end;

procedure Program(b: PbId; l: Lpn; v: Version);
begin
  assert blocks[b].used & !blocks[b].programmed "program of a unit not erased";
  blocks[b].programmed := true;
  blocks[b].lpn := l;
  blocks[b].version := v;
end;

-- the flash side of a copy: the source is read when the command runs
procedure CopyUnit(src: PbId; dest: PbId; l: Lpn; var v: Version);
begin
  assert blocks[src].programmed "copy reads an erased unit";
  assert blocks[src].lpn = l "copy reads another LU";
  v := blocks[src].version;
  Program(dest, l, v);
end;

function DescriptorInUse(h: HandleId): boolean;
begin
  return exists t: TagId do
           tags[t].state = LOOKUP_GRANTED & tags[t].handle = h
         endexists;
end;

procedure Release(h: HandleId);
begin
  assert !DescriptorInUse(h) "descriptor freed while a lookup reads it";
  heap[h].live := false;
  undefine heap[h].map;
end;

-- a dropped LU gives its unprogrammed destination back
procedure CopyDrop(l: Lpn);
begin
  assert !blocks[copies[l].dest].programmed "drop of a programmed copy";
  blocks[copies[l].dest].used := false;
  scrub_dropped := true;
  undefine copies[l];
  copies[l].state := CP_NONE;
end;

function CopyHasSource(l: Lpn): boolean;
begin
  return copies[l].state = CP_WAIT | copies[l].state = CP_ISSUED
       | copies[l].state = CP_DONE | copies[l].state = CP_TAKEN;
end;

-- the packer's scrub pending: a copy handed and not yet sent to the update
-- engine
function ScrubPending(): boolean;
begin
  return exists l: Lpn do
           copies[l].state = CP_ISSUED | copies[l].state = CP_DONE
         endexists;
end;

function Quiescent(): boolean;
begin
  return (forall t: TagId do tags[t].state = TAG_IDLE endforall)
       & update.state = UP_IDLE & gc.state = GC_IDLE & scrub.state = SC_IDLE;
end;

------------------------------------------------------------------------------
-- host requests

ruleset t: TagId; l: Lpn do

  rule "host lookup"
    tags[t].state = TAG_IDLE & lookups_left > 0
  ==>
  begin
    lookups_left := lookups_left - 1;
    tags[t].state := LOOKUP_QUEUED;
    tags[t].lpn := l;
    tags[t].version := issued[l];
    tags[t].blocked := exclusive != EX_NONE;
    FifoPush(t);
  end;

  rule "host write"
    tags[t].state = TAG_IDLE & writes_left > 0
  ==>
  begin
    writes_left := writes_left - 1;
    issued[l] := issued[l] + 1;
    tags[t].state := WRITE_SIZE;
    tags[t].lpn := l;
    tags[t].version := issued[l];
    FifoPush(t);
  end;

end;

ruleset t: TagId do

  -- sizes arrive in any order
  rule "size arrives"
    tags[t].state = WRITE_SIZE
  ==>
  begin
    if !EarlierWritePending(t) & BatchSize() < BATCH_LIMIT then
      tags[t].state := WRITE_BATCH;
    else
      tags[t].state := WRITE_HELD;
    endif;
  end;

  rule "held write enters the batch"
    tags[t].state = WRITE_HELD & !EarlierWritePending(t)
    & BatchSize() < BATCH_LIMIT
  ==>
  begin
    tags[t].state := WRITE_BATCH;
  end;

  rule "lookup granted"
    tags[t].state = LOOKUP_QUEUED & fifo[0] = t & !tags[t].blocked
    & exclusive != EX_HELD
  ==>
  begin
    FifoRemove(t);
    undefine tags[t].blocked;
    tags[t].state := LOOKUP_GRANTED;
    tags[t].handle := directory;
  end;

  -- last descriptor read, unlock and response
  rule "lookup reads the descriptor"
    tags[t].state = LOOKUP_GRANTED
  ==>
  begin
    assert heap[tags[t].handle].live "lookup reads a freed descriptor";
    tags[t].loc := heap[tags[t].handle].map[tags[t].lpn];
    undefine tags[t].handle;
    tags[t].state := LOOKUP_RESPONDED;
  end;

  rule "host flash read and tag release"
    tags[t].state = LOOKUP_RESPONDED
  ==>
  begin
    alias unit: blocks[tags[t].loc] do
      assert unit.programmed "host read of an erased unit";
      assert unit.lpn = tags[t].lpn "host read returns another LU";
      assert unit.version >= tags[t].version "read after write returns old data";
    endalias;
    gc.fence[t] := false;
    undefine tags[t];
    tags[t].state := TAG_IDLE;
  end;

end;

------------------------------------------------------------------------------
-- host stream: batch, sort, program

rule "host batch closes"
  BatchSize() > 0
  & !exists t: TagId do InFlightBatch(tags[t].state) endexists
==>
begin
  for t: TagId do
    if tags[t].state = WRITE_BATCH then
      tags[t].state := WRITE_CLOSED;
    endif;
  endfor;
end;

-- programs go out in LPN order and stall while the pool is at the reserve
ruleset t: TagId; b: PbId do
  rule "host program issued"
    tags[t].state = WRITE_CLOSED
    & !exists o: TagId do
         tags[o].state = WRITE_CLOSED & tags[o].lpn < tags[t].lpn
       endexists
    & !blocks[b].used & FreeBlocks() > RESERVE
  ==>
  begin
    blocks[b].used := true;
    tags[t].loc := b;
    tags[t].state := WRITE_PROGRAM;
  end;
end;

ruleset t: TagId do
  rule "host program done"
    tags[t].state = WRITE_PROGRAM
  ==>
  begin
    Program(tags[t].loc, tags[t].lpn, tags[t].version);
    tags[t].state := WRITE_PROGRAMMED;
  end;
end;

------------------------------------------------------------------------------
-- update engine

function HostGroupReady(): boolean;
begin
  return (exists t: TagId do tags[t].state = WRITE_PROGRAMMED endexists)
       & !exists t: TagId do
            tags[t].state = WRITE_CLOSED | tags[t].state = WRITE_PROGRAM
          endexists;
end;

ruleset s: Stream do
  rule "update engine takes a group"
    update.state = UP_IDLE
    & (  (s = HOST & HostGroupReady())
       | (s = GC & gc.state = GC_PROGRAM
          & (gc.reloc = RL_NONE | gc.reloc = RL_PROGRAMMED))
       )
  ==>
  begin
    update.state := UP_WAIT_LOCK;
    update.group := s;
    exclusive := EX_WAITING;
    if s = GC then
      gc.state := GC_COMMIT;
    endif;
  end;
end;

-- A scrub group holds every programmed copy of the closed batch. Each LU
-- commits as a conditional relocation like GC's.
rule "update engine takes a scrub group"
  update.state = UP_IDLE
  & (exists l: Lpn do copies[l].state = CP_DONE endexists)
  & !exists l: Lpn do copies[l].state = CP_ISSUED endexists
==>
begin
  for l: Lpn do
    if copies[l].state = CP_DONE then
      copies[l].state := CP_TAKEN;
    endif;
  endfor;
  update.state := UP_WAIT_LOCK;
  update.group := SCRUB;
  exclusive := EX_WAITING;
end;

-- queued write markers do not hold the exclusive grant back
rule "exclusive granted"
  exclusive = EX_WAITING & !ReaderActive()
==>
begin
  exclusive := EX_HELD;
  update.state := UP_LOCKED;
  SetWaitingLookupsBlocked(true);
end;

-- Apply the group, write the new copy into a free heap block, CAS it into
-- the directory, free the old copy and release the lock.
ruleset h: HandleId do
  rule "update engine commits"
    update.state = UP_LOCKED & !heap[h].live
  ==>
  var
    old: HandleId;
    newest: Map;
    changed: boolean;
  begin
    old := directory;
    newest := heap[old].map;
    changed := false;

    switch update.group
    case HOST:
      for t: TagId do
        if tags[t].state = WRITE_PROGRAMMED then
          newest[tags[t].lpn] := tags[t].loc;
          latest[tags[t].lpn] := tags[t].version;
          FifoRemove(t);
          undefine tags[t];
          tags[t].state := TAG_IDLE;
        endif;
      endfor;
      changed := true;

    case GC:
      if gc.reloc = RL_PROGRAMMED then
        if newest[gc.lpn] = gc.victim then
          assert gc.version = latest[gc.lpn] "relocation carries old data";
          newest[gc.lpn] := gc.dest;
          changed := true;
        endif;
      endif;
      undefine gc.lpn;
      undefine gc.dest;
      undefine gc.version;
      gc.reloc := RL_NONE;
      gc.state := GC_RESOLVED;

    case SCRUB:
      for l: Lpn do
        if copies[l].state = CP_TAKEN then
          if newest[l] = copies[l].src then
            assert copies[l].version = latest[l]
              "scrub relocation carries old data";
            newest[l] := copies[l].dest;
            changed := true;
          endif;
          undefine copies[l];
          copies[l].state := CP_NONE;
        endif;
      endfor;
    endswitch;

    if changed then
      assert !DescriptorInUse(h) "descriptor reused while a lookup reads it";
      heap[h].live := true;
      heap[h].map := newest;
      assert directory = old "directory CAS under the exclusive lock failed";
      directory := h;
      Release(old);
    endif;

    exclusive := EX_NONE;
    SetWaitingLookupsBlocked(false);
    undefine update;
    update.state := UP_IDLE;
  end;
end;

------------------------------------------------------------------------------
-- GC

ruleset b: PbId do
  rule "GC picks a victim"
    gc.state = GC_IDLE & FreeBlocks() < GC_THRESHOLD & GreedyVictim(b)
  ==>
  begin
    gc.state := GC_LOOKUP;
    gc.victim := b;
  end;
end;

-- One step per validity lookup (grant, descriptor read, unlock). It passes
-- write markers and a waiting exclusive request.
rule "GC validity lookup"
  gc.state = GC_LOOKUP & exclusive != EX_HELD
==>
var l: Lpn;
begin
  assert blocks[gc.victim].programmed "GC scans an erased unit";
  l := blocks[gc.victim].lpn;
  if heap[directory].map[l] = gc.victim then
    gc.reloc := RL_QUEUED;
    gc.lpn := l;
  endif;
  gc.state := GC_PROGRAM;
end;

-- GC may use the reserve
ruleset b: PbId do
  rule "GC relocation program issued"
    gc.reloc = RL_QUEUED & !blocks[b].used
  ==>
  begin
    blocks[b].used := true;
    gc.dest := b;
    gc.reloc := RL_PROGRAM;
  end;
end;

rule "GC relocation program done"
  gc.reloc = RL_PROGRAM
==>
begin
  CopyUnit(gc.victim, gc.dest, gc.lpn, gc.version);
  gc.reloc := RL_PROGRAMMED;
end;

-- Snapshot taken once the update engine reports the relocations resolved.
-- Only lookups that already hold or held a grant are waited for. One still
-- queued will read the new mapping, and it may sit behind a host write
-- that needs the block this erase frees.
rule "GC fence snapshot"
  gc.state = GC_RESOLVED
==>
begin
  for t: TagId do
    gc.fence[t] := tags[t].state = LOOKUP_GRANTED
                 | tags[t].state = LOOKUP_RESPONDED;
  endfor;

  -- scrub LUs from the victim that are not handed yet are dropped
  for l: Lpn do
    if copies[l].state = CP_WAIT then
      if copies[l].src = gc.victim then
        CopyDrop(l);
      endif;
    endif;
  endfor;

  gc.state := GC_FENCE;
end;

rule "GC erases the victim"
  gc.state = GC_FENCE
  & (forall t: TagId do !gc.fence[t] endforall)
  & !ScrubPending()
==>
begin
  for l: Lpn do
    assert heap[directory].map[l] != gc.victim "erase of a mapped unit";
    assert !(copies[l].state = CP_WAIT | copies[l].state = CP_ISSUED
             | copies[l].state = CP_DONE)
         | copies[l].src != gc.victim "erase under a scrub copy";
  endfor;
  for t: TagId do
    assert tags[t].state != LOOKUP_RESPONDED | tags[t].loc != gc.victim
      "erase under an outstanding lookup tag";
    assert tags[t].state != LOOKUP_GRANTED
         | heap[tags[t].handle].map[tags[t].lpn] != gc.victim
      "erase under a lookup in progress";
  endfor;

  undefine blocks[gc.victim];
  blocks[gc.victim].used := false;
  blocks[gc.victim].programmed := false;
  undefine gc;
  gc.state := GC_IDLE;
  gc.reloc := RL_NONE;
  for t: TagId do
    gc.fence[t] := false;
  endfor;
end;

------------------------------------------------------------------------------
-- scrub

-- The scrub stream takes a destination for every LU of the LB before the
-- first lookup, so it never waits for a PB inside an LB. It starts only
-- with room above the reserve, GC not needed and no fence up.
rule "scrub token and start"
  scrub.state = SC_IDLE & scrubs_left > 0
  & FreeBlocks() >= RESERVE + LPN_COUNT & FreeBlocks() >= GC_THRESHOLD
  & gc.state != GC_FENCE
==>
var taken: 0..LPN_COUNT;
begin
  scrubs_left := scrubs_left - 1;
  scrub_dropped := false;
  taken := 0;
  for b: PbId do
    if !blocks[b].used & taken < LPN_COUNT then
      blocks[b].used := true;
      copies[taken].state := CP_HELD;
      copies[taken].dest := b;
      taken := taken + 1;
    endif;
  endfor;
  scrub.lpn := 0;
  scrub.state := SC_LOOKUP;
end;

-- One step per lookup (grant, descriptor read, unlock), none while a fence
-- is up
rule "scrub lookup"
  scrub.state = SC_LOOKUP & exclusive != EX_HELD & gc.state != GC_FENCE
==>
begin
  copies[scrub.lpn].state := CP_WAIT;
  copies[scrub.lpn].src := heap[directory].map[scrub.lpn];
  if scrub.lpn = LPN_COUNT - 1 then
    undefine scrub.lpn;
    scrub.state := SC_COPY;
  else
    scrub.lpn := scrub.lpn + 1;
  endif;
end;

-- LUs are handed in LPN order into the destinations already held
ruleset l: Lpn do
  rule "scrub copy issued"
    scrub.state = SC_COPY & copies[l].state = CP_WAIT
    & !exists o: Lpn do o < l & copies[o].state = CP_WAIT endexists
  ==>
  begin
    copies[l].state := CP_ISSUED;
  end;

  rule "scrub copy done"
    copies[l].state = CP_ISSUED
  ==>
  begin
    CopyUnit(copies[l].src, copies[l].dest, l, copies[l].version);
    copies[l].state := CP_DONE;
  end;
end;

rule "scrub ends"
  scrub.state = SC_COPY
  & forall l: Lpn do copies[l].state = CP_NONE endforall
==>
begin
  undefine scrub;
  scrub.state := SC_IDLE;
end;

------------------------------------------------------------------------------
-- the only state in which the model may stop

rule "quiescent"
  Quiescent()
==>
begin
end;

------------------------------------------------------------------------------
-- start: one block per LPN holds its live copy, the rest are free

startstate "steady state"
var
  n: 0..LPN_COUNT;
  first: boolean;
begin
  for t: TagId do
    undefine tags[t];
    tags[t].state := TAG_IDLE;
  endfor;
  undefine fifo;
  fifo_count := 0;
  exclusive := EX_NONE;
  undefine update;
  update.state := UP_IDLE;

  undefine heap;
  for h: HandleId do
    heap[h].live := false;
  endfor;
  first := true;
  for h: HandleId do
    if first then
      heap[h].live := true;
      directory := h;
      first := false;
    endif;
  endfor;

  undefine blocks;
  n := 0;
  for b: PbId do
    blocks[b].used := false;
    blocks[b].programmed := false;
    if n < LPN_COUNT then
      blocks[b].used := true;
      blocks[b].programmed := true;
      blocks[b].lpn := n;
      blocks[b].version := 1;
      heap[directory].map[n] := b;
      n := n + 1;
    endif;
  endfor;

  for l: Lpn do
    latest[l] := 1;
    issued[l] := 1;
  endfor;

  undefine gc;
  gc.state := GC_IDLE;
  gc.reloc := RL_NONE;
  for t: TagId do
    gc.fence[t] := false;
  endfor;
  undefine scrub;
  scrub.state := SC_IDLE;
  for l: Lpn do
    undefine copies[l];
    copies[l].state := CP_NONE;
  endfor;

  writes_left := WRITE_BUDGET;
  lookups_left := LOOKUP_BUDGET;
  scrubs_left := SCRUB_BUDGET;
  scrub_dropped := false;
end;

------------------------------------------------------------------------------
-- properties

invariant "directory maps every LU to its latest data"
  heap[directory].live
  & forall l: Lpn do
      blocks[heap[directory].map[l]].programmed
      & blocks[heap[directory].map[l]].lpn = l
      & blocks[heap[directory].map[l]].version = latest[l]
    endforall;

invariant "exclusive holder has no readers"
  exclusive != EX_HELD | !ReaderActive();

invariant "a batch never holds one LPN twice"
  forall t: TagId do forall o: TagId do
    t = o | !InHostBatch(tags[t].state) | !InHostBatch(tags[o].state)
    | tags[t].lpn != tags[o].lpn
  endforall endforall;

invariant "a free block holds nothing in use"
  forall b: PbId do
    blocks[b].used
    | (  (forall l: Lpn do heap[directory].map[l] != b endforall)
       & (forall t: TagId do
            tags[t].state != LOOKUP_RESPONDED | tags[t].loc != b
          endforall)
       & !Pending(b))
  endforall;

invariant "scrub copies exist only while scrub runs"
  scrub.state != SC_IDLE
  | forall l: Lpn do copies[l].state = CP_NONE endforall;

-- scenarios the run must reach
cover "rewrite held while a write to the other LPN is batched"
  exists t: TagId do exists o: TagId do exists w: TagId do
    tags[t].state = WRITE_HELD & EarlierWritePending(t)
    & InHostBatch(tags[o].state) & tags[o].lpn = tags[t].lpn
    & InHostBatch(tags[w].state) & tags[w].lpn != tags[t].lpn
  endexists endexists endexists;

cover "later write batched while an earlier size is outstanding"
  fifo_count >= 2 & tags[fifo[0]].state = WRITE_SIZE
  & InHostBatch(tags[fifo[1]].state);

cover "lookup queued behind a marker"
  fifo_count >= 2 & IsWrite(tags[fifo[0]].state)
  & exists t: TagId do tags[t].state = LOOKUP_QUEUED endexists;

cover "host stalled at the reserve while GC runs"
  gc.state != GC_IDLE & FreeBlocks() <= RESERVE
  & exists t: TagId do tags[t].state = WRITE_CLOSED endexists;

cover "survivor relocated"
  gc.state = GC_COMMIT & update.state = UP_LOCKED & gc.reloc = RL_PROGRAMMED
  & heap[directory].map[gc.lpn] = gc.victim;

cover "relocation loses to a host overwrite"
  gc.state = GC_COMMIT & update.state = UP_LOCKED & gc.reloc = RL_PROGRAMMED
  & heap[directory].map[gc.lpn] != gc.victim;

cover "erase fence waits for a lookup tag"
  gc.state = GC_FENCE & exists t: TagId do gc.fence[t] endexists;

cover "scrub relocation commits"
  update.state = UP_LOCKED & update.group = SCRUB
  & exists l: Lpn do
      copies[l].state = CP_TAKEN & heap[directory].map[l] = copies[l].src
    endexists;

cover "scrub relocation loses to a host overwrite or GC"
  update.state = UP_LOCKED & update.group = SCRUB
  & exists l: Lpn do
      copies[l].state = CP_TAKEN & heap[directory].map[l] != copies[l].src
    endexists;

cover "GC fence drops a scrub LU"
  gc.state = GC_FENCE & scrub_dropped;
