-- =============================================================================
-- thc_intrk_pipe.m : in_trk snoop table pipeline, cycle level
-- =============================================================================

-- One stream half. One table operation enters per cycle. Stage 1 picks it
-- and drives the RAM read address, stage 2 takes the read data and merges
-- the writes of the last three cycles, and stage 3 decides and writes the
-- RAM. A cache answer picked while stages 1 and 2 are empty enters stage 3
-- at once. The environment rules stand for the peer's snoop retry unit, for
-- the local caches and for the other half taking a retained-line port.

const
  IdCount     : 2;
  EntryCount  : 2;
  LineCount   : 2;
  StreamCount : 1;
  InDepth     : 2;

type
  Id     : 0..IdCount-1;
  Entry  : 0..EntryCount-1;
  Line   : 0..LineCount-1;
  Stream : 0..StreamCount-1;
  Depth  : 0..InDepth;
  InSlot : 0..InDepth-1;

  TableSt : enum { FREE, ACTIVE, RETAINED };
  OpKind  : enum { OP_SNOOP, OP_ACK, OP_RESP };
  Verdict : enum { V_ALLOC, V_SUPPRESS, V_ANSWER, V_WAIT, V_FREE, V_DROP,
                   V_RETAIN, V_RELEASE, V_RESEND };

  -- clean marks a word freed by a clean answer of gen, seen only through
  -- the bypass
  Word : record
    state : TableSt;
    gen   : boolean;
    entry : Entry;
    line  : Line;
    clean : boolean;
  end;

  -- snoop, ack or cache response as it travels the pipeline; direct marks
  -- a cache answer that skipped stages 1 and 2
  Op : record
    valid  : boolean;
    direct : boolean;
    kind   : OpKind;
    id     : Id;
    gen    : boolean;
    epoch  : boolean;
    stream : Stream;
    entry  : Entry;
    data   : boolean;
    word   : Word;
  end;

  Write : record
    valid  : boolean;
    direct : boolean;
    id     : Id;
    word   : Word;
  end;

  Snoop : record
    id    : Id;
    gen   : boolean;
    epoch : boolean;
  end;

  SnoopQueue : record
    count : Depth;
    slot  : array [InSlot] of Snoop;
  end;

  Ack : record
    id  : Id;
    gen : boolean;
  end;

  AckQueue : record
    count : Depth;
    slot  : array [InSlot] of Ack;
  end;

  Resp : record
    entry : Entry;
    data  : boolean;
  end;

  RespQueue : record
    count : Depth;
    slot  : array [InSlot] of Resp;
  end;

  SnoopEntry : record
    busy    : boolean;
    orphan  : boolean;
    id      : Id;
    gen     : boolean;
    epoch   : boolean;
    line    : Line;
    pending : boolean;
  end;

  RefWord : record
    state : TableSt;
    gen   : boolean;
    epoch : boolean;
    clean : boolean;
  end;

  Home : record
    active : boolean;
    gen    : boolean;
    epoch  : boolean;
    stream : Stream;
    tries  : 0..1;
  end;

var
  -- design
  ram       : array [Id] of Word;
  rdata     : Word;
  lastWrite : Write;
  earlyWrite: array [0..1] of Write;
  stage1    : Op;
  stage2    : Op;
  stage3    : Op;
  entries   : array [Entry] of SnoopEntry;
  entryFree : array [Entry] of boolean;
  lineFree  : array [Line] of boolean;
  cleanup   : boolean;
  losses    : 0..2;
  flushResp : boolean;

  -- inputs
  snoopIn   : array [Stream] of SnoopQueue;
  ackIn     : AckQueue;
  respIn    : RespQueue;

  -- reference and environment
  ref       : array [Id] of RefWord;
  refEntries: 0..EntryCount;
  refLines  : 0..LineCount;
  home      : array [Id] of Home;
  homeGen   : array [Id] of boolean;
  ackLink   : AckQueue;

-- =============================================================================
-- Queues
-- =============================================================================

procedure PushSnoop(q : Stream; s : Snoop);
begin
  assert snoopIn[q].count < InDepth "snoop queue overflow";
  snoopIn[q].slot[snoopIn[q].count] := s;
  snoopIn[q].count := snoopIn[q].count + 1;
end;

procedure PopSnoop(q : Stream);
begin
  for i : InSlot do
    if i + 1 < snoopIn[q].count then
      snoopIn[q].slot[i] := snoopIn[q].slot[i + 1];
    end;
  end;
  snoopIn[q].count := snoopIn[q].count - 1;
  undefine snoopIn[q].slot[snoopIn[q].count];
end;

procedure PushAck(var a : AckQueue; x : Ack);
begin
  assert a.count < InDepth "ack queue overflow";
  a.slot[a.count] := x;
  a.count := a.count + 1;
end;

procedure PopAck(var a : AckQueue);
begin
  for i : InSlot do
    if i + 1 < a.count then
      a.slot[i] := a.slot[i + 1];
    end;
  end;
  a.count := a.count - 1;
  undefine a.slot[a.count];
end;

procedure PopResp();
begin
  for i : InSlot do
    if i + 1 < respIn.count then
      respIn.slot[i] := respIn.slot[i + 1];
    end;
  end;
  respIn.count := respIn.count - 1;
  undefine respIn.slot[respIn.count];
end;

function FreeWord() : Word;
var w : Word;
begin
  undefine w;
  w.state := FREE;
  w.clean := false;
  return w;
end;

function RefFree() : RefWord;
var w : RefWord;
begin
  undefine w;
  w.state := FREE;
  w.clean := false;
  return w;
end;

-- =============================================================================
-- Reference: the same operations applied one at a time
-- =============================================================================

function RefVerdict(o : Op) : Verdict;
begin
  switch o.kind
  case OP_SNOOP:
    switch ref[o.id].state
    case FREE:
      if refEntries > 0 & refLines > 0 then
        return V_ALLOC;
      end;
      return V_WAIT;
    case ACTIVE:
      if ref[o.id].gen = o.gen then
        return V_SUPPRESS;
      end;
      error "reference: snoop meets an active entry of the other generation";
    case RETAINED:
      if ref[o.id].gen = o.gen then
        return V_ANSWER;
      end;
      return V_WAIT;
    endswitch;
  case OP_ACK:
    if ref[o.id].state = RETAINED & ref[o.id].gen = o.gen then
      return V_RELEASE;
    end;
    return V_DROP;
  case OP_RESP:
    if ref[o.id].state != ACTIVE | ref[o.id].gen != o.gen then
      error "reference: cache answer without an active snoop";
    end;
    if o.data then
      return V_RETAIN;
    end;
    return V_FREE;
  endswitch;
end;

-- A retry of the generation whose clean answer freed the word may instead
-- be answered again with its own epoch. The pipeline does so only when it
-- meets that answer in the bypass.
function RefResendAllowed(o : Op) : boolean;
begin
  return o.kind = OP_SNOOP & ref[o.id].state = FREE & ref[o.id].clean
       & ref[o.id].gen = o.gen;
end;

-- returns the epoch of the answer, if the operation sends one
procedure RefApply(o : Op; v : Verdict; var epoch : boolean);
begin
  switch v
  case V_ALLOC:
    ref[o.id].state := ACTIVE;
    ref[o.id].clean := false;
    ref[o.id].gen   := o.gen;
    ref[o.id].epoch := o.epoch;
    refEntries := refEntries - 1;
    refLines   := refLines - 1;
  case V_SUPPRESS:
    ref[o.id].epoch := o.epoch;
  case V_ANSWER, V_RESEND:
    epoch := o.epoch;
  case V_RELEASE:
    ref[o.id] := RefFree();
    refLines := refLines + 1;
  case V_RETAIN:
    epoch := ref[o.id].epoch;
    ref[o.id].state := RETAINED;
    refEntries := refEntries + 1;
  case V_FREE:
    epoch := ref[o.id].epoch;
    ref[o.id].state := FREE;
    ref[o.id].clean := true;
    undefine ref[o.id].epoch;
    refEntries := refEntries + 1;
    refLines   := refLines + 1;
  else
  endswitch;
end;

-- =============================================================================
-- Environment: the peer's snoop retry unit takes an answer
-- =============================================================================

procedure HomeTakes(id : Id; gen : boolean; epoch : boolean; data : boolean);
var a : Ack;
begin
  if home[id].active & home[id].gen = gen & home[id].epoch = epoch then
    undefine home[id];
    home[id].active := false;
    if data then
      a.id  := id;
      a.gen := gen;
      PushAck(ackLink, a);
    end;
  end;
end;

-- =============================================================================
-- Stage 3: decide and write
-- =============================================================================

function FirstFreeEntry() : Entry;
begin
  for n : Entry do
    if entryFree[n] then
      return n;
    end;
  end;
  error "no free snoop entry";
end;

function FirstFreeLine() : Line;
begin
  for r : Line do
    if lineFree[r] then
      return r;
    end;
  end;
  error "no free retained line";
end;

function AnyEntryFree() : boolean;
begin
  return exists n : Entry do entryFree[n] end;
end;

function AnyLineFree() : boolean;
begin
  return exists r : Line do lineFree[r] end;
end;

-- returns the write for the RAM, the verdict and the answer epoch
procedure Decide(o : Op; var w : Write; var v : Verdict; var epoch : boolean);
var n : Entry;
var r : Line;
begin
  w.valid := false;
  w.id    := o.id;
  undefine w.word;

  switch o.kind
  case OP_SNOOP:
    switch o.word.state
    case FREE:
      if o.word.clean & o.word.gen = o.gen then
        -- a retry that met the clean answer of its snoop, which went out
        -- with the older epoch
        epoch := o.epoch;
        v := V_RESEND;
      elsif AnyEntryFree() & AnyLineFree() then
        -- a retained line is reserved with the entry, so a data answer
        -- from the cache never waits for one
        n := FirstFreeEntry();
        r := FirstFreeLine();
        entryFree[n] := false;
        lineFree[r]  := false;
        entries[n].busy    := true;
        entries[n].orphan  := false;
        entries[n].id      := o.id;
        entries[n].gen     := o.gen;
        entries[n].epoch   := o.epoch;
        entries[n].line    := r;
        entries[n].pending := true;
        w.valid := true;
        w.word.state := ACTIVE;
        w.word.gen   := o.gen;
        w.word.entry := n;
        w.word.line  := r;
        w.word.clean := false;
        v := V_ALLOC;
      else
        v := V_WAIT;
      end;
    case ACTIVE:
      if o.word.gen != o.gen then
        error "snoop meets an active entry of the other generation";
      end;
      entries[o.word.entry].epoch := o.epoch;
      v := V_SUPPRESS;
    case RETAINED:
      if o.word.gen = o.gen then
        epoch := o.epoch;
        v := V_ANSWER;
      else
        v := V_WAIT;
      end;
    endswitch;

  case OP_ACK:
    if o.word.state = RETAINED & o.word.gen = o.gen then
      if lineFree[o.word.line] then
        error "retained line released while free";
      end;
      lineFree[o.word.line] := true;
      w.valid := true;
      w.word  := FreeWord();
      v := V_RELEASE;
    else
      v := V_DROP;
    end;

  case OP_RESP:
    n := o.entry;
    if !entries[n].busy | entries[n].id != o.id | entries[n].orphan then
      error "cache answer for a free or orphan snoop entry";
    end;
    epoch := entries[n].epoch;
    w.valid := true;
    if o.data then
      w.word.state := RETAINED;
      w.word.gen   := entries[n].gen;
      w.word.line  := entries[n].line;
      w.word.clean := false;
      v := V_RETAIN;
    else
      if lineFree[entries[n].line] then
        error "retained line released while free";
      end;
      lineFree[entries[n].line] := true;
      w.word := FreeWord();
      w.word.clean := true;
      w.word.gen   := entries[n].gen;
      v := V_FREE;
    end;
    undefine entries[n];
    entries[n].busy   := false;
    entries[n].orphan := false;
    entryFree[n] := true;
  endswitch;
end;

-- =============================================================================
-- Clock
-- =============================================================================

function SnoopInFlight(q : Stream) : boolean;
begin
  return (stage1.valid & stage1.kind = OP_SNOOP & stage1.stream = q)
       | (stage2.valid & stage2.kind = OP_SNOOP & stage2.stream = q)
       | (stage3.valid & stage3.kind = OP_SNOOP & stage3.stream = q);
end;

-- stage 3 operations that use a retained-line port shared with the other half
function NeedsPort(o : Op) : boolean;
begin
  return o.valid
       & (o.kind = OP_RESP
          | (o.kind != OP_RESP & o.word.state = RETAINED & o.word.gen = o.gen));
end;

function NoOp() : Op;
var o : Op;
begin
  undefine o;
  o.valid := false;
  return o;
end;

-- In the cleanup, from the flush cycle on, a cache answer only frees its
-- entry. It uses no retained-line port and writes no word, and every other
-- operation is dropped undecided.
procedure CleanupDecide(o : Op);
var n : Entry;
begin
  if o.kind = OP_RESP then
    n := o.entry;
    if !entries[n].busy | entries[n].id != o.id then
      error "cache answer for a free snoop entry in the cleanup";
    end;
    undefine entries[n];
    entries[n].busy   := false;
    entries[n].orphan := false;
    entryFree[n] := true;
    refEntries := refEntries + 1;
  end;
end;

function KeepResp(o : Op) : Op;
begin
  if o.valid & o.kind = OP_RESP then
    return o;
  end;
  return NoOp();
end;

-- The flush at the end of the flush cycle: the used bits clear the table,
-- the input and link queues of the peer empty, snoops and acks in the
-- stages are dropped, open entries become orphans and every retained line
-- is free. The peer's snoop retry unit forgets its snoops.
procedure Flush();
begin
  for id : Id do
    ram[id] := FreeWord();
    ref[id] := RefFree();
    undefine home[id];
    home[id].active := false;
  end;
  undefine lastWrite;
  lastWrite.valid := false;
  undefine earlyWrite;
  for age : 0..1 do
    earlyWrite[age].valid := false;
  end;
  stage1 := KeepResp(stage1);
  stage2 := KeepResp(stage2);
  stage3 := KeepResp(stage3);
  undefine snoopIn;
  for q : Stream do
    snoopIn[q].count := 0;
  end;
  undefine ackIn;
  ackIn.count := 0;
  undefine ackLink;
  ackLink.count := 0;
  for n : Entry do
    if entries[n].busy then
      entries[n].orphan := true;
    end;
  end;
  for r : Line do
    lineFree[r] := true;
  end;
  refLines := LineCount;
end;

function CleanupDone() : boolean;
begin
  return !stage1.valid & !stage2.valid & !stage3.valid & respIn.count = 0
       & forall n : Entry do entryFree[n] end;
end;

-- hold: the other half has the retained-line port that stage 3 needs, so
-- the whole pipeline waits a cycle. lose: the peer-lost pulse came a cycle
-- earlier, so this is the flush cycle. No port is held in the cleanup.
ruleset hold : boolean; lose : boolean do
rule "clock"
  (!hold | (NeedsPort(stage3) & !cleanup & !lose)) & (!lose | (!cleanup & losses < 2))
==>
var w      : Write;
var v      : Verdict;
var rv     : Verdict;
var epoch  : boolean;
var repoch : boolean;
var merged : Word;
var stall  : boolean;
var pick   : Op;
var nextRdata : Word;
begin
  undefine epoch;
  undefine repoch;
  undefine w;
  undefine v;
  w.valid := false;

  flushResp := lose & stage3.valid & stage3.kind = OP_RESP & !entries[stage3.entry].orphan;

  -- stage 3: decide against the reference, then write
  if stage3.valid & (cleanup | lose) then
    CleanupDecide(stage3);
  elsif stage3.valid & !hold then
    rv := RefVerdict(stage3);
    Decide(stage3, w, v, epoch);
    w.direct := stage3.direct;
    if v = V_RESEND & RefResendAllowed(stage3) then
      rv := V_RESEND;
    end;
    if v != rv then
      error "pipeline verdict differs from the reference";
    end;
    RefApply(stage3, rv, repoch);
    if (v = V_ANSWER | v = V_RETAIN | v = V_FREE | v = V_RESEND) & epoch != repoch then
      error "answer carries the wrong epoch";
    end;

    switch v
    case V_ALLOC, V_SUPPRESS, V_ANSWER, V_RESEND:
      PopSnoop(stage3.stream);
    case V_RELEASE, V_DROP:
      -- ack left its queue when it was picked
    else
    endswitch;
    if v = V_ANSWER then
      HomeTakes(stage3.id, stage3.gen, epoch, true);
    elsif v = V_RETAIN then
      HomeTakes(stage3.id, stage3.gen, epoch, true);
    elsif v = V_FREE | v = V_RESEND then
      HomeTakes(stage3.id, stage3.gen, epoch, false);
    end;
  end;

  -- stage 2: merge the writes of the last three cycles, stall on a same-ID
  -- op ahead. A RAM read never shows the clean mark, and the writes of two
  -- and three cycles ago pass it on only from a direct cache answer.
  undefine merged;
  if stage2.valid then
    merged := rdata;
    merged.clean := false;
    if earlyWrite[1].valid & earlyWrite[1].id = stage2.id then
      merged := earlyWrite[1].word;
      merged.clean := earlyWrite[1].word.clean & earlyWrite[1].direct;
    end;
    if earlyWrite[0].valid & earlyWrite[0].id = stage2.id then
      merged := earlyWrite[0].word;
      merged.clean := earlyWrite[0].word.clean & earlyWrite[0].direct;
    end;
    if lastWrite.valid & lastWrite.id = stage2.id then
      merged := lastWrite.word;
    end;
  end;
  stall := stage2.valid & stage3.valid & stage3.id = stage2.id;

  -- RAM: a read in the cycle of a write to the same word returns the old word
  undefine nextRdata;
  if stall | hold then
    if stage2.valid then
      nextRdata := ram[stage2.id];
    end;
  elsif stage1.valid then
    nextRdata := ram[stage1.id];
  end;

  if w.valid then
    ram[w.id] := w.word;
  end;
  -- in a hold cycle nothing is written, so the last writes stay the ones to
  -- merge
  if !hold then
    earlyWrite[1] := earlyWrite[0];
    earlyWrite[0] := lastWrite;
    lastWrite := w;
    if !lastWrite.valid then
      undefine lastWrite;
      lastWrite.valid := false;
    end;
  end;
  rdata := nextRdata;

  -- advance
  if hold then
    -- every stage keeps its operation
  elsif stall then
    stage3 := NoOp();
  else
    stage3 := stage2;
    if stage3.valid then
      stage3.word := merged;
      stage3.direct := false;
    end;
    stage2 := stage1;
    if stage2.valid then
      undefine stage2.word;
    end;

    -- stage 1: answers first, then acks, then snoops by stream, and in the
    -- cleanup answers only
    pick := NoOp();
    if respIn.count > 0 then
      pick.valid := true;
      pick.direct := false;
      pick.kind  := OP_RESP;
      pick.entry := respIn.slot[0].entry;
      pick.data  := respIn.slot[0].data;
      pick.id    := entries[pick.entry].id;
      pick.gen   := entries[pick.entry].gen;
      PopResp();
    elsif cleanup | lose then
      -- acks and snoops wait for the flush
    elsif ackIn.count > 0 then
      pick.valid := true;
      pick.direct := false;
      pick.kind  := OP_ACK;
      pick.id    := ackIn.slot[0].id;
      pick.gen   := ackIn.slot[0].gen;
      PopAck(ackIn);
    else
      for q : Stream do
        if !pick.valid & snoopIn[q].count > 0 & !SnoopInFlight(q) then
          pick.valid  := true;
          pick.direct := false;
          pick.kind   := OP_SNOOP;
          pick.stream := q;
          pick.id     := snoopIn[q].slot[0].id;
          pick.gen    := snoopIn[q].slot[0].gen;
          pick.epoch  := snoopIn[q].slot[0].epoch;
        end;
      end;
    end;
    -- a cache answer with nothing in stages 1 and 2 needs no table word
    if pick.valid & pick.kind = OP_RESP & !stage2.valid & !stage3.valid then
      stage3 := pick;
      stage3.direct := true;
      stage1 := NoOp();
    else
      stage1 := pick;
    end;
  end;

  if lose then
    Flush();
    cleanup := true;
    losses := losses + 1;
  elsif cleanup & CleanupDone() then
    cleanup := false;
  end;
end;
endruleset;

-- =============================================================================
-- Environment rules
-- =============================================================================

ruleset id : Id; q : Stream do
  rule "peer issues snoop"
    !cleanup & !home[id].active & snoopIn[q].count < InDepth
  ==>
  var s : Snoop;
  begin
    homeGen[id] := !homeGen[id];
    home[id].active := true;
    home[id].gen    := homeGen[id];
    home[id].epoch  := false;
    home[id].stream := q;
    home[id].tries  := 0;
    s.id    := id;
    s.gen   := homeGen[id];
    s.epoch := false;
    PushSnoop(q, s);
  end;
endruleset;

ruleset id : Id do
  rule "peer retries snoop"
    !cleanup & home[id].active & home[id].tries = 0
    & snoopIn[home[id].stream].count < InDepth
  ==>
  var s : Snoop;
  begin
    home[id].tries := 1;
    home[id].epoch := !home[id].epoch;
    s.id    := id;
    s.gen   := home[id].gen;
    s.epoch := home[id].epoch;
    PushSnoop(home[id].stream, s);
  end;
endruleset;

rule "snoop ack arrives"
  !cleanup & ackLink.count > 0 & ackIn.count < InDepth
==>
begin
  PushAck(ackIn, ackLink.slot[0]);
  PopAck(ackLink);
end;

ruleset n : Entry; d : boolean do
  rule "cache answers"
    entries[n].busy & entries[n].pending & respIn.count < InDepth
  ==>
  begin
    entries[n].pending := false;
    respIn.slot[respIn.count].entry := n;
    respIn.slot[respIn.count].data  := d;
    respIn.count := respIn.count + 1;
  end;
endruleset;

-- =============================================================================
-- Reset
-- =============================================================================

startstate "reset"
begin
  for id : Id do
    ram[id] := FreeWord();
    ref[id] := RefFree();
    undefine home[id];
    home[id].active := false;
    homeGen[id] := false;
  end;
  undefine rdata;
  undefine lastWrite;
  lastWrite.valid := false;
  undefine earlyWrite;
  for age : 0..1 do
    earlyWrite[age].valid := false;
  end;
  stage1 := NoOp();
  stage2 := NoOp();
  stage3 := NoOp();
  for n : Entry do
    undefine entries[n];
    entries[n].busy   := false;
    entries[n].orphan := false;
    entryFree[n] := true;
  end;
  cleanup   := false;
  losses    := 0;
  flushResp := false;
  for r : Line do
    lineFree[r] := true;
  end;
  undefine snoopIn;
  for q : Stream do
    snoopIn[q].count := 0;
  end;
  undefine ackIn;
  ackIn.count := 0;
  undefine ackLink;
  ackLink.count := 0;
  undefine respIn;
  respIn.count := 0;
  refEntries := EntryCount;
  refLines   := LineCount;
end;

-- =============================================================================
-- Properties
-- =============================================================================

function FreeEntries() : 0..EntryCount;
var c : 0..EntryCount;
begin
  c := 0;
  for n : Entry do
    if entryFree[n] then
      c := c + 1;
    end;
  end;
  return c;
end;

function FreeLines() : 0..LineCount;
var c : 0..LineCount;
begin
  c := 0;
  for r : Line do
    if lineFree[r] then
      c := c + 1;
    end;
  end;
  return c;
end;

invariant "table equals the reference"
  forall id : Id do
    ram[id].state = ref[id].state
    & (ram[id].state != FREE -> ram[id].gen = ref[id].gen)
  end;

invariant "every snoop entry free or owned once"
  forall n : Entry do
    (entryFree[n] = !entries[n].busy)
    & (entries[n].orphan -> (entries[n].busy & cleanup))
    & ((entries[n].busy & !entries[n].orphan) ->
        (ram[entries[n].id].state = ACTIVE & ram[entries[n].id].entry = n))
  end
  & forall id : Id do
    ram[id].state = ACTIVE ->
      (entries[ram[id].entry].busy & !entries[ram[id].entry].orphan
       & entries[ram[id].entry].id = id)
  end;

invariant "the cleanup holds no word and no retained line"
  cleanup -> forall id : Id do ram[id].state = FREE end
           & forall r : Line do lineFree[r] end;

invariant "every retained line free or owned once"
  forall r : Line do
    lineFree[r] =
      !(exists id : Id do ram[id].state != FREE & ram[id].line = r end)
  end
  & forall a : Id do forall b : Id do
    (a != b & ram[a].state != FREE & ram[b].state != FREE) -> ram[a].line != ram[b].line
  end end;

invariant "free lists match the reference counts"
  refEntries = FreeEntries() & refLines = FreeLines();

liveness "pipeline drains"
  !stage1.valid & !stage2.valid & !stage3.valid
  & snoopIn[0].count = 0
  & ackIn.count = 0 & respIn.count = 0 & ackLink.count = 0
  & forall id : Id do ram[id].state = FREE & !home[id].active end;

cover "same-ID op stalled behind stage 3"
  stage2.valid & stage3.valid & stage2.id = stage3.id;

cover "snoop waits on a retained ID of the other generation"
  exists id : Id do
    ram[id].state = RETAINED
    & exists q : Stream do
        snoopIn[q].count > 0 & snoopIn[q].slot[0].id = id
        & snoopIn[q].slot[0].gen != ram[id].gen
      end
  end;

cover "snoop waits for a free entry"
  !AnyEntryFree() & snoopIn[0].count > 0;

-- the pair of the design review: the die's clean answer and the peer's
-- retry of its snoop at the table together, the answer ahead
cover "clean answer and its retry wait together"
  respIn.count > 0 & snoopIn[0].count > 0
  & !entries[respIn.slot[0].entry].pending
  & snoopIn[0].slot[0].id = entries[respIn.slot[0].entry].id
  & snoopIn[0].slot[0].gen = entries[respIn.slot[0].entry].gen
  & !respIn.slot[0].data;

cover "retry answered again from a clean answer in the bypass"
  stage3.valid & stage3.kind = OP_SNOOP & stage3.word.state = FREE
  & stage3.word.clean & stage3.word.gen = stage3.gen;

cover "cache answer enters stage 3 directly"
  stage3.valid & stage3.kind = OP_RESP & stage3.direct;

cover "retry answered again from a direct clean answer two or three cycles back"
  stage3.valid & stage3.kind = OP_SNOOP & stage3.word.state = FREE
  & stage3.word.clean & stage3.word.gen = stage3.gen
  & !(earlyWrite[0].valid & earlyWrite[0].id = stage3.id);

cover "stage 3 waits for a retained-line port"
  NeedsPort(stage3) & stage2.valid;

-- the flush cycle meets a cache answer of an open entry at stage 3
cover "cache answer decided in the flush cycle"
  flushResp;

cover "orphan entry answered in the cleanup"
  cleanup & stage3.valid & stage3.kind = OP_RESP & entries[stage3.entry].orphan;

cover "second session lost"
  losses = 2 & cleanup;
