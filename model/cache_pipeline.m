-- Descriptor cache pipeline, one set of two ways, cycle by cycle

const
  WAY_COUNT: 2;
  LINE_COUNT: 3;
  MSHR_COUNT: 2;
  PARK_COUNT: 2;
  SLOT_COUNT: 3;
  CLIENT_COUNT: 2;
  REQUEST_BUDGET: 3;
  WORD_MAX: REQUEST_BUDGET + 2;

type
  WayId: 0..WAY_COUNT - 1;
  LineId: 0..LINE_COUNT - 1;
  MshrId: 0..MSHR_COUNT - 1;
  ParkIndex: 0..PARK_COUNT - 1;
  ParkCount: 0..PARK_COUNT;
  SlotId: 0..SLOT_COUNT - 1;
  ClientId: 0..CLIENT_COUNT - 1;
  RequestId: 0..REQUEST_BUDGET - 1;
  RequestCount: 0..REQUEST_BUDGET;
  Word: 0..WORD_MAX;

  -- word 0 is the CAS word, a masked write replaces word 1 only
  Line: array [0..1] of Word;

  Opcode: enum {OP_READ, OP_WRITE_MASK, OP_WRITE_FULL, OP_CAS, OP_FLUSH};

  -- write data: data[1] for a masked write, both words for a full write,
  -- data[0] as the new word and expect for a CAS
  Request: record
    id: RequestId;
    client: ClientId;
    op: Opcode;
    line: LineId;
    data: Line;
    expect: Word;
  end;

  OpKind: enum {K_CLIENT, K_REPLAY, K_INSTALL, K_FLUSH_STEP, K_RETRY};

  -- One pipeline operation. Request fields are kept for client and replay
  -- operations only.
  --   read_way: the way S3 reads (the hit way, or the victim to evict)
  --   write_way: the way S5 writes
  --   evict_slot: write-back slot that S5 fills with the victim
  --   from_slot: the line came from this slot, taken in S2, because a
  --     write ack may release the slot before S3
  --   respond: S5 answers the request
  --   victim: the evicted line's data on its way to the slot
  Stage: record
    valid: boolean;
    kind: OpKind;
    request: Request;
    mshr: MshrId;
    read_way: WayId;
    write_way: WayId;
    evict_slot: SlotId;
    from_slot: SlotId;
    respond: boolean;
    data: Line;
    victim: Line;
  end;

  MshrState: enum {M_FREE, M_NO_WAY, M_WAIT, M_FILLED, M_INSTALL, M_REPLAY};

  Mshr: record
    state: MshrState;
    line: LineId;
    way: WayId;
    data: Line;
    parked: array [ParkIndex] of Request;
    parked_count: ParkCount;
    replays_in_flight: 0..PARK_COUNT;
    retry: boolean;
  end;

  SlotState: enum {WB_FREE, WB_RESERVED, WB_FULL};

  StallReason: enum {STALL_NONE, STALL_SLOT_DATA, STALL_S3_WRITE, STALL_S4_BANK,
                     STALL_READ_IN_PLACE};

  Slot: record
    state: SlotState;
    line: LineId;
    data: Line;
    held: boolean;
    held_way: WayId;
  end;

  Expected: record
    outstanding: boolean;
    client: ClientId;
    line: LineId;
    data: Line;
    cas_ok: boolean;
  end;

var
  -- cache state
  tags: array [WayId] of LineId;
  valid: array [WayId] of boolean;
  dirty: array [WayId] of boolean;
  pending: array [WayId] of boolean;
  lru: WayId;
  bank: array [WayId] of Line;
  mshrs: array [MshrId] of Mshr;
  park_used: ParkCount;
  slots: array [SlotId] of Slot;
  s1: array [0..1] of Stage;
  s2: Stage;
  s3: Stage;
  s4: Stage;
  s5: Stage;
  arbiter: ClientId;
  flushing: boolean;
  flush_request: Request;

  -- clients and DRAM
  client_valid: array [ClientId] of boolean;
  client_request: array [ClientId] of Request;
  dram: array [LineId] of Line;
  fill_in: boolean;
  fill_in_mshr: MshrId;
  ack_in: boolean;
  ack_in_slot: SlotId;

  -- ghost state for the checks
  memory: array [LineId] of Line;
  expected: array [RequestId] of Expected;
  raised: RequestCount;
  accepted: RequestCount;
  idle_phase: boolean;

------------------------------------------------------------------------------
-- helpers

function Hit(l: LineId): boolean;
begin
  return exists w: WayId do valid[w] & tags[w] = l endexists;
end;

function HitWay(l: LineId): WayId;
begin
  for w: WayId do
    if valid[w] & tags[w] = l then
      return w;
    endif;
  endfor;
  error "no hit way";
  return 0;
end;

-- an MSHR owns the line from its allocation until its last replay
function MshrFor(l: LineId): boolean;
begin
  return exists m: MshrId do
           mshrs[m].state != M_FREE & mshrs[m].line = l
         endexists;
end;

function MshrOf(l: LineId): MshrId;
begin
  for m: MshrId do
    if mshrs[m].state != M_FREE & mshrs[m].line = l then
      return m;
    endif;
  endfor;
  error "no MSHR for the line";
  return 0;
end;

function SlotFor(l: LineId): boolean;
begin
  return exists s: SlotId do
           slots[s].state != WB_FREE & slots[s].line = l
         endexists;
end;

function SlotOf(l: LineId): SlotId;
begin
  for s: SlotId do
    if slots[s].state != WB_FREE & slots[s].line = l then
      return s;
    endif;
  endfor;
  error "no write-back slot for the line";
  return 0;
end;

function FreeMshrs(): 0..MSHR_COUNT;
var n: 0..MSHR_COUNT;
begin
  n := 0;
  for m: MshrId do
    if mshrs[m].state = M_FREE then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function FreeSlots(): 0..SLOT_COUNT;
var n: 0..SLOT_COUNT;
begin
  n := 0;
  for s: SlotId do
    if slots[s].state = WB_FREE then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function Held(w: WayId): boolean;
begin
  return exists s: SlotId do
           slots[s].state != WB_FREE & slots[s].held & slots[s].held_way = w
         endexists;
end;

-- first invalid way that is not pending, then the LRU way if it is neither
-- pending nor held, then the first way that is neither
function HasVictim(): boolean;
begin
  return exists w: WayId do !pending[w] & !Held(w) endexists;
end;

function Victim(): WayId;
begin
  for w: WayId do
    if !valid[w] & !pending[w] then
      return w;
    endif;
  endfor;
  if !pending[lru] & !Held(lru) then
    return lru;
  endif;
  for w: WayId do
    if !pending[w] & !Held(w) then
      return w;
    endif;
  endfor;
  error "no victim";
  return 0;
end;

procedure Touch(w: WayId);
begin
  lru := 1 - w;
end;

function PipelineEmpty(): boolean;
begin
  return !s1[0].valid & !s1[1].valid & !s2.valid & !s3.valid & !s4.valid
       & !s5.valid;
end;

function ClientOpsInFlight(): 0..3;
var n: 0..3;
begin
  n := 0;
  if s1[0].valid & s1[0].kind = K_CLIENT then n := n + 1; endif;
  if s1[1].valid & s1[1].kind = K_CLIENT then n := n + 1; endif;
  if s2.valid & s2.kind = K_CLIENT then n := n + 1; endif;
  return n;
end;

function MayTakeSlot(s: Stage): boolean;
begin
  return s.valid
       & (s.kind = K_CLIENT | s.kind = K_RETRY | s.kind = K_FLUSH_STEP);
end;

-- operations in S1 and S2 that may still take a write-back slot
function SlotUsersInFlight(): 0..3;
var n: 0..3;
begin
  n := 0;
  if MayTakeSlot(s1[0]) then n := n + 1; endif;
  if MayTakeSlot(s1[1]) then n := n + 1; endif;
  if MayTakeSlot(s2) then n := n + 1; endif;
  return n;
end;

function CacheEmpty(): boolean;
begin
  return PipelineEmpty() & park_used = 0
       & forall m: MshrId do mshrs[m].state = M_FREE endforall;
end;

-- operations that read a line in S3 and leave it in place (hits and flush
-- steps, not evictions)
function ReadsInPlace(s: Stage): boolean;
begin
  return s.valid & !isundefined(s.read_way)
       & (s.kind = K_FLUSH_STEP | isundefined(s.evict_slot));
end;

-- operations that may write their way in S5
function WritesInS5(s: Stage): boolean;
begin
  return s.valid & !isundefined(s.write_way);
end;

procedure ClearStage(var s: Stage);
begin
  undefine s;
  s.valid := false;
end;

procedure FreeMshr(m: MshrId);
begin
  undefine mshrs[m];
  mshrs[m].state := M_FREE;
  mshrs[m].parked_count := 0;
  mshrs[m].retry := false;
end;

procedure Park(m: MshrId; r: Request);
begin
  assert park_used < PARK_COUNT "park buffer overflow";
  assert mshrs[m].parked_count < PARK_COUNT "park list overflow";
  mshrs[m].parked[mshrs[m].parked_count] := r;
  mshrs[m].parked_count := mshrs[m].parked_count + 1;
  park_used := park_used + 1;
end;

procedure RetryNoWay();
begin
  for m: MshrId do
    if mshrs[m].state = M_NO_WAY then
      mshrs[m].retry := true;
    endif;
  endfor;
end;

-- the request's effect on a line, as the ghost memory and S5 both apply it
function Apply(r: Request; old: Line): Line;
var result: Line;
begin
  result := old;
  switch r.op
  case OP_WRITE_MASK:
    result[1] := r.data[1];
  case OP_WRITE_FULL:
    result := r.data;
  case OP_CAS:
    if old[0] = r.expect then
      result[0] := r.data[0];
    endif;
  else
  endswitch;
  return result;
end;

procedure Respond(r: Request; data: Line; cas_ok: boolean);
begin
  alias e: expected[r.id] do
    assert e.outstanding "response to a request not outstanding";
    assert e.client = r.client "response to the wrong client";
    if r.op != OP_FLUSH then
      for o: RequestId do
        assert !(expected[o].outstanding & o < r.id & expected[o].line = r.line)
          "responses to one line out of order";
      endfor;
    endif;
    if r.op = OP_READ | r.op = OP_CAS then
      assert data = e.data "read returns the wrong data";
    endif;
    assert cas_ok = e.cas_ok "CAS result wrong";
    undefine e;
    e.outstanding := false;
  endalias;
end;

------------------------------------------------------------------------------
-- S2: the only stage that can stall

function S2Stall(): StallReason;
var
  l: LineId;
  w: WayId;
  reads: boolean;
  overwrites: boolean;
begin
  if !s2.valid then
    return STALL_NONE;
  endif;

  -- the way S2 reads in S3 or overwrites, if any
  reads := false;
  overwrites := false;
  switch s2.kind
  case K_CLIENT, K_REPLAY:
    l := s2.request.line;
    if s2.kind = K_CLIENT & MshrFor(l) then
      return STALL_NONE;
    endif;
    if Hit(l) then
      w := HitWay(l);
      reads := s2.request.op != OP_WRITE_FULL;
      overwrites := s2.request.op = OP_WRITE_FULL;
    elsif SlotFor(l) then
      if slots[SlotOf(l)].state = WB_RESERVED then
        return STALL_SLOT_DATA;
      endif;
      if HasVictim() then
        w := Victim();
        reads := valid[w] & dirty[w];
        overwrites := true;
      endif;
    elsif HasVictim() then
      w := Victim();
      reads := valid[w] & dirty[w];
      overwrites := true;
    endif;
  case K_FLUSH_STEP:
    for v: WayId do
      if !reads & valid[v] & dirty[v] & !pending[v] & !Held(v) then
        w := v;
        reads := true;
      endif;
    endfor;
  case K_RETRY:
    l := mshrs[s2.mshr].line;
    if mshrs[s2.mshr].state != M_NO_WAY then
      return STALL_NONE;
    endif;
    if SlotFor(l) & slots[SlotOf(l)].state = WB_RESERVED then
      return STALL_SLOT_DATA;
    endif;
    if HasVictim() then
      w := Victim();
      reads := valid[w] & dirty[w];
      overwrites := true;
    endif;
  else
  endswitch;

  if isundefined(w) then
    return STALL_NONE;
  endif;

  -- S3 read next cycle of a line the S3 operation writes in S5 later
  if reads & WritesInS5(s3) & s3.write_way = w then
    return STALL_S3_WRITE;
  endif;

  -- S3 read next cycle against an S5 write of the same bank
  if reads & WritesInS5(s4) & s4.write_way = w then
    return STALL_S4_BANK;
  endif;

  -- overwrite or eviction while an earlier read of the line is in S3 or S4
  if overwrites
     & (  (ReadsInPlace(s3) & s3.read_way = w)
        | (ReadsInPlace(s4) & s4.read_way = w)) then
    return STALL_READ_IN_PLACE;
  endif;

  return STALL_NONE;
end;

-- allocate a victim way for line l; a dirty victim takes a write-back slot
procedure TakeVictim(l: LineId; var op: Stage; var w: WayId);
var s: SlotId;
begin
  w := Victim();
  if valid[w] & dirty[w] then
    assert FreeSlots() > 0 "no write-back slot for a dirty victim";
    for c: SlotId do
      if isundefined(s) & slots[c].state = WB_FREE then
        s := c;
      endif;
    endfor;
    slots[s].state := WB_RESERVED;
    slots[s].line := tags[w];
    slots[s].held := false;
    op.read_way := w;
    op.evict_slot := s;
  endif;
  tags[w] := l;
  valid[w] := false;
  dirty[w] := false;
  Touch(w);
end;

-- a way for MSHR m: its line comes from a write-back slot at once (taken in
-- S2, because a write ack may release the slot before S3), else from a fill
procedure TakeWay(m: MshrId; var op: Stage);
var
  l: LineId;
  s: SlotId;
  w: WayId;
begin
  l := mshrs[m].line;
  TakeVictim(l, op, w);
  pending[w] := true;
  mshrs[m].way := w;
  if SlotFor(l) then
    s := SlotOf(l);
    assert slots[s].state = WB_FULL "slot data not in";
    valid[w] := true;
    dirty[w] := true;
    slots[s].held := true;
    slots[s].held_way := w;
    op.from_slot := s;
    op.data := slots[s].data;
    op.write_way := w;
    mshrs[m].state := M_REPLAY;
  else
    mshrs[m].state := M_WAIT;
  endif;
end;

procedure AllocateMshr(l: LineId; r: Request; var op: Stage);
var
  m: MshrId;
  w: WayId;
begin
  for c: MshrId do
    if isundefined(m) & mshrs[c].state = M_FREE then
      m := c;
    endif;
  endfor;
  assert !isundefined(m) "no free MSHR for a miss";
  mshrs[m].line := l;
  mshrs[m].parked_count := 0;
  mshrs[m].replays_in_flight := 0;
  mshrs[m].retry := false;
  Park(m, r);
  if HasVictim() then
    TakeWay(m, op);
  else
    mshrs[m].state := M_NO_WAY;
  endif;
end;

-- S2 work; afterwards the operation moves to S3 or leaves the pipeline
procedure S2Execute(var next: Stage);
var
  l: LineId;
  w: WayId;
  s: SlotId;
  m: MshrId;
  op: Stage;
begin
  op := s2;

  switch op.kind
  case K_CLIENT, K_REPLAY:
    l := op.request.line;
    if op.kind = K_CLIENT & MshrFor(l) then
      -- merge: park behind the requests already on the MSHR
      Park(MshrOf(l), op.request);
      ClearStage(op);
    elsif Hit(l) then
      w := HitWay(l);
      Touch(w);
      if op.request.op != OP_READ then
        dirty[w] := true;
        op.write_way := w;
      endif;
      if op.request.op != OP_WRITE_FULL then
        op.read_way := w;
      endif;
      op.respond := true;
      if op.kind = K_REPLAY then
        m := op.mshr;
        mshrs[m].replays_in_flight := mshrs[m].replays_in_flight - 1;
        if mshrs[m].parked_count = 0 & mshrs[m].replays_in_flight = 0 then
          pending[mshrs[m].way] := false;
          FreeMshr(m);
          RetryNoWay();
        endif;
      endif;
    else
      assert op.kind = K_CLIENT "replay misses";
      if op.request.op = OP_WRITE_FULL & HasVictim() then
        -- no fill, and a copy in a write-back slot is held until release
        TakeVictim(l, op, w);
        valid[w] := true;
        dirty[w] := true;
        if SlotFor(l) then
          s := SlotOf(l);
          assert slots[s].state = WB_FULL "slot data not in";
          slots[s].held := true;
          slots[s].held_way := w;
        endif;
        op.write_way := w;
        op.respond := true;
      else
        AllocateMshr(l, op.request, op);
        op.respond := false;
        if isundefined(op.read_way) & isundefined(op.write_way) then
          ClearStage(op);
        endif;
      endif;
    endif;

  case K_INSTALL:
    w := mshrs[op.mshr].way;
    valid[w] := true;
    Touch(w);
    mshrs[op.mshr].state := M_REPLAY;
    op.write_way := w;
    op.data := mshrs[op.mshr].data;

  case K_FLUSH_STEP:
    for v: WayId do
      if isundefined(w) & valid[v] & dirty[v] & !pending[v] & !Held(v) then
        w := v;
      endif;
    endfor;
    if isundefined(w) then
      ClearStage(op);
    else
      assert FreeSlots() > 0 "flush step without a write-back slot";
      for c: SlotId do
        if isundefined(s) & slots[c].state = WB_FREE then
          s := c;
        endif;
      endfor;
      slots[s].state := WB_RESERVED;
      slots[s].line := tags[w];
      slots[s].held := false;
      dirty[w] := false;
      op.read_way := w;
      op.evict_slot := s;
    endif;

  case K_RETRY:
    m := op.mshr;
    l := mshrs[m].line;
    if mshrs[m].state = M_NO_WAY & HasVictim() then
      TakeWay(m, op);
    endif;
    if isundefined(op.read_way) & isundefined(op.write_way) then
      ClearStage(op);
    endif;
  endswitch;

  next := op;
end;

------------------------------------------------------------------------------
-- S5: merge, CAS, bank write, eviction and response

procedure S5Execute();
var
  old: Line;
  result: Line;
  zero: Line;
begin
  if !s5.valid then
    return;
  endif;

  if !isundefined(s5.evict_slot) then
    alias slot: slots[s5.evict_slot] do
      assert slot.state = WB_RESERVED "eviction into a slot not reserved";
      slot.data := s5.victim;
      slot.state := WB_FULL;
    endalias;
  endif;

  switch s5.kind
  case K_CLIENT, K_REPLAY:
    if s5.respond then
      zero[0] := 0;
      zero[1] := 0;
      if s5.request.op = OP_WRITE_FULL then
        old := zero;
        result := s5.request.data;
      else
        old := s5.data;
        result := Apply(s5.request, old);
      endif;
      if !isundefined(s5.write_way) then
        bank[s5.write_way] := result;
      endif;
      Respond(s5.request, old,
              s5.request.op = OP_CAS & old[0] = s5.request.expect);
    elsif !isundefined(s5.write_way) then
      bank[s5.write_way] := s5.data;
    endif;
  case K_INSTALL, K_RETRY:
    if !isundefined(s5.write_way) then
      bank[s5.write_way] := s5.data;
    endif;
  else
  endswitch;

  ClearStage(s5);
end;

------------------------------------------------------------------------------
-- one clock cycle

function FlushStepInFlight(): boolean;
begin
  return (s1[0].valid & s1[0].kind = K_FLUSH_STEP)
       | (s1[1].valid & s1[1].kind = K_FLUSH_STEP)
       | (s2.valid & s2.kind = K_FLUSH_STEP)
       | (s3.valid & s3.kind = K_FLUSH_STEP)
       | (s4.valid & s4.kind = K_FLUSH_STEP)
       | (s5.valid & s5.kind = K_FLUSH_STEP);
end;

function FlushStepWanted(): boolean;
begin
  return flushing & !FlushStepInFlight() & FreeSlots() > SlotUsersInFlight()
       & exists w: WayId do
           valid[w] & dirty[w] & !pending[w] & !Held(w)
         endexists;
end;

-- S0 sources by priority: fill install, flush step, retry, replay, client
function S0Source(): OpKind;
begin
  if exists m: MshrId do mshrs[m].state = M_FILLED endexists then
    return K_INSTALL;
  endif;
  if FlushStepWanted() then
    return K_FLUSH_STEP;
  endif;
  if (exists m: MshrId do mshrs[m].retry endexists)
     & FreeSlots() > SlotUsersInFlight() then
    return K_RETRY;
  endif;
  if exists m: MshrId do
       mshrs[m].state = M_REPLAY & mshrs[m].parked_count > 0
     endexists then
    return K_REPLAY;
  endif;
  return K_CLIENT;
end;

-- A flush is a barrier: taken only into an empty cache, and nothing is
-- taken while it runs.
function Accepts(c: ClientId): boolean;
begin
  return client_valid[c] & (arbiter = c | !client_valid[arbiter])
       & !s1[1].valid & !flushing
       & S0Source() = K_CLIENT
       & (client_request[c].op = OP_FLUSH -> CacheEmpty())
       & (client_request[c].op != OP_FLUSH
          -> FreeMshrs() > ClientOpsInFlight()
             & PARK_COUNT - park_used > ClientOpsInFlight()
             & FreeSlots() > SlotUsersInFlight());
end;

procedure Accept(c: ClientId; var op: Stage);
var r: Request;
begin
  r := client_request[c];
  r.id := accepted;
  accepted := accepted + 1;
  client_valid[c] := false;
  undefine client_request[c];
  arbiter := 1 - c;

  alias e: expected[r.id] do
    e.outstanding := true;
    e.client := c;
    e.line := r.line;
    e.data := memory[r.line];
    e.cas_ok := r.op = OP_CAS & memory[r.line][0] = r.expect;
  endalias;
  if r.op = OP_WRITE_FULL then
    memory[r.line] := r.data;
  elsif r.op != OP_FLUSH then
    memory[r.line] := Apply(r, memory[r.line]);
  endif;

  if r.op = OP_FLUSH then
    flushing := true;
    flush_request := r;
  else
    op.valid := true;
    op.kind := K_CLIENT;
    op.request := r;
  endif;
end;

rule "clock"
  true
==>
var
  stall: boolean;
  source: OpKind;
  take: boolean;
  c: ClientId;
  op: Stage;
  next: Stage;
  m: MshrId;
begin
  -- fill data and write acks registered at the last edge
  if fill_in then
    assert mshrs[fill_in_mshr].state = M_WAIT "fill for an MSHR not waiting";
    mshrs[fill_in_mshr].state := M_FILLED;
    mshrs[fill_in_mshr].data := dram[mshrs[fill_in_mshr].line];
    fill_in := false;
    undefine fill_in_mshr;
  endif;
  if ack_in then
    assert slots[ack_in_slot].state = WB_FULL "write ack for a slot not sent";
    undefine slots[ack_in_slot];
    slots[ack_in_slot].state := WB_FREE;
    ack_in := false;
    undefine ack_in_slot;
    RetryNoWay();
  endif;

  -- decisions on the state at the start of the cycle
  stall := S2Stall() != STALL_NONE;
  source := S0Source();
  take := false;
  if source = K_CLIENT then
    for c2: ClientId do
      if Accepts(c2) then
        take := true;
        c := c2;
      endif;
    endfor;
  endif;

  -- S3 bank read, never in a cycle when S5 writes that bank
  if s3.valid & !isundefined(s3.read_way) then
    assert isundefined(s3.from_slot) | !isundefined(s3.evict_slot)
      "slot install reads the bank";
    assert !(s5.valid & !isundefined(s5.write_way)
             & s5.write_way = s3.read_way) "bank read and write in one cycle";
    if !isundefined(s3.evict_slot) then
      s3.victim := bank[s3.read_way];
    else
      s3.data := bank[s3.read_way];
    endif;
  endif;

  -- S2
  ClearStage(next);
  if s2.valid & !stall then
    S2Execute(next);
  endif;

  -- S5, then the registers move
  S5Execute();
  s5 := s4;
  s4 := s3;
  if s2.valid & !stall then
    s3 := next;
    ClearStage(s2);
  else
    ClearStage(s3);
  endif;
  if !s2.valid & s1[0].valid then
    s2 := s1[0];
    s1[0] := s1[1];
    ClearStage(s1[1]);
  endif;

  -- S0
  ClearStage(op);
  switch source
  case K_INSTALL:
    for c2: MshrId do
      if isundefined(m) & mshrs[c2].state = M_FILLED then
        m := c2;
      endif;
    endfor;
    mshrs[m].state := M_INSTALL;
    op.valid := true;
    op.kind := K_INSTALL;
    op.mshr := m;
  case K_FLUSH_STEP:
    op.valid := true;
    op.kind := K_FLUSH_STEP;
  case K_RETRY:
    for c2: MshrId do
      if isundefined(m) & mshrs[c2].retry then
        m := c2;
      endif;
    endfor;
    mshrs[m].retry := false;
    op.valid := true;
    op.kind := K_RETRY;
    op.mshr := m;
  case K_REPLAY:
    for c2: MshrId do
      if isundefined(m) & mshrs[c2].state = M_REPLAY
         & mshrs[c2].parked_count > 0 then
        m := c2;
      endif;
    endfor;
    op.valid := true;
    op.kind := K_REPLAY;
    op.mshr := m;
    op.request := mshrs[m].parked[0];
    for i: ParkIndex do
      if i + 1 < mshrs[m].parked_count then
        mshrs[m].parked[i] := mshrs[m].parked[i + 1];
      endif;
    endfor;
    mshrs[m].parked_count := mshrs[m].parked_count - 1;
    undefine mshrs[m].parked[mshrs[m].parked_count];
    mshrs[m].replays_in_flight := mshrs[m].replays_in_flight + 1;
    park_used := park_used - 1;
  case K_CLIENT:
    if take then
      Accept(c, op);
    endif;
  endswitch;

  if op.valid then
    if s1[0].valid then
      assert !s1[1].valid "skid overflow";
      s1[1] := op;
    else
      s1[0] := op;
    endif;
  endif;

  -- the flush answers once nothing dirty is left and every slot is released
  if flushing & !FlushStepInFlight()
     & !(exists w: WayId do valid[w] & dirty[w] endexists)
     & forall s: SlotId do slots[s].state = WB_FREE endforall then
    for l: LineId do
      assert dram[l] = memory[l] "flush leaves DRAM behind";
    endfor;
    flushing := false;
    Respond(flush_request, memory[0], false);
    undefine flush_request;
  endif;
end;

------------------------------------------------------------------------------
-- clients: a request is fixed when it is raised and held until taken

-- every write carries a fresh value
ruleset c: ClientId; o: Opcode; l: LineId; match: boolean do
  rule "client raises a request"
    !client_valid[c] & raised < REQUEST_BUDGET
    & (o = OP_CAS | !match) & (o = OP_FLUSH -> l = 0)
  ==>
  var r: Request;
  begin
    r.client := c;
    r.op := o;
    r.line := l;
    switch o
    case OP_WRITE_MASK:
      r.data[1] := raised + 2;
    case OP_WRITE_FULL:
      r.data[0] := raised + 2;
      r.data[1] := raised + 2;
    case OP_CAS:
      r.data[0] := raised + 2;
      if match then
        r.expect := memory[l][0];
      else
        r.expect := (memory[l][0] + 1) % (WORD_MAX + 1);
      endif;
    else
    endswitch;
    client_valid[c] := true;
    client_request[c] := r;
    raised := raised + 1;
  end;
end;

------------------------------------------------------------------------------
-- DRAM: fills and write acks after any delay, one of each per cycle

ruleset m: MshrId do
  rule "DRAM returns a fill"
    mshrs[m].state = M_WAIT & !fill_in
  ==>
  begin
    fill_in := true;
    fill_in_mshr := m;
  end;
end;

ruleset s: SlotId do
  rule "DRAM takes a write-back"
    slots[s].state = WB_FULL & !ack_in
  ==>
  begin
    dram[slots[s].line] := slots[s].data;
    ack_in := true;
    ack_in_slot := s;
  end;
end;

------------------------------------------------------------------------------

-- warm start: lines 0 and 1 dirty in ways 0 and 1 with values no write
-- uses (DRAM still holds 0), line 2 only in DRAM
startstate "warm cache"
begin
  for w: WayId do
    tags[w] := w;
    valid[w] := true;
    dirty[w] := true;
    pending[w] := false;
  endfor;
  bank[0][0] := 1;
  bank[0][1] := 1;
  bank[1][0] := WORD_MAX;
  bank[1][1] := WORD_MAX;
  lru := 0;
  for m: MshrId do
    FreeMshr(m);
  endfor;
  park_used := 0;
  for s: SlotId do
    undefine slots[s];
    slots[s].state := WB_FREE;
  endfor;
  for i: 0..1 do
    ClearStage(s1[i]);
  endfor;
  ClearStage(s2);
  ClearStage(s3);
  ClearStage(s4);
  ClearStage(s5);
  arbiter := 0;
  flushing := false;
  undefine flush_request;

  for c: ClientId do
    client_valid[c] := false;
    undefine client_request[c];
  endfor;
  for l: LineId do
    dram[l][0] := 0;
    dram[l][1] := 0;
    memory[l] := dram[l];
  endfor;
  memory[0] := bank[0];
  memory[1] := bank[1];
  fill_in := false;
  undefine fill_in_mshr;
  ack_in := false;
  undefine ack_in_slot;
  for r: RequestId do
    undefine expected[r];
    expected[r].outstanding := false;
  endfor;
  raised := 0;
  accepted := 0;
  idle_phase := false;
end;

------------------------------------------------------------------------------
-- properties

function Quiescent(): boolean;
begin
  return (forall c: ClientId do !client_valid[c] endforall)
       & (forall r: RequestId do !expected[r].outstanding endforall);
end;

-- the latest data of every line is in the cache, a write-back slot or DRAM
function LineIntact(l: LineId): boolean;
begin
  if exists w: WayId do valid[w] & tags[w] = l endexists then
    return bank[HitWay(l)] = memory[l];
  elsif SlotFor(l) then
    return slots[SlotOf(l)].state = WB_RESERVED
         | slots[SlotOf(l)].data = memory[l];
  else
    return dram[l] = memory[l];
  endif;
end;

invariant "no lost write-back once the cache is idle"
  !(Quiescent() & CacheEmpty()) | forall l: LineId do LineIntact(l) endforall;

invariant "a line has at most one valid way"
  forall v: WayId do forall w: WayId do
    v = w | !valid[v] | !valid[w] | tags[v] != tags[w]
  endforall endforall;

invariant "a dirty line is never also waiting in a fill"
  forall w: WayId do !(dirty[w] & pending[w] & !valid[w]) endforall;

invariant "park count matches the MSHR lists"
  park_used = mshrs[0].parked_count + mshrs[1].parked_count;

-- With nothing outstanding the model may idle. Everywhere else a clock
-- that changes nothing, with no DRAM event possible, is reported as a
-- deadlock.
rule "idle"
  Quiescent()
==>
begin
  idle_phase := !idle_phase;
end;

cover "miss merged into an MSHR"
  exists m: MshrId do mshrs[m].parked_count = 2 endexists;

cover "hit under a miss"
  s5.valid & s5.kind = K_CLIENT & s5.respond
  & exists m: MshrId do mshrs[m].state = M_WAIT & mshrs[m].line != s5.request.line endexists;

cover "miss served from the write-back buffer"
  s3.valid & !isundefined(s3.from_slot);

cover "MSHR with no way"
  exists m: MshrId do mshrs[m].state = M_NO_WAY endexists;

cover "S2 waits for a write of its line in S3"
  S2Stall() = STALL_S3_WRITE;

cover "S2 waits for a write of its bank in S4"
  S2Stall() = STALL_S4_BANK;

cover "S2 waits for a read in place"
  S2Stall() = STALL_READ_IN_PLACE;

cover "S2 waits for write-back slot data"
  S2Stall() = STALL_SLOT_DATA;

cover "flush with a dirty line"
  flushing & exists w: WayId do dirty[w] endexists;

cover "CAS succeeds"
  s5.valid & (s5.kind = K_CLIENT | s5.kind = K_REPLAY) & s5.respond
  & s5.request.op = OP_CAS
  & s5.data[0] = s5.request.expect;

cover "retry installs from the write-back buffer"
  s3.valid & s3.kind = K_RETRY & !isundefined(s3.from_slot);

cover "full-line write parked on an MSHR with no way"
  exists m: MshrId do
    mshrs[m].state = M_NO_WAY & mshrs[m].parked_count > 0
    & mshrs[m].parked[0].op = OP_WRITE_FULL
  endexists;

cover "flush waits for a held line"
  flushing & exists w: WayId do valid[w] & dirty[w] & Held(w) endexists;
