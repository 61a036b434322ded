-- sizes
const
  SegWords: 4;
  NumFixed: 3;
  NumSegs: 6;
  PoolFirst: 3;
  PoolLast: 4;
  RingSeg: 5;
  VposMod: 16;
  FixMod: 8;
  MaxWords: 3;
  BeMin: 2;
  BeMax: 3;
  SchedMax: 3;
  NumDesc: 2;
  ThresholdNum: 717;
  ThresholdDen: 1024;

-- features and rule variants
  UseBest: true;
  UseSecond: true;
  UseSched: true;
  UseRing: true;
  UsePool: true;
  RoomFixedOnly: true;
  ReleaseAtHeader: true;
  DoneAtReservationEnd: true;

type
  port_t: 0..1;
  out_t: 0..1;
  queue_t: 0..3;
  seg_t: 0..NumSegs-1;
  off_t: 0..SegWords;
  vpos_t: 0..VposMod-1;
  fix_t: 0..FixMod-1;
  words_t: 0..MaxWords;
  desc_t: 0..NumDesc-1;
  ctx_t: 0..3;
  count_t: 0..VposMod;

  status_e: enum { RsvOk, RsvQueueFull, RsvPoolFull, RsvRingDrop };
  ctx_e: enum { CtxIdle, CtxWait, CtxActive, CtxRewrite, CtxDone };
  ref_e: enum { RefNone, RefPending, RefWritten };
  egress_e: enum { EgIdle, EgBest, EgRing, EgSched };

  word_r: record
    held: boolean;
    queue: queue_t;
    vpos: vpos_t;
    written: boolean;
    read: boolean;
    open: boolean;
    rsv_words: words_t;
    len_words: words_t;
    mcref: boolean;
    ring_vpos: vpos_t;
    desc: desc_t;
  end;

  detour_r: record
    valid: boolean;
    leave_vpos: vpos_t;
    first: seg_t;
    return_off: off_t;
  end;

  queue_r: record
    rsv_vpos: vpos_t;
    release: vpos_t;
    rsv_seg: seg_t;
    rsv_off: off_t;
    fix_rsv: fix_t;
    fix_release: fix_t;
    detour: array [0..1] of detour_r;
  end;

  request_r: record
    valid: boolean;
    dest: array [out_t] of boolean;
    words: words_t;
    len_words: words_t;
  end;

  ctx_r: record
    state: ctx_e;
    multicast: boolean;
    queue: queue_t;
    base: vpos_t;
    next: vpos_t;
    words: words_t;
    len_words: words_t;
    seg: seg_t;
    off: off_t;
    cont_seg: seg_t;
    cont_off: off_t;
    ref_state: array [out_t] of ref_e;
    ref_vpos: array [out_t] of vpos_t;
    ref_seg: array [out_t] of seg_t;
    ref_off: array [out_t] of off_t;
    desc: desc_t;
  end;

  egress_r: record
    state: egress_e;
    read_vpos: vpos_t;
    read_seg: seg_t;
    read_off: off_t;
    index: words_t;
    rsv_words: words_t;
    len_words: words_t;
    final: boolean;
    fix_count: words_t;
    ring_vpos: vpos_t;
    desc: desc_t;
    sched_read: vpos_t;
  end;

  desc_r: record
    valid: boolean;
    base: vpos_t;
    words: words_t;
    pending: array [out_t] of boolean;
  end;

var
  mem: array [seg_t] of array [0..SegWords-1] of word_r;
  queue: array [queue_t] of queue_r;
  seg_owned: array [seg_t] of boolean;
  seg_owner: array [seg_t] of queue_t;
  seg_link: array [seg_t] of seg_t;
  ctx: array [ctx_t] of ctx_r;
  older: array [ctx_t] of array [ctx_t] of boolean;
  be_request: array [port_t] of request_r;
  sched_request: array [port_t] of request_r;
  egress: array [out_t] of egress_r;
  desc: array [desc_t] of desc_r;
  desc_head: desc_t;
  desc_count: 0..NumDesc;

-- vpos arithmetic
function dist(from: vpos_t; upto: vpos_t): count_t;
begin
  return (upto + VposMod - from) % VposMod;
end;

function vadd(v: vpos_t; n: count_t): vpos_t;
begin
  return (v + n) % VposMod;
end;

function bank_of(s: seg_t; o: off_t): 0..2*NumSegs-1;
begin
  return s * 2 + (o % 2);
end;

function ring_q(): queue_t;
begin
  return 3;
end;

function sched_q(): queue_t;
begin
  return 2;
end;

function pool_held(q: queue_t): 0..2;
var n: 0..2;
begin
  n := 0;
  for s: seg_t do
    if s >= PoolFirst & s <= PoolLast & seg_owned[s] & seg_owner[s] = q then
      n := n + 1;
    end;
  end;
  return n;
end;

function free_pool(): boolean;
begin
  return exists s: seg_t do s >= PoolFirst & s <= PoolLast & !seg_owned[s] endexists;
end;

function detour_count(q: queue_t): 0..2;
begin
  if queue[q].detour[1].valid then return 2;
  elsif queue[q].detour[0].valid then return 1;
  else return 0;
  end;
end;

-- frontier
function outstanding(q: queue_t; c: ctx_t; var v: vpos_t): boolean;
begin
  if ctx[c].state = CtxIdle | ctx[c].state = CtxWait then
    return false;
  end;
  if ctx[c].multicast then
    if q = ring_q() then
      v := ctx[c].next;
      return true;
    end;
    if q < 2 & ctx[c].ref_state[q] = RefPending then
      v := ctx[c].ref_vpos[q];
      return true;
    end;
    return false;
  end;
  if ctx[c].queue = q then
    v := ctx[c].next;
    return true;
  end;
  return false;
end;

function frontier(q: queue_t): vpos_t;
var best: vpos_t; found: boolean; v: vpos_t;
begin
  found := false;
  best := queue[q].rsv_vpos;
  for c: ctx_t do
    if outstanding(q, c, v) then
      if !found | dist(queue[q].release, v) < dist(queue[q].release, best) then
        best := v;
      end;
      found := true;
    end;
  end;
  return best;
end;

function head_writer(q: queue_t; base: vpos_t; var c0: ctx_t): boolean;
begin
  for c: ctx_t do
    if c >= 2 & ctx[c].state != CtxIdle & ctx[c].state != CtxWait & ctx[c].base = base then
      c0 := c;
      return true;
    end;
  end;
  return false;
end;

function head_known(q: queue_t; base: vpos_t): boolean;
var c: ctx_t;
begin
  if head_writer(q, base, c) then
    return ctx[c].state = CtxDone;
  end;
  return true;
end;

-- ownership
procedure claim(q: queue_t; s: seg_t; o: off_t; v: vpos_t);
begin
  assert o < SegWords "claim past segment end";
  if s >= PoolFirst & s <= PoolLast then
    assert seg_owned[s] & seg_owner[s] = q "reservation in a pool segment the queue does not own";
  end;
  assert !mem[s][o].held "reservation overwrites a word that is not yet released";
  mem[s][o].held := true;
  mem[s][o].queue := q;
  mem[s][o].vpos := v;
  mem[s][o].written := false;
  mem[s][o].read := false;
end;

procedure free_word(s: seg_t; o: 0..SegWords-1);
begin
  undefine mem[s][o];
  mem[s][o].held := false;
end;

procedure release_range(q: queue_t; from: vpos_t; n: count_t);
begin
  for s: seg_t do
    for o: 0..SegWords-1 do
      if mem[s][o].held & mem[s][o].queue = q & dist(from, mem[s][o].vpos) < n then
        free_word(s, o);
      end;
    end;
  end;
end;

procedure claim_run(q: queue_t; v: vpos_t; n: words_t; s: seg_t; o: off_t; cs: seg_t; co: off_t);
var seg: seg_t; off: off_t;
begin
  seg := s;
  off := o;
  for k: 0..MaxWords-1 do
    if k < n then
      if off = SegWords then
        seg := cs;
        off := co;
      end;
      claim(q, seg, off, vadd(v, k));
      if seg < NumFixed then
        off := (off + 1) % SegWords;
      else
        off := off + 1;
      end;
    end;
  end;
end;

procedure grant_segment(q: queue_t; var s: seg_t);
var done: boolean;
begin
  done := false;
  for p: seg_t do
    if !done & p >= PoolFirst & p <= PoolLast & !seg_owned[p] then
      s := p;
      done := true;
    end;
  end;
  assert done "no free pool segment";
  seg_owned[s] := true;
  seg_owner[s] := q;
  undefine seg_link[s];
end;

-- pending write of a context
function write_target(c: ctx_t; var s: seg_t; var o: off_t): boolean;
begin
  switch ctx[c].state
  case CtxActive, CtxRewrite:
    if ctx[c].multicast then
      for d: out_t do
        if ctx[c].ref_state[d] = RefPending then
          s := ctx[c].ref_seg[d];
          o := ctx[c].ref_off[d];
          return true;
        end;
      end;
      s := RingSeg;
      o := ctx[c].next % SegWords;
      return true;
    end;
    if ctx[c].state = CtxRewrite then
      s := sched_q();
      o := ctx[c].base % SegWords;
      return true;
    end;
    if ctx[c].off = SegWords then
      s := ctx[c].cont_seg;
      o := ctx[c].cont_off;
    else
      s := ctx[c].seg;
      o := ctx[c].off;
    end;
    return true;
  else
    return false;
  endswitch;
end;

procedure release_segment(s: seg_t);
var ts: seg_t; tw: off_t;
begin
  for c: ctx_t do
    if write_target(c, ts, tw) then
      assert ts != s "pool segment released under a pending write";
    end;
  end;
  for o: 0..SegWords-1 do
    assert !mem[s][o].held | mem[s][o].read "pool segment released with an unread word";
    free_word(s, o);
  end;
  seg_owned[s] := false;
  undefine seg_owner[s];
  undefine seg_link[s];
end;

-- best-effort placement
procedure place(q: out_t; n: words_t; var status: status_e;
                var s: seg_t; var o: off_t; var cs: seg_t; var co: off_t);
var occupancy: count_t; capacity: count_t; fix_free: count_t; above: boolean;
    room: off_t; rest: words_t; fits: boolean; fresh: seg_t; base: vpos_t;
    crossing: boolean;
begin
  occupancy := dist(queue[q].release, queue[q].rsv_vpos);
  capacity := SegWords * (1 + pool_held(q));
  above := occupancy * ThresholdDen > ThresholdNum * capacity;
  fix_free := SegWords - (queue[q].fix_rsv + FixMod - queue[q].fix_release) % FixMod;
  base := queue[q].rsv_vpos;
  s := queue[q].rsv_seg;
  o := SegWords;
  undefine cs;
  undefine co;
  crossing := false;
  status := RsvOk;

  if queue[q].rsv_seg = q then
    -- in the fixed segment
    if RoomFixedOnly then
      fits := n <= fix_free;
    else
      fits := n <= capacity - occupancy;
    end;
    if UsePool & above & free_pool() & detour_count(q) < 2 then
      grant_segment(q, fresh);
      queue[q].detour[detour_count(q)].valid := true;
      queue[q].detour[detour_count(q) - 1].leave_vpos := base;
      queue[q].detour[detour_count(q) - 1].first := fresh;
      queue[q].detour[detour_count(q) - 1].return_off := queue[q].fix_rsv % SegWords;
      s := fresh;
      o := 0;
      queue[q].rsv_seg := fresh;
      queue[q].rsv_off := n;
    elsif fits then
      s := q;
      o := queue[q].fix_rsv % SegWords;
      queue[q].fix_rsv := (queue[q].fix_rsv + n) % FixMod;
    elsif above & !free_pool() then
      status := RsvPoolFull;
    else
      status := RsvQueueFull;
    end;
  else
    -- in a pool segment
    room := SegWords - queue[q].rsv_off;
    if n <= room then
      o := queue[q].rsv_off;
      queue[q].rsv_off := queue[q].rsv_off + n;
    else
      rest := n - room;
      if RoomFixedOnly then
        fits := rest <= fix_free;
      else
        fits := n <= capacity - occupancy;
      end;
      if above & free_pool() then
        grant_segment(q, fresh);
        seg_link[queue[q].rsv_seg] := fresh;
        o := queue[q].rsv_off;
        cs := fresh;
        co := 0;
        crossing := true;
        queue[q].rsv_seg := fresh;
        queue[q].rsv_off := rest;
      elsif fits then
        seg_link[queue[q].rsv_seg] := q;
        o := queue[q].rsv_off;
        cs := q;
        co := queue[q].fix_rsv % SegWords;
        crossing := true;
        queue[q].rsv_seg := q;
        undefine queue[q].rsv_off;
        queue[q].fix_rsv := (queue[q].fix_rsv + rest) % FixMod;
      elsif above then
        status := RsvPoolFull;
      else
        status := RsvQueueFull;
      end;
    end;
  end;

  if status = RsvOk then
    if crossing then
      claim_run(q, base, n, s, o, cs, co);
    else
      claim_run(q, base, n, s, o, s, 0);
    end;
    queue[q].rsv_vpos := vadd(base, n);
    if o = SegWords then
      s := cs;
      o := co;
      crossing := false;
    end;
  else
    undefine s;
    undefine o;
  end;
  if status != RsvOk | !crossing then
    undefine cs;
    undefine co;
  end;
end;

procedure make_youngest(c: ctx_t);
begin
  for d: ctx_t do
    older[c][d] := false;
    older[d][c] := ctx[d].state != CtxIdle & ctx[d].state != CtxWait & d != c;
  end;
end;

procedure retire(c: ctx_t);
begin
  undefine ctx[c];
  ctx[c].state := CtxIdle;
  for d: ctx_t do
    older[c][d] := false;
    older[d][c] := false;
  end;
end;

function write_queue(c: ctx_t): queue_t;
begin
  if ctx[c].multicast then
    for d: out_t do
      if ctx[c].ref_state[d] = RefPending then
        return d;
      end;
    end;
    return ring_q();
  end;
  return ctx[c].queue;
end;

procedure store(q: queue_t; s: seg_t; o: off_t; v: vpos_t);
begin
  assert o < SegWords "write past segment end";
  assert mem[s][o].held & mem[s][o].queue = q & mem[s][o].vpos = v
    "write lands on a word the frame does not own";
  if s >= PoolFirst & s <= PoolLast then
    assert seg_owned[s] & seg_owner[s] = q "write into a pool segment of another queue";
  end;
  mem[s][o].written := true;
end;

-- read side
procedure fetch(q: queue_t; s: seg_t; o: off_t; v: vpos_t);
begin
  assert o < SegWords "read past segment end";
  assert dist(v, frontier(q)) > 0 & dist(v, frontier(q)) <= dist(v, queue[q].rsv_vpos)
    "read at or past the frontier";
  assert mem[s][o].held & mem[s][o].queue = q & mem[s][o].vpos = v "read returns another frame";
  assert mem[s][o].written "read of an unwritten word";
  mem[s][o].read := true;
end;

procedure leave_fixed(o: out_t);
begin
  if egress[o].read_seg = o & queue[o].detour[0].valid
     & queue[o].detour[0].leave_vpos = egress[o].read_vpos then
    egress[o].read_seg := queue[o].detour[0].first;
    egress[o].read_off := 0;
  end;
end;

procedure advance(o: out_t);
begin
  egress[o].read_vpos := vadd(egress[o].read_vpos, 1);
  if egress[o].read_seg = o then
    egress[o].read_off := (egress[o].read_off + 1) % SegWords;
  else
    egress[o].read_off := egress[o].read_off + 1;
  end;
end;

startstate
begin
  for s: seg_t do
    for w: 0..SegWords-1 do
      free_word(s, w);
    end;
    seg_owned[s] := s < PoolFirst | s = RingSeg;
    if s < NumFixed then
      seg_owner[s] := s;
    elsif s = RingSeg then
      seg_owner[s] := ring_q();
    else
      undefine seg_owner[s];
    end;
    undefine seg_link[s];
  end;
  for q: queue_t do
    queue[q].rsv_vpos := 0;
    queue[q].release := 0;
    queue[q].fix_rsv := 0;
    queue[q].fix_release := 0;
    if q = ring_q() then
      queue[q].rsv_seg := RingSeg;
    else
      queue[q].rsv_seg := q;
    end;
    undefine queue[q].rsv_off;
    for i: 0..1 do
      undefine queue[q].detour[i];
      queue[q].detour[i].valid := false;
    end;
  end;
  for c: ctx_t do
    undefine ctx[c];
    ctx[c].state := CtxIdle;
    for d: ctx_t do
      older[c][d] := false;
    end;
  end;
  for p: port_t do
    undefine be_request[p];
    be_request[p].valid := false;
    undefine sched_request[p];
    sched_request[p].valid := false;
  end;
  for o: out_t do
    undefine egress[o];
    egress[o].state := EgIdle;
    egress[o].read_vpos := 0;
    egress[o].read_seg := o;
    egress[o].read_off := 0;
  end;
  egress[0].sched_read := 0;
  for d: desc_t do
    undefine desc[d];
    desc[d].valid := false;
  end;
  desc_head := 0;
  desc_count := 0;
end;

-- ingress requests
ruleset p: port_t; n: BeMin..BeMax; d: 1..3 do
  rule "best-effort request"
    ctx[p].state = CtxIdle & !be_request[p].valid
    & (d = 3 -> UseRing) & (d < 3 -> UseBest) & (d != 1 -> UseSecond)
  ==>
  begin
    be_request[p].valid := true;
    be_request[p].words := n;
    undefine be_request[p].len_words;
    be_request[p].dest[0] := d != 2;
    be_request[p].dest[1] := d != 1;
    ctx[p].state := CtxWait;
  end;
end;

ruleset p: port_t; n: 2..SchedMax; m: 2..SchedMax do
  rule "scheduled request"
    UseSched & ctx[p + 2].state = CtxIdle & !sched_request[p].valid
    & m <= n
  ==>
  begin
    sched_request[p].valid := true;
    sched_request[p].words := n;
    sched_request[p].len_words := m;
    undefine sched_request[p].dest;
    ctx[p + 2].state := CtxWait;
  end;
end;

-- reserve: scheduled
ruleset p: port_t do
  rule "scheduled reservation"
    sched_request[p].valid
  ==>
  var q: queue_t; n: words_t;
  begin
    q := sched_q();
    n := sched_request[p].words;
    if ctx[p + 2].state != CtxWait then
      error "scheduled request from a context that is not waiting";
    end;
    if n <= SegWords - dist(queue[q].release, queue[q].rsv_vpos) then
      ctx[p + 2].multicast := false;
      ctx[p + 2].queue := q;
      ctx[p + 2].base := queue[q].rsv_vpos;
      ctx[p + 2].next := queue[q].rsv_vpos;
      ctx[p + 2].words := n;
      ctx[p + 2].len_words := sched_request[p].len_words;
      ctx[p + 2].seg := q;
      ctx[p + 2].off := queue[q].rsv_vpos % SegWords;
      claim_run(q, queue[q].rsv_vpos, n, q, queue[q].rsv_vpos % SegWords, q, 0);
      queue[q].rsv_vpos := vadd(queue[q].rsv_vpos, n);
      ctx[p + 2].state := CtxActive;
      make_youngest(p + 2);
    else
      retire(p + 2);
    end;
    undefine sched_request[p];
    sched_request[p].valid := false;
  end;
end;

-- reserve: best effort
ruleset p: port_t do
  rule "best-effort reservation"
    be_request[p].valid
    & !(be_request[p].dest[0] & be_request[p].dest[1]
        & exists c: ctx_t do ctx[c].state = CtxActive & ctx[c].multicast
            & (ctx[c].ref_state[0] = RefPending | ctx[c].ref_state[1] = RefPending) endexists)
  ==>
  var status: status_e; n: words_t; s: seg_t; o: off_t; cs: seg_t; co: off_t;
      any: boolean; ring_room: boolean;
  begin
    if ctx[p].state != CtxWait then
      error "best-effort request from a context that is not waiting";
    end;
    n := be_request[p].words;

    if be_request[p].dest[0] & be_request[p].dest[1] then
      -- multicast
      ring_room := n <= SegWords - dist(queue[ring_q()].release, queue[ring_q()].rsv_vpos)
                   & desc_count < NumDesc;
      if !UseRing | !ring_room then
        status := RsvRingDrop;
      else
        any := false;
        ctx[p].multicast := true;
        for d: out_t do
          place(d, 1, status, s, o, cs, co);
          if status = RsvOk then
            any := true;
            ctx[p].ref_state[d] := RefPending;
            ctx[p].ref_vpos[d] := vadd(queue[d].rsv_vpos, VposMod - 1);
            ctx[p].ref_seg[d] := s;
            ctx[p].ref_off[d] := o;
          else
            ctx[p].ref_state[d] := RefNone;
          end;
        end;
        if any then
          status := RsvOk;
          ctx[p].queue := ring_q();
          ctx[p].base := queue[ring_q()].rsv_vpos;
          ctx[p].next := queue[ring_q()].rsv_vpos;
          ctx[p].words := n;
          ctx[p].desc := (desc_head + desc_count) % NumDesc;
          desc[ctx[p].desc].valid := true;
          desc[ctx[p].desc].base := ctx[p].base;
          desc[ctx[p].desc].words := n;
          for d: out_t do
            desc[ctx[p].desc].pending[d] := ctx[p].ref_state[d] = RefPending;
          end;
          desc_count := desc_count + 1;
          claim_run(ring_q(), ctx[p].base, n, RingSeg, ctx[p].base % SegWords, RingSeg, 0);
          queue[ring_q()].rsv_vpos := vadd(ctx[p].base, n);
          ctx[p].state := CtxActive;
          make_youngest(p);
        else
          status := RsvQueueFull;
        end;
      end;
    else
      -- unicast
      ctx[p].multicast := false;
      ctx[p].queue := be_request[p].dest[0] ? 0 : 1;
      ctx[p].base := queue[ctx[p].queue].rsv_vpos;
      place(ctx[p].queue, n, status, s, o, cs, co);
      if status = RsvOk then
        ctx[p].next := ctx[p].base;
        ctx[p].words := n;
        ctx[p].seg := s;
        ctx[p].off := o;
        if isundefined(cs) then
          undefine ctx[p].cont_seg;
          undefine ctx[p].cont_off;
        else
          ctx[p].cont_seg := cs;
          ctx[p].cont_off := co;
        end;
        ctx[p].state := CtxActive;
        make_youngest(p);
      end;
    end;
    if status != RsvOk then
      retire(p);
    end;
    undefine be_request[p];
    be_request[p].valid := false;
  end;
end;

-- write grant, oldest reservation first on a bank
ruleset c: ctx_t do
  rule "write grant"
    (ctx[c].state = CtxActive | ctx[c].state = CtxRewrite)
  ==>
  var s: seg_t; o: off_t; q: queue_t; s2: seg_t; o2: off_t; blocked: boolean;
  begin
    if !write_target(c, s, o) then
      error "write grant without a pending write";
    end;
    q := write_queue(c);
    blocked := false;
    for d: ctx_t do
      if d != c & write_target(d, s2, o2) then
        if bank_of(s2, o2) = bank_of(s, o) then
          assert write_queue(d) = q "two queues write one bank";
          if older[d][c] then
            blocked := true;
          end;
        end;
      end;
    end;

    if !blocked then
      if ctx[c].multicast then
        if q != ring_q() then
          store(q, s, o, ctx[c].ref_vpos[q]);
          mem[s][o].mcref := true;
          mem[s][o].rsv_words := 1;
          mem[s][o].len_words := 1;
          mem[s][o].open := false;
          mem[s][o].ring_vpos := ctx[c].base;
          mem[s][o].desc := ctx[c].desc;
          ctx[c].ref_state[q] := RefWritten;
        else
          store(q, s, o, ctx[c].next);
          if ctx[c].next = ctx[c].base then
            mem[s][o].mcref := false;
            mem[s][o].open := false;
            mem[s][o].rsv_words := ctx[c].words;
            mem[s][o].len_words := ctx[c].words;
          end;
          ctx[c].next := vadd(ctx[c].next, 1);
          if ctx[c].next = vadd(ctx[c].base, ctx[c].words) then
            retire(c);
          end;
        end;
      elsif ctx[c].state = CtxRewrite then
        store(q, s, o, ctx[c].base);
        mem[s][o].open := false;
        mem[s][o].len_words := ctx[c].len_words;
        ctx[c].state := CtxDone;
        if DoneAtReservationEnd then
          ctx[c].next := vadd(ctx[c].base, ctx[c].words);
        end;
      else
        store(q, s, o, ctx[c].next);
        if ctx[c].next = ctx[c].base then
          mem[s][o].mcref := false;
          mem[s][o].rsv_words := ctx[c].words;
          mem[s][o].open := c >= 2;
          mem[s][o].len_words := c >= 2 ? 0 : ctx[c].words;
        end;
        ctx[c].next := vadd(ctx[c].next, 1);
        if ctx[c].off = SegWords then
          ctx[c].seg := ctx[c].cont_seg;
          ctx[c].off := ctx[c].cont_off;
          undefine ctx[c].cont_seg;
          undefine ctx[c].cont_off;
        end;
        if ctx[c].seg < NumFixed then
          ctx[c].off := (ctx[c].off + 1) % SegWords;
        else
          ctx[c].off := ctx[c].off + 1;
        end;
        if c >= 2 & ctx[c].next = vadd(ctx[c].base, ctx[c].len_words) then
          ctx[c].state := CtxRewrite;
        elsif c < 2 & ctx[c].next = vadd(ctx[c].base, ctx[c].words) then
          retire(c);
        end;
      end;
    end;
  end;
end;

-- scheduled writer leaves one cycle after its rewrite
ruleset c: 2..3 do
  rule "scheduled retire"
    ctx[c].state = CtxDone
  ==>
  begin
    retire(c);
  end;
end;

-- egress: scheduled queue of output 0
rule "scheduled header"
  UseSched & egress[0].state = EgIdle
  & dist(queue[sched_q()].release, frontier(sched_q())) > 0
==>
var q: queue_t; v: vpos_t;
begin
  q := sched_q();
  v := queue[q].release;
  fetch(q, q, v % SegWords, v);
  egress[0].state := EgSched;
  egress[0].sched_read := vadd(v, 1);
  egress[0].index := 1;
  egress[0].rsv_words := mem[q][v % SegWords].rsv_words;
  egress[0].final := !mem[q][v % SegWords].open;
  if egress[0].final then
    egress[0].len_words := mem[q][v % SegWords].len_words;
  else
    undefine egress[0].len_words;
  end;
end;

rule "scheduled data"
  egress[0].state = EgSched
  & (egress[0].final -> egress[0].index < egress[0].len_words)
  & (!egress[0].final -> egress[0].index < egress[0].rsv_words)
  & dist(queue[sched_q()].release, frontier(sched_q()))
    > dist(queue[sched_q()].release, egress[0].sched_read)
  & (!egress[0].final -> !head_known(sched_q(), vadd(egress[0].sched_read, VposMod - egress[0].index)))
==>
var q: queue_t; v: vpos_t;
begin
  q := sched_q();
  v := egress[0].sched_read;
  fetch(q, q, v % SegWords, v);
  egress[0].sched_read := vadd(v, 1);
  egress[0].index := egress[0].index + 1;
  if !ReleaseAtHeader then
    queue[q].release := vadd(v, 1);
  end;
end;

rule "scheduled head status"
  egress[0].state = EgSched & !egress[0].final
  & head_known(sched_q(), vadd(egress[0].sched_read, VposMod - egress[0].index))
==>
var q: queue_t; c: ctx_t; base: vpos_t;
begin
  q := sched_q();
  base := vadd(egress[0].sched_read, VposMod - egress[0].index);
  if head_writer(q, base, c) then
    if ctx[c].state = CtxDone then
      egress[0].final := true;
      egress[0].len_words := ctx[c].len_words;
    end;
  else
    -- no head writer, so the final header is in the SRAM
    fetch(q, q, base % SegWords, base);
    if mem[q][base % SegWords].open then
      error "header still open after its writer left";
    end;
    egress[0].final := true;
    egress[0].len_words := mem[q][base % SegWords].len_words;
  end;
end;

rule "scheduled end"
  egress[0].state = EgSched & egress[0].final & egress[0].index = egress[0].len_words
==>
var q: queue_t; base: vpos_t;
begin
  q := sched_q();
  base := vadd(egress[0].sched_read, VposMod - egress[0].index);
  release_range(q, base, egress[0].rsv_words);
  queue[q].release := vadd(base, egress[0].rsv_words);
  undefine egress[0].index;
  undefine egress[0].rsv_words;
  undefine egress[0].len_words;
  undefine egress[0].final;
  egress[0].sched_read := queue[q].release;
  egress[0].state := EgIdle;
end;

-- egress: best-effort queue, one per output
ruleset o: out_t do
  rule "best-effort header"
    egress[o].state = EgIdle
    & (o = 0 & UseSched -> dist(queue[sched_q()].release, frontier(sched_q())) = 0)
    & dist(queue[o].release, frontier(o)) > 0
    & egress[o].read_off < SegWords
  ==>
  var s: seg_t; w: off_t;
  begin
    leave_fixed(o);
    s := egress[o].read_seg;
    w := egress[o].read_off;
    fetch(o, s, w, egress[o].read_vpos);
    egress[o].fix_count := s = o ? 1 : 0;
    egress[o].index := 1;
    egress[o].rsv_words := mem[s][w].rsv_words;
    if mem[s][w].mcref then
      egress[o].state := EgRing;
      egress[o].ring_vpos := mem[s][w].ring_vpos;
      egress[o].desc := mem[s][w].desc;
      egress[o].index := 0;
      undefine egress[o].rsv_words;
    else
      egress[o].state := EgBest;
    end;
    advance(o);
  end;

  rule "best-effort data"
    egress[o].state = EgBest & egress[o].index < egress[o].rsv_words
    & dist(queue[o].release, frontier(o)) >= egress[o].rsv_words
    & egress[o].read_off < SegWords
  ==>
  begin
    leave_fixed(o);
    fetch(o, egress[o].read_seg, egress[o].read_off, egress[o].read_vpos);
    if egress[o].read_seg = o then
      egress[o].fix_count := egress[o].fix_count + 1;
    end;
    egress[o].index := egress[o].index + 1;
    advance(o);
  end;

  rule "leave pool segment"
    egress[o].read_seg >= PoolFirst & egress[o].read_seg <= PoolLast
    & egress[o].read_off = SegWords & !isundefined(seg_link[egress[o].read_seg])
  ==>
  var s: seg_t;
  begin
    s := egress[o].read_seg;
    if seg_link[s] = o then
      egress[o].read_seg := o;
      egress[o].read_off := queue[o].detour[0].return_off;
      queue[o].detour[0] := queue[o].detour[1];
      undefine queue[o].detour[1];
      queue[o].detour[1].valid := false;
    else
      egress[o].read_seg := seg_link[s];
      egress[o].read_off := 0;
    end;
    release_segment(s);
  end;

  rule "ring data"
    egress[o].state = EgRing
    & (egress[o].index = 0 | egress[o].index < egress[o].rsv_words)
    & dist(queue[ring_q()].release, frontier(ring_q()))
      > dist(queue[ring_q()].release, vadd(egress[o].ring_vpos, egress[o].index))
    & (egress[o].index > 0 -> dist(queue[ring_q()].release, frontier(ring_q()))
       >= dist(queue[ring_q()].release, egress[o].ring_vpos) + egress[o].rsv_words)
  ==>
  var v: vpos_t;
  begin
    v := vadd(egress[o].ring_vpos, egress[o].index);
    fetch(ring_q(), RingSeg, v % SegWords, v);
    if egress[o].index = 0 then
      egress[o].rsv_words := mem[RingSeg][v % SegWords].rsv_words;
    end;
    egress[o].index := egress[o].index + 1;
  end;

  rule "best-effort end"
    (egress[o].state = EgBest & egress[o].index = egress[o].rsv_words)
    | (egress[o].state = EgRing & egress[o].index > 0 & egress[o].index = egress[o].rsv_words)
  ==>
  var n: words_t;
  begin
    if egress[o].state = EgRing then
      if !desc[egress[o].desc].valid | !desc[egress[o].desc].pending[o] then
        error "ring frame end with no descriptor bit set";
      end;
      desc[egress[o].desc].pending[o] := false;
      n := 1;
    else
      n := egress[o].rsv_words;
    end;
    release_range(o, queue[o].release, n);
    queue[o].release := vadd(queue[o].release, n);
    queue[o].fix_release := (queue[o].fix_release + egress[o].fix_count) % FixMod;
    assert queue[o].release = egress[o].read_vpos "release and read pointer disagree";
    undefine egress[o].index;
    undefine egress[o].rsv_words;
    undefine egress[o].fix_count;
    undefine egress[o].ring_vpos;
    undefine egress[o].desc;
    egress[o].state := EgIdle;
  end;

  -- an idle queue gives its pool segment back
  rule "idle queue returns"
    egress[o].state = EgIdle & queue[o].rsv_seg != o
    & egress[o].read_seg = queue[o].rsv_seg
    & dist(queue[o].release, queue[o].rsv_vpos) = 0
    & frontier(o) = queue[o].rsv_vpos
  ==>
  var s: seg_t;
  begin
    s := queue[o].rsv_seg;
    assert detour_count(o) = 1 "idle queue with more than one detour record";
    queue[o].rsv_seg := o;
    undefine queue[o].rsv_off;
    egress[o].read_seg := o;
    egress[o].read_off := queue[o].detour[0].return_off;
    undefine queue[o].detour[0];
    queue[o].detour[0].valid := false;
    release_segment(s);
  end;
end;

-- ring frees its oldest frames
rule "ring free"
  desc_count > 0 & !desc[desc_head].pending[0] & !desc[desc_head].pending[1]
  & !exists c: ctx_t do ctx[c].state = CtxActive & ctx[c].multicast
      & ctx[c].desc = desc_head endexists
==>
begin
  release_range(ring_q(), desc[desc_head].base, desc[desc_head].words);
  queue[ring_q()].release := vadd(desc[desc_head].base, desc[desc_head].words);
  undefine desc[desc_head];
  desc[desc_head].valid := false;
  desc_head := (desc_head + 1) % NumDesc;
  desc_count := desc_count - 1;
end;

-- properties
invariant "frontier between release and reservation pointer"
  forall q: queue_t do
    dist(queue[q].release, frontier(q)) <= dist(queue[q].release, queue[q].rsv_vpos)
  endforall;

invariant "pool segments belong to best-effort queues"
  forall s: seg_t do
    (s >= PoolFirst & s <= PoolLast & seg_owned[s]) -> seg_owner[s] < 2
  endforall;

invariant "held words lie in owned segments"
  forall s: seg_t do forall w: 0..SegWords-1 do
    mem[s][w].held -> (seg_owned[s] & (s < PoolFirst | s > PoolLast | seg_owner[s] = mem[s][w].queue)
                        & (s < NumFixed -> mem[s][w].queue = s))
  endforall endforall;

invariant "fixed counters match the fixed words held"
  forall o: out_t do
    (queue[o].fix_rsv + FixMod - queue[o].fix_release) % FixMod
      = (mem[o][0].held ? 1 : 0) + (mem[o][1].held ? 1 : 0)
        + (mem[o][2].held ? 1 : 0) + (mem[o][3].held ? 1 : 0)
  endforall;

liveness "buffer drains"
  forall c: ctx_t do ctx[c].state = CtxIdle endforall
  & forall o: out_t do egress[o].state = EgIdle endforall
  & forall q: queue_t do queue[q].release = queue[q].rsv_vpos endforall
  & forall s: seg_t do (s >= PoolFirst & s <= PoolLast) -> !seg_owned[s] endforall
  & desc_count = 0;
