-- =============================================================================
-- thc_msg_wb.m : writebacks crossing snoops, message level
-- =============================================================================

-- Socket A holds the home of both lines and the snoop retry unit. Socket B
-- holds the remote cache of each line and the in_trk snoop table. Both lines
-- travel in one stream, so the writeback of one line queues beside the
-- reads and snoop data of the other. A lost plane only holds the stream,
-- which the interleaving already does, so the planes are left out here.

const
  LineCount     : 2;
  ValueMax      : 1;
  EpochCount    : 1;
  QueueDepth    : 3;
  PlaceCount    : 1;
  PoolCount     : 1;

type
  Line    : 0..LineCount-1;
  Value   : 0..ValueMax;
  Epoch   : 0..EpochCount-1;
  Slot    : 0..QueueDepth-1;
  Fill    : 0..QueueDepth;

  Dir     : enum { TO_REMOTE, TO_HOME };
  -- the data class is split into its response-data and writeback pools
  Cls     : enum { REQ, SNP, RSP, DAT, WBD };

  MsgType : enum { RD_SHARED, RD_UNIQUE, UPGRADE,
                   SNP_SHARED, SNP_INV,
                   COMP, COMP_ACK, SNP_RSP, SNP_ACK,
                   COMP_DATA, SNP_DATA, WB_DATA };

  CacheSt : enum { ST_I, ST_S, ST_E, ST_O, ST_M, ST_W };
  Pending : enum { PEND_NONE, PEND_RDS, PEND_RDU, PEND_UPG, PEND_WB };
  Busy    : enum { HOME_IDLE, HOME_SNOOP, HOME_ACK };
  Want    : enum { WANT_SHARED, WANT_UNIQUE };
  DirSt   : enum { DIR_I, DIR_S, DIR_X, DIR_O };
  RetrySt : enum { RETRY_FREE, RETRY_ACTIVE };
  TableSt : enum { TABLE_FREE, TABLE_ACTIVE, TABLE_RETAINED };
  EntrySt : enum { ENTRY_FREE, ENTRY_READ, ENTRY_WB_DATA };
  WbStage : enum { WB_ROOM, WB_GRANTED, WB_SENT };

  Msg : record
    line  : Line;
    mtype : MsgType;
    gen   : boolean;
    epoch : Epoch;
    value : Value;
    state : CacheSt;
  end;

  Queue : record
    count : Fill;
    slot  : array [Slot] of Msg;
  end;

  LocalCache : record
    state : CacheSt;
    value : Value;
  end;

  RemoteCache : record
    state : CacheSt;
    value : Value;
    pend  : Pending;
    done  : boolean;
    wb    : WbStage;
  end;

  Home : record
    busy   : Busy;
    want   : Want;
    issued : boolean;
    gen    : boolean;
    remote : DirSt;
  end;

  RetryEntry : record
    state : RetrySt;
    line  : Line;
    kind  : MsgType;
    epoch : Epoch;
    tries : Epoch;
    gen   : boolean;
  end;

  TableEntry : record
    state : TableSt;
    gen   : boolean;
    epoch : Epoch;
    line  : Line;
    kind  : MsgType;
    value : Value;
    final : CacheSt;
  end;

  RequestEntry : record
    state : EntrySt;
    line  : Line;
    op    : MsgType;
    value : Value;
  end;

var
  link       : array [Dir] of array [Cls] of Queue;
  places     : 0..PlaceCount;
  credits    : 0..PoolCount;
  memory     : array [Line] of Value;
  latest     : array [Line] of Value;
  local      : array [Line] of LocalCache;
  remote     : array [Line] of RemoteCache;
  home       : array [Line] of Home;
  retry      : RetryEntry;
  retryGen   : boolean;
  table      : TableEntry;
  request    : RequestEntry;

-- =============================================================================
-- Queues
-- =============================================================================

function NewMsg(t : MsgType) : Msg;
var m : Msg;
begin
  undefine m;
  m.mtype := t;
  return m;
end;

procedure Send(d : Dir; l : Line; c : Cls; m : Msg);
begin
  if link[d][c].count = QueueDepth then
    error "link queue overflow";
  end;
  link[d][c].slot[link[d][c].count] := m;
  link[d][c].slot[link[d][c].count].line := l;
  link[d][c].count := link[d][c].count + 1;
end;

procedure Pop(d : Dir; l : Line; c : Cls);
begin
  if link[d][c].slot[0].line != l then
    error "queue head of another line taken";
  end;
  for i : Slot do
    if i + 1 < link[d][c].count then
      link[d][c].slot[i] := link[d][c].slot[i + 1];
    end;
  end;
  link[d][c].count := link[d][c].count - 1;
  undefine link[d][c].slot[link[d][c].count];
end;

-- each class of the stream is one queue, taken in order
function Ready(d : Dir; l : Line; c : Cls) : boolean;
begin
  return link[d][c].count > 0 & link[d][c].slot[0].line = l;
end;


-- =============================================================================
-- Home and local cache (socket A)
-- =============================================================================

procedure StartSnoop(l : Line; w : Want);
begin
  home[l].busy   := HOME_SNOOP;
  home[l].want   := w;
  home[l].issued := false;
end;

procedure HomeSnoopDone(l : Line; m : Msg; withData : boolean);
begin
  if home[l].busy != HOME_SNOOP | !home[l].issued | home[l].gen != m.gen then
    error "snoop answer without a snoop";
  end;

  -- directory
  switch m.state
  case ST_I: home[l].remote := DIR_I;
  case ST_S: home[l].remote := DIR_S;
  case ST_O: home[l].remote := DIR_O;
  else
    error "snoop left the remote cache exclusive";
  endswitch;

  if withData & m.state = ST_I then
    memory[l] := m.value;
  end;

  -- grant to the local cache
  if home[l].want = WANT_SHARED then
    if m.state = ST_O then
      local[l].state := ST_S;
      local[l].value := m.value;
    elsif m.state = ST_S then
      local[l].state := ST_S;
      local[l].value := memory[l];
    else
      local[l].state := ST_E;
      local[l].value := memory[l];
    end;
  else
    if m.state != ST_I then
      error "invalidating snoop left a copy";
    end;
    if local[l].state = ST_O then
      local[l].state := ST_M;
    else
      local[l].state := ST_E;
      local[l].value := memory[l];
    end;
  end;

  home[l].busy := HOME_IDLE;
  undefine home[l].want;
  undefine home[l].issued;
  undefine home[l].gen;
end;

-- =============================================================================
-- Snoop retry (socket A)
-- =============================================================================

procedure SnoopAnswer(l : Line; m : Msg; withData : boolean);
var ack : Msg;
begin
  if retry.state = RETRY_ACTIVE & retry.gen = m.gen & retry.epoch = m.epoch then
    if retry.line != l then
      error "snoop answer accepted for another line";
    end;
    HomeSnoopDone(l, m, withData);
    undefine retry;
    retry.state := RETRY_FREE;
    if withData then
      ack := NewMsg(SNP_ACK);
      ack.gen := m.gen;
      Send(TO_REMOTE, l, RSP, ack);
    end;
  end;
end;

-- =============================================================================
-- Snoop at the remote cache (socket B)
-- =============================================================================

procedure RemoteSnoop();
var l     : Line;
var m     : Msg;
var final : CacheSt;
var data  : boolean;
begin
  l := table.line;
  data := false;
  final := ST_I;

  switch remote[l].state
  case ST_M, ST_O:
    data := true;
    if table.kind = SNP_SHARED then
      final := ST_O;
    end;
  case ST_E, ST_S:
    if table.kind = SNP_SHARED then
      final := ST_S;
    end;
  case ST_W:
    -- a cache with its writeback open gives up the line with data
    data := true;
  else
  endswitch;

  if data then
    m := NewMsg(SNP_DATA);
    m.value := remote[l].value;
  else
    m := NewMsg(SNP_RSP);
  end;
  m.gen   := table.gen;
  m.epoch := table.epoch;
  m.state := final;

  -- cache update
  if remote[l].state != ST_I then
    remote[l].state := final;
  end;
  if final = ST_I & remote[l].pend != PEND_WB then
    undefine remote[l].value;
  end;

  if data then
    Send(TO_HOME, l, DAT, m);
    table.state := TABLE_RETAINED;
    table.value := m.value;
    table.final := final;
    undefine table.kind;
    undefine table.epoch;
  else
    Send(TO_HOME, l, RSP, m);
    undefine table;
    table.state := TABLE_FREE;
  end;
end;

-- =============================================================================
-- Rules per line
-- =============================================================================

ruleset l : Line do

  -- local cache
  rule "local read shared"
    home[l].busy = HOME_IDLE & local[l].state = ST_I
  ==>
  begin
    if home[l].remote = DIR_X | home[l].remote = DIR_O then
      StartSnoop(l, WANT_SHARED);
    elsif home[l].remote = DIR_I then
      local[l].state := ST_E;
      local[l].value := memory[l];
    else
      local[l].state := ST_S;
      local[l].value := memory[l];
    end;
  end;

  rule "local read unique"
    home[l].busy = HOME_IDLE
    & (local[l].state = ST_I | local[l].state = ST_S | local[l].state = ST_O)
  ==>
  begin
    if home[l].remote != DIR_I then
      StartSnoop(l, WANT_UNIQUE);
    elsif local[l].state = ST_O then
      local[l].state := ST_M;
    else
      local[l].state := ST_E;
      local[l].value := memory[l];
    end;
  end;

  rule "local write"
    (local[l].state = ST_E | local[l].state = ST_M) & latest[l] < ValueMax
  ==>
  begin
    latest[l] := latest[l] + 1;
    local[l].state := ST_M;
    local[l].value := latest[l];
  end;

  rule "local evict"
    home[l].busy = HOME_IDLE & local[l].state != ST_I
  ==>
  begin
    if local[l].state = ST_M | local[l].state = ST_O then
      memory[l] := local[l].value;
    end;
    local[l].state := ST_I;
    undefine local[l].value;
  end;

  -- remote cache
  rule "remote read shared"
    remote[l].state = ST_I & remote[l].pend = PEND_NONE
  ==>
  begin
    remote[l].pend := PEND_RDS;
    remote[l].done := false;
    Send(TO_HOME, l, REQ, NewMsg(RD_SHARED));
  end;

  rule "remote read unique"
    remote[l].state = ST_I & remote[l].pend = PEND_NONE
  ==>
  begin
    remote[l].pend := PEND_RDU;
    remote[l].done := false;
    Send(TO_HOME, l, REQ, NewMsg(RD_UNIQUE));
  end;

  rule "remote upgrade"
    (remote[l].state = ST_S | remote[l].state = ST_O) & remote[l].pend = PEND_NONE
  ==>
  begin
    remote[l].pend := PEND_UPG;
    remote[l].done := false;
    Send(TO_HOME, l, REQ, NewMsg(UPGRADE));
  end;

  rule "remote write"
    (remote[l].state = ST_E | remote[l].state = ST_M) & latest[l] < ValueMax
  ==>
  begin
    latest[l] := latest[l] + 1;
    remote[l].state := ST_M;
    remote[l].value := latest[l];
  end;

  rule "remote drops clean line"
    (remote[l].state = ST_S | remote[l].state = ST_E) & remote[l].pend = PEND_NONE
  ==>
  begin
    remote[l].state := ST_I;
    undefine remote[l].value;
  end;

  rule "remote writeback"
    (remote[l].state = ST_M | remote[l].state = ST_O) & remote[l].pend = PEND_NONE
  ==>
  begin
    remote[l].state := ST_W;
    remote[l].pend := PEND_WB;
    remote[l].done := false;
    remote[l].wb   := WB_ROOM;
  end;

  -- Bridge B grants once it holds a place for the line. The die's WB_DATA
  -- is sunk into that place in the same step.
  rule "bridge grants writeback"
    remote[l].pend = PEND_WB & remote[l].wb = WB_ROOM & places > 0
  ==>
  begin
    places := places - 1;
    remote[l].wb := WB_GRANTED;
  end;

  -- The line leaves its place with a writeback-pool credit, in one message.
  rule "writeback sent"
    remote[l].pend = PEND_WB & remote[l].wb = WB_GRANTED & credits > 0
  ==>
  var m : Msg;
  begin
    credits := credits - 1;
    places := places + 1;
    m := NewMsg(WB_DATA);
    m.value := remote[l].value;
    Send(TO_HOME, l, WBD, m);
    remote[l].wb := WB_SENT;
  end;

  -- in_trk snoop table at socket B
  rule "in_trk takes snoop"
    Ready(TO_REMOTE, l, SNP)
    & !(table.state = TABLE_RETAINED
        & table.gen != link[TO_REMOTE][SNP].slot[0].gen)
  ==>
  var m : Msg;
  var a : Msg;
  begin
    m := link[TO_REMOTE][SNP].slot[0];
    switch table.state
    case TABLE_FREE:
      table.state := TABLE_ACTIVE;
      table.gen   := m.gen;
      table.epoch := m.epoch;
      table.line  := l;
      table.kind  := m.mtype;
    case TABLE_ACTIVE:
      if table.gen != m.gen then
        error "snoop meets an active entry of the other generation";
      end;
      if table.line != l then
        error "snoop retry on another stream";
      end;
      table.epoch := m.epoch;
    case TABLE_RETAINED:
      if table.line != l then
        error "retained answer for another stream";
      end;
      a := NewMsg(SNP_DATA);
      a.gen   := m.gen;
      a.epoch := m.epoch;
      a.value := table.value;
      a.state := table.final;
      Send(TO_HOME, l, DAT, a);
    endswitch;
    Pop(TO_REMOTE, l, SNP);
  end;

  -- completions and grants at socket B
  rule "remote takes response"
    Ready(TO_REMOTE, l, RSP)
  ==>
  var m : Msg;
  begin
    m := link[TO_REMOTE][RSP].slot[0];
    switch m.mtype
    case COMP:
      if remote[l].done then
        error "duplicate completion";
      end;
      if remote[l].pend = PEND_UPG then
        if remote[l].state != ST_S & remote[l].state != ST_O then
          error "upgrade completed without data for a lost copy";
        end;
        remote[l].state := ST_M;
        Send(TO_HOME, l, RSP, NewMsg(COMP_ACK));
      elsif remote[l].pend = PEND_WB then
        if remote[l].wb != WB_SENT then
          error "writeback completed before its line was sent";
        end;
        remote[l].state := ST_I;
        undefine remote[l].value;
        undefine remote[l].wb;
      else
        error "completion without a request";
      end;
      remote[l].pend := PEND_NONE;
      remote[l].done := true;
    case SNP_ACK:
      if table.state = TABLE_RETAINED & table.gen != m.gen then
        -- stale generation
      elsif table.state = TABLE_RETAINED & table.line = l then
        undefine table;
        table.state := TABLE_FREE;
      else
        error "snoop ack without a retained answer";
      end;
    else
      error "unexpected response at the remote side";
    endswitch;
    Pop(TO_REMOTE, l, RSP);
  end;

  rule "remote takes data"
    Ready(TO_REMOTE, l, DAT)
  ==>
  var m : Msg;
  begin
    m := link[TO_REMOTE][DAT].slot[0];
    if m.mtype != COMP_DATA then
      error "unexpected data at the remote side";
    end;
    if remote[l].done then
      error "duplicate completion";
    end;
    if remote[l].pend != PEND_RDS & remote[l].pend != PEND_RDU & remote[l].pend != PEND_UPG then
      error "completion data without a read";
    end;
    remote[l].state := m.state;
    remote[l].value := m.value;
    remote[l].pend  := PEND_NONE;
    remote[l].done  := true;
    Send(TO_HOME, l, RSP, NewMsg(COMP_ACK));
    Pop(TO_REMOTE, l, DAT);
  end;

  -- in_trk request section at socket A
  rule "in_trk takes request"
    Ready(TO_HOME, l, REQ) & request.state = ENTRY_FREE
  ==>
  var m : Msg;
  begin
    m := link[TO_HOME][REQ].slot[0];
    request.line := l;
    switch m.mtype
    case RD_SHARED, RD_UNIQUE, UPGRADE:
      request.state := ENTRY_READ;
      request.op    := m.mtype;
    else
      error "unexpected request";
    endswitch;
    Pop(TO_HOME, l, REQ);
  end;

  rule "home side takes response"
    Ready(TO_HOME, l, RSP)
  ==>
  var m : Msg;
  begin
    m := link[TO_HOME][RSP].slot[0];
    switch m.mtype
    case COMP_ACK:
      if home[l].busy != HOME_ACK then
        error "completion ack without a completion";
      end;
      home[l].busy := HOME_IDLE;
    case SNP_RSP:
      SnoopAnswer(l, m, false);
    else
      error "unexpected response at the home side";
    endswitch;
    Pop(TO_HOME, l, RSP);
  end;

  rule "home side takes data"
    Ready(TO_HOME, l, DAT)
  ==>
  var m : Msg;
  begin
    m := link[TO_HOME][DAT].slot[0];
    switch m.mtype
    case SNP_DATA:
      SnoopAnswer(l, m, true);
    else
      error "unexpected data at the home side";
    endswitch;
    Pop(TO_HOME, l, DAT);
  end;

  -- A writeback waits at the head of its pool's queue until the request
  -- entry with its write-data buffer is free, and its credit returns then.
  rule "in_trk takes writeback"
    Ready(TO_HOME, l, WBD) & request.state = ENTRY_FREE
  ==>
  var m : Msg;
  begin
    m := link[TO_HOME][WBD].slot[0];
    if m.mtype != WB_DATA then
      error "unexpected message in the writeback pool";
    end;
    request.state := ENTRY_WB_DATA;
    request.line  := l;
    request.value := m.value;
    credits := credits + 1;
    Pop(TO_HOME, l, WBD);
  end;

  -- home serves the remote requests
  rule "home serves remote read"
    request.state = ENTRY_READ & request.line = l & home[l].busy = HOME_IDLE
  ==>
  var m : Msg;
  begin
    if request.op = UPGRADE & (home[l].remote = DIR_S | home[l].remote = DIR_O) then
      -- the grant carries no data, so an owned local copy goes to memory first
      if local[l].state = ST_O then
        memory[l] := local[l].value;
      end;
      local[l].state := ST_I;
      undefine local[l].value;
      home[l].remote := DIR_X;
      Send(TO_REMOTE, l, RSP, NewMsg(COMP));
    else
      m := NewMsg(COMP_DATA);
      if request.op = RD_SHARED then
        if local[l].state = ST_M | local[l].state = ST_O then
          local[l].state := ST_O;
          m.value := local[l].value;
          m.state := ST_S;
          home[l].remote := DIR_S;
        elsif local[l].state = ST_I then
          m.value := memory[l];
          m.state := ST_E;
          home[l].remote := DIR_X;
        else
          local[l].state := ST_S;
          m.value := memory[l];
          m.state := ST_S;
          home[l].remote := DIR_S;
        end;
      else
        if local[l].state = ST_M | local[l].state = ST_O then
          memory[l] := local[l].value;
        end;
        local[l].state := ST_I;
        undefine local[l].value;
        m.value := memory[l];
        m.state := ST_E;
        home[l].remote := DIR_X;
      end;
      Send(TO_REMOTE, l, DAT, m);
    end;
    home[l].busy := HOME_ACK;
    undefine request;
    request.state := ENTRY_FREE;
  end;

  rule "home serves writeback"
    request.state = ENTRY_WB_DATA & request.line = l & home[l].busy = HOME_IDLE
  ==>
  begin
    -- a writeback overtaken by a snoop completes without a write
    if home[l].remote = DIR_X | home[l].remote = DIR_O then
      memory[l] := request.value;
      home[l].remote := DIR_I;
    end;
    Send(TO_REMOTE, l, RSP, NewMsg(COMP));
    undefine request;
    request.state := ENTRY_FREE;
  end;

  -- Every snoop starts at epoch 0, so an old answer meets a new snoop of the
  -- same epoch more often than with route's running epoch.
  rule "snoop issue"
    home[l].busy = HOME_SNOOP & !home[l].issued & retry.state = RETRY_FREE
  ==>
  var m : Msg;
  begin
    retryGen := !retryGen;
    retry.state := RETRY_ACTIVE;
    retry.line  := l;
    retry.gen   := retryGen;
    retry.epoch := 0;
    retry.tries := 0;
    if home[l].want = WANT_SHARED then
      retry.kind := SNP_SHARED;
    else
      retry.kind := SNP_INV;
    end;
    home[l].issued := true;
    home[l].gen    := retryGen;

    m := NewMsg(retry.kind);
    m.gen   := retry.gen;
    m.epoch := retry.epoch;
    Send(TO_REMOTE, l, SNP, m);
  end;

endruleset;

-- the remote cache answers in_trk's snoop
rule "remote cache answers snoop"
  table.state = TABLE_ACTIVE
==>
begin
  RemoteSnoop();
end;

-- =============================================================================
-- Reset
-- =============================================================================

startstate "reset"
begin
  undefine link;
  for d : Dir do
    for c : Cls do
      link[d][c].count := 0;
    end;
  end;
  places  := PlaceCount;
  credits := PoolCount;

  for l : Line do
    memory[l]  := 0;
    latest[l]  := 0;

    undefine local[l];
    local[l].state := ST_I;

    undefine remote[l];
    remote[l].state := ST_I;
    remote[l].pend  := PEND_NONE;
    remote[l].done  := true;

    undefine home[l];
    home[l].busy   := HOME_IDLE;
    home[l].remote := DIR_I;
  end;

  undefine retry;
  retry.state := RETRY_FREE;
  retryGen    := false;

  undefine table;
  table.state := TABLE_FREE;

  undefine request;
  request.state := ENTRY_FREE;
end;

-- =============================================================================
-- Properties
-- =============================================================================

function Valid(s : CacheSt) : boolean;
begin
  return s = ST_S | s = ST_E | s = ST_O | s = ST_M;
end;

function Exclusive(s : CacheSt) : boolean;
begin
  return s = ST_E | s = ST_M;
end;

function Dirty(s : CacheSt) : boolean;
begin
  return s = ST_O | s = ST_M | s = ST_W;
end;

function HeldInFlight(l : Line; v : Value) : boolean;
begin
  for d : Dir do
    for c : Cls do
      for i : Slot do
        if i < link[d][c].count & (c = DAT | c = WBD) then
          if link[d][c].slot[i].line = l & link[d][c].slot[i].value = v then
            return true;
          end;
        end;
      end;
    end;
  end;
  if table.state = TABLE_RETAINED & table.line = l & table.value = v then
    return true;
  end;
  if request.state = ENTRY_WB_DATA & request.line = l & request.value = v then
    return true;
  end;
  return false;
end;

function Quiet() : boolean;
begin
  for d : Dir do
    for c : Cls do
      if link[d][c].count != 0 then
        return false;
      end;
    end;
  end;
  for l : Line do
    if home[l].busy != HOME_IDLE | remote[l].pend != PEND_NONE then
      return false;
    end;
  end;
  return retry.state = RETRY_FREE & table.state = TABLE_FREE
         & request.state = ENTRY_FREE;
end;

invariant "single writer"
  forall l : Line do
    !(Exclusive(local[l].state) & remote[l].state != ST_I & remote[l].state != ST_W)
    & !(Exclusive(remote[l].state) & local[l].state != ST_I)
    & !((local[l].state = ST_O | local[l].state = ST_M)
        & (remote[l].state = ST_O | remote[l].state = ST_M))
  end;

invariant "readers see the latest value"
  forall l : Line do
    (Valid(local[l].state) -> local[l].value = latest[l])
    & (Valid(remote[l].state) -> remote[l].value = latest[l])
  end;

invariant "no lost dirty data"
  forall l : Line do
    memory[l] = latest[l]
    | ((local[l].state = ST_O | local[l].state = ST_M) & local[l].value = latest[l])
    | (Dirty(remote[l].state) & remote[l].value = latest[l])
    | HeldInFlight(l, latest[l])
  end;

invariant "latest value at rest in memory or an owner"
  Quiet() ->
  forall l : Line do
    memory[l] = latest[l]
    | ((local[l].state = ST_O | local[l].state = ST_M) & local[l].value = latest[l])
    | ((remote[l].state = ST_O | remote[l].state = ST_M) & remote[l].value = latest[l])
  end;

liveness "open work can always drain"
  Quiet();

-- scenarios the run must reach
cover "snoop waits on a retained answer of the other generation"
  table.state = TABLE_RETAINED & link[TO_REMOTE][SNP].count > 0
  & table.gen != link[TO_REMOTE][SNP].slot[0].gen;

cover "snoop ack and reused snoop on different lines"
  table.state = TABLE_RETAINED & retry.state = RETRY_ACTIVE
  & retry.line != table.line;

cover "writeback overtaken by a snoop"
  exists l : Line do
    remote[l].state = ST_I & remote[l].pend = PEND_WB
  end;

-- the deadlock case of the first design review
cover "writeback waits for the entry of a read whose home waits for snoop data"
  request.state = ENTRY_READ & home[request.line].busy = HOME_SNOOP
  & link[TO_HOME][WBD].count > 0 & link[TO_HOME][DAT].count > 0
  & link[TO_HOME][DAT].slot[0].mtype = SNP_DATA;

cover "writeback line waits for a pool credit"
  exists l : Line do
    remote[l].pend = PEND_WB & remote[l].wb = WB_GRANTED & credits = 0
  end;
