-- Transport message rules: one requester QP, one responder QP, lossy links

-- Sizes
const
  W: 3;                   -- window, in PSNs
  N: 12;                  -- PSN space, a multiple of W
  InitPsn: 10;            -- first PSN, so the window wraps through 0
  M: 3;                   -- messages posted
  T: 5;                   -- PSNs used by all messages
  MaxLen: 2;              -- packets per message
  LinkSlots: 2;           -- packets a link holds at once
  FaultBudget: 1;         -- losses, duplicates and pool drops per run
  DupThreshold: 2;
  RetryLimit: 1;
  FirstRun: 1;            -- start choices explored: 1 duplicate ACK,
  LastRun: 4;             -- 2 bitmap, 3 timeout, 4 timeout with retry limit

-- Variant switches, true in the design
  ReadMask: true;         -- UNA waits for awaited READ responses
  KeepCumulative: true;   -- the highest cumulative PSN is kept apart from UNA
  StraddleFix: true;      -- a READ request that straddles EPSN advances EPSN
  ProbeUna: true;         -- an RTO resends UNA even when it is SACKed
  MsnCountsPassed: true;  -- the MSN counts every SEND that EPSN passes

type
  RunChoice: FirstRun..LastRun;
  Psn: 0..N-1;
  Pos: 0..T;              -- PSNs counted from InitPsn, for the checks only
  DataPos: 0..T-1;
  Slot: 0..W-1;
  MsgId: 0..M-1;
  MsgCount: 0..M;
  OpKind: enum { WRITE, SEND, READ };
  PktKind: enum { DATA, READ_REQ, READ_RESP, ACK, NAK };
  LossMode: enum { DUP_ACK, BITMAP, TIMEOUT };
  QpState: enum { RTS, ERR };

  Packet: record
    kind: PktKind;
    psn: Psn;             -- own PSN, the cumulative PSN of an ACK, the PSN a NAK names
    msg: MsgId;           -- payload tag
    count: 1..MaxLen;     -- responses asked for by a READ request
    sack: array [1..W-1] of boolean;
  end;

  FwdSlot: scalarset(LinkSlots);
  RevSlot: scalarset(LinkSlots);

  ResponseJob: record
    psn: Psn;
    left: 1..MaxLen;
    msg: MsgId;
  end;

var
  -- requester
  qState: QpState;
  mode: LossMode;
  limited: boolean;
  una: Pos;
  npsn: Pos;
  cumAck: Pos;                -- highest cumulative PSN received
  acked: array [Slot] of boolean;
  marked: array [Slot] of boolean;
  dupCount: 0..DupThreshold;
  recovering: boolean;
  recoverPsn: Psn;
  roundBusy: boolean;
  retry: 0..RetryLimit;
  qDone: MsgCount;

  -- responder
  epsn: Pos;
  bitmap: array [Slot] of boolean;
  ackPending: boolean;
  nakPending: boolean;
  job: ResponseJob;
  rDone: MsgCount;
  msn: MsgCount;              -- the MSN an ACK or NAK is built with

  -- links
  fwd: array [FwdSlot] of Packet;
  rev: array [RevSlot] of Packet;

  faults: 0..FaultBudget;

  -- message tag placed at each PSN, at whichever end receives the data
  placed: array [DataPos] of MsgId;

-- Workload
-- WRITE 2, READ 2, SEND 1. Posted while the WRITE is unacknowledged, the
-- READ finds one PSN free and is split into two requests. The ACK for the
-- SEND can overtake the READ responses.
function MsgKind(m: MsgId): OpKind;
begin
  switch m
  case 0: return WRITE;
  case 1: return READ;
  else return SEND;
  endswitch;
end;

function MsgFirst(m: MsgId): Pos;
begin
  switch m
  case 0: return 0;
  case 1: return 2;
  else return 4;
  endswitch;
end;

function MsgLen(m: MsgId): 1..MaxLen;
begin
  switch m
  case 0: return 2;
  case 1: return 2;
  else return 1;
  endswitch;
end;

function MsgOf(x: DataPos): MsgId;
begin
  for m: MsgId do
    if x < MsgFirst(m) + MsgLen(m) then
      return m;
    endif;
  endfor;
  return M - 1;
end;

function IsRead(x: DataPos): boolean;
begin
  return MsgKind(MsgOf(x)) = READ;
end;

-- PSN arithmetic
function PsnOf(x: Pos): Psn;
begin
  return (InitPsn + x) % N;
end;

function Diff(a: Psn; b: Psn): Psn;
begin
  return (a - b + N) % N;
end;

function SlotOf(p: Psn): Slot;
begin
  return p % W;
end;

-- Links
function FwdFree(): boolean;
begin
  return exists s: FwdSlot do isundefined(fwd[s].kind) endexists;
end;

function RevFree(): boolean;
begin
  return exists s: RevSlot do isundefined(rev[s].kind) endexists;
end;

procedure SendFwd(p: Packet);
begin
  for s: FwdSlot do
    if isundefined(fwd[s].kind) then
      fwd[s] := p;
      return;
    endif;
  endfor;
end;

procedure SendRev(p: Packet);
begin
  for s: RevSlot do
    if isundefined(rev[s].kind) then
      rev[s] := p;
      return;
    endif;
  endfor;
end;

function DataPacket(x: DataPos): Packet;
var p: Packet;
begin
  undefine p;
  p.kind := DATA;
  p.psn := PsnOf(x);
  p.msg := MsgOf(x);
  return p;
end;

function ReadRequest(x: DataPos; count: 1..MaxLen): Packet;
var p: Packet;
begin
  undefine p;
  p.kind := READ_REQ;
  p.psn := PsnOf(x);
  p.msg := MsgOf(x);
  p.count := count;
  return p;
end;

-- Requester
function Outstanding(): Psn;
begin
  return Diff(PsnOf(npsn), PsnOf(una));
end;

function MarksLeft(): boolean;
var x: Pos;
begin
  x := una;
  while x < npsn do
    if marked[SlotOf(PsnOf(x))] then
      return true;
    endif;
    x := x + 1;
  endwhile;
  return false;
end;

procedure Mark(x: Pos);
begin
  if x < npsn then
    if !acked[SlotOf(PsnOf(x))] then
      marked[SlotOf(PsnOf(x))] := true;
    endif;
  endif;
end;

procedure EndRoundIfDone();
begin
  if roundBusy & !MarksLeft() then
    roundBusy := false;
  endif;
end;

procedure CompleteSends();
begin
  while qDone < M do
    if MsgFirst(qDone) + MsgLen(qDone) > una then
      return;
    endif;
    if MsgKind(qDone) != READ then
      assert rDone > qDone "send completion before the responder has the message";
    endif;
    qDone := qDone + 1;
  endwhile;
end;

-- Record cumulative PSN c. Returns false for a stale PSN.
function AcceptCumulative(c: Psn): boolean;
var d: Psn;
begin
  d := Diff(c, PsnOf(una));
  if d > Outstanding() then
    assert d > N / 2 "cumulative PSN beyond next PSN";
    return false;
  endif;
  if una + d > cumAck then
    cumAck := una + d;
  endif;
  return true;
end;

-- Move UNA up to the cumulative PSN, but not past an awaited READ response.
procedure SettleUna();
var limit: Pos;
    x: Pos;
begin
  limit := cumAck;
  if ReadMask then
    x := una;
    while x < cumAck & limit = cumAck do
      if IsRead(x) & !acked[SlotOf(PsnOf(x))] then
        limit := x;
      endif;
      x := x + 1;
    endwhile;
  endif;

  while una < limit do
    if IsRead(una) then
      assert !isundefined(placed[una]) & placed[una] = MsgOf(una) "UNA passed a READ PSN whose response never arrived";
      undefine placed[una];
    endif;
    acked[SlotOf(PsnOf(una))] := false;
    marked[SlotOf(PsnOf(una))] := false;
    una := una + 1;
    if limited then
      retry := 0;
    endif;
  endwhile;
  CompleteSends();

  if !KeepCumulative then
    cumAck := una;
  endif;
end;

-- Whether UNA has reached the recovery point, whichever packet moved it
function RecoveryReached(): boolean;
var d: Psn;
begin
  d := Diff(recoverPsn, PsnOf(una));
  return d = 0 | d > Outstanding();
end;

procedure GoToError();
begin
  qState := ERR;
  qDone := M;
  undefine una;
  undefine npsn;
  undefine cumAck;
  undefine dupCount;
  undefine recovering;
  undefine recoverPsn;
  undefine roundBusy;
  undefine retry;
  for i: Slot do
    acked[i] := false;
    marked[i] := false;
  endfor;
  for x: DataPos do
    if IsRead(x) then
      undefine placed[x];
    endif;
  endfor;
end;

procedure ReceiveAck(p: Packet);
var before: Pos;
    h: Pos;
    x: Pos;
    c: Pos;
    holes: boolean;
begin
  before := una;
  if !AcceptCumulative(p.psn) then
    return;
  endif;
  SettleUna();

  -- merge SACK, ignored in timeout mode
  if mode != TIMEOUT then
    for k := 1 to W - 1 do
      if p.sack[k] then
        c := Diff(p.psn, PsnOf(una)) + k;
        assert c < Outstanding() "SACK bit beyond next PSN";
        acked[SlotOf(PsnOf(una + c))] := true;
        marked[SlotOf(PsnOf(una + c))] := false;
      endif;
    endfor;
  endif;

  -- duplicate ACK detection
  if mode = DUP_ACK then
    if una > before then
      dupCount := 0;
      if recovering then
        if !RecoveryReached() then
          Mark(una);
        else
          recovering := false;
          undefine recoverPsn;
        endif;
      endif;
    elsif p.psn = PsnOf(una) & una < npsn & !recovering then
      dupCount := dupCount + 1;
      if dupCount = DupThreshold then
        dupCount := 0;
        Mark(una);
        recovering := true;
        recoverPsn := PsnOf(npsn);
      endif;
    endif;
  endif;

  -- bitmap rounds
  if mode = BITMAP & !roundBusy then
    h := una;
    x := una;
    while x < npsn do
      if acked[SlotOf(PsnOf(x))] then
        h := x;
      endif;
      x := x + 1;
    endwhile;
    holes := false;
    x := una;
    while x < h do
      if !acked[SlotOf(PsnOf(x))] then
        marked[SlotOf(PsnOf(x))] := true;
        holes := true;
      endif;
      x := x + 1;
    endwhile;
    if holes then
      roundBusy := true;
    endif;
  endif;

  EndRoundIfDone();
end;

-- A sequence NAK acknowledges nothing and asks for its PSN again.
procedure ReceiveNak(p: Packet);
var d: Psn;
begin
  d := Diff(p.psn, PsnOf(una));
  if d < Outstanding() then
    Mark(una + d);
  else
    assert d = Outstanding() | d > N / 2 "NAK beyond next PSN";
  endif;
end;

procedure ReceiveResponse(p: Packet);
var d: Psn;
    x: Pos;
    fresh: boolean;
begin
  d := Diff(p.psn, PsnOf(una));
  if d < Outstanding() then
    x := una + d;
    assert IsRead(x) "READ response for a PSN that is not a READ";
    if !acked[SlotOf(p.psn)] then
      placed[x] := p.msg;
      acked[SlotOf(p.psn)] := true;
      marked[SlotOf(p.psn)] := false;
    endif;
  else
    assert d > N / 2 "READ response beyond next PSN";
  endif;
  -- The responder held every PSN up to this one when it executed the READ.
  -- A stale response still places nothing new and moves nothing.
  fresh := AcceptCumulative((p.psn + 1) % N);
  SettleUna();
  EndRoundIfDone();

  -- READ responses can carry UNA through the recovery point without an ACK.
  if mode = DUP_ACK then
    if recovering then
      if RecoveryReached() then
        recovering := false;
        undefine recoverPsn;
      endif;
    endif;
  endif;
end;

-- Responder
function Classify(p: Psn): 0..3;  -- 0 expected, 1 ahead, 2 duplicate, 3 outside
var d: Psn;
begin
  d := Diff(p, PsnOf(epsn));
  if d = 0 then
    return 0;
  elsif d < W then
    return 1;
  elsif Diff(PsnOf(epsn), p) <= N / 2 then
    return 2;
  else
    return 3;
  endif;
end;

-- The old MSN rule counted a SEND only when its own last packet arrived as
-- the expected one, and missed a SEND that arrived ahead of a hole.
procedure PassPsn(arrived: boolean);
begin
  if !IsRead(epsn) then
    assert !isundefined(placed[epsn]) & placed[epsn] = MsgOf(epsn) "EPSN passed a PSN whose data was not placed";
    undefine placed[epsn];
  endif;
  bitmap[SlotOf(PsnOf(epsn))] := false;
  epsn := epsn + 1;
  while rDone < M do
    if MsgFirst(rDone) + MsgLen(rDone) > epsn then
      return;
    endif;
    if MsgKind(rDone) = SEND & (MsnCountsPassed | arrived) then
      msn := msn + 1;
    endif;
    rDone := rDone + 1;
  endwhile;
end;

-- Accept PSNs up to target, then every PSN already marked.
procedure AdvanceEpsn(target: Pos);
begin
  while epsn < target do
    assert !bitmap[SlotOf(PsnOf(epsn))] "marked PSN inside a READ";
    PassPsn(true);
  endwhile;
  while epsn < T & bitmap[SlotOf(PsnOf(epsn))] do
    PassPsn(false);
    ackPending := true;
  endwhile;
end;

procedure StartJob(p: Packet);
begin
  job.psn := p.psn;
  job.left := p.count;
  job.msg := p.msg;
end;

procedure ReceiveData(p: Packet; blockFree: boolean);
var x: Pos;
begin
  switch Classify(p.psn)
  case 0:
    placed[epsn] := p.msg;
    AdvanceEpsn(epsn + 1);
    ackPending := true;
  case 1:
    x := epsn + Diff(p.psn, PsnOf(epsn));
    if bitmap[SlotOf(p.psn)] then
      -- duplicate of a marked packet
    elsif blockFree then
      placed[x] := p.msg;
      bitmap[SlotOf(p.psn)] := true;
    else
      nakPending := true;
    endif;
    ackPending := true;
  case 2:
    ackPending := true;
  else
  endswitch;
end;

procedure ReceiveReadRequest(p: Packet);
var below: Psn;
begin
  switch Classify(p.psn)
  case 0:
    if isundefined(job.psn) then
      StartJob(p);
      AdvanceEpsn(epsn + p.count);
    endif;
  case 1:
    -- ahead READ requests are not kept
    nakPending := true;
    ackPending := true;
  case 2:
    below := Diff(PsnOf(epsn), p.psn);
    if isundefined(job.psn) then
      StartJob(p);

      -- A request that straddles EPSN also holds PSNs never executed. It
      -- must move EPSN on, since the requester asks only for missing
      -- responses and would never send those PSNs again.
      if StraddleFix & p.count > below then
        AdvanceEpsn(epsn + (p.count - below));
      endif;
    endif;
    ackPending := true;
  else
  endswitch;
end;

-- The ACK or NAK is built from the context when it can leave.
procedure BuildAck();
var p: Packet;
begin
  undefine p;
  p.psn := PsnOf(epsn);
  if nakPending then
    p.kind := NAK;
  else
    p.kind := ACK;
    for k := 1 to W - 1 do
      p.sack[k] := bitmap[SlotOf((PsnOf(epsn) + k) % N)];
    endfor;
  endif;
  SendRev(p);
  ackPending := false;
  nakPending := false;
end;

-- Emit one READ response.
procedure SendResponse();
var p: Packet;
begin
  undefine p;
  p.kind := READ_RESP;
  p.psn := job.psn;
  p.msg := job.msg;
  SendRev(p);
  if job.left = 1 then
    undefine job;
  else
    job.left := job.left - 1;
    job.psn := (job.psn + 1) % N;
  endif;
end;

function SendsPassed(): MsgCount;
var n: MsgCount;
begin
  n := 0;
  for m: MsgId do
    if MsgKind(m) = SEND & MsgFirst(m) + MsgLen(m) <= epsn then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- Properties used by rules
function AllDone(): boolean;
begin
  return qState = RTS & qDone = M & rDone = M;
end;

function AheadData(p: Packet): boolean;
begin
  return p.kind = DATA & Classify(p.psn) = 1 & !bitmap[SlotOf(p.psn)];
end;

-- Start. The retry limit is explored in timeout mode only, since it acts
-- the same way in every mode. Without it the QP can never give up, so the
-- liveness property then asks that every run can still complete.
function ModeOf(c: RunChoice): LossMode;
begin
  switch c
  case 1: return DUP_ACK;
  case 2: return BITMAP;
  else return TIMEOUT;
  endswitch;
end;

ruleset c: RunChoice do
  startstate "start"
    undefine fwd;
    undefine rev;
    undefine placed;
    undefine job;
    qState := RTS;
    mode := ModeOf(c);
    limited := c = 4;
    una := 0;
    npsn := 0;
    cumAck := 0;
    for i: Slot do
      acked[i] := false;
      marked[i] := false;
      bitmap[i] := false;
    endfor;
    dupCount := 0;
    recovering := false;
    undefine recoverPsn;
    roundBusy := false;
    retry := 0;
    qDone := 0;
    epsn := 0;
    ackPending := false;
    nakPending := false;
    rDone := 0;
    msn := 0;
    faults := 0;
  endstartstate;
endruleset;

-- Requester rules
rule "send new packet"
  qState = RTS & npsn < T & Outstanding() < W & FwdFree()
==>
var count: 1..MaxLen;
    room: Psn;
begin
  if IsRead(npsn) then
    -- clip the READ request to the window
    count := MsgFirst(MsgOf(npsn)) + MsgLen(MsgOf(npsn)) - npsn;
    room := W - Outstanding();
    if count > room then
      count := room;
    endif;
    SendFwd(ReadRequest(npsn, count));
  else
    count := 1;
    SendFwd(DataPacket(npsn));
  endif;
  for i := 1 to count do
    acked[SlotOf(PsnOf(npsn))] := false;
    marked[SlotOf(PsnOf(npsn))] := false;
    npsn := npsn + 1;
  endfor;
  assert npsn - una <= W "packet left outside the window";
endrule;

rule "retransmit"
  qState = RTS & MarksLeft() & FwdFree()
==>
var x: Pos;
begin
  x := una;
  while !marked[SlotOf(PsnOf(x))] do
    x := x + 1;
  endwhile;
  marked[SlotOf(PsnOf(x))] := false;
  assert x >= una & x < npsn & x - una < W "retransmission outside the window";

  assert !(IsRead(x) & acked[SlotOf(PsnOf(x))]) "READ asked again after its response";
  EndRoundIfDone();

  -- a READ is asked again one response at a time
  if IsRead(x) then
    SendFwd(ReadRequest(x, 1));
  else
    SendFwd(DataPacket(x));
  endif;
endrule;

rule "retransmission timeout"
  qState = RTS & una < npsn
==>
var x: Pos;
begin
  if limited & retry = RetryLimit then
    GoToError();
  else
    if limited then
      retry := retry + 1;
    endif;
    x := una;
    while x < npsn do
      Mark(x);
      x := x + 1;
    endwhile;

    -- UNA goes again even when SACKed, since a lost last ACK leaves nothing
    -- else that would make the responder send its cumulative PSN.
    if ProbeUna & !IsRead(una) then
      marked[SlotOf(PsnOf(una))] := true;
    endif;

    if mode = DUP_ACK then
      dupCount := 0;
      recovering := false;
      undefine recoverPsn;
    endif;
  endif;
endrule;

-- Responder rules
rule "send ACK or NAK"
  ackPending & RevFree()
==>
begin
  BuildAck();
endrule;

rule "send READ response"
  !isundefined(job.psn) & RevFree()
==>
begin
  SendResponse();
endrule;

-- Delivery
ruleset s: FwdSlot do
  rule "deliver request"
    !isundefined(fwd[s].kind)
  ==>
  var p: Packet;
  begin
    p := fwd[s];
    undefine fwd[s];
    switch p.kind
    case DATA:
      ReceiveData(p, true);
    case READ_REQ:
      ReceiveReadRequest(p);
    else
      error "unexpected packet at the responder";
    endswitch;
    while !isundefined(job.psn) & RevFree() do
      SendResponse();
    endwhile;
    if ackPending & RevFree() then
      BuildAck();
    endif;
  endrule;

  -- counted as a link fault, since the packet is lost to the QP
  rule "deliver ahead data, no pool block"
    !isundefined(fwd[s].kind) & AheadData(fwd[s]) & faults < FaultBudget
  ==>
  var p: Packet;
  begin
    p := fwd[s];
    undefine fwd[s];
    faults := faults + 1;
    ReceiveData(p, false);
    while !isundefined(job.psn) & RevFree() do
      SendResponse();
    endwhile;
    if ackPending & RevFree() then
      BuildAck();
    endif;
  endrule;
endruleset;

ruleset s: RevSlot do
  rule "deliver response"
    !isundefined(rev[s].kind)
  ==>
  var p: Packet;
  begin
    p := rev[s];
    undefine rev[s];
    if qState = RTS then
      switch p.kind
      case ACK:
        ReceiveAck(p);
      case NAK:
        ReceiveNak(p);
      case READ_RESP:
        ReceiveResponse(p);
      else
        error "unexpected packet at the requester";
      endswitch;
    endif;
  endrule;
endruleset;

-- Link faults
ruleset s: FwdSlot do
  rule "lose request"
    !isundefined(fwd[s].kind) & faults < FaultBudget
  ==>
  begin
    undefine fwd[s];
    faults := faults + 1;
  endrule;

  ruleset t: FwdSlot do
    rule "duplicate request"
      !isundefined(fwd[s].kind) & isundefined(fwd[t].kind) & faults < FaultBudget
    ==>
    begin
      fwd[t] := fwd[s];
      faults := faults + 1;
    endrule;
  endruleset;
endruleset;

ruleset s: RevSlot do
  rule "lose response"
    !isundefined(rev[s].kind) & faults < FaultBudget
  ==>
  begin
    undefine rev[s];
    faults := faults + 1;
  endrule;

  ruleset t: RevSlot do
    rule "duplicate response"
      !isundefined(rev[s].kind) & isundefined(rev[t].kind) & faults < FaultBudget
    ==>
    begin
      rev[t] := rev[s];
      faults := faults + 1;
    endrule;
  endruleset;
endruleset;

rule "finished"
  AllDone() | qState = ERR
==>
begin
endrule;

-- Properties
invariant "UNA never passes EPSN"
  qState = ERR | (una <= cumAck & cumAck <= epsn);

invariant "EPSN never passes next PSN"
  qState = ERR | epsn <= npsn;

invariant "no send completion ahead of the responder"
  qState = ERR | qDone <= rDone;

invariant "the MSN counts every SEND whose last PSN EPSN has passed"
  msn = SendsPassed();

liveness "every run completes or ends in error"
  AllDone() | qState = ERR;
