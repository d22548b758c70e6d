-- texel cache line protocol, message level
-- one set of one tag bank, events interleave freely

const
  NWAY: 2;
  NADDR: 3;
  NTRK: 2;
  NLANE: 2;
  QDEPTH: 2;
  MAXINV: 1;
  -- holders of a line: the lookup stage, the pending queue, the release channel
  MAXCNT: QDEPTH + 2;
  MAXSEQ: QDEPTH + 1;

type
  Way: scalarset(NWAY);
  Addr: scalarset(NADDR);
  Trk: scalarset(NTRK);
  Lane: 0..NLANE-1;
  Cnt: 0..MAXCNT;
  Epoch: 0..MAXINV;
  Seq: 0..MAXSEQ;
  Slot: 0..QDEPTH-1;

  Line: record
    tag: Addr;
    hit: boolean;
    pend: boolean;
    err: boolean;
    cnt: Cnt;
  end;

  -- bank contents: address and epoch of the fill that last wrote each half
  Row: record
    a0: Addr;
    e0: Epoch;
    a1: Addr;
    e1: Epoch;
  end;

  Tracker: record
    busy: boolean;
    way: Way;
    addr: Addr;
    issued: boolean;
    err: boolean;
  end;

  -- memory side of one AXI ID
  Read: record
    out: boolean;
    addr: Addr;
    ep: Epoch;
    beat: 0..1;
  end;

  Entry: record
    v: boolean;
    addr: Addr;
    own: boolean;
    held: boolean;
    way: Way;
    ep: Epoch;
  end;

  Pass: record
    err: boolean;
    seq: Seq;
    e: array[Lane] of Entry;
  end;

  Release: record
    v: boolean;
    way: Way;
  end;

var
  line: array[Way] of Line;
  bank: array[Way] of Row;
  trk: array[Trk] of Tracker;
  mem: array[Trk] of Read;
  look_v: boolean;
  look: Pass;
  queue: array[Slot] of Pass;
  qcount: 0..QDEPTH;
  rel: array[Lane] of Release;
  epoch: Epoch;

function matches(a: Addr): boolean;
begin
  return exists w: Way do line[w].hit & line[w].tag = a end;
end;

function holders(w: Way): Cnt;
var n: Cnt;
begin
  n := 0;
  if look_v & !look.err then
    for l: Lane do
      if look.e[l].own & look.e[l].held & look.e[l].way = w then n := n + 1; end;
    end;
  end;
  for s: Slot do
    if s < qcount & !queue[s].err then
      for l: Lane do
        if queue[s].e[l].own & queue[s].e[l].way = w then n := n + 1; end;
      end;
    end;
  end;
  for l: Lane do
    if rel[l].v & rel[l].way = w then n := n + 1; end;
  end;
  return n;
end;

procedure clear_entry(var e: Entry);
begin
  e.v := false;
  undefine e.addr;
  e.own := false;
  e.held := false;
  undefine e.way;
  undefine e.ep;
end;

procedure clear_pass(var p: Pass);
begin
  undefine p;
end;

-- drop fields that no later event can read
procedure canon();
begin
  for w: Way do
    if !line[w].hit & !line[w].pend & line[w].cnt = 0 then
      undefine line[w].tag;
      line[w].err := false;
      undefine bank[w];
    end;
    if line[w].cnt = 0 & !line[w].pend then
      line[w].err := false;
    end;
  end;
  for t: Trk do
    if !trk[t].busy then
      undefine trk[t].way;
      undefine trk[t].addr;
      trk[t].issued := false;
      trk[t].err := false;
    end;
    if !mem[t].out then
      undefine mem[t].addr;
      undefine mem[t].ep;
      mem[t].beat := 0;
    end;
  end;
  for l: Lane do
    if !rel[l].v then undefine rel[l].way; end;
  end;
  if !look_v then undefine look; end;
  for s: Slot do
    if s >= qcount then undefine queue[s]; end;
  end;
end;

startstate
begin
  for w: Way do
    undefine line[w].tag;
    line[w].hit := false;
    line[w].pend := false;
    line[w].err := false;
    line[w].cnt := 0;
    undefine bank[w];
  end;
  for t: Trk do
    trk[t].busy := false;
    mem[t].out := false;
  end;
  look_v := false;
  qcount := 0;
  for l: Lane do rel[l].v := false; end;
  epoch := 0;
  canon();
end;

-- a pass arrives at the lookup stage
-- kind 0: error pass, 1: lane 0 only, 2: lane 1 only, 3: both lanes
ruleset kind: 0..3; a0: Addr; a1: Addr do
  rule "pass arrives"
    !look_v & (kind = 3 | a0 = a1)
  ==>
  begin
    look_v := true;
    look.err := kind = 0;
    look.seq := qcount;
    for l: Lane do clear_entry(look.e[l]); end;
    if kind = 1 | kind = 3 then
      look.e[0].v := true;
      look.e[0].addr := a0;
    end;
    if kind = 2 then
      look.e[1].v := true;
      look.e[1].addr := a0;
    end;
    if kind = 3 then
      look.e[1].v := true;
      look.e[1].addr := a1;
    end;
    -- lanes naming one line share the lowest lane's lookup
    look.e[0].own := look.e[0].v;
    look.e[1].own := look.e[1].v & !(look.e[0].v & look.e[0].addr = look.e[1].addr);
    canon();
  end;
end;

-- every hit of the pass takes its reference
rule "lookup hits"
  look_v & !look.err &
  exists l: Lane do look.e[l].own & !look.e[l].held & matches(look.e[l].addr) end
==>
begin
  for l: Lane do
    if look.e[l].own & !look.e[l].held & matches(look.e[l].addr) then
      for w: Way do
        if line[w].hit & line[w].tag = look.e[l].addr then
          assert line[w].cnt < MAXCNT "reference count overflow";
          line[w].cnt := line[w].cnt + 1;
          look.e[l].held := true;
          look.e[l].way := w;
          look.e[l].ep := epoch;
        end;
      end;
    end;
  end;
  canon();
end;

-- a miss allocates a victim and a tracker once no hit of the pass is left
ruleset l: Lane; w: Way; t: Trk do
  rule "allocate"
    look_v & !look.err & look.e[l].own & !look.e[l].held &
    !matches(look.e[l].addr) &
    !(exists k: Lane do look.e[k].own & !look.e[k].held & matches(look.e[k].addr) end) &
    line[w].cnt = 0 & !line[w].pend & !trk[t].busy
  ==>
  begin
    line[w].tag := look.e[l].addr;
    line[w].hit := true;
    line[w].pend := true;
    line[w].err := false;
    line[w].cnt := 1;
    trk[t].busy := true;
    trk[t].way := w;
    trk[t].addr := look.e[l].addr;
    trk[t].issued := false;
    trk[t].err := false;
    look.e[l].held := true;
    look.e[l].way := w;
    look.e[l].ep := epoch;
    canon();
  end;
end;

-- all lines held: write the pass to the pending queue
rule "pass to pending queue"
  look_v & qcount < QDEPTH &
  (look.err | forall l: Lane do !look.e[l].own | look.e[l].held end)
==>
begin
  if !look.err then
    for l: Lane do
      if look.e[l].v & !look.e[l].own then
        look.e[l].way := look.e[0].way;
        look.e[l].ep := look.e[0].ep;
      end;
    end;
  end;
  queue[qcount] := look;
  qcount := qcount + 1;
  look_v := false;
  canon();
end;

-- fill request, AXI ID = tracker
ruleset t: Trk do
  rule "fill request"
    trk[t].busy & !trk[t].issued
  ==>
  begin
    assert !mem[t].out "fill request on an ID with a read outstanding";
    trk[t].issued := true;
    mem[t].out := true;
    mem[t].addr := trk[t].addr;
    mem[t].ep := epoch;
    mem[t].beat := 0;
    canon();
  end;
end;

-- a beat returns on any outstanding ID, with or without error
ruleset t: Trk; err: boolean do
  rule "fill beat"
    mem[t].out
  ==>
  var w: Way;
  begin
    assert trk[t].busy "beat for a free tracker";
    assert trk[t].issued "beat for a tracker that has not issued";
    w := trk[t].way;
    assert line[w].pend "beat for a line without pend";
    assert line[w].tag = mem[t].addr "beat for a line with another tag";
    if mem[t].beat = 0 then
      bank[w].a0 := mem[t].addr;
      bank[w].e0 := mem[t].ep;
      trk[t].err := err;
      mem[t].beat := 1;
    else
      bank[w].a1 := mem[t].addr;
      bank[w].e1 := mem[t].ep;
      line[w].pend := false;
      if trk[t].err | err then
        line[w].err := true;
        line[w].hit := false;
      end;
      trk[t].busy := false;
      mem[t].out := false;
    end;
    canon();
  end;
end;

-- cpt_data reads the head pass once none of its lines is pending
rule "pending queue read"
  qcount > 0 &
  !(exists l: Lane do rel[l].v end) &
  (queue[0].err |
   forall l: Lane do !queue[0].e[l].v | !line[queue[0].e[l].way].pend end)
==>
var w: Way;
begin
  assert queue[0].seq = 0 "pass left the pending queue out of order";
  if !queue[0].err then
    for l: Lane do
      if queue[0].e[l].v then
        w := queue[0].e[l].way;
        assert line[w].tag = queue[0].e[l].addr "line reallocated under a reference";
        if !line[w].err then
          assert !isundefined(bank[w].a0) & !isundefined(bank[w].a1) "read of an unwritten line";
          assert bank[w].a0 = queue[0].e[l].addr & bank[w].a1 = queue[0].e[l].addr
            "pass read another line";
          assert bank[w].e0 >= queue[0].e[l].ep & bank[w].e1 >= queue[0].e[l].ep
            "pass read data fetched before an invalidate";
        end;
        if queue[0].e[l].own then
          rel[l].v := true;
          rel[l].way := w;
        end;
      end;
    end;
  end;
  for s: Slot do
    if s + 1 < qcount then
      queue[s] := queue[s + 1];
      queue[s].seq := queue[s].seq - 1;
    end;
  end;
  qcount := qcount - 1;
  if look_v then look.seq := look.seq - 1; end;
  canon();
end;

ruleset l: Lane do
  rule "release"
    rel[l].v
  ==>
  begin
    assert line[rel[l].way].cnt > 0 "release of a line whose count is zero";
    line[rel[l].way].cnt := line[rel[l].way].cnt - 1;
    rel[l].v := false;
    canon();
  end;
end;

rule "texel invalidate"
  epoch < MAXINV
==>
begin
  epoch := epoch + 1;
  for w: Way do line[w].hit := false; end;
  canon();
end;

-- ownership
invariant "count equals the references held"
  forall w: Way do line[w].cnt = holders(w) end;

invariant "held lines keep their tag"
  (look_v & !look.err ->
    forall l: Lane do
      !(look.e[l].own & look.e[l].held) | line[look.e[l].way].tag = look.e[l].addr
    end) &
  forall s: Slot do
    s >= qcount | queue[s].err |
    forall l: Lane do !queue[s].e[l].v | line[queue[s].e[l].way].tag = queue[s].e[l].addr end
  end;

invariant "pend set exactly while one tracker fills the way"
  forall w: Way do
    line[w].pend = exists t: Trk do trk[t].busy & trk[t].way = w end
  end &
  forall t: Trk do
    forall u: Trk do t = u | !trk[t].busy | !trk[u].busy | trk[t].way != trk[u].way end
  end;

invariant "a failed line never hits"
  forall w: Way do !line[w].err | !line[w].hit end;

invariant "a pending line is referenced"
  forall w: Way do !line[w].pend | line[w].cnt > 0 end;

invariant "one hit way per address"
  forall w: Way do
    forall x: Way do
      w = x | !line[w].hit | !line[x].hit | line[w].tag != line[x].tag
    end
  end;

invariant "no read outstanding on a free tracker"
  forall t: Trk do !mem[t].out | trk[t].busy end;

-- deadlock: from every state, memory answering, everything drains
liveness "all passes complete"
  !look_v & qcount = 0 & !(exists t: Trk do trk[t].busy end);
