-- SIZES
const
  NSEQ: 3;           -- sequences in the first session
  NSEQ1: 1;          -- sequences in the second session
  NSESS: 2;          -- real sessions, value NSESS is a corrupt session field
  NPAT: 2;           -- message content patterns
  QDEPTH: 2;         -- merged stream between arbitration and book
  RQDEPTH: 1;        -- admitted replay waiting for the book
  TDEPTH: 2;         -- tokens sent and not yet reported back
  NREC: 1;           -- gap records per channel
  BUFCAP: 2;         -- ahead buffer, in messages
  MAXFAULT: 1;       -- FCS errors and corrupt headers per run
  REPLAY_ON: true;

  -- Rule changes found by this model. False gives the rule as first written.
  FIX_ABORT_SESSION: true;   -- abort report checked against its own session
  FIX_PREV_TAIL: true;       -- previous-session tail beyond its end is reported
  FIX_REUSE_EXTENDS: true;   -- reused epoch extends the open record
  FIX_TOKEN_WAITS_REPLAY: true;  -- token waits until admitted replay is applied

type
  seq_t: 0..NSEQ;
  msg_t: 0..NSEQ-1;
  sess_t: 0..NSESS;
  rsess_t: 0..NSESS-1;
  line_t: 0..1;
  side_t: 0..2;                        -- X bid, X ask, Y bid
  inst_t: 0..1;
  kind_t: enum {XBID, XASK, XHALT, YBID};
  mode_t: enum {DUP, CUT, PROV};
  tok_t: enum {T_GAP, T_ABORT, T_SESSION};
  out_t: enum {FLIP, MERGE, REUSE};
  qkind_t: enum {Q_MSG, Q_TOK};
  key_t: 0..(NSESS+1)*(NSEQ+1);

  packet_t: record
    on: boolean;
    sess: sess_t;
    s: seq_t;
    e: seq_t;
    abort: boolean;                    -- FCS error on the last beat
    mode: mode_t;
    lo: seq_t;                         -- admitted range
    hi: seq_t;
    cur: seq_t;                        -- next message into split
  end;

  qentry_t: record
    kind: qkind_t;
    sess: rsess_t;
    seq: msg_t;
  end;

  token_t: record
    kind: tok_t;
    sess: rsess_t;
    pos: seq_t;                        -- stream position of the token
    ranged: boolean;
    lo: seq_t;
    hi: seq_t;
    applied: boolean;                  -- book has taken it
    outcome: out_t;
    epoch: boolean;                    -- E[c] after the token
  end;

  grecord_t: record
    on: boolean;
    sess: rsess_t;
    lo: seq_t;
    hi: seq_t;
    front: seq_t;
    epoch: boolean;
  end;

  replay_t: record
    sess: rsess_t;
    seq: msg_t;
    epoch: boolean;
  end;

  side_rec_t: record
    stale: boolean;
    tag: boolean;
    replayed: boolean;
    vsess: rsess_t;                    -- data, as the message that wrote it
    vseq: msg_t;
  end;

var
  pat: 0..NPAT-1;
  faults: 0..MAXFAULT;

  -- LINES
  lsess: array[line_t] of rsess_t;
  lpos: array[line_t] of seq_t;
  pk: array[line_t] of packet_t;

  -- ARBITRATION
  cur: rsess_t;
  prev: rsess_t;                       -- undefined until the first reset
  prevend: seq_t;                      -- end reported for the previous session
  next: seq_t;
  hiseen: seq_t;
  buf: array[rsess_t] of array[msg_t] of boolean;   -- buffered messages
  ssess: rsess_t;                      -- stream position into split
  snext: seq_t;
  tokw: token_t;                       -- token waiting for its stream position
  tokwon: boolean;

  -- MERGED STREAM
  q: array[0..QDEPTH-1] of qentry_t;
  qn: 0..QDEPTH;

  -- GAP
  tp: array[0..TDEPTH-1] of token_t;
  tpn: 0..TDEPTH;
  rec: array[0..NREC-1] of grecord_t;
  rq: array[0..RQDEPTH-1] of replay_t;
  rqn: 0..RQDEPTH;

  -- BOOK
  bank: array[side_t] of side_rec_t;
  halted: boolean;
  epoch: boolean;
  fresh: boolean;
  mstale: boolean;
  passon: boolean;
  ptr: inst_t;
  pstart: inst_t;

  -- GHOST
  applied: array[rsess_t] of array[msg_t] of 0..2;
  declared: array[rsess_t] of array[msg_t] of 0..2;
  claimed: array[rsess_t] of array[msg_t] of boolean;   -- reported recovered
  seenhi: array[rsess_t] of seq_t;
  hwm: key_t;                          -- last live message applied, plus one
  muststale: array[side_t] of boolean;
  lastlive: array[side_t] of key_t;    -- key of the last live write, plus one

-- CONTENT
function Target(p: 0..NPAT-1; s: rsess_t; n: msg_t): kind_t;
begin
  if p = 0 then
    if s = 1 then return XBID; end;
    if n = 0 then return XBID; elsif n = 1 then return YBID; else return XHALT; end;
  else
    if s = 1 then return YBID; end;
    if n = 2 then return YBID; else return XBID; end;
  end;
end;

function Covers(k: kind_t; d: side_t): boolean;
begin
  switch k
    case XBID: return d = 0;
    case XASK: return d = 1;
    case XHALT: return d = 0 | d = 1;
    case YBID: return d = 2;
  end;
end;

function SideInst(d: side_t): inst_t;
begin
  if d = 2 then return 1; else return 0; end;
end;

function SessLen(s: rsess_t): seq_t;
begin
  if s = 0 then return NSEQ; else return NSEQ1; end;
end;

function Key(s: rsess_t; n: seq_t): key_t;
begin
  return s * (NSEQ + 1) + n;
end;

function Live(d: side_t): boolean;
begin
  return !bank[d].stale & bank[d].tag = epoch & !mstale;
end;

function Max(a: seq_t; b: seq_t): seq_t;
begin
  if a > b then return a; else return b; end;
end;

function FirstBuffered(from: seq_t; limit: seq_t): seq_t;
var n: seq_t;
begin
  n := from;
  while n < limit & !buf[cur][n] do n := n + 1; end;
  return n;
end;

function HoleOpen(): boolean;
begin
  return hiseen > next;
end;

function LinesDone(): boolean;
begin
  for l: line_t do
    if lsess[l] != NSESS-1 | lpos[l] != SessLen(lsess[l]) | pk[l].on then return false; end;
  end;
  return true;
end;

-- A packet holds its channel from its first message until its last beat,
-- when the FCS result is known.
function BusyOther(l: 0..2): boolean;
begin
  for m: line_t do
    if m != l & pk[m].on then
      if pk[m].mode = CUT then
        if pk[m].cur > pk[m].lo then return true; end;
      end;
    end;
  end;
  return false;
end;

-- Replay admitted before a token must reach the book before the token, or a
-- second flip can bring its one-bit stamp back to E[c].
function ReplayClear(): boolean;
begin
  return !FIX_TOKEN_WAITS_REPLAY | rqn = 0;
end;

function TokenAt(s: rsess_t; n: seq_t): boolean;
begin
  return tokwon & tokw.sess = s & tokw.pos = n;
end;

-- GHOST HELPERS
procedure Declare(s: rsess_t; lo: seq_t; hi: seq_t);
begin
  for n: msg_t do
    if n >= lo & n < hi then
      if declared[s][n] > 0 then error "sequence declared twice"; end;
      if applied[s][n] > 0 then error "applied sequence declared as a gap"; end;
      declared[s][n] := 1;
    end;
  end;
end;

procedure SeeRange(s: sess_t; e: seq_t);
begin
  if s < NSESS then
    if seenhi[s] < e then seenhi[s] := e; end;
  end;
end;

-- ARBITRATION HELPERS
procedure Normalize();
begin
  while next < NSEQ & buf[cur][next] do next := next + 1; end;
end;

procedure ClearPacket(l: line_t);
begin
  undefine pk[l];
  pk[l].on := false;
end;

procedure PushQ(k: qkind_t; s: rsess_t; n: msg_t);
begin
  q[qn].kind := k;
  if k = Q_MSG then
    q[qn].sess := s;
    q[qn].seq := n;
  end;
  qn := qn + 1;
end;

procedure SendToken(t: token_t);
begin
  assert tpn < TDEPTH "token queue overflow";
  PushQ(Q_TOK, 0, 0);
  tp[tpn] := t;
  tp[tpn].applied := false;
  undefine tp[tpn].outcome;
  undefine tp[tpn].epoch;
  tpn := tpn + 1;
end;

-- Token goes into the stream at once when the stream stands at its position,
-- otherwise it waits there.
procedure PlaceToken(k: tok_t; s: rsess_t; pos: seq_t; ranged: boolean; lo: seq_t; hi: seq_t);
var t: token_t;
begin
  undefine t;
  t.kind := k;
  t.sess := s;
  t.pos := pos;
  t.ranged := ranged;
  if ranged then
    t.lo := lo;
    t.hi := hi;
  end;
  if ssess = s & snext = pos & qn < QDEPTH & tpn < TDEPTH & !BusyOther(2) & ReplayClear() then
    SendToken(t);
    if k = T_SESSION then
      ssess := cur;
      snext := 0;
    elsif ranged & lo = pos then
      snext := hi;
    end;
  else
    assert !tokwon "second token waiting";
    tokw := t;
    tokwon := true;
  end;
end;

-- Hole declaration: [next, first buffered) becomes a gap.
procedure DeclareHole();
var lo: seq_t; hi: seq_t;
begin
  lo := next;
  hi := FirstBuffered(next, hiseen);
  PlaceToken(T_GAP, cur, lo, true, lo, hi);
  next := hi;
  Normalize();
end;

-- Header decision for a packet of the current session.
procedure Admit(l: line_t);
var hi: seq_t;
begin
  alias p: pk[l] do
    hi := FirstBuffered(next, p.e);
    p.mode := CUT;
    p.lo := next;
    p.hi := hi;
    p.cur := next;
    next := hi;
    Normalize();
    hiseen := Max(hiseen, p.e);
  end;
end;

-- Stored packet takes effect in the current session.
procedure Store(l: line_t);
var room: 0..NSEQ; need: 0..NSEQ;
begin
  alias p: pk[l] do
    if p.e <= next then
      return;
    end;
    room := 0;
    for b: rsess_t do
      for n: msg_t do
        if buf[b][n] then room := room + 1; end;
      end;
    end;
    need := 0;
    for n: msg_t do
      if n >= Max(p.s, next) & n < p.e & !buf[cur][n] then need := need + 1; end;
    end;
    if room + need > BUFCAP then
      hiseen := Max(hiseen, p.e);
      return;
    end;
    for n: msg_t do
      if n >= Max(p.s, next) & n < p.e then buf[cur][n] := true; end;
    end;
    Normalize();
    hiseen := Max(hiseen, p.e);
  end;
end;

-- Previous-session data past the end reported at the reset is reported
-- abandoned in the previous session.
procedure PreviousTail(e: seq_t);
begin
  if FIX_PREV_TAIL & e > prevend then
    Declare(prev, prevend, e);
    prevend := e;
  end;
end;

-- Session reset at the clean last beat of the first packet of a new session.
procedure SessionReset(l: line_t);
var oldnext: seq_t; oldhi: seq_t; old: rsess_t;
begin
  old := cur;
  oldnext := next;
  oldhi := hiseen;

  -- Ahead data is flushed. In-sequence buffered data and packets already
  -- admitted still stream ahead of the token.
  for n: msg_t do
    if n >= next then buf[cur][n] := false; end;
  end;
  prev := old;
  prevend := oldhi;
  cur := pk[l].sess;
  next := 0;
  hiseen := 0;
  PlaceToken(T_SESSION, old, oldnext, true, oldnext, oldhi);
  Store(l);
end;

-- BOOK HELPERS
procedure WriteSide(d: side_t; s: rsess_t; n: msg_t; rep: boolean);
begin
  bank[d].stale := false;
  bank[d].tag := epoch;
  bank[d].replayed := rep;
  bank[d].vsess := s;
  bank[d].vseq := n;
  muststale[d] := false;
  if !rep then lastlive[d] := Key(s, n) + 1; end;
end;

procedure ApplyLive(s: rsess_t; n: msg_t);
var k: kind_t;
begin
  if Key(s, n) + 1 <= hwm then error "live message applied out of order"; end;
  hwm := Key(s, n) + 1;
  if applied[s][n] > 0 then error "sequence applied twice"; end;
  if declared[s][n] > 0 then error "declared sequence applied live"; end;
  applied[s][n] := applied[s][n] + 1;
  k := Target(pat, s, n);
  for d: side_t do
    if Covers(k, d) then WriteSide(d, s, n, false); end;
  end;
  halted := (k = XHALT);
  fresh := false;
end;

function ReplayMayWrite(d: side_t): boolean;
begin
  return !(!bank[d].stale & bank[d].tag = epoch & !bank[d].replayed);
end;

procedure ApplyReplay(r: replay_t);
var k: kind_t; ok: boolean;
begin
  if r.epoch != epoch | mstale then
    if claimed[r.sess][r.seq] then error "recovered range lost a replayed message"; end;
    return;
  end;
  if applied[r.sess][r.seq] > 0 then error "sequence applied twice"; end;
  applied[r.sess][r.seq] := 1;
  k := Target(pat, r.sess, r.seq);
  ok := true;
  for d: side_t do
    if Covers(k, d) & !ReplayMayWrite(d) then ok := false; end;
  end;
  if ok then
    for d: side_t do
      if Covers(k, d) then
        if lastlive[d] > Key(r.sess, r.seq) + 1 then
          error "replay overwrote a side refreshed live after its gap";
        end;
        WriteSide(d, r.sess, r.seq, true);
      end;
    end;
    if k = XHALT then halted := true; end;
  end;
  fresh := false;
end;

procedure SweepStep();
begin
  for d: side_t do
    if SideInst(d) = ptr & bank[d].tag != epoch then
      bank[d].stale := true;
      bank[d].tag := epoch;
      bank[d].replayed := true;
    end;
  end;
  ptr := (ptr + 1) % 2;
  if ptr = pstart then
    if mstale then
      epoch := !epoch;
      mstale := false;
      fresh := true;
    else
      passon := false;
      undefine ptr;
      undefine pstart;
    end;
  end;
end;

procedure ApplyToken();
var o: out_t; i: 0..TDEPTH;
begin
  i := 0;
  while tp[i].applied do i := i + 1; end;
  if fresh then
    o := REUSE;
  elsif passon then
    o := MERGE;
    mstale := true;
  else
    o := FLIP;
    epoch := !epoch;
    fresh := true;
    passon := true;
    ptr := 0;
    pstart := 0;
  end;
  tp[i].applied := true;
  tp[i].outcome := o;
  tp[i].epoch := epoch;
  for d: side_t do muststale[d] := true; end;
end;

-- GAP HELPERS
procedure AbandonRecord(r: 0..NREC-1);
begin
  rec[r].on := false;
  undefine rec[r];
  rec[r].on := false;
end;

procedure AbandonAll();
begin
  for r: 0..NREC-1 do
    if rec[r].on then AbandonRecord(r); end;
  end;
end;

-- A reused epoch has had no message applied since its flip, so its range
-- starts where the open record ends and extends it.
procedure OpenRecord(s: rsess_t; lo: seq_t; hi: seq_t; ep: boolean);
var r: 0..NREC;
begin
  if lo = hi then return; end;
  if FIX_REUSE_EXTENDS then
    for i: 0..NREC-1 do
      if rec[i].on then
        if rec[i].sess = s & rec[i].hi = lo & rec[i].epoch = ep then
          rec[i].hi := hi;
          return;
        end;
      end;
    end;
  end;
  r := 0;
  while r < NREC & rec[r].on do r := r + 1; end;
  if r = NREC then error "no free gap record"; end;
  rec[r].on := true;
  rec[r].sess := s;
  rec[r].lo := lo;
  rec[r].hi := hi;
  rec[r].front := lo;
  rec[r].epoch := ep;
end;

procedure Report(t: token_t);
begin
  switch t.kind
    case T_SESSION:
      AbandonAll();
      Declare(t.sess, t.lo, t.hi);
    else
      if t.outcome != REUSE then AbandonAll(); end;
      if t.ranged then
        Declare(t.sess, t.lo, t.hi);
        if REPLAY_ON & t.outcome != MERGE then
          OpenRecord(t.sess, t.lo, t.hi, t.epoch);
        end;
      end;
  end;
end;

procedure PopToken();
begin
  for i: 0..TDEPTH-2 do tp[i] := tp[i+1]; end;
  undefine tp[TDEPTH-1];
  tpn := tpn - 1;
end;

-- STATE FUNCTIONS
function Quiet(): boolean;
begin
  if !LinesDone() | qn != 0 | rqn != 0 | tpn != 0 | tokwon | HoleOpen() | passon then
    return false;
  end;
  for r: 0..NREC-1 do
    if rec[r].on then return false; end;
  end;
  for b: rsess_t do
    for n: msg_t do
      if buf[b][n] then return false; end;
    end;
  end;
  return true;
end;

-- START
ruleset p: 0..NPAT-1 do
startstate "reset"
  undefine pk;
  undefine q;
  undefine tp;
  undefine rq;
  undefine rec;
  undefine tokw;
  undefine prev;
  undefine prevend;
  undefine ptr;
  undefine pstart;
  pat := p;
  faults := 0;
  for l: line_t do
    lsess[l] := 0;
    lpos[l] := 0;
    pk[l].on := false;
  end;
  cur := 0;
  next := 0;
  hiseen := 0;
  for b: rsess_t do
    for n: msg_t do buf[b][n] := false; end;
  end;
  ssess := 0;
  snext := 0;
  tokwon := false;
  qn := 0;
  tpn := 0;
  rqn := 0;
  for r: 0..NREC-1 do rec[r].on := false; end;
  for d: side_t do
    bank[d].stale := true;
    bank[d].tag := false;
    bank[d].replayed := false;
    undefine bank[d].vsess;
    undefine bank[d].vseq;
    muststale[d] := false;
    lastlive[d] := 0;
  end;
  halted := false;
  epoch := false;
  fresh := false;
  mstale := false;
  passon := false;
  for s: rsess_t do
    for n: msg_t do
      applied[s][n] := 0;
      declared[s][n] := 0;
      claimed[s][n] := false;
    end;
    seenhi[s] := 0;
  end;
  hwm := 0;
end;
end;

-- LINE RULES
ruleset l: line_t; n: 1..2; bad: boolean do
rule "line sends packet"
  !pk[l].on & lpos[l] + n <= SessLen(lsess[l]) & (!bad | faults < MAXFAULT)
==>
begin
  if bad then faults := faults + 1; end;
  pk[l].on := true;
  pk[l].sess := lsess[l];
  pk[l].s := lpos[l];
  pk[l].e := lpos[l] + n;
  pk[l].abort := bad;
  lpos[l] := lpos[l] + n;
  if !bad then SeeRange(pk[l].sess, pk[l].e); end;

  -- Header decision
  if !isundefined(prev) & pk[l].sess = prev then
    pk[l].mode := DUP;
    if !pk[l].abort then PreviousTail(pk[l].e); end;
  elsif pk[l].sess != cur then
    pk[l].mode := PROV;
  elsif pk[l].e <= next then
    pk[l].mode := DUP;
  elsif pk[l].s <= next then
    Admit(l);
    SeeRange(pk[l].sess, pk[l].e);
  else
    pk[l].mode := PROV;
  end;
  if pk[l].mode = DUP then ClearPacket(l); end;
end;
end;

ruleset l: line_t; n: 1..2 do
rule "line loses packet"
  !pk[l].on & lpos[l] + n <= SessLen(lsess[l])
==>
begin
  lpos[l] := lpos[l] + n;
end;
end;

ruleset l: line_t do
rule "line moves to next session"
  !pk[l].on & lsess[l] < NSESS-1
==>
begin
  lsess[l] := lsess[l] + 1;
  lpos[l] := 0;
end;

rule "line sends heartbeat"
  !pk[l].on & lpos[l] > 0 & lsess[l] = cur
==>
begin
  SeeRange(lsess[l], lpos[l]);
  if lpos[l] > next then hiseen := Max(hiseen, lpos[l]); end;
end;
end;

-- Corrupt header with an FCS error: a session that was never sent, or a
-- sequence past the end of the line.
ruleset l: line_t; kind: 0..1 do
rule "line sends corrupt header"
  !pk[l].on & faults < MAXFAULT
==>
begin
  faults := faults + 1;
  pk[l].on := true;
  pk[l].abort := true;
  if kind = 0 then
    pk[l].sess := NSESS;
    pk[l].s := 0;
    pk[l].e := 1;
  else
    pk[l].sess := cur;
    pk[l].s := NSEQ-1;
    pk[l].e := NSEQ;
  end;
  if pk[l].sess != cur | pk[l].s > next then
    pk[l].mode := PROV;
  else
    pk[l].mode := DUP;
    ClearPacket(l);
  end;
end;
end;

-- Message of an admitted packet enters split.
ruleset l: line_t do
rule "packet delivers message"
  pk[l].on & pk[l].mode = CUT & pk[l].cur < pk[l].hi &
  ssess = pk[l].sess & snext = pk[l].cur & qn < QDEPTH & !TokenAt(ssess, snext) &
  !BusyOther(l)
==>
begin
  PushQ(Q_MSG, pk[l].sess, pk[l].cur);
  pk[l].cur := pk[l].cur + 1;
  snext := snext + 1;
  if pk[l].cur = pk[l].hi & !pk[l].abort then ClearPacket(l); end;
end;

-- Last beat carries the abort mark. Split reports k, e and whether anything
-- was delivered.
rule "admitted packet aborts"
  pk[l].on & pk[l].mode = CUT & pk[l].abort &
  qn < QDEPTH & tpn < TDEPTH &
  (!tokwon | (ssess = pk[l].sess & snext = pk[l].cur & ReplayClear()))
==>
var k: seq_t; e: seq_t; any: boolean; s: rsess_t;
begin
  k := pk[l].cur;
  e := pk[l].hi;
  s := pk[l].sess;
  any := k > pk[l].lo;
  ClearPacket(l);

  if FIX_ABORT_SESSION & s != cur then
    -- A session reset came after this packet was admitted. The report is
    -- judged against the old session, whose end is the waiting session token.
    assert tokwon & tokw.kind = T_SESSION & tokw.sess = s "session token gone";
    if tokw.pos = e then
      tokw.pos := k;
      tokw.lo := k;
    elsif any then
      PlaceToken(T_ABORT, s, k, true, k, e);
    else
      PlaceToken(T_GAP, s, k, true, k, e);
    end;
  elsif next = e then
    next := k;
    if any then PlaceToken(T_ABORT, s, k, false, 0, 0); end;
  else
    if any then
      PlaceToken(T_ABORT, s, k, true, k, e);
    else
      PlaceToken(T_GAP, s, k, true, k, e);
    end;
  end;
end;

rule "stored packet last beat"
  pk[l].on & pk[l].mode = PROV &
  (pk[l].abort | !tokwon | pk[l].sess = cur | (!isundefined(prev) & pk[l].sess = prev))
==>
begin
  if pk[l].abort then
    ClearPacket(l);
  elsif pk[l].sess != cur & (isundefined(prev) | pk[l].sess != prev) then
    SessionReset(l);
    ClearPacket(l);
  elsif pk[l].sess = cur then
    Store(l);
    ClearPacket(l);
  else
    PreviousTail(pk[l].e);
    ClearPacket(l);
  end;
end;
end;

-- ARBITRATION RULES
rule "buffered message released"
  snext < NSEQ & buf[ssess][snext] & qn < QDEPTH & !TokenAt(ssess, snext) &
  !BusyOther(2)
==>
begin
  buf[ssess][snext] := false;
  PushQ(Q_MSG, ssess, snext);
  snext := snext + 1;
end;

rule "wait window expires"
  HoleOpen() & !tokwon
==>
begin
  DeclareHole();
end;

rule "waiting token enters stream"
  tokwon & ssess = tokw.sess & snext = tokw.pos & qn < QDEPTH & tpn < TDEPTH &
  !BusyOther(2) & ReplayClear()
==>
begin
  SendToken(tokw);
  if tokw.kind = T_SESSION then
    ssess := cur;
    snext := 0;
  elsif tokw.ranged & tokw.lo = tokw.pos then
    snext := tokw.hi;
  end;
  undefine tokw;
  tokwon := false;
end;

-- BOOK RULES
rule "book applies stream head"
  qn > 0
==>
begin
  if q[0].kind = Q_MSG then
    ApplyLive(q[0].sess, q[0].seq);
  else
    ApplyToken();
  end;
  for i: 0..QDEPTH-2 do q[i] := q[i+1]; end;
  undefine q[QDEPTH-1];
  qn := qn - 1;
end;

rule "book applies replay"
  rqn > 0
==>
begin
  ApplyReplay(rq[0]);
  for i: 0..RQDEPTH-1 do
    if i < RQDEPTH-1 then rq[i] := rq[i+1]; end;
  end;
  undefine rq[RQDEPTH-1];
  rqn := rqn - 1;
end;

rule "sweep step"
  passon
==>
begin
  SweepStep();
end;

-- GAP RULES
rule "outcome reported to gap"
  tpn > 0 & tp[0].applied
==>
begin
  Report(tp[0]);
  PopToken();
end;

procedure Claim(r: 0..NREC-1);
begin
  for n: msg_t do
    if n >= rec[r].lo & n < rec[r].hi then claimed[rec[r].sess][n] := true; end;
  end;
end;

ruleset r: 0..NREC-1 do
rule "replay admitted"
  rec[r].on & rec[r].front < rec[r].hi & tpn = 0 & !tokwon & rqn < RQDEPTH
==>
begin
  rq[rqn].sess := rec[r].sess;
  rq[rqn].seq := rec[r].front;
  rq[rqn].epoch := rec[r].epoch;
  rqn := rqn + 1;
  rec[r].front := rec[r].front + 1;
  if rec[r].front = rec[r].hi then
    Claim(r);
    AbandonRecord(r);
  end;
end;

rule "record recovery timeout"
  rec[r].on
==>
begin
  AbandonRecord(r);
end;
end;

rule "idle when finished"
  Quiet()
==>
begin
end;

-- PROPERTIES
invariant "applied at most once"
  forall s: rsess_t do forall n: msg_t do applied[s][n] <= 1 end end;

invariant "every seen sequence applied or declared when quiet"
  Quiet() ->
  forall s: rsess_t do forall n: msg_t do
    n >= seenhi[s] | applied[s][n] + declared[s][n] >= 1
  end end;

invariant "recovered ranges applied when quiet"
  Quiet() ->
  forall s: rsess_t do forall n: msg_t do claimed[s][n] -> applied[s][n] = 1 end end;

invariant "no side live after a gap until refreshed"
  forall d: side_t do muststale[d] -> !Live(d) end;

invariant "live side written live is current"
  forall d: side_t do
    (Live(d) & !bank[d].replayed) ->
    forall s: rsess_t do forall n: msg_t do
      !(Covers(Target(pat, s, n), d) &
        Key(s, n) > Key(bank[d].vsess, bank[d].vseq) &
        Key(s, n) < hwm & applied[s][n] = 0)
    end end
  end;

invariant "session never goes back"
  isundefined(prev) | prev < cur;

-- REACHABILITY
cover "flip applied" tpn > 0 & tp[0].applied & tp[0].outcome = FLIP;
cover "merge applied" tpn > 0 & tp[0].applied & tp[0].outcome = MERGE;
cover "reuse applied" tpn > 0 & tp[0].applied & tp[0].outcome = REUSE;
cover "follow-up flip pending" mstale & passon;
cover "late abort token" tpn > 0 & tp[0].kind = T_ABORT;
cover "session token" tpn > 0 & tp[0].kind = T_SESSION;
cover "replay wrote a side" exists d: side_t do bank[d].replayed & !bank[d].stale end;
cover "replay refused" rqn > 0 & rq[0].epoch = epoch & !mstale &
  exists d: side_t do Covers(Target(pat, rq[0].sess, rq[0].seq), d) & !ReplayMayWrite(d) end;
cover "record extended" rec[0].on & rec[0].hi > rec[0].lo + 1;
cover "recovered" exists s: rsess_t do exists n: msg_t do claimed[s][n] end end;
cover "abort after session reset" exists l: line_t do
  pk[l].on & pk[l].mode = CUT & pk[l].abort & pk[l].sess != cur end;
cover "halted" halted;
