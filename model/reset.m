-- One QP over two connections, with transfers and error reports in flight across ERROR and RESET

const
-- Variant switches, true in the design
  DrainWaitsForPayload: true;  -- drained waits for the payload read of a granted WRITE
  DrainWaitsForResponse: true; -- and of a granted READ response
  DrainWaitsForLine: true;     -- and for page-list line reads
  DropStaleSendFetch: true;    -- a send WQE fetch that returns after RESET is discarded
  DropStaleReceiveRead: true;  -- so is a receive WQE read
  DropParkedSends: true;       -- RESET drops SENDs waiting for a WQE or a line
  DropOldCompletions: true;    -- RESET drops the old connection's completion records
  DropStaleErrors: true;       -- an error on a transfer that RESET marked stale raises no report
  DropQueuedReports: true;     -- RESET drops the QP's reports still queued at their sources
  ResetIgnoresReports: true;   -- the context drops a report for a QP in RESET
  ResetWaitsForReports: true;  -- RESET completes once every report past its source has landed
  RetryStaleLineError: true;   -- waiters of a stale line read that fails start another read

type
  Connection: 1..2;
  QpState: enum { RESET, INIT, RTR, RTS, ERR };
  SendStage: enum { IDLE, FETCHED, FAILED, GRANTED, SENT, DONE };
  ReceiveStage: enum { WAIT_WQE, WAIT_LINE, PLACE, WRITING };
  Cause: enum { HOST_REQUEST, LOCAL_PROTECTION, AXI_ERROR };

  -- error reports, one queue per source
  Source: enum { SEND_CHECK, SQ_LINE, PAYLOAD, RESPONSE, RQ_LINE, PAGE_LINE, PLACEMENT };
  ReportStage: enum { QUEUED, IN_TRANSIT };
  Report: record
    stage: ReportStage;        -- queued at the source or on its way to the context
    owner: Connection;         -- connection it belongs to, known to the model only
  end;

  -- a SEND received from the peer, named by the connection it arrived on
  ReceiveJob: record
    stage: ReceiveStage;
    wqe: Connection;           -- owner of the receive WQE it took
  end;

var
  state: QpState;
  cause: Cause;
  connection: Connection;      -- the connection the QP is on, or will be set up for
  resetBusy: boolean;          -- QP table written for RESET, command not yet completed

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

  report: array [Source] of Report;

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

-- A source keeps one report per QP. A later one is dropped, since the first
-- already moves the QP to ERROR.
procedure QueueReport(source: Source; owner: Connection);
begin
  if isundefined(report[source].stage) then
    report[source].stage := QUEUED;
    report[source].owner := owner;
  endif;
end;

function ReportCause(source: Source): Cause;
begin
  if source = SEND_CHECK then
    return LOCAL_PROTECTION;
  endif;
  return AXI_ERROR;
end;

procedure EnterError(reason: Cause);
begin
  state := ERR;
  cause := reason;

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
end;

startstate "INIT on connection 1"
  undefine cause;
  undefine report;
  resetBusy := false;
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
  EnterError(HOST_REQUEST);
endrule;

-- ERROR to RESET before drained is refused and changes nothing, so it has no rule.
rule "to RESET"
  connection = 1 & (state = INIT | state = RTR | Drained())
==>
begin
  connection := 2;
  state := RESET;
  undefine cause;
  resetBusy := true;
  ClearRings();

  if DropQueuedReports then
    for s: Source do
      if !isundefined(report[s].stage) & report[s].stage = QUEUED then
        undefine report[s];
      endif;
    endfor;
  endif;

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

-- A report already on its way to the context cannot be marked at the source.
rule "RESET completes"
  resetBusy
  & (!ResetWaitsForReports
     | (forall s: Source do isundefined(report[s].stage) | report[s].stage = QUEUED endforall))
==>
begin
  resetBusy := false;
endrule;

rule "RESET to INIT"
  state = RESET & !resetBusy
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

-- Errors. Only transfers and WQEs of the first connection fail, so the second
-- is left to finish. A transfer of the first connection that returns once the
-- QP has moved to RESET is one that the move marked stale.
rule "send WQE fails its check"
  sqStage = FETCHED & sqOwner = 1 & connection = 1 & (state = INIT | state = RTR | state = RTS)
==>
begin
  sqStage := FAILED;
  QueueReport(SEND_CHECK, sqOwner);
endrule;

rule "send WQE fetch returns with an error"
  !isundefined(sqRead) & sqRead = 1
==>
var owner: Connection;
begin
  owner := sqRead;
  undefine sqRead;
  if owner = connection | !DropStaleErrors then
    QueueReport(SQ_LINE, owner);
  endif;
endrule;

-- The packet never leaves, and its WQE waits to be flushed.
rule "WRITE payload read returns with an error"
  !isundefined(payloadRead) & payloadRead = 1
==>
var owner: Connection;
begin
  owner := payloadRead;
  undefine payloadRead;
  if owner = connection | !DropStaleErrors then
    QueueReport(PAYLOAD, owner);
  endif;
endrule;

rule "READ response payload read returns with an error"
  !isundefined(responseRead) & responseRead = 1
==>
var owner: Connection;
begin
  owner := responseRead;
  undefine responseRead;
  if owner = connection | !DropStaleErrors then
    QueueReport(RESPONSE, owner);
  endif;
endrule;

rule "receive WQE read returns with an error"
  !isundefined(rqRead) & rqRead = 1
==>
var owner: Connection;
begin
  owner := rqRead;
  undefine rqRead;
  if owner = connection | !DropStaleErrors then
    QueueReport(RQ_LINE, owner);
  endif;
endrule;

-- Every SEND waiting for the line fails its check with AXI_ERROR, which the
-- model files under the line read, so a SEND of the second connection failed
-- by a stale line shows as a report of the first.
rule "page-list line returns with an error"
  !isundefined(lineRead) & lineRead = 1
==>
var owner: Connection;
begin
  owner := lineRead;
  undefine lineRead;
  if owner = connection | !DropStaleErrors then
    QueueReport(PAGE_LINE, owner);
  endif;
  if owner != connection & RetryStaleLineError then
    return;
  endif;

  for c: Connection do
    if !isundefined(receive[c].stage) then
      if receive[c].stage = WAIT_LINE then
        undefine receive[c];
        QueueReport(PAGE_LINE, owner);
      endif;
    endif;
  endfor;
endrule;

-- The message never completes with OK, and its receive WQE waits to be flushed.
rule "placement write error response"
  !isundefined(placeWrite) & placeWrite = 1
==>
var owner: Connection;
begin
  owner := placeWrite;
  undefine placeWrite;
  if !isundefined(receive[owner].stage) then
    undefine receive[owner];
  endif;
  if owner = connection | !DropStaleErrors then
    QueueReport(PLACEMENT, owner);
  endif;
endrule;

-- Error reports
ruleset s: Source do
  rule "report leaves its source"
    !isundefined(report[s].stage) & report[s].stage = QUEUED
  ==>
  begin
    report[s].stage := IN_TRANSIT;
  endrule;

  -- A QP in ERROR keeps its state and first cause.
  rule "report reaches the context"
    !isundefined(report[s].stage) & report[s].stage = IN_TRANSIT
  ==>
  var owner: Connection;
  begin
    owner := report[s].owner;
    undefine report[s];
    if state = ERR | (state = RESET & ResetIgnoresReports) then
      return;
    endif;

    assert owner = connection "a report of the first connection changes the QP after RESET";
    EnterError(ReportCause(s));
  endrule;
endruleset;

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

cover "a report moves the first connection to ERROR with AXI_ERROR"
  connection = 1 & state = ERR & cause = AXI_ERROR;

cover "a report moves the first connection to ERROR with LOCAL_PROTECTION"
  connection = 1 & state = ERR & cause = LOCAL_PROTECTION;
