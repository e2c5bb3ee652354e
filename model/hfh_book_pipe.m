-- SIZES
const
  NINST: 2;
  NCHAN: 1;
  NSIDE: 1;

  -- Rule changes found by this model. False gives the rule as first written.
  FIX_HAZARD_AFTER_WRITE: true;  -- entry stays in the hazard table one slot after its write
  FIX_PASS_COUNT: true;          -- pass ends after its own steps, not on pointer wrap

type
  inst_t: 0..NINST-1;
  chan_t: 0..NCHAN-1;
  side_t: 0..NSIDE-1;                   -- bid, ask
  op_t: enum {LIVE, REPLAY, HALT, TOKEN, SWEEP};

  side_rec_t: record
    stale: boolean;
    tag: boolean;
    replayed: boolean;
  end;

  entry_t: record
    side: array[side_t] of side_rec_t;
    halted: boolean;
    chan: chan_t;
  end;

  oper_t: record
    kind: op_t;
    inst: inst_t;
    chan: chan_t;
    side: side_t;
    stamp: boolean;
  end;

  stage_t: record
    on: boolean;
    op: oper_t;
    data: entry_t;                      -- bank read, then merged result
  end;

  view_t: array[side_t] of boolean;     -- side shown live with a quote

  chan_state_t: record
    epoch: boolean;
    fresh: boolean;
    mstale: boolean;
    passon: boolean;
    start: inst_t;
    left: 0..NINST;                     -- steps still owed to the pass
  end;

var
  odd: boolean;
  bank: array[inst_t] of entry_t;

  -- PIPELINE
  rd: stage_t;                          -- read at the even cycle
  mg: stage_t;                          -- merged, not yet written
  wr: stage_t;                          -- writes at the odd cycle of its slot
  ptr: inst_t;                          -- sweep walk pointer, advanced at issue

  -- CHANNEL STATE, written at the merge stage
  ch: array[chan_t] of chan_state_t;

  -- ONE AT A TIME
  shadow: array[inst_t] of entry_t;
  sch: array[chan_t] of chan_state_t;

-- LIVENESS AT READ TIME
function SideLive(e: entry_t; d: side_t; c: array[chan_t] of chan_state_t): boolean;
begin
  return !e.side[d].stale & e.side[d].tag = c[e.chan].epoch & !c[e.chan].mstale;
end;

function View(e: entry_t; c: array[chan_t] of chan_state_t): view_t;
var v: view_t;
begin
  for d: side_t do
    v[d] := SideLive(e, d, c) & !e.halted;
  end;
  return v;
end;

function AnyPass(c: array[chan_t] of chan_state_t): boolean;
begin
  for k: chan_t do
    if c[k].passon then return true; end;
  end;
  return false;
end;

procedure OtherSideStale(var e: entry_t; d: side_t);
begin
  for x: side_t do
    if x != d then e.side[x].stale := true; end;
  end;
end;

-- One operation on one entry and the channel state, as the specification
-- states it. Used both by the pipeline at its merge stage and by the shadow.
procedure Apply(o: oper_t; var e: entry_t; var c: array[chan_t] of chan_state_t);
var ok: boolean;
begin
  switch o.kind
    case LIVE:
      if e.chan != o.chan then
        OtherSideStale(e, o.side);
        e.chan := o.chan;
      end;
      e.side[o.side].stale := false;
      e.side[o.side].tag := c[o.chan].epoch;
      e.side[o.side].replayed := false;
      e.halted := false;
      c[o.chan].fresh := false;

    case REPLAY:
      if o.stamp = c[o.chan].epoch & !c[o.chan].mstale then
        -- No merge-stale term: a side written live while its channel merges
        -- is still newer than the replay.
        ok := !(!e.side[o.side].stale & e.side[o.side].tag = c[e.chan].epoch &
                !e.side[o.side].replayed);
        if ok then
          if e.chan != o.chan then
            OtherSideStale(e, o.side);
            e.chan := o.chan;
          end;
          e.side[o.side].stale := false;
          e.side[o.side].tag := c[o.chan].epoch;
          e.side[o.side].replayed := true;
          e.halted := false;
        end;
        c[o.chan].fresh := false;
      end;

    case HALT:
      for d: side_t do
        e.side[d].stale := false;
        e.side[d].tag := c[o.chan].epoch;
        e.side[d].replayed := false;
      end;
      e.chan := o.chan;
      e.halted := true;
      c[o.chan].fresh := false;

    case TOKEN:
      if c[o.chan].fresh then
        -- reuse
      elsif c[o.chan].passon then
        c[o.chan].mstale := true;
      else
        c[o.chan].epoch := !c[o.chan].epoch;
        c[o.chan].fresh := true;
        c[o.chan].passon := true;
        c[o.chan].start := ptr;
        c[o.chan].left := NINST;
      end;

    case SWEEP:
      for k: chan_t do
        if c[k].passon & e.chan = k then
          for d: side_t do
            if e.side[d].tag != c[k].epoch then
              e.side[d].stale := true;
              e.side[d].tag := c[k].epoch;
              e.side[d].replayed := true;
            end;
          end;
        end;
      end;

  end;
end;

-- Pass bookkeeping of a sweep step at the merge stage.
procedure PassStep(i: inst_t; var c: array[chan_t] of chan_state_t);
var ends: boolean;
begin
  for k: chan_t do
    if c[k].passon then
      if FIX_PASS_COUNT then
        c[k].left := c[k].left - 1;
        ends := c[k].left = 0;
      else
        ends := (i + 1) % NINST = c[k].start;
      end;
      if ends then
        if c[k].mstale then
          c[k].epoch := !c[k].epoch;
          c[k].mstale := false;
          c[k].fresh := true;
          c[k].start := ptr;
          c[k].left := NINST;
        else
          c[k].passon := false;
          undefine c[k].start;
          undefine c[k].left;
        end;
      end;
    end;
  end;
end;

function Touches(o: oper_t): boolean;
begin
  return o.kind != TOKEN;
end;

procedure Retire(var s: stage_t);
begin
  undefine s;
  s.on := false;
end;

-- START
startstate "reset"
  odd := false;
  for i: inst_t do
    for d: side_t do
      bank[i].side[d].stale := true;
      bank[i].side[d].tag := false;
      bank[i].side[d].replayed := false;
    end;
    bank[i].halted := false;
    bank[i].chan := 0;
  end;
  shadow := bank;
  Retire(rd);
  Retire(mg);
  Retire(wr);
  ptr := 0;
  for k: chan_t do
    ch[k].epoch := false;
    ch[k].fresh := false;
    ch[k].mstale := false;
    ch[k].passon := false;
    undefine ch[k].start;
    undefine ch[k].left;
  end;
  sch := ch;
end;

-- EVEN CYCLE
-- The merge stage takes the youngest forwarded entry of the same instrument,
-- then the slot advances and a new operation reads all banks.
procedure EvenCycle(issue: boolean; o: oper_t);
var e: entry_t; v: view_t; sv: view_t;
begin
  -- Merge and modify
  if rd.on then
    e := rd.data;
    if Touches(rd.op) then
      -- The write stage wrote at the last odd cycle, after this read.
      if FIX_HAZARD_AFTER_WRITE & wr.on then
        if Touches(wr.op) & wr.op.inst = rd.op.inst then e := wr.data; end;
      end;
      if mg.on then
        if Touches(mg.op) & mg.op.inst = rd.op.inst then e := mg.data; end;
      end;
    end;
    if Touches(rd.op) & e != shadow[rd.op.inst] then
      error "merge stage saw an entry other than the one-at-a-time state";
    end;

    Apply(rd.op, e, ch);
    if rd.op.kind = SWEEP then PassStep(rd.op.inst, ch); end;
    if Touches(rd.op) then
      Apply(rd.op, shadow[rd.op.inst], sch);
      v := View(e, ch);
    else
      Apply(rd.op, shadow[0], sch);
    end;
    if rd.op.kind = SWEEP then PassStep(rd.op.inst, sch); end;
    if ch != sch then error "channel state differs"; end;
    if Touches(rd.op) then
      sv := View(shadow[rd.op.inst], sch);
      if v != sv then error "record differs"; end;
      if e != shadow[rd.op.inst] then error "merged entry differs"; end;
    end;
    rd.data := e;
  end;

  -- Advance
  wr := mg;
  mg := rd;
  Retire(rd);
  if !wr.on then Retire(wr); end;

  -- Issue and read
  if issue then
    rd.on := true;
    rd.op := o;
    if Touches(o) then rd.data := bank[o.inst]; end;
  end;
  odd := true;
end;

-- ISSUE
ruleset i: inst_t; c: chan_t; d: side_t do
rule "live quote"
  !odd
==>
var o: oper_t;
begin
  undefine o;
  o.kind := LIVE; o.inst := i; o.chan := c; o.side := d;
  EvenCycle(true, o);
end;
end;

-- Replay carries the epoch of its record, taken here as E[c] at issue.
ruleset i: inst_t; c: chan_t; d: side_t do
rule "replayed quote"
  !odd
==>
var o: oper_t;
begin
  undefine o;
  o.kind := REPLAY; o.inst := i; o.chan := c; o.side := d; o.stamp := ch[c].epoch;
  EvenCycle(true, o);
end;
end;

ruleset i: inst_t; c: chan_t do
rule "halt"
  !odd
==>
var o: oper_t;
begin
  undefine o;
  o.kind := HALT; o.inst := i; o.chan := c;
  EvenCycle(true, o);
end;
end;

ruleset c: chan_t do
rule "gap token"
  !odd
==>
var o: oper_t;
begin
  undefine o;
  o.kind := TOKEN; o.chan := c;
  EvenCycle(true, o);
end;
end;

-- Sweep steps take idle slots only, so the environment offers no message
-- in the same slot.
rule "sweep step"
  !odd & AnyPass(ch)
==>
var o: oper_t;
begin
  undefine o;
  o.kind := SWEEP; o.inst := ptr;
  ptr := (ptr + 1) % NINST;
  EvenCycle(true, o);
end;

rule "idle slot"
  !odd
==>
var o: oper_t;
begin
  undefine o;
  EvenCycle(false, o);
end;

-- ODD CYCLE
rule "write"
  odd
==>
begin
  if wr.on then
    if Touches(wr.op) then bank[wr.op.inst] := wr.data; end;
  end;
  odd := false;
end;

-- PROPERTIES
function Pending(i: inst_t): boolean;
begin
  if mg.on then if Touches(mg.op) & mg.op.inst = i then return true; end; end;
  if odd & wr.on then if Touches(wr.op) & wr.op.inst = i then return true; end; end;
  return false;
end;

invariant "bank equals one-at-a-time state when nothing is pending"
  forall i: inst_t do
    !Pending(i) -> bank[i] = shadow[i]
  end;

-- After a pass, every side of the channel is stale or written in the epoch,
-- so the next flip cannot alias.
invariant "no alias after a pass"
  forall k: chan_t do
    (!sch[k].passon & !sch[k].mstale) ->
    forall i: inst_t do
      shadow[i].chan != k |
      forall d: side_t do shadow[i].side[d].stale | shadow[i].side[d].tag = sch[k].epoch end
    end
  end;

-- REACHABILITY
cover "forward from merged entry" rd.on & mg.on & Touches(rd.op) & Touches(mg.op) & rd.op.inst = mg.op.inst;
cover "forward from written entry" !odd & rd.on & wr.on & Touches(rd.op) & Touches(wr.op) & rd.op.inst = wr.op.inst;
cover "merged pass" exists k: chan_t do ch[k].mstale end;
