-- cpt_tag lookup and update stage, cycle by cycle
-- one rule firing is one clock: every register is updated from the old state
-- two tag banks of one set share one tracker pool

const
  NTB: 2;
  NWAY: 2;
  -- ways in use in the last tag bank, fewer to keep the state space small
  NWAY_LAST: 1;
  NADDR: 2;
  NTRK: 2;
  -- allocations per cycle, each tag bank at most one
  NFILL: 2;
  -- lane l looks up tag bank l
  NLANE: NTB;
  NBUF: 1;
  QDEPTH: 1;
  MAXINV: 1;
  -- the pending queue holds QDEPTH passes, the lookup stage one more
  MAXREF: QDEPTH + 1;
  -- passes in flight: input buffer and pending queue
  MAXSEQ: NBUF + QDEPTH;
  -- cycles without progress while draining
  MAXSTALL: 6;
  -- fill errors are left to the message model, because with them the state space
  -- grows about fourfold and the run passes five minutes
  FILL_ERRORS: false;
  -- false drops the fill write stage from the issue rule, which must give a read error
  DATA_STAGE_WAIT: true;

type
  Tb: 0..NTB-1;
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
    tb: Tb;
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

  -- input buffer entry, owner flags computed in the arrival cycle; each lane
  -- names at most one line, in tag bank tb
  Input: record
    err: boolean;
    seq: Seq;
    v: array[Lane] of boolean;
    tb: array[Lane] of Tb;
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
    tb: array[Lane] of Tb;
    way: array[Lane] of Way;
    rel: array[Lane] of boolean;
  end;

  -- registered fill beat of cpt_tag. the beat's address is checked against the line
  -- at capture, and the line keeps its tag until the bank write, so neither the beat
  -- register nor the write stage carries it
  Beat: record
    v: boolean;
    id: Trk;
    last: boolean;
    err: boolean;
    tb: Tb;
    row: Way;
  end;

  -- fill write stage of cpt_data, drives the bank write one cycle after the beat register.
  -- only the last beat is staged here: the first beat lands while pend is still set, so
  -- no read can see it either way, and staging it too doubled the state space
  Write: record
    v: boolean;
    tb: Tb;
    row: Way;
  end;

var
  -- tag state
  line: array[Tb] of array[Way] of Line;
  vptr: array[Tb] of Way;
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
  bank: array[Tb] of array[Way] of Row;
  dw: Write;
  -- memory and invalidate
  mem: array[Trk] of Read;
  epoch: Epoch;
  -- lines of the arriving pass, defined only inside a clock
  in_v: array[Lane] of boolean;
  in_tb: array[Lane] of Tb;
  in_addr: array[Lane] of Addr;
  -- drain check: no new passes, memory answers at once
  drain: boolean;
  stall: 0..MAXSTALL;

function holders(b: Tb; w: Way): 0..MAXREF + QDEPTH + NLANE;
var n: 0..MAXREF + QDEPTH + NLANE;
begin
  n := 0;
  for l: Lane do
    if hold[l].held & buf[rd].tb[l] = b & hold[l].way = w then n := n + 1; end;
  end;
  for s: QIdx do
    if s < qcount & !q[s].err then
      for l: Lane do
        if q[s].rel[l] & q[s].tb[l] = b & q[s].way[l] = w then n := n + 1; end;
      end;
    end;
  end;
  return n;
end;

-- drop fields that nothing reads again
procedure canon();
begin
  for b: Tb do
    for w: Way do
      if !line[b][w].hit & !line[b][w].pend & line[b][w].cnt = 0 then
        undefine line[b][w].tag;
        undefine line[b][w].fep;
        undefine bank[b][w];
      end;
      if !line[b][w].pend & line[b][w].cnt = 0 then
        line[b][w].err := false;
      end;
    end;
  end;
  for t: Trk do
    if !trk[t].busy then
      undefine trk[t].tb;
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
  if !dw.v then
    undefine dw;
    dw.v := false;
  end;
  for x: BufIdx do
    if (x + NBUF - rd) % NBUF >= bcount then undefine buf[x]; end;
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
  for b: Tb do
    for w: Way do
      line[b][w].hit := false;
      line[b][w].pend := false;
      line[b][w].err := false;
      line[b][w].cnt := 0;
    end;
    vptr[b] := 0;
  end;
  for t: Trk do
    trk[t].busy := false;
    mem[t].out := false;
  end;
  fr_v := false;
  rr := NTRK - 1;
  fb1.v := false;
  dw.v := false;
  rd := 0;
  wr := 0;
  bcount := 0;
  for l: Lane do hold[l].held := false; end;
  credit := QDEPTH;
  qcount := 0;
  epoch := 0;
  undefine in_v;
  undefine in_tb;
  undefine in_addr;
  drain := false;
  stall := 0;
  canon();
end;

-- kind 0: no pass, 1: error pass, 3: lines on the lanes with in_v set (in_tb, in_addr)
-- bid: AXI ID of a returning beat, NTRK for none
procedure clock(kind: 0..3; fr_ready: boolean; bid: 0..NTRK; berr: boolean; inv: boolean);
var
  ep_now: Epoch;
  head: boolean;
  herr: boolean;
  match: array[Lane] of array[Way] of boolean;
  hit_lane: array[Lane] of boolean;
  hit_way: array[Lane] of Way;
  matched: array[Tb] of array[Way] of boolean;
  miss: array[Lane] of boolean;
  elig: array[Way] of boolean;
  victim_v: array[Tb] of boolean;
  victim: array[Tb] of Way;
  offer: array[Tb] of boolean;
  offer_lane: array[Tb] of Lane;
  rank: 0..NTB;
  free_n: 0..NTRK;
  free_id: array[0..NTRK-1] of Trk;
  grant: array[Tb] of boolean;
  grant_trk: array[Tb] of Trk;
  granted: array[Lane] of boolean;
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
  b: Tb;
  nl: Pending;
  inc: array[Tb] of array[Way] of boolean;
  dec: array[Tb] of array[Way] of boolean;
  beat_last: boolean;
  allocs: 0..NTB;
begin
  ep_now := epoch;

  -- lookup: lines of the lane's tag bank with hit set and an equal tag
  head := bcount > 0;
  herr := false;
  for l: Lane do
    hit_lane[l] := false;
    miss[l] := false;
    granted[l] := false;
    resolved[l] := true;
    undefine hit_way[l];
    undefine res_way[l];
    for x: Way do match[l][x] := false; end;
  end;
  for c: Tb do
    for x: Way do matched[c][x] := false; end;
  end;
  if head then
    herr := buf[rd].err;
    if !herr then
      for l: Lane do
        if buf[rd].own[l] & !hold[l].held then
          b := buf[rd].tb[l];
          for x: Way do
            if line[b][x].hit & line[b][x].tag = buf[rd].addr[l] then
              assert isundefined(line[b][x].fep) | line[b][x].fep >= ep_now
                "hit on a line fetched before an invalidate";
              match[l][x] := true;
              matched[b][x] := true;
              hit_lane[l] := true;
              hit_way[l] := x;
            end;
          end;
          miss[l] := !hit_lane[l];
        end;
      end;
    end;
  end;

  -- victim per tag bank: count zero, pend clear, not matched in this pass, rotating from vptr
  for c: Tb do
    for x: Way do
      elig[x] := line[c][x].cnt = 0 & !line[c][x].pend & !matched[c][x] & (c < NTB - 1 | x < NWAY_LAST);
    end;
    victim_v[c] := false;
    undefine victim[c];
    for k: 0..NWAY-1 do
      w := (vptr[c] + k) % NWAY;
      if !victim_v[c] & elig[w] then
        victim_v[c] := true;
        victim[c] := w;
      end;
    end;
  end;

  -- lowest free trackers, in order
  free_n := 0;
  undefine free_id;
  for x: Trk do
    if !trk[x].busy then
      free_id[free_n] := x;
      free_n := free_n + 1;
    end;
  end;

  -- each tag bank offers its lowest missing lane with a victim; the first NFILL
  -- offers in tag bank order take the lowest free trackers in turn
  rank := 0;
  allocs := 0;
  for c: Tb do
    offer[c] := false;
    undefine offer_lane[c];
    grant[c] := false;
    undefine grant_trk[c];
    for l: Lane do
      if !offer[c] & miss[l] & buf[rd].tb[l] = c & victim_v[c] then
        offer[c] := true;
        offer_lane[c] := l;
      end;
    end;
    if offer[c] then
      if rank < NFILL & rank < free_n then
        grant[c] := true;
        grant_trk[c] := free_id[rank];
        granted[offer_lane[c]] := true;
        allocs := allocs + 1;
      end;
      rank := rank + 1;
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
        elsif granted[l] then
          res_way[l] := victim[buf[rd].tb[l]];
        else
          resolved[l] := false;
          all_held := false;
        end;
      end;
    end;
  end;
  done := head & all_held & credit > 0;
  accept := kind != 0 & bcount < NBUF;

  -- cpt_data reads the head pass once no line shows pend or sits in its fill write stage,
  -- and releases it
  read := qcount > 0;
  if read & !q[0].err then
    for l: Lane do
      if q[0].v[l] & line[q[0].tb[l]][q[0].way[l]].pend then read := false; end;
      if q[0].v[l] & DATA_STAGE_WAIT & dw.v & dw.tb = q[0].tb[l] & dw.row = q[0].way[l] then
        read := false;
      end;
    end;
  end;
  if read then
    assert q[0].seq = 0 "pass left the pending queue out of order";
    if !q[0].err then
      for l: Lane do
        if q[0].v[l] then
          b := q[0].tb[l];
          w := q[0].way[l];
          assert !isundefined(line[b][w].tag) "read of a free line";
          if !line[b][w].err then
            assert !isundefined(bank[b][w].a0) & !isundefined(bank[b][w].a1)
              "read of an unwritten line";
            assert bank[b][w].a0 = line[b][w].tag & bank[b][w].a1 = line[b][w].tag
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
  for c: Tb do
    for x: Way do
      inc[c][x] := false;
      dec[c][x] := false;
      for l: Lane do
        if match[l][x] & buf[rd].tb[l] = c then inc[c][x] := true; end;
        if read & !q[0].err & q[0].rel[l] & q[0].tb[l] = c & q[0].way[l] = x then dec[c][x] := true; end;
      end;
    end;
  end;

  in_flight := bcount + qcount;

  ---- clock edge ----

  for c: Tb do
    for x: Way do
      if dec[c][x] then
        assert line[c][x].cnt > 0 "release of a line whose count is zero";
        line[c][x].cnt := line[c][x].cnt - 1;
      end;
      if inc[c][x] then
        assert line[c][x].cnt < MAXREF "reference count overflow";
        line[c][x].cnt := line[c][x].cnt + 1;
      end;
    end;
  end;
  if read then
    assert credit < QDEPTH "credit overflow";
    credit := credit + 1;
  end;

  -- bank write of the last beat from the fill write stage of cpt_data
  if dw.v then
    assert !isundefined(line[dw.tb][dw.row].tag) "bank write to a free line";
    bank[dw.tb][dw.row].a1 := line[dw.tb][dw.row].tag;
  end;

  -- first beat to the bank, last beat into the write stage; pend clears as the last beat
  -- enters it
  dw.v := false;
  if fb1.v then
    b := fb1.tb;
    w := fb1.row;
    if !fb1.last then
      bank[b][w].a0 := line[b][w].tag;
      if fb1.err then trk[fb1.id].err := true; end;
    else
      dw.v := true;
      dw.tb := b;
      dw.row := w;
      assert line[b][w].pend "last beat for a line without pend";
      line[b][w].pend := false;
      if fb1.err | trk[fb1.id].err then
        line[b][w].err := true;
        line[b][w].hit := false;
      end;
      trk[fb1.id].busy := false;
    end;
  end;

  -- texel invalidate spares the ways allocated in this cycle
  if inv then
    for c: Tb do
      for x: Way do line[c][x].hit := false; end;
    end;
    epoch := epoch + 1;
  end;

  -- allocations, at most one per tag bank
  for c: Tb do
    if grant[c] then
      w := victim[c];
      assert line[c][w].cnt = 0 & !line[c][w].pend & !matched[c][w] "bad victim";
      line[c][w].tag := buf[rd].addr[offer_lane[c]];
      line[c][w].hit := true;
      line[c][w].pend := true;
      line[c][w].err := false;
      line[c][w].cnt := 1;
      undefine line[c][w].fep;
      vptr[c] := (w + 1) % NWAY;
      t := grant_trk[c];
      assert !trk[t].busy "tracker allocated twice";
      trk[t].busy := true;
      trk[t].tb := c;
      trk[t].way := w;
      trk[t].addr := buf[rd].addr[offer_lane[c]];
      trk[t].wait := true;
      trk[t].err := false;
    end;
  end;

  -- fill request handshake and reload
  if fr_v & fr_ready then
    assert !mem[fr_id].out "fill request on an ID with a read outstanding";
    mem[fr_id].out := true;
    mem[fr_id].addr := trk[fr_id].addr;
    mem[fr_id].beat := 0;
    line[trk[fr_id].tb][trk[fr_id].way].fep := ep_now;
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
    fb1.tb := trk[bid].tb;
    fb1.row := trk[bid].way;
    assert line[trk[bid].tb][trk[bid].way].pend &
      line[trk[bid].tb][trk[bid].way].tag = mem[bid].addr "beat of another line's read";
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
        nl.tb[l] := buf[rd].tb[l];
        nl.way[l] := (buf[rd].own[l] ? res_way[l] : res_way[0]);
        assert line[nl.tb[l]][nl.way[l]].tag = buf[rd].addr[l] "pass resolved to another line";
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
    if kind = 3 then
      for l: Lane do
        if in_v[l] then
          buf[wr].v[l] := true;
          buf[wr].tb[l] := in_tb[l];
          buf[wr].addr[l] := in_addr[l];
        end;
      end;
      buf[wr].own[0] := in_v[0];
      buf[wr].own[1] := in_v[1] & (!in_v[0] | in_tb[0] != in_tb[1] | in_addr[0] != in_addr[1]);
    end;
    wr := (wr + 1) % NBUF;
    bcount := bcount + 1;
  end;

  -- sequence numbers count from the next pass to leave the pending queue
  if read then
    for x: BufIdx do
      if (x + NBUF - rd) % NBUF < bcount then buf[x].seq := buf[x].seq - 1; end;
    end;
    for s: QIdx do
      if s < qcount then q[s].seq := q[s].seq - 1; end;
    end;
  end;

  if drain then
    if allocs > 0 | done | read | (fr_v & fr_ready) | bid < NTRK | fb1.v | dw.v |
       exists c: Tb do exists x: Way do inc[c][x] end end then
      stall := 0;
    elsif stall < MAXSTALL then
      stall := stall + 1;
    end;
  end;

  canon();
end;

-- environment: a beat on an outstanding ID (with an error when FILL_ERRORS is set),
-- fr_ready, an invalidate pulse and an arriving pass
ruleset fr_ready: boolean; beat: 0..(FILL_ERRORS ? 2 * NTRK : NTRK); inv: boolean do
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

  -- lane l names its line in tag bank l, so a pass with both lanes looks up
  -- two tag banks, as a corner-placed footprint does
  ruleset shape: 1..3; a0: Addr; a1: Addr do
    rule "clock, pass with lines"
      !drain & (beat = 0 | mem[(beat - 1) % NTRK].out) & (!inv | epoch < MAXINV) &
      (shape = 3 | (shape = 1 ? a1 = a0 : a0 = a1))
    ==>
    begin
      in_v[0] := shape != 2;
      in_v[1] := shape != 1;
      for l: Lane do in_tb[l] := l; end;
      in_addr[0] := a0;
      in_addr[1] := a1;
      clock(3, fr_ready, (beat = 0 ? NTRK : (beat - 1) % NTRK), beat > NTRK, inv);
      undefine in_v;
      undefine in_tb;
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
  forall b: Tb do forall x: Way do line[b][x].cnt = holders(b, x) end end;

invariant "held lines keep their tag"
  forall l: Lane do
    !hold[l].held |
    (!isundefined(line[buf[rd].tb[l]][hold[l].way].tag) &
     line[buf[rd].tb[l]][hold[l].way].tag = buf[rd].addr[l])
  end;

invariant "pend set exactly while one tracker fills the line"
  (forall b: Tb do forall x: Way do
    line[b][x].pend = exists t: Trk do trk[t].busy & trk[t].tb = b & trk[t].way = x end
  end end) &
  (forall t: Trk do
    forall u: Trk do
      t = u | !trk[t].busy | !trk[u].busy | trk[t].tb != trk[u].tb | trk[t].way != trk[u].way
    end
  end);

invariant "a pending line is referenced"
  forall b: Tb do forall x: Way do !line[b][x].pend | line[b][x].cnt > 0 end end;

invariant "a failed line never hits"
  forall b: Tb do forall x: Way do !line[b][x].err | !line[b][x].hit end end;

-- copies of one address in different tag banks are allowed, two in one tag bank are not
invariant "one hit way per address and tag bank"
  forall b: Tb do forall x: Way do
    forall y: Way do
      x = y | !line[b][x].hit | !line[b][y].hit | line[b][x].tag != line[b][y].tag
    end
  end end;

invariant "no read outstanding on a free tracker"
  forall t: Trk do !mem[t].out | trk[t].busy end;

invariant "credits account for every written pass"
  credit + qcount = QDEPTH;

-- progress: while draining, something moves at least every MAXSTALL cycles
-- until all passes are complete; events are finite, so everything drains
invariant "draining makes progress"
  !drain | stall < MAXSTALL |
  (bcount = 0 & qcount = 0 & !(exists t: Trk do trk[t].busy end));
