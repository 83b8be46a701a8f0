-- =============================================================================
-- thc_msg_carrier.m : failover model with a carrier loss during the copy wait
-- =============================================================================

-- This is thc_msg_failover with one more failure: plane 1 can go down once
-- while copies of plane 0 are open on it (R9). The carrier then replays
-- each copy that plane 0's own link has had acknowledged as a void item,
-- its replay of held copies opens the copy wait again, and a new tunnel
-- waits until the carrier holds no copy of the last one. To finish within
-- 300 s, line 0 starts written at the remote cache, so the only traffic is
-- the snoop of the local read unique, its retry and their answers.

-- Socket A holds the home of both lines and the snoop retry unit. Socket B
-- holds the remote cache of each line and the in_trk snoop table. Line l
-- travels in stream l, which normally rides plane l. Each flit carries one
-- message, and link retry is reduced to in-order delivery from the replay
-- buffer by sequence number. Route's plane states follow the handoff as
-- built, so a plane's link and route's view of it are kept apart.

const
  LineCount     : 2;
  ValueMax      : 1;
  EpochCount    : 2;
  SnoopMsgLimit : 2;
  RecvDepth     : 2;
  TxDepth       : 3;
  BufDepth      : 1;
  SeqCount      : 2;
  FailLimit     : 1;
  CarrierLimit  : 1;
  SnoopLimit    : 1;

type
  Line     : 0..LineCount-1;
  Plane    : 0..1;
  Value    : 0..ValueMax;
  Epoch    : 0..EpochCount-1;
  Seq      : 0..SeqCount-1;
  BufSlot  : 0..BufDepth-1;
  BufFill  : 0..BufDepth;
  RecvSlot : 0..RecvDepth-1;
  RecvFill : 0..RecvDepth;
  TxSlot   : 0..TxDepth-1;
  TxFill   : 0..TxDepth;
  BufIdx   : 0..3;
  TxIdx    : 0..2*LineCount-1;
  RecvIdx  : 0..8*LineCount-1;

  Side    : enum { SIDE_A, SIDE_B };
  Dir     : enum { TO_REMOTE, TO_HOME };
  Cls     : enum { REQ, SNP, RSP, DAT };

  MsgType : enum { RD_SHARED, RD_UNIQUE, UPGRADE,
                   SNP_SHARED, SNP_INV,
                   COMP, COMP_ACK, SNP_RSP, SNP_ACK,
                   COMP_DATA, SNP_DATA };

  CacheSt : enum { ST_I, ST_S, ST_E, ST_O, ST_M };
  Pending : enum { PEND_NONE, PEND_RDS, PEND_RDU, PEND_UPG };
  Busy    : enum { HOME_IDLE, HOME_SNOOP, HOME_ACK };
  Want    : enum { WANT_SHARED, WANT_UNIQUE };
  DirSt   : enum { DIR_I, DIR_S, DIR_X, DIR_O };
  RetrySt : enum { RETRY_FREE, RETRY_ACTIVE };
  TableSt : enum { TABLE_FREE, TABLE_ACTIVE, TABLE_RETAINED };
  EntrySt : enum { ENTRY_FREE, ENTRY_READ };
  FlitKind: enum { FLIT_MSG, FLIT_REPORT };
  RouteSt : enum { ROUTE_UP, ROUTE_HANDOFF, ROUTE_DOWN };

  Msg : record
    mtype : MsgType;
    gen   : boolean;
    epoch : Epoch;
    value : Value;
    state : CacheSt;
  end;

  Flit : record
    kind     : FlitKind;
    line     : Line;
    cls      : Cls;
    msg      : Msg;
    parity   : boolean;
    plane    : Plane;
    lastGood : Seq;
    stale    : boolean;
    tunneled : boolean;
    from     : Plane;
    fromSeq  : Seq;
  end;

  ReplayBuffer : record
    count : BufFill;
    base  : Seq;
    slot  : array [BufSlot] of Flit;
  end;

  RecvQueue : record
    count : RecvFill;
    slot  : array [RecvSlot] of Msg;
  end;

  TxEntry : record
    cls : Cls;
    msg : Msg;
  end;

  TxQueue : record
    count : TxFill;
    slot  : array [TxSlot] of TxEntry;
  end;

  Tunnel : record
    active  : boolean;
    next    : Seq;
    left    : 0..SeqCount;
    sent    : boolean;
    started : boolean;
  end;

  -- a plane's count of the items of its latest tunnel that its own link
  -- has had acknowledged
  TunnelCover : record
    on    : boolean;
    ran   : boolean;
    first : Seq;
    items : 0..SeqCount;
    count : 0..SeqCount;
  end;

  Report : record
    pending  : boolean;
    lastGood : Seq;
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
  end;

var
  replay     : array [BufIdx] of ReplayBuffer;
  expected   : array [Dir] of array [Plane] of Seq;
  recvq      : array [RecvIdx] of RecvQueue;
  txq        : array [TxIdx] of TxQueue;
  up         : array [Side] of array [Plane] of boolean;
  route      : array [Side] of array [Plane] of RouteSt;
  carrier    : array [Side] of array [Line] of Plane;
  hold       : array [Side] of array [Line] of boolean;
  tunnel     : array [Side] of array [Plane] of Tunnel;
  report     : array [Side] of array [Plane] of Report;
  copyWait   : array [Side] of array [Plane] of boolean;
  owned      : array [Side] of array [Plane] of TunnelCover;
  voidUpto   : array [Side] of array [Plane] of 0..SeqCount;
  itemFirst  : array [Side] of array [Plane] of Seq;
  voidSeen   : boolean;
  sentParity : array [Dir] of array [Line] of boolean;
  seenParity : array [Dir] of array [Line] of boolean;
  fails      : 0..FailLimit;
  carrierFails : 0..CarrierLimit;
  snoops     : 0..SnoopLimit;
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
-- Sides, indices and sequence numbers
-- =============================================================================

-- Queues and buffers are flat arrays, because deeply nested arrays make the
-- generated verifier too large to compile.
function DirIdx(d : Dir) : 0..1;
begin
  if d = TO_REMOTE then
    return 0;
  end;
  return 1;
end;

function ClsIdx(c : Cls) : 0..3;
begin
  switch c
  case REQ: return 0;
  case SNP: return 1;
  case RSP: return 2;
  else
    return 3;
  endswitch;
end;

function BIdx(d : Dir; p : Plane) : BufIdx;
begin
  return 2 * DirIdx(d) + p;
end;

function TIdx(d : Dir; l : Line) : TxIdx;
begin
  return LineCount * DirIdx(d) + l;
end;

function QIdx(d : Dir; l : Line; c : Cls) : RecvIdx;
begin
  return 4 * (LineCount * DirIdx(d) + l) + ClsIdx(c);
end;

function TxDir(x : Side) : Dir;
begin
  if x = SIDE_A then
    return TO_REMOTE;
  end;
  return TO_HOME;
end;

function RxDir(x : Side) : Dir;
begin
  if x = SIDE_A then
    return TO_HOME;
  end;
  return TO_REMOTE;
end;

function Receiver(d : Dir) : Side;
begin
  if d = TO_REMOTE then
    return SIDE_B;
  end;
  return SIDE_A;
end;

function Peer(x : Side) : Side;
begin
  if x = SIDE_A then
    return SIDE_B;
  end;
  return SIDE_A;
end;

function SeqAdd(s : Seq; n : 0..SeqCount) : Seq;
begin
  return (s + n) % SeqCount;
end;

function SeqDiff(a : Seq; b : Seq) : Seq;
begin
  return (a + SeqCount - b) % SeqCount;
end;

-- flits of the buffer already delivered, by the receiver's expected number
function Delivered(d : Dir; p : Plane) : BufFill;
var n : Seq;
begin
  n := SeqDiff(expected[d][p], replay[BIdx(d, p)].base);
  if n > replay[BIdx(d, p)].count then
    error "receiver ahead of the replay buffer";
  end;
  return n;
end;

function LastSeq(d : Dir; p : Plane) : Seq;
begin
  return SeqDiff(SeqAdd(replay[BIdx(d, p)].base, replay[BIdx(d, p)].count), 1);
end;

-- =============================================================================
-- Transmit queues and receive queues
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
  if txq[TIdx(d, l)].count = TxDepth then
    error "transmit queue overflow";
  end;
  txq[TIdx(d, l)].slot[txq[TIdx(d, l)].count].cls := c;
  txq[TIdx(d, l)].slot[txq[TIdx(d, l)].count].msg := m;
  txq[TIdx(d, l)].count := txq[TIdx(d, l)].count + 1;
end;

procedure TxPop(d : Dir; l : Line);
begin
  for i : TxSlot do
    if i + 1 < txq[TIdx(d, l)].count then
      txq[TIdx(d, l)].slot[i] := txq[TIdx(d, l)].slot[i + 1];
    end;
  end;
  txq[TIdx(d, l)].count := txq[TIdx(d, l)].count - 1;
  undefine txq[TIdx(d, l)].slot[txq[TIdx(d, l)].count];
end;

procedure Pop(d : Dir; l : Line; c : Cls);
begin
  for i : RecvSlot do
    if i + 1 < recvq[QIdx(d, l, c)].count then
      recvq[QIdx(d, l, c)].slot[i] := recvq[QIdx(d, l, c)].slot[i + 1];
    end;
  end;
  recvq[QIdx(d, l, c)].count := recvq[QIdx(d, l, c)].count - 1;
  undefine recvq[QIdx(d, l, c)].slot[recvq[QIdx(d, l, c)].count];
end;

function Ready(d : Dir; l : Line; c : Cls) : boolean;
begin
  return recvq[QIdx(d, l, c)].count > 0;
end;

procedure Append(d : Dir; p : Plane; f : Flit);
begin
  if replay[BIdx(d, p)].count = BufDepth then
    error "replay buffer overflow";
  end;
  replay[BIdx(d, p)].slot[replay[BIdx(d, p)].count] := f;
  replay[BIdx(d, p)].count := replay[BIdx(d, p)].count + 1;
end;

-- the carrier keeps the largest cover count of plane p it has seen
procedure UpdateVoid(x : Side; p : Plane);
begin
  if owned[x][p].ran & owned[x][p].count > voidUpto[x][p] then
    voidUpto[x][p] := owned[x][p].count;
  end;
end;

function Sender(d : Dir) : Side;
begin
  if d = TO_REMOTE then
    return SIDE_A;
  end;
  return SIDE_B;
end;

procedure AckOne(d : Dir; p : Plane);
begin
  if owned[Sender(d)][p].ran & owned[Sender(d)][p].count < owned[Sender(d)][p].items then
    owned[Sender(d)][p].count := owned[Sender(d)][p].count + 1;
    UpdateVoid(Sender(d), p);
  end;
  for i : BufSlot do
    if i + 1 < replay[BIdx(d, p)].count then
      replay[BIdx(d, p)].slot[i] := replay[BIdx(d, p)].slot[i + 1];
    end;
  end;
  replay[BIdx(d, p)].count := replay[BIdx(d, p)].count - 1;
  undefine replay[BIdx(d, p)].slot[replay[BIdx(d, p)].count];
  replay[BIdx(d, p)].base := SeqAdd(replay[BIdx(d, p)].base, 1);
end;

function IsSnoopMsg(t : MsgType) : boolean;
begin
  return t = SNP_SHARED | t = SNP_INV | t = SNP_RSP | t = SNP_DATA;
end;

-- snoops and answers of one stream not yet delivered, to bound retries
function SnoopMsgs(l : Line) : 0..SnoopMsgLimit;
var n : 0..16;
begin
  n := 0;
  for d : Dir do
    for i : TxSlot do
      if i < txq[TIdx(d, l)].count then
        if IsSnoopMsg(txq[TIdx(d, l)].slot[i].msg.mtype) then
          n := n + 1;
        end;
      end;
    end;
    for c : Cls do
      for i : RecvSlot do
        if i < recvq[QIdx(d, l, c)].count then
          if IsSnoopMsg(recvq[QIdx(d, l, c)].slot[i].mtype) then
            n := n + 1;
          end;
        end;
      end;
    end;
    for p : Plane do
      for i : BufSlot do
        if i >= Delivered(d, p) & i < replay[BIdx(d, p)].count then
          if replay[BIdx(d, p)].slot[i].kind = FLIT_MSG & replay[BIdx(d, p)].slot[i].line = l then
            if IsSnoopMsg(replay[BIdx(d, p)].slot[i].msg.mtype) then
              n := n + 1;
            end;
          end;
        end;
      end;
    end;
  end;
  if table.state = TABLE_ACTIVE & table.line = l then
    n := n + 1;
  end;
  if n > SnoopMsgLimit then
    return SnoopMsgLimit;
  end;
  return n;
end;

-- =============================================================================
-- Planes, reports and tunnels
-- =============================================================================

-- At most one handoff is open on a side, so its end releases every stream.
procedure Release(x : Side);
begin
  for l : Line do
    hold[x][l] := false;
  end;
end;

-- tunnel plane p's flits first to first + count - 1 over the other plane
procedure StartTunnel(x : Side; p : Plane; first : Seq; count : 0..SeqCount);
begin
  if tunnel[x][p].active then
    error "second tunnel of one plane while the first is open";
  end;
  if SeqDiff(first, replay[BIdx(TxDir(x), p)].base) > replay[BIdx(TxDir(x), p)].count then
    error "tunnel starts at a flit the replay buffer no longer holds";
  end;
  tunnel[x][p].active  := true;
  tunnel[x][p].next    := first;
  tunnel[x][p].left    := count;
  tunnel[x][p].sent    := false;
  tunnel[x][p].started := false;
  owned[x][p].on    := true;
  owned[x][p].ran   := false;
  owned[x][p].first := first;
  owned[x][p].items := count;
  owned[x][p].count := 0;
end;

-- Route takes plane p out of PL_UP, after a link-down or a peer's report.
procedure TakeDown(x : Side; p : Plane);
var q : Plane;
begin
  q := 1 - p;

  -- a handoff that plane p carried is abandoned
  if route[x][q] = ROUTE_HANDOFF then
    route[x][q] := ROUTE_DOWN;
    undefine tunnel[x][q];
    tunnel[x][q].active := false;
    undefine report[x][q];
    report[x][q].pending := false;
  end;

  -- every stream that plane p carries moves and is held
  if route[x][q] = ROUTE_UP then
    route[x][p] := ROUTE_HANDOFF;
    report[x][p].pending  := true;
    report[x][p].lastGood := SeqDiff(expected[RxDir(x)][p], 1);
    for l : Line do
      if carrier[x][l] = p then
        hold[x][l] := true;
      end;
      carrier[x][l] := q;
    end;
  else
    route[x][p] := ROUTE_DOWN;
    for l : Line do
      hold[x][l] := true;
    end;
  end;
end;

-- A report from before the plane's last training is dropped (R8). A report
-- for a plane whose tunnel is already being sent is ignored (R10).
procedure HandleReport(x : Side; p : Plane; g : Seq; stale : boolean);
var d     : Dir;
var first : Seq;
begin
  d := TxDir(x);

  if stale then
    return;
  end;

  if route[x][p] = ROUTE_UP then
    up[x][p] := false;
    TakeDown(x, p);
  end;

  if route[x][p] = ROUTE_HANDOFF & !tunnel[x][p].active then
    first := SeqAdd(g, 1);
    StartTunnel(x, p, first,
                SeqDiff(SeqAdd(replay[BIdx(d, p)].base, replay[BIdx(d, p)].count), first));
  end;
end;

-- A copy whose position after the start of its tunnel is within the kept
-- cover count goes as a void item, counted on the carrier only (R9).
function Voided(x : Side; f : Flit) : boolean;
begin
  return SeqDiff(f.fromSeq, itemFirst[x][f.from]) + 1 <= voidUpto[x][f.from];
end;

-- A tunneled flit counts for its own plane and is matched by number alone,
-- unless it is a void item.
procedure Deliver(d : Dir; f : Flit);
var x : Side;
var pass : boolean;
begin
  x := Receiver(d);
  pass := true;
  if f.tunneled & Voided(Sender(d), f) then
    voidSeen := true;
    pass := false;
  elsif f.tunneled then
    if f.fromSeq = expected[d][f.from] then
      expected[d][f.from] := SeqAdd(expected[d][f.from], 1);
    else
      pass := false;
    end;
  end;

  if pass then
    if f.kind = FLIT_MSG then
      if f.parity != seenParity[d][f.line] then
        error "stream message lost, repeated or out of order";
      end;
      seenParity[d][f.line] := !seenParity[d][f.line];
      if recvq[QIdx(d, f.line, f.cls)].count = RecvDepth then
        error "receive queue overflow";
      end;
      recvq[QIdx(d, f.line, f.cls)].slot[recvq[QIdx(d, f.line, f.cls)].count] := f.msg;
      recvq[QIdx(d, f.line, f.cls)].count := recvq[QIdx(d, f.line, f.cls)].count + 1;
    else
      HandleReport(x, f.plane, f.lastGood, f.stale);
    end;
  end;
end;

-- Copies of plane p's flits taken by the other plane on its current link
-- hold p's own flits until that plane has them acknowledged (R9).
function CopiesOpen(x : Side; p : Plane) : boolean;
begin
  if !copyWait[x][p] then
    return false;
  end;
  for i : BufSlot do
    if i < replay[BIdx(TxDir(x), 1 - p)].count then
      if replay[BIdx(TxDir(x), 1 - p)].slot[i].tunneled
         & replay[BIdx(TxDir(x), 1 - p)].slot[i].from = p then
        return true;
      end;
    end;
  end;
  return false;
end;

-- copies of plane 1 - p held by plane p, open or not
function HoldsCopies(x : Side; p : Plane) : boolean;
begin
  for i : BufSlot do
    if i < replay[BIdx(TxDir(x), p)].count then
      if replay[BIdx(TxDir(x), p)].slot[i].tunneled
         & replay[BIdx(TxDir(x), p)].slot[i].from = 1 - p then
        return true;
      end;
    end;
  end;
  return false;
end;

-- a wait with no copy left ends, so that it is no state of its own
procedure SettleWaits();
begin
  for x : Side do
    for p : Plane do
      if !CopiesOpen(x, p) then
        copyWait[x][p] := false;
      end;
    end;
  end;
end;

-- Route freezes a plane's receiver out of PL_UP, except during a tunnel
-- that goes on after the plane trained.
function Frozen(x : Side; p : Plane) : boolean;
begin
  return route[x][p] = ROUTE_DOWN | (route[x][p] = ROUTE_HANDOFF & !up[x][p]);
end;

-- A transmitter yields its replay buffer to its own plane's tunnel.
function ReplayLimit(x : Side; p : Plane) : boolean;
begin
  return Frozen(Peer(x), p) & !tunnel[x][p].active
         & Delivered(TxDir(x), p) < replay[BIdx(TxDir(x), p)].count;
end;

ruleset x : Side; p : Plane do

  -- The first link-down of an outage counts against the failure budget and
  -- needs the other plane up on both sides. Plane 0, which carries the
  -- snoops, fails, and plane 1 fails once while it carries copies of plane
  -- 0 that are open (R9). The other side follows for
  -- free. A link whose peer receiver is frozen by a handoff gets no ack for
  -- its undelivered flits, so its replay limit takes it down for free too.
  rule "plane goes down"
    up[x][p]
    & ((p = 0 & fails < FailLimit & up[SIDE_A][1 - p] & up[SIDE_B][1 - p])
       | (p = 1 & carrierFails < CarrierLimit & CopiesOpen(x, 1 - p)
          & up[SIDE_A][1 - p] & up[SIDE_B][1 - p])
       | !up[Peer(x)][p] | ReplayLimit(x, p))
  ==>
  begin
    if up[Peer(x)][p] & !ReplayLimit(x, p) then
      if p = 0 then
        fails := fails + 1;
      else
        carrierFails := carrierFails + 1;
      end;
    end;
    up[x][p] := false;
    copyWait[x][1 - p] := false;
    if route[x][p] = ROUTE_UP then
      TakeDown(x, p);
    end;
  end;

  rule "report sent"
    up[x][p] & route[x][p] = ROUTE_UP & report[x][1 - p].pending & !tunnel[x][p].active
    & !CopiesOpen(x, p)
    & replay[BIdx(TxDir(x), p)].count < BufDepth
  ==>
  var f : Flit;
  begin
    undefine f;
    f.kind     := FLIT_REPORT;
    f.plane    := 1 - p;
    f.lastGood := report[x][1 - p].lastGood;
    f.stale    := false;
    f.tunneled := false;
    Append(TxDir(x), p, f);
    undefine report[x][1 - p];
    report[x][1 - p].pending := false;
  end;

  -- A requested tunnel runs to its end, also once the failed plane has
  -- trained, while that plane's transmitter yields its replay buffer. A
  -- tunnel of no flits is the header alone.
  rule "tunneled flit sent"
    up[x][p] & route[x][p] = ROUTE_UP & !report[x][1 - p].pending
    & tunnel[x][1 - p].active & !tunnel[x][1 - p].sent & !CopiesOpen(x, p)
    & replay[BIdx(TxDir(x), p)].count < BufDepth
    & (tunnel[x][1 - p].started | !HoldsCopies(x, p))
  ==>
  var d   : Dir;
  var src : Plane;
  var off : Seq;
  var f   : Flit;
  begin
    d := TxDir(x);
    src := 1 - p;

    -- the carrier takes the header of a new tunnel with no copy of the last
    -- one held, and counts voids from it
    if !tunnel[x][src].started then
      tunnel[x][src].started := true;
      itemFirst[x][src] := tunnel[x][src].next;
      voidUpto[x][src] := 0;
      UpdateVoid(x, src);
    end;

    if tunnel[x][src].left > 0 then
      off := SeqDiff(tunnel[x][src].next, replay[BIdx(d, src)].base);

      -- A copy already on plane p is counted on src and not delivered, so
      -- it is left out here.
      if off < replay[BIdx(d, src)].count
         & !replay[BIdx(d, src)].slot[off].tunneled then
        f := replay[BIdx(d, src)].slot[off];
        f.tunneled := true;
        f.from     := src;
        f.fromSeq  := tunnel[x][src].next;
        Append(d, p, f);
        copyWait[x][src] := true;
      end;
      tunnel[x][src].next := SeqAdd(tunnel[x][src].next, 1);
      tunnel[x][src].left := tunnel[x][src].left - 1;
    end;

    if tunnel[x][src].left = 0 & up[x][src] then
      tunnel[x][src].sent := true;
    elsif tunnel[x][src].left = 0 then
      Release(x);
      route[x][src] := ROUTE_DOWN;
      undefine tunnel[x][src];
      tunnel[x][src].active := false;
    end;
  end;

  -- A plane that trained during its tunnel sends nothing of its own until
  -- the carrier has every tunneled flit acknowledged, so that its new
  -- numbers cannot meet a copy still on the carrier. The handoff ends then.
  rule "tunnel acknowledged"
    route[x][p] = ROUTE_UP & tunnel[x][1 - p].active & tunnel[x][1 - p].sent
    & replay[BIdx(TxDir(x), p)].count = 0
  ==>
  begin
    Release(x);
    if up[x][1 - p] then
      route[x][1 - p] := ROUTE_UP;
    else
      route[x][1 - p] := ROUTE_DOWN;
    end;
    undefine tunnel[x][1 - p];
    tunnel[x][1 - p].active := false;
    if up[x][1 - p] & HoldsCopies(x, 1 - p) then
      copyWait[x][p] := true;
    end;
    SettleWaits();
  end;

  rule "flit delivered"
    up[Receiver(TxDir(x))][p] & !Frozen(Receiver(TxDir(x)), p) & !tunnel[x][p].active
    & !CopiesOpen(x, p)
    & Delivered(TxDir(x), p) < replay[BIdx(TxDir(x), p)].count
  ==>
  var d : Dir;
  var f : Flit;
  begin
    d := TxDir(x);
    f := replay[BIdx(d, p)].slot[Delivered(d, p)];
    expected[d][p] := SeqAdd(expected[d][p], 1);
    Deliver(d, f);
  end;

  rule "flit acknowledged"
    up[x][p] & up[Peer(x)][p] & Delivered(TxDir(x), p) > 0
  ==>
  begin
    AckOne(TxDir(x), p);
    SettleWaits();
  end;

  -- Restore moves stream p home once its carrier is idle. The drain hold
  -- only waits for that idle, so the move is taken in one step.
  rule "stream restored"
    route[x][p] = ROUTE_UP & carrier[x][p] != p & !hold[x][p]
    & route[x][carrier[x][p]] = ROUTE_UP
    & replay[BIdx(TxDir(x), carrier[x][p])].count = 0
  ==>
  begin
    carrier[x][p] := p;
  end;

endruleset;

ruleset x : Side; l : Line do

  rule "stream message sent"
    up[x][carrier[x][l]] & route[x][carrier[x][l]] = ROUTE_UP
    & !hold[x][l] & txq[TIdx(TxDir(x), l)].count > 0
    & !report[x][1 - carrier[x][l]].pending
    & !tunnel[x][1 - carrier[x][l]].active & !tunnel[x][carrier[x][l]].active
    & !CopiesOpen(x, carrier[x][l])
    & replay[BIdx(TxDir(x), carrier[x][l])].count < BufDepth
  ==>
  var d : Dir;
  var f : Flit;
  begin
    d := TxDir(x);
    undefine f;
    f.kind   := FLIT_MSG;
    f.line   := l;
    f.cls    := txq[TIdx(d, l)].slot[0].cls;
    f.msg    := txq[TIdx(d, l)].slot[0].msg;
    f.parity := sentParity[d][l];
    f.tunneled := false;
    sentParity[d][l] := !sentParity[d][l];
    Append(d, carrier[x][l], f);
    TxPop(d, l);
  end;

endruleset;

-- Training brings a plane's link up on both sides at once and advances the
-- plane's outage count (R8), which the model keeps as a stale mark on every
-- report of the plane then in a replay buffer. Link retry resumes from the
-- last good numbers, so delivered flits count as acknowledged. A handoff of
-- the plane that has not yet sent its report or requested its tunnel ends
-- here (R10). Its report and tunnel are dropped and the held streams go to
-- the plane, where the resume replays their flits. A requested tunnel runs
-- to its end.
ruleset p : Plane do

  rule "plane trains"
    !up[SIDE_A][p] & !up[SIDE_B][p]
  ==>
  var d : Dir;
  begin
    for x : Side do
      up[x][p] := true;
      if route[x][p] = ROUTE_HANDOFF & (!tunnel[x][p].active | report[x][p].pending) then
        route[x][p] := ROUTE_UP;
        undefine tunnel[x][p];
        tunnel[x][p].active := false;
        undefine report[x][p];
        report[x][p].pending := false;
        for l : Line do
          if hold[x][l] then
            hold[x][l]    := false;
            carrier[x][l] := p;
          end;
        end;
      end;
    end;
    for dd : Dir do
      for q : Plane do
        for i : BufSlot do
          if i < replay[BIdx(dd, q)].count then
            if replay[BIdx(dd, q)].slot[i].kind = FLIT_REPORT
               & replay[BIdx(dd, q)].slot[i].plane = p then
              replay[BIdx(dd, q)].slot[i].stale := true;
            end;
          end;
        end;
      end;
      while Delivered(dd, p) > 0 do
        AckOne(dd, p);
      end;
    end;

    -- The cover count of p's tunnel starts from the peer's receive count.
    -- Copies of the other plane held by p are open again once p replays,
    -- which waits while p yields to a tunnel of its own (R9).
    for x : Side do
      if owned[x][p].on & !owned[x][p].ran then
        owned[x][p].ran   := true;
        owned[x][p].count := SeqDiff(expected[TxDir(x)][p], owned[x][p].first);
        UpdateVoid(x, p);
      end;
      if !tunnel[x][p].active & HoldsCopies(x, p) then
        copyWait[x][1 - p] := true;
      end;
    end;
    SettleWaits();

    -- the first plane back after an outage takes both streams
    for x : Side do
      if route[x][p] = ROUTE_DOWN then
        route[x][p] := ROUTE_UP;
        if route[x][1 - p] != ROUTE_UP then
          d := TxDir(x);
          for l : Line do
            carrier[x][l] := p;
            hold[x][l] := true;
          end;
          route[x][1 - p] := ROUTE_HANDOFF;
          StartTunnel(x, 1 - p, expected[d][1 - p],
                      replay[BIdx(d, 1 - p)].count - Delivered(d, 1 - p));
        end;
      end;
    end;
  end;

endruleset;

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
  if final = ST_I then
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
  -- one snoop per run
  rule "local read unique"
    l = 0 & home[l].busy = HOME_IDLE
    & (local[l].state = ST_I | local[l].state = ST_S | local[l].state = ST_O)
    & (home[l].remote = DIR_I | snoops < SnoopLimit)
  ==>
  begin
    if home[l].remote != DIR_I then
      snoops := snoops + 1;
      StartSnoop(l, WANT_UNIQUE);
    elsif local[l].state = ST_O then
      local[l].state := ST_M;
    else
      local[l].state := ST_E;
      local[l].value := memory[l];
    end;
  end;

  -- The remote cache sends no request and does not write (see the start
  -- state).

  -- in_trk snoop table at socket B
  rule "in_trk takes snoop"
    Ready(TO_REMOTE, l, SNP)
    & !(table.state = TABLE_RETAINED
        & table.gen != recvq[QIdx(TO_REMOTE, l, SNP)].slot[0].gen)
  ==>
  var m : Msg;
  var a : Msg;
  begin
    m := recvq[QIdx(TO_REMOTE, l, SNP)].slot[0];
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
    m := recvq[QIdx(TO_REMOTE, l, RSP)].slot[0];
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
    m := recvq[QIdx(TO_REMOTE, l, DAT)].slot[0];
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
    m := recvq[QIdx(TO_HOME, l, REQ)].slot[0];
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
    m := recvq[QIdx(TO_HOME, l, RSP)].slot[0];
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
    m := recvq[QIdx(TO_HOME, l, DAT)].slot[0];
    switch m.mtype
    case SNP_DATA:
      SnoopAnswer(l, m, true);
    else
      error "unexpected data at the home side";
    endswitch;
    Pop(TO_HOME, l, DAT);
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

  -- The timer may expire at any time, bounded by the snoops in flight. A
  -- snoop stops retrying before its epoch wraps, because an answer to an
  -- early send would otherwise match a later one. After its last retry the
  -- entry waits for an answer without further retries.
  rule "snoop timeout"
    retry.state = RETRY_ACTIVE & retry.line = l & SnoopMsgs(l) < SnoopMsgLimit
    & retry.tries < EpochCount - 1
  ==>
  var m : Msg;
  begin
    retry.tries := retry.tries + 1;
    retry.epoch := (retry.epoch + 1) % EpochCount;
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
  undefine replay;
  undefine recvq;
  undefine txq;
  for d : Dir do
    for p : Plane do
      replay[BIdx(d, p)].count := 0;
      replay[BIdx(d, p)].base  := 0;
      expected[d][p]     := 0;
    end;
    for l : Line do
      txq[TIdx(d, l)].count  := 0;
      sentParity[d][l] := false;
      seenParity[d][l] := false;
      for c : Cls do
        recvq[QIdx(d, l, c)].count := 0;
      end;
    end;
  end;

  undefine tunnel;
  undefine report;
  for x : Side do
    for p : Plane do
      up[x][p] := true;
      route[x][p] := ROUTE_UP;
      tunnel[x][p].active  := false;
      report[x][p].pending := false;
      copyWait[x][p]       := false;
      undefine owned[x][p];
      owned[x][p].on       := false;
      owned[x][p].ran      := false;
      owned[x][p].count    := 0;
      voidUpto[x][p]       := 0;
      itemFirst[x][p]      := 0;
    end;
    for l : Line do
      carrier[x][l] := l;
      hold[x][l]    := false;
    end;
  end;
  fails := 0;
  carrierFails := 0;
  voidSeen := false;
  snoops := 0;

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

  -- line 0 written at the remote cache
  latest[0]       := ValueMax;
  remote[0].state := ST_M;
  remote[0].value := ValueMax;
  home[0].remote  := DIR_X;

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

function Owner(s : CacheSt) : boolean;
begin
  return s = ST_O | s = ST_M;
end;

function HeldInFlight(l : Line; v : Value) : boolean;
begin
  for d : Dir do
    for i : TxSlot do
      if i < txq[TIdx(d, l)].count then
        if txq[TIdx(d, l)].slot[i].cls = DAT & txq[TIdx(d, l)].slot[i].msg.value = v then
          return true;
        end;
      end;
    end;
    for i : RecvSlot do
      if i < recvq[QIdx(d, l, DAT)].count then
        if recvq[QIdx(d, l, DAT)].slot[i].value = v then
          return true;
        end;
      end;
    end;
    for p : Plane do
      for i : BufSlot do
        if i >= Delivered(d, p) & i < replay[BIdx(d, p)].count then
          if replay[BIdx(d, p)].slot[i].kind = FLIT_MSG & replay[BIdx(d, p)].slot[i].line = l
             & replay[BIdx(d, p)].slot[i].cls = DAT & replay[BIdx(d, p)].slot[i].msg.value = v then
            return true;
          end;
        end;
      end;
    end;
  end;
  if table.state = TABLE_RETAINED & table.line = l & table.value = v then
    return true;
  end;
  return false;
end;

function Quiet() : boolean;
begin
  for d : Dir do
    for p : Plane do
      if replay[BIdx(d, p)].count != 0 then
        return false;
      end;
    end;
    for l : Line do
      if txq[TIdx(d, l)].count != 0 then
        return false;
      end;
      for c : Cls do
        if recvq[QIdx(d, l, c)].count != 0 then
          return false;
        end;
      end;
    end;
  end;
  for x : Side do
    for p : Plane do
      if tunnel[x][p].active | report[x][p].pending then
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
    !(Exclusive(local[l].state) & remote[l].state != ST_I)
    & !(Exclusive(remote[l].state) & local[l].state != ST_I)
    & !(Owner(local[l].state) & Owner(remote[l].state))
  end;

invariant "readers see the latest value"
  forall l : Line do
    (Valid(local[l].state) -> local[l].value = latest[l])
    & (Valid(remote[l].state) -> remote[l].value = latest[l])
  end;

invariant "no lost dirty data"
  forall l : Line do
    memory[l] = latest[l]
    | (Owner(local[l].state) & local[l].value = latest[l])
    | (Owner(remote[l].state) & remote[l].value = latest[l])
    | HeldInFlight(l, latest[l])
  end;

invariant "latest value at rest in memory or an owner"
  Quiet() ->
  forall l : Line do
    memory[l] = latest[l]
    | (Owner(local[l].state) & local[l].value = latest[l])
    | (Owner(remote[l].state) & remote[l].value = latest[l])
  end;


-- scenarios the run must reach
cover "tunneled flit in a replay buffer"
  exists d : Dir do exists p : Plane do exists i : BufSlot do
    i < replay[BIdx(d, p)].count & replay[BIdx(d, p)].slot[i].tunneled
  end end end;

cover "copy replayed as a void item"
  voidSeen;

cover "snoop retried while its stream is held"
  retry.state = RETRY_ACTIVE & retry.tries > 0 & hold[SIDE_A][retry.line];

-- The budgets of snoops and plane failures end every run at rest. This rule
-- keeps a state at rest from counting as stuck, so deadlock detection runs
-- in its stuck mode and still reports every other state without a move.
rule "at rest"
  Quiet() & forall x : Side do forall l : Line do !hold[x][l] end end
==>
begin
end;
