-- One QP over two connections, with transfers in flight across ERROR and RESET

const
-- Variant switches, true in the design
  DrainWaitsForPayload: true;  -- drained waits for the payload read of a granted WRITE
  DrainWaitsForResponse: true; -- and of a granted READ response
  DrainWaitsForLine: true;     -- and for page-list line reads
  DropStaleSendFetch: true;    -- a send WQE fetch that returns after RESET is discarded
  DropStaleReceiveRead: true;  -- so is a receive WQE read
  DropParkedSends: true;       -- RESET drops SENDs waiting for a WQE or a line
  DropOldCompletions: true;    -- RESET drops the old connection's completion records

type
  Connection: 1..2;
  QpState: enum { RESET, INIT, RTR, RTS, ERR };
  SendStage: enum { IDLE, FETCHED, GRANTED, SENT, DONE };
  ReceiveStage: enum { WAIT_WQE, WAIT_LINE, PLACE, WRITING };

  -- a SEND received from the peer, named by the connection it arrived on
  ReceiveJob: record
    stage: ReceiveStage;
    wqe: Connection;           -- owner of the receive WQE it took
  end;

var
  state: QpState;
  connection: Connection;      -- the connection the QP is on, or will be set up for

  -- send queue, one WRITE
  sqPosted: boolean;
  sqStage: SendStage;
  sqOwner: Connection;         -- owner of the WQE held in the SQ cache

  -- receive queue, one receive WQE at RQ index 0
  rqPosted: boolean;
  rqDone: boolean;
  rqCache: Connection;         -- owner of the cached WQE at RQ index 0
  receive: array [Connection] of ReceiveJob;

  -- READ request of the peer, executed and not yet granted
  readJob: boolean;

  peerSend: boolean;
  peerRead: boolean;

  -- transfers in flight, each holding the connection it was started for
  sqRead: Connection;          -- SQ ring line
  payloadRead: Connection;     -- payload of a granted WRITE packet
  responseRead: Connection;    -- payload of a granted READ response
  rqRead: Connection;          -- RQ ring line
  lineRead: Connection;        -- page-list line for a SEND's buffer
  placeWrite: Connection;      -- placement write waiting for its response

-- Drain
function SendOutstanding(): boolean;
begin
  return sqPosted & sqStage != DONE;
end;

function ReceiveOutstanding(): boolean;
begin
  return rqPosted & !rqDone;
end;

-- The design's own condition for writing the FLUSH CQEs and showing drained
function DrainReady(): boolean;
begin
  if !isundefined(sqRead) | (sqPosted & sqStage = IDLE) then
    return false;
  endif;
  if !isundefined(rqRead) | !isundefined(placeWrite) then
    return false;
  endif;
  if DrainWaitsForPayload & !isundefined(payloadRead) then
    return false;
  endif;
  if DrainWaitsForResponse & !isundefined(responseRead) then
    return false;
  endif;
  return !DrainWaitsForLine | isundefined(lineRead);
end;

function Drained(): boolean;
begin
  return state = ERR & DrainReady() & !SendOutstanding() & !ReceiveOutstanding();
end;

-- Nothing of the QP is in flight or waiting
function Quiet(): boolean;
begin
  return isundefined(sqRead) & isundefined(payloadRead) & isundefined(responseRead)
       & isundefined(rqRead) & isundefined(lineRead) & isundefined(placeWrite)
       & (forall c: Connection do isundefined(receive[c].stage) endforall)
       & !readJob;
end;

function Finished(): boolean;
begin
  return connection = 2 & state = RTS & sqPosted & sqStage = DONE & rqPosted & rqDone
       & peerSend & peerRead & Quiet();
end;

-- Clear the current connection's protocol state
procedure ClearRings();
begin
  sqPosted := false;
  sqStage := IDLE;
  undefine sqOwner;
  rqPosted := false;
  rqDone := false;
  undefine rqCache;
  readJob := false;
  peerSend := false;
  peerRead := false;
end;

startstate "INIT on connection 1"
  undefine receive;
  undefine sqRead;
  undefine payloadRead;
  undefine responseRead;
  undefine rqRead;
  undefine lineRead;
  undefine placeWrite;
  connection := 1;
  state := INIT;
  ClearRings();
endstartstate;

-- MODIFY_QP
rule "INIT to RTR"
  state = INIT
==>
begin
  state := RTR;
endrule;

rule "RTR to RTS"
  state = RTR
==>
begin
  state := RTS;
endrule;

-- Only the first connection fails, so the second is left to finish.
rule "to ERROR"
  connection = 1 & (state = INIT | state = RTR | state = RTS)
==>
begin
  state := ERR;

  -- unanswered READ requests and SENDs not yet requested of the write path
  readJob := false;
  for c: Connection do
    if !isundefined(receive[c].stage) & receive[c].stage != WRITING then
      undefine receive[c];
    endif;
  endfor;

  undefine rqCache;
  undefine peerSend;
  undefine peerRead;
endrule;

-- ERROR to RESET before drained is refused and changes nothing, so it has no rule.
rule "to RESET"
  connection = 1 & (state = INIT | state = RTR | Drained())
==>
begin
  connection := 2;
  state := RESET;
  ClearRings();

  for c: Connection do
    if !isundefined(receive[c].stage) then
      if receive[c].stage = WRITING then
        if DropOldCompletions then
          undefine receive[c];
        endif;
      elsif DropParkedSends then
        undefine receive[c];
      endif;
    endif;
  endfor;
endrule;

rule "RESET to INIT"
  state = RESET
==>
begin
  state := INIT;
endrule;

-- Host doorbells
rule "post send WQE"
  !sqPosted & state != RESET
==>
begin
  sqPosted := true;
endrule;

rule "post receive WQE"
  !rqPosted & state != RESET
==>
begin
  rqPosted := true;
endrule;

-- Send side
rule "fetch send WQE"
  sqPosted & sqStage = IDLE & isundefined(sqRead) & state != RESET
==>
begin
  sqRead := connection;
endrule;

rule "send WQE fetch returns"
  !isundefined(sqRead)
==>
var owner: Connection;
begin
  owner := sqRead;
  undefine sqRead;
  if owner != connection & DropStaleSendFetch then
    return;
  endif;

  -- With the switch off, the old WQE lands in whatever ring is there now.
  if sqStage = IDLE then
    sqStage := FETCHED;
    sqOwner := owner;
  endif;
endrule;

rule "grant WRITE packet"
  state = RTS & sqStage = FETCHED & isundefined(payloadRead)
==>
begin
  assert sqOwner = connection "a send WQE of the old connection is used on the new one";
  payloadRead := sqOwner;
  sqStage := GRANTED;
endrule;

rule "WRITE payload returns"
  !isundefined(payloadRead)
==>
begin
  assert payloadRead = connection "a WRITE packet of the old connection left on the new one";
  assert state = RTS | state = ERR "a WRITE packet left outside RTS and ERROR";
  undefine payloadRead;
  if sqStage = GRANTED then
    sqStage := SENT;
  endif;
endrule;

rule "peer ACKs the WRITE"
  state = RTS & sqStage = SENT
==>
begin
  assert sqOwner = connection "send CQE of the old connection after RESET";
  sqStage := DONE;
  undefine sqOwner;
endrule;

-- Responder READ
rule "peer READ request"
  (state = RTR | state = RTS) & !peerRead
==>
begin
  peerRead := true;
  readJob := true;
endrule;

rule "grant READ response"
  state = RTS & readJob & isundefined(responseRead)
==>
begin
  readJob := false;
  responseRead := connection;
endrule;

rule "READ response payload returns"
  !isundefined(responseRead)
==>
begin
  assert responseRead = connection "a READ response of the old connection left on the new one";
  assert state = RTS | state = ERR "a READ response left outside RTS and ERROR";
  undefine responseRead;
endrule;

-- Receive side. The peer sends once a receive WQE is posted, so RNR is not modelled.
rule "peer SEND"
  (state = RTR | state = RTS) & rqPosted & !peerSend & isundefined(receive[connection].stage)
==>
begin
  peerSend := true;
  receive[connection].stage := WAIT_WQE;
endrule;

rule "read receive WQE"
  (state = RTR | state = RTS) & rqPosted & isundefined(rqCache) & isundefined(rqRead)
  & (exists c: Connection do !isundefined(receive[c].stage) & receive[c].stage = WAIT_WQE endexists)
==>
begin
  rqRead := connection;
endrule;

rule "receive WQE read returns"
  !isundefined(rqRead)
==>
var owner: Connection;
begin
  owner := rqRead;
  undefine rqRead;
  if (owner != connection & DropStaleReceiveRead) | state = ERR then
    return;
  endif;

  -- With the switch off, the old line fills the cache under the same RQ index.
  rqCache := owner;
endrule;

ruleset c: Connection do
  rule "SEND takes its receive WQE"
    !isundefined(receive[c].stage) & receive[c].stage = WAIT_WQE & !isundefined(rqCache)
    & (state = RTR | state = RTS)
  ==>
  begin
    assert rqCache = c "a SEND took a receive WQE of another connection";
    receive[c].wqe := rqCache;
    receive[c].stage := WAIT_LINE;
  endrule;

  rule "read page-list line"
    !isundefined(receive[c].stage) & receive[c].stage = WAIT_LINE & isundefined(lineRead)
    & (state = RTR | state = RTS)
  ==>
  begin
    lineRead := c;
  endrule;

  rule "place SEND"
    !isundefined(receive[c].stage) & receive[c].stage = PLACE & isundefined(placeWrite)
    & (state = RTR | state = RTS)
  ==>
  begin
    assert c = connection "a SEND of the old connection is placed after RESET";
    assert receive[c].wqe = c "a SEND is placed in another connection's buffer";
    placeWrite := c;
    receive[c].stage := WRITING;
  endrule;
endruleset;

-- The line serves every SEND waiting for it, whichever read started it.
rule "page-list line returns"
  !isundefined(lineRead)
==>
begin
  undefine lineRead;
  for c: Connection do
    if !isundefined(receive[c].stage) then
      if receive[c].stage = WAIT_LINE then
        receive[c].stage := PLACE;
      endif;
    endif;
  endfor;
endrule;

rule "placement write response"
  !isundefined(placeWrite)
==>
var owner: Connection;
begin
  owner := placeWrite;
  undefine placeWrite;
  if isundefined(receive[owner].stage) then
    return;
  endif;

  assert receive[owner].stage = WRITING "write response for a SEND not being written";
  assert owner = connection "receive CQE of the old connection after RESET";
  assert rqPosted & !rqDone "receive WQE completed twice";
  rqDone := true;
  undefine receive[owner];
endrule;

-- FLUSH completions
rule "flush outstanding WQEs"
  state = ERR & DrainReady() & (SendOutstanding() | ReceiveOutstanding())
==>
begin
  if SendOutstanding() then
    assert sqOwner = connection "FLUSH of a send WQE of another connection";
    sqStage := DONE;
    undefine sqOwner;
  endif;
  if ReceiveOutstanding() then
    rqDone := true;
  endif;
endrule;

rule "finished"
  Finished()
==>
begin
endrule;

-- Properties
invariant "drained only with nothing outstanding"
  Drained() -> Quiet();

liveness "the second connection finishes its work"
  Finished();
