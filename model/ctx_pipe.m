-- vdl_ctx read-modify-write pipeline, cycle by cycle, with the bitmap pool

const
  Blocks: 1;              -- pool blocks, the fewest on which two QPs collide
  NoBlock: Blocks;
  InFlight: 3;            -- ops between grant and write-back at once

-- Variant switches, true in the design
  WaitOneCycle: true;        -- an op waits when its QP is one modify stage ahead
  FreeAfterWriteBack: true;  -- a freed handle returns only after write-back
  ZeroOnAllocate: true;      -- an allocating op ignores what the block held

type
  Qpn: scalarset(2);
  Handle: 0..Blocks-1;
  HandleOrNone: 0..Blocks;
  Bit: 0..1;
  QpState: enum { RTS, ERR };
  OpKind: enum { UPDATE, MARK, PASS, FAIL, RESET };
  Client: enum { RECEIVE, ACK, TIMER, TRANSMIT, MAINTENANCE };
  Stage: enum { GRANT, READ, READ_DATA, MODIFY1, MODIFY2, WRITE_BACK };

  Entry: record
    state: QpState;
    handle: HandleOrNone;
  end;

  Marks: array [Bit] of boolean;

  Request: record
    kind: OpKind;
    qpn: Qpn;
    bit: Bit;
  end;

  Op: record
    kind: OpKind;
    qpn: Qpn;
    bit: Bit;
    entry: Entry;           -- input up to modify 1, result after it
    marks: Marks;           -- the named block, input then result, MARK only
    release: HandleOrNone;  -- handle freed by this op
    allocated: boolean;
  end;

  -- reference copy, kept per QP without handles
  Shadow: record
    state: QpState;
    hasBlock: boolean;
    marks: Marks;
  end;

var
  ctx: array [Qpn] of Entry;
  pool: array [Handle] of Marks;
  free: array [Handle] of boolean;
  pipe: array [Stage] of Op;
  shadow: array [Qpn] of Shadow;
  waited: boolean;          -- the last cycle was a wait

-- Helpers
function Busy(s: Stage): boolean;
begin
  return !isundefined(pipe[s].kind);
end;

function SameQp(a: Stage; b: Stage): boolean;
begin
  return Busy(a) & Busy(b) & pipe[a].qpn = pipe[b].qpn;
end;

function Occupied(): 0..6;
var n: 0..6;
begin
  n := 0;
  for s: Stage do
    if Busy(s) then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- Receive ops: 0 and 1 mark that bit, 2 passes the block. The other
-- clients have one op each, and an ACK op looks the same as a transmit op.
-- A RESET in RTS or a FAIL in ERROR writes the entry back unchanged.
function ClientHas(c: Client; k: 0..2): boolean;
begin
  switch c
  case RECEIVE: return true;
  case ACK: return false;
  else return k = 0;
  endswitch;
end;

function MakeRequest(c: Client; q: Qpn; k: 0..2): Request;
var r: Request;
begin
  undefine r;
  r.qpn := q;
  switch c
  case RECEIVE:
    if k = 2 then
      r.kind := PASS;
    else
      r.kind := MARK;
      r.bit := k;
    endif;
  case ACK, TRANSMIT:
    r.kind := UPDATE;
  case TIMER:
    r.kind := FAIL;
  case MAINTENANCE:
    r.kind := RESET;
  endswitch;
  return r;
end;

procedure Release(h: Handle);
begin
  assert !free[h] "handle freed twice";
  free[h] := true;
end;

-- Update function, applied in modify 1
procedure Modify(var op: Op);
var h: HandleOrNone;
begin
  switch op.kind
  case UPDATE:
    -- transmit and ACK ops change fields the model does not keep, so the
    -- entry goes back as it was read

  case MARK:
    if op.entry.state = RTS then
      if op.entry.handle != NoBlock then
        op.marks[op.bit] := true;
      else
        h := NoBlock;
        for i: Handle do
          if h = NoBlock & free[i] then
            h := i;
          endif;
        endfor;
        if h != NoBlock then
          free[h] := false;
          op.entry.handle := h;
          op.allocated := true;
          if ZeroOnAllocate then
            for b: Bit do
              op.marks[b] := false;
            endfor;
          else
            op.marks := pool[h];
          endif;
          op.marks[op.bit] := true;
        endif;
      endif;
    endif;

  case PASS, FAIL:
    if op.kind = FAIL & op.entry.state = RTS then
      op.entry.state := ERR;
    endif;
    if op.entry.handle != NoBlock & (op.kind = PASS | op.entry.state = ERR) then
      op.release := op.entry.handle;
      op.entry.handle := NoBlock;
      undefine op.marks;
      if !FreeAfterWriteBack then
        Release(op.release);
      endif;
    endif;

  case RESET:
    if op.entry.state = ERR then
      op.entry.state := RTS;
    endif;
  endswitch;
end;

-- The same update applied to the reference copy, in grant order
procedure ApplyShadow(op: Op);
var s: Shadow;
begin
  s := shadow[op.qpn];
  switch op.kind
  case UPDATE:
  case MARK:
    if s.state = RTS then
      if s.hasBlock then
        assert !op.allocated "allocated a second block";
        s.marks[op.bit] := true;
      elsif op.allocated then
        s.hasBlock := true;
        for b: Bit do
          s.marks[b] := b = op.bit;
        endfor;
      endif;
    endif;
  case PASS, FAIL:
    if op.kind = FAIL then
      s.state := ERR;
    endif;
    if op.kind = PASS | s.state = ERR then
      s.hasBlock := false;
      undefine s.marks;
    endif;
  case RESET:
    if s.state = ERR then
      s.state := RTS;
    endif;
  endswitch;
  shadow[op.qpn] := s;
end;

function Matches(q: Qpn): boolean;
begin
  if ctx[q].state != shadow[q].state then
    return false;
  endif;
  if (ctx[q].handle != NoBlock) != shadow[q].hasBlock then
    return false;
  endif;
  if shadow[q].hasBlock then
    return pool[ctx[q].handle] = shadow[q].marks;
  endif;
  return true;
end;

-- Whether a grant in this cycle enters the pipeline, from the state before
-- the cycle: the grant stage must be empty after the advance and the ops
-- left in flight below the limit.
function GrantTaken(): boolean;
var n: 0..6;
begin
  n := Occupied();
  if Busy(WRITE_BACK) then
    n := n - 1;
  endif;
  return (!(WaitOneCycle & SameQp(READ_DATA, MODIFY1)) | !Busy(GRANT)) & n < InFlight;
end;

-- One clock cycle
procedure Cycle(granted: boolean; r: Request);
var wb: Op;
    stall: boolean;
    taken: boolean;
begin
  taken := granted & GrantTaken();

  -- write-back
  if Busy(WRITE_BACK) then
    wb := pipe[WRITE_BACK];
    ctx[wb.qpn] := wb.entry;

    -- Only a receive op's mark writes its block. The other ops write their
    -- entry alone, as in the design.
    if wb.kind = MARK & wb.entry.handle != NoBlock then
      pool[wb.entry.handle] := wb.marks;
    endif;
    if wb.release != NoBlock then
      if FreeAfterWriteBack then
        Release(wb.release);
      endif;

      -- A freed block keeps its old marks. The model sets them all, the
      -- worst case for an allocation that would use them.
      if free[wb.release] then
        for b: Bit do
          pool[wb.release][b] := true;
        endfor;
      endif;
    endif;
    ApplyShadow(wb);
    assert Matches(wb.qpn) "written entry differs from the grant-order result";
  endif;

  -- forward the written result into younger ops of the same QP
  if Busy(WRITE_BACK) then
    for s: Stage do
      if (s = READ | s = READ_DATA | s = MODIFY1) & SameQp(s, WRITE_BACK) then
        pipe[s].entry := pipe[WRITE_BACK].entry;
        if s != READ & pipe[s].kind = MARK & pipe[WRITE_BACK].kind = MARK then
          pipe[s].marks := pipe[WRITE_BACK].marks;
        endif;
      endif;
    endfor;
  endif;

  if Busy(MODIFY1) then
    Modify(pipe[MODIFY1]);
  endif;

  -- the result of the op one modify stage ahead is not ready yet
  stall := WaitOneCycle & SameQp(READ_DATA, MODIFY1);
  assert !(stall & waited) "an op waited two cycles in a row";
  waited := stall;

  -- advance
  pipe[WRITE_BACK] := pipe[MODIFY2];
  pipe[MODIFY2] := pipe[MODIFY1];
  if stall then
    undefine pipe[MODIFY1];
  else
    pipe[MODIFY1] := pipe[READ_DATA];

    -- pool block read, with the handle from the entry
    pipe[READ_DATA] := pipe[READ];
    if Busy(READ_DATA) then
      if pipe[READ_DATA].kind = MARK & pipe[READ_DATA].entry.handle != NoBlock then
        pipe[READ_DATA].marks := pool[pipe[READ_DATA].entry.handle];
      else
        undefine pipe[READ_DATA].marks;
      endif;
    endif;

    -- entry read
    pipe[READ] := pipe[GRANT];
    if Busy(READ) then
      pipe[READ].entry := ctx[pipe[READ].qpn];
    endif;
    undefine pipe[GRANT];
  endif;

  -- grant, unless the pipeline holds its limit
  assert granted & !Busy(GRANT) & Occupied() < InFlight -> taken "grant refused by mistake";
  if taken then
    assert !Busy(GRANT) & Occupied() < InFlight "grant taken by mistake";
    undefine pipe[GRANT];
    pipe[GRANT].kind := r.kind;
    pipe[GRANT].qpn := r.qpn;
    if r.kind = MARK then
      pipe[GRANT].bit := r.bit;
    endif;
    pipe[GRANT].release := NoBlock;
    pipe[GRANT].allocated := false;
  endif;
end;

startstate
  for q: Qpn do
    ctx[q].state := RTS;
    ctx[q].handle := NoBlock;
    shadow[q].state := RTS;
    shadow[q].hasBlock := false;
    undefine shadow[q].marks;
  endfor;
  for h: Handle do
    free[h] := true;
    for b: Bit do
      pool[h][b] := false;
    endfor;
  endfor;
  undefine pipe;
  waited := false;
endstartstate;

-- The arbiter is represented by its grant. Any client may raise a request
-- in any cycle, so every grant sequence can occur whatever the priority.
rule "cycle, nothing granted"
  true
==>
var r: Request;
begin
  undefine r;
  Cycle(false, r);
endrule;

-- A grant that the pipeline refuses gives the same cycle as no grant, so
-- those rules are left out.
ruleset c: Client; q: Qpn; k: 0..2 do
  rule "cycle, grant"
    ClientHas(c, k) & GrantTaken()
  ==>
  begin
    Cycle(true, MakeRequest(c, q, k));
  endrule;
endruleset;

-- Ownership, over stored entries and the results of ops in flight
function Names(q: Qpn; h: Handle): boolean;
begin
  if ctx[q].handle = h then
    return true;
  endif;
  for s: Stage do
    if Busy(s) & (s = MODIFY2 | s = WRITE_BACK) then
      if pipe[s].qpn = q & pipe[s].entry.handle = h then
        return true;
      endif;
    endif;
  endfor;
  return false;
end;

invariant "a block has one owner"
  forall h: Handle do forall a: Qpn do forall b: Qpn do
    a = b | !Names(a, h) | !Names(b, h)
  endforall endforall endforall;

invariant "a free block is not named"
  forall q: Qpn do
    ctx[q].handle = NoBlock | !free[ctx[q].handle]
  endforall;

invariant "a free block is not being written"
  forall s: Stage do
    !Busy(s) | (s != MODIFY2 & s != WRITE_BACK) | pipe[s].entry.handle = NoBlock
      | !free[pipe[s].entry.handle]
  endforall;

invariant "stored state equals the grant-order result"
  forall q: Qpn do Matches(q) endforall;
