-- cpt_tag lookup and update stage, cycle by cycle
-- one rule firing is one clock: every register is updated from the old state

const
  NWAY: 2;
  NADDR: 2;
  NTRK: 2;
  NLANE: 2;
  NBUF: 2;
  QDEPTH: 1;
  MAXINV: 1;
  -- the pending queue holds QDEPTH passes, the lookup stage one more
  MAXREF: QDEPTH + 1;
  -- passes in flight: input buffer and pending queue
  MAXSEQ: NBUF + QDEPTH;
  -- cycles without progress while draining
  MAXSTALL: 6;

type
  Way: 0..NWAY-1;
  Trk: 0..NTRK-1;
  Addr: scalarset(NADDR);
  Lane: 0..NLANE-1;
  Cnt: 0..MAXREF;
  Epoch: 0..MAXINV;
  Seq: 0..MAXSEQ;
  BufIdx: 0..NBUF-1;
  QIdx: 0..QDEPTH-1;

  -- fep: invalidates seen before the line's fill request was issued (model only)
  Line: record
    tag: Addr;
    hit: boolean;
    pend: boolean;
    err: boolean;
    cnt: Cnt;
    fep: Epoch;
  end;

  -- data bank row: address of the fill that last wrote each half
  Row: record
    a0: Addr;
    a1: Addr;
  end;

  Tracker: record
    busy: boolean;
    way: Way;
    addr: Addr;
    wait: boolean;
    err: boolean;
  end;

  -- memory side of one AXI ID
  Read: record
    out: boolean;
    addr: Addr;
    beat: 0..1;
  end;

  -- input buffer entry, owner flags computed in the arrival cycle
  Input: record
    err: boolean;
    seq: Seq;
    v: array[Lane] of boolean;
    addr: array[Lane] of Addr;
    own: array[Lane] of boolean;
  end;

  -- line already held by the pass at the lookup stage
  Hold: record
    held: boolean;
    way: Way;
  end;

  -- pending queue entry
  Pending: record
    err: boolean;
    seq: Seq;
    v: array[Lane] of boolean;
    way: array[Lane] of Way;
    rel: array[Lane] of boolean;
  end;

  -- registered fill beat, drives the bank write
  Beat: record
    v: boolean;
    id: Trk;
    last: boolean;
    err: boolean;
    row: Way;
    addr: Addr;
  end;

var
  -- tag state
  line: array[Way] of Line;
  vptr: Way;
  -- trackers, fill request register, beat register
  trk: array[Trk] of Tracker;
  fr_v: boolean;
  fr_id: Trk;
  rr: Trk;
  fb1: Beat;
  -- input buffer and lookup stage
  buf: array[BufIdx] of Input;
  rd: BufIdx;
  wr: BufIdx;
  bcount: 0..NBUF;
  hold: array[Lane] of Hold;
  -- pending queue credits
  credit: 0..QDEPTH;
  -- cpt_data: pending queue and data banks
  q: array[QIdx] of Pending;
  qcount: 0..QDEPTH;
  bank: array[Way] of Row;
  -- memory and invalidate
  mem: array[Trk] of Read;
  epoch: Epoch;
  -- addresses of the arriving pass, defined only inside a clock
  in_addr: array[Lane] of Addr;
  -- drain check: no new passes, memory answers at once
  drain: boolean;
  stall: 0..MAXSTALL;

function holders(w: Way): 0..MAXREF + QDEPTH + NLANE;
var n: 0..MAXREF + QDEPTH + NLANE;
begin
  n := 0;
  for l: Lane do
    if hold[l].held & hold[l].way = w then n := n + 1; end;
  end;
  for s: QIdx do
    if s < qcount & !q[s].err then
      for l: Lane do
        if q[s].rel[l] & q[s].way[l] = w then n := n + 1; end;
      end;
    end;
  end;
  return n;
end;

-- drop fields that nothing reads again
procedure canon();
begin
  for w: Way do
    if !line[w].hit & !line[w].pend & line[w].cnt = 0 then
      undefine line[w].tag;
      undefine line[w].fep;
      undefine bank[w];
    end;
    if !line[w].pend & line[w].cnt = 0 then
      line[w].err := false;
    end;
  end;
  for t: Trk do
    if !trk[t].busy then
      undefine trk[t].way;
      undefine trk[t].addr;
      trk[t].wait := false;
      trk[t].err := false;
    end;
    if !mem[t].out then
      undefine mem[t].addr;
      mem[t].beat := 0;
    end;
  end;
  if !fr_v then undefine fr_id; end;
  if !fb1.v then
    undefine fb1;
    fb1.v := false;
  end;
  for b: BufIdx do
    if (b + NBUF - rd) % NBUF >= bcount then undefine buf[b]; end;
  end;
  if bcount = 0 then
    rd := 0;
    wr := 0;
  end;
  for l: Lane do
    if !hold[l].held then undefine hold[l].way; end;
  end;
  for s: QIdx do
    if s >= qcount then undefine q[s]; end;
  end;
end;

startstate
begin
  for w: Way do
    line[w].hit := false;
    line[w].pend := false;
    line[w].err := false;
    line[w].cnt := 0;
  end;
  vptr := 0;
  for t: Trk do
    trk[t].busy := false;
    mem[t].out := false;
  end;
  fr_v := false;
  rr := NTRK - 1;
  fb1.v := false;
  rd := 0;
  wr := 0;
  bcount := 0;
  for l: Lane do hold[l].held := false; end;
  credit := QDEPTH;
  qcount := 0;
  epoch := 0;
  undefine in_addr;
  drain := false;
  stall := 0;
  canon();
end;

-- kind 0: no pass, 1: error pass, 3: lines on both lanes (in_addr, equal or not)
-- bid: AXI ID of a returning beat, NTRK for none
procedure clock(kind: 0..3; fr_ready: boolean; bid: 0..NTRK; berr: boolean; inv: boolean);
var
  ep_now: Epoch;
  head: boolean;
  herr: boolean;
  match: array[Lane] of array[Way] of boolean;
  hit_lane: array[Lane] of boolean;
  hit_way: array[Lane] of Way;
  matched: array[Way] of boolean;
  miss: array[Lane] of boolean;
  elig: array[Way] of boolean;
  victim_v: boolean;
  victim: Way;
  trk_v: boolean;
  trk_new: Trk;
  alloc: boolean;
  alloc_lane: Lane;
  resolved: array[Lane] of boolean;
  res_way: array[Lane] of Way;
  all_held: boolean;
  done: boolean;
  accept: boolean;
  in_flight: Seq;
  read: boolean;
  load: boolean;
  pick_v: boolean;
  pick: Trk;
  t: Trk;
  w: Way;
  nl: Pending;
  inc: array[Way] of boolean;
  dec: array[Way] of boolean;
  beat_last: boolean;
begin
  ep_now := epoch;

  -- lookup: lines with hit set and an equal tag
  head := bcount > 0;
  herr := false;
  for l: Lane do
    hit_lane[l] := false;
    miss[l] := false;
    resolved[l] := true;
    undefine hit_way[l];
    undefine res_way[l];
    for x: Way do match[l][x] := false; end;
  end;
  for x: Way do matched[x] := false; end;
  if head then
    herr := buf[rd].err;
    if !herr then
      for l: Lane do
        if buf[rd].own[l] & !hold[l].held then
          for x: Way do
            if line[x].hit & line[x].tag = buf[rd].addr[l] then
              assert isundefined(line[x].fep) | line[x].fep >= ep_now
                "hit on a line fetched before an invalidate";
              match[l][x] := true;
              matched[x] := true;
              hit_lane[l] := true;
              hit_way[l] := x;
            end;
          end;
          miss[l] := !hit_lane[l];
        end;
      end;
    end;
  end;

  -- victim: count zero, pend clear, not matched in this pass, rotating from vptr
  for x: Way do
    elig[x] := line[x].cnt = 0 & !line[x].pend & !matched[x];
  end;
  victim_v := false;
  undefine victim;
  for k: 0..NWAY-1 do
    w := (vptr + k) % NWAY;
    if !victim_v & elig[w] then
      victim_v := true;
      victim := w;
    end;
  end;

  -- lowest free tracker
  trk_v := false;
  undefine trk_new;
  for x: Trk do
    if !trk_v & !trk[x].busy then
      trk_v := true;
      trk_new := x;
    end;
  end;

  -- one allocation per tag bank and cycle, lowest missing lane first
  alloc := false;
  undefine alloc_lane;
  for l: Lane do
    if !alloc & miss[l] & victim_v & trk_v then
      alloc := true;
      alloc_lane := l;
    end;
  end;

  all_held := true;
  if head & !herr then
    for l: Lane do
      if buf[rd].own[l] then
        if hold[l].held then
          res_way[l] := hold[l].way;
        elsif hit_lane[l] then
          res_way[l] := hit_way[l];
        elsif alloc & alloc_lane = l then
          res_way[l] := victim;
        else
          resolved[l] := false;
          all_held := false;
        end;
      end;
    end;
  end;
  done := head & all_held & credit > 0;
  accept := kind != 0 & bcount < NBUF;

  -- cpt_data reads the head pass once no line shows pend, and releases it
  read := qcount > 0;
  if read & !q[0].err then
    for l: Lane do
      if q[0].v[l] & line[q[0].way[l]].pend then read := false; end;
    end;
  end;
  if read then
    assert q[0].seq = 0 "pass left the pending queue out of order";
    if !q[0].err then
      for l: Lane do
        if q[0].v[l] then
          w := q[0].way[l];
          assert !isundefined(line[w].tag) "read of a free line";
          if !line[w].err then
            assert !isundefined(bank[w].a0) & !isundefined(bank[w].a1)
              "read of an unwritten line";
            assert bank[w].a0 = line[w].tag & bank[w].a1 = line[w].tag
              "pass read another line";
          end;
        end;
      end;
    end;
  end;

  -- fill request register, round robin after the last grant
  load := !fr_v | fr_ready;
  pick_v := false;
  undefine pick;
  for k: 1..NTRK do
    t := (rr + k) % NTRK;
    if !pick_v & trk[t].wait then
      pick_v := true;
      pick := t;
    end;
  end;

  -- reference counts: lookups and releases of one cycle both apply
  for x: Way do
    inc[x] := false;
    dec[x] := false;
    for l: Lane do
      if match[l][x] then inc[x] := true; end;
      if read & !q[0].err & q[0].rel[l] & q[0].way[l] = x then dec[x] := true; end;
    end;
  end;

  in_flight := bcount + qcount;

  ---- clock edge ----

  for x: Way do
    if dec[x] then
      assert line[x].cnt > 0 "release of a line whose count is zero";
      line[x].cnt := line[x].cnt - 1;
    end;
    if inc[x] then
      assert line[x].cnt < MAXREF "reference count overflow";
      line[x].cnt := line[x].cnt + 1;
    end;
  end;
  if read then
    assert credit < QDEPTH "credit overflow";
    credit := credit + 1;
  end;

  -- fill beat write; pend clears at the edge of the last bank write
  if fb1.v then
    w := fb1.row;
    if !fb1.last then
      bank[w].a0 := fb1.addr;
      if fb1.err then trk[fb1.id].err := true; end;
    else
      bank[w].a1 := fb1.addr;
      assert line[w].pend "last beat for a line without pend";
      line[w].pend := false;
      if fb1.err | trk[fb1.id].err then
        line[w].err := true;
        line[w].hit := false;
      end;
      trk[fb1.id].busy := false;
    end;
  end;

  -- texel invalidate spares the way allocated in this cycle
  if inv then
    for x: Way do line[x].hit := false; end;
    epoch := epoch + 1;
  end;

  -- allocation
  if alloc then
    assert line[victim].cnt = 0 & !line[victim].pend & !matched[victim] "bad victim";
    line[victim].tag := buf[rd].addr[alloc_lane];
    line[victim].hit := true;
    line[victim].pend := true;
    line[victim].err := false;
    line[victim].cnt := 1;
    undefine line[victim].fep;
    vptr := (victim + 1) % NWAY;
    assert !trk[trk_new].busy "tracker allocated twice";
    trk[trk_new].busy := true;
    trk[trk_new].way := victim;
    trk[trk_new].addr := buf[rd].addr[alloc_lane];
    trk[trk_new].wait := true;
    trk[trk_new].err := false;
  end;

  -- fill request handshake and reload
  if fr_v & fr_ready then
    assert !mem[fr_id].out "fill request on an ID with a read outstanding";
    mem[fr_id].out := true;
    mem[fr_id].addr := trk[fr_id].addr;
    mem[fr_id].beat := 0;
    line[trk[fr_id].way].fep := ep_now;
  end;
  if load then
    fr_v := pick_v;
    if pick_v then
      fr_id := pick;
      trk[pick].wait := false;
      rr := pick;
    end;
  end;

  -- beat capture, row looked up by ID
  if bid < NTRK then
    assert trk[bid].busy "beat for a free tracker";
    beat_last := mem[bid].beat = 1;
    fb1.v := true;
    fb1.id := bid;
    fb1.last := beat_last;
    fb1.err := berr;
    fb1.row := trk[bid].way;
    fb1.addr := mem[bid].addr;
    if beat_last then
      mem[bid].out := false;
    else
      mem[bid].beat := 1;
    end;
  else
    fb1.v := false;
  end;

  -- pending queue pop
  if read then
    for s: QIdx do
      if s + 1 < qcount then q[s] := q[s + 1]; end;
    end;
    qcount := qcount - 1;
  end;
  -- pending queue write; cpt_data may read it in the next cycle
  if done then
    assert credit > 0 "write without a credit";
    credit := credit - 1;
    undefine nl;
    nl.err := herr;
    nl.seq := buf[rd].seq;
    for l: Lane do
      nl.v[l] := false;
      nl.rel[l] := false;
      if !herr & buf[rd].v[l] then
        nl.v[l] := true;
        nl.rel[l] := buf[rd].own[l];
        nl.way[l] := (buf[rd].own[l] ? res_way[l] : res_way[0]);
        assert line[nl.way[l]].tag = buf[rd].addr[l] "pass resolved to another line";
      end;
    end;
    assert qcount < QDEPTH "pending queue overflow";
    q[qcount] := nl;
    qcount := qcount + 1;
  end;

  -- lines held at the lookup stage
  for l: Lane do
    if done then
      hold[l].held := false;
    elsif !hold[l].held & head & !herr & buf[rd].own[l] & resolved[l] then
      hold[l].held := true;
      hold[l].way := res_way[l];
    end;
  end;

  -- input buffer
  if done then
    rd := (rd + 1) % NBUF;
    bcount := bcount - 1;
  end;
  if accept then
    undefine buf[wr];
    buf[wr].err := kind = 1;
    buf[wr].seq := in_flight;
    for l: Lane do
      buf[wr].v[l] := false;
      buf[wr].own[l] := false;
    end;
    if kind >= 2 then
      buf[wr].v[0] := true;
      buf[wr].addr[0] := in_addr[0];
      buf[wr].own[0] := true;
    end;
    if kind = 3 then
      buf[wr].v[1] := true;
      buf[wr].addr[1] := in_addr[1];
      buf[wr].own[1] := in_addr[0] != in_addr[1];
    end;
    wr := (wr + 1) % NBUF;
    bcount := bcount + 1;
  end;

  -- sequence numbers count from the next pass to leave the pending queue
  if read then
    for b: BufIdx do
      if (b + NBUF - rd) % NBUF < bcount then buf[b].seq := buf[b].seq - 1; end;
    end;
    for s: QIdx do
      if s < qcount then q[s].seq := q[s].seq - 1; end;
    end;
  end;

  if drain then
    if alloc | done | read | (fr_v & fr_ready) | bid < NTRK | fb1.v |
       exists x: Way do inc[x] end then
      stall := 0;
    elsif stall < MAXSTALL then
      stall := stall + 1;
    end;
  end;

  canon();
end;

-- environment: a beat on an outstanding ID (with or without error), fr_ready,
-- an invalidate pulse and an arriving pass
ruleset fr_ready: boolean; beat: 0..2 * NTRK; inv: boolean do
  rule "clock, no pass"
    !drain & (beat = 0 | mem[(beat - 1) % NTRK].out) & (!inv | epoch < MAXINV)
  ==>
  begin
    clock(0, fr_ready, (beat = 0 ? NTRK : (beat - 1) % NTRK), beat > NTRK, inv);
  end;

  rule "clock, error pass"
    !drain & (beat = 0 | mem[(beat - 1) % NTRK].out) & (!inv | epoch < MAXINV)
  ==>
  begin
    clock(1, fr_ready, (beat = 0 ? NTRK : (beat - 1) % NTRK), beat > NTRK, inv);
  end;

  ruleset a0: Addr; a1: Addr do
    rule "clock, pass on both lanes"
      !drain & (beat = 0 | mem[(beat - 1) % NTRK].out) & (!inv | epoch < MAXINV)
    ==>
    begin
      in_addr[0] := a0;
      in_addr[1] := a1;
      clock(3, fr_ready, (beat = 0 ? NTRK : (beat - 1) % NTRK), beat > NTRK, inv);
      undefine in_addr;
    end;
  end;
end;

-- drain: memory answers the lowest outstanding ID in every cycle, without error
rule "start draining"
  !drain
==>
begin
  drain := true;
  stall := 0;
end;

rule "clock, draining"
  drain
==>
var id: 0..NTRK;
begin
  id := NTRK;
  for t: Trk do
    if id = NTRK & mem[t].out then id := t; end;
  end;
  clock(0, true, id, false, false);
  if bcount = 0 & qcount = 0 & !(exists t: Trk do trk[t].busy end) then
    drain := false;
    stall := 0;
  end;
end;

-- ownership
invariant "count equals the references held"
  forall x: Way do line[x].cnt = holders(x) end;

invariant "held lines keep their tag"
  forall l: Lane do
    !hold[l].held |
    (!isundefined(line[hold[l].way].tag) & line[hold[l].way].tag = buf[rd].addr[l])
  end;

invariant "pend set exactly while one tracker fills the way"
  (forall x: Way do
    line[x].pend = exists t: Trk do trk[t].busy & trk[t].way = x end
  end) &
  (forall t: Trk do
    forall u: Trk do t = u | !trk[t].busy | !trk[u].busy | trk[t].way != trk[u].way end
  end);

invariant "a pending line is referenced"
  forall x: Way do !line[x].pend | line[x].cnt > 0 end;

invariant "a failed line never hits"
  forall x: Way do !line[x].err | !line[x].hit end;

invariant "one hit way per address"
  forall x: Way do
    forall y: Way do
      x = y | !line[x].hit | !line[y].hit | line[x].tag != line[y].tag
    end
  end;

invariant "no read outstanding on a free tracker"
  forall t: Trk do !mem[t].out | trk[t].busy end;

invariant "credits account for every written pass"
  credit + qcount = QDEPTH;

-- progress: while draining, something moves at least every MAXSTALL cycles
-- until all passes are complete; events are finite, so everything drains
invariant "draining makes progress"
  !drain | stall < MAXSTALL |
  (bcount = 0 & qcount = 0 & !(exists t: Trk do trk[t].busy end));
