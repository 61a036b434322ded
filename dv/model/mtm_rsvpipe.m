-- sizes
const
  SegWords: 2;
  VposMod: 8;
  MaxWords: 2;
  ThresholdNum: 717;
  ThresholdDen: 1024;

-- hazard handling
  ForwardQueue: true;
  LiveShared: true;
  LiveRelease: true;
  IdleInterlock: true;

type
  port_t: 0..1;
  queue_t: 0..1;
  seg_t: 0..2;
  pool_t: 1..2;
  vpos_t: 0..VposMod-1;
  off_t: 0..SegWords;
  words_t: 1..MaxWords;
  count_t: 0..VposMod;

  status_e: enum { RsvOk, RsvQueueFull, RsvPoolFull, RsvRingDrop };

  entry_r: record
    rsv_vpos: vpos_t;
    seg: seg_t;
    off: off_t;
    ref_pending: boolean;
  end;

  world_r: record
    entry: array [queue_t] of entry_r;
    release: array [queue_t] of vpos_t;
    owned: array [pool_t] of boolean;
    owner: array [pool_t] of queue_t;
    desc_free: boolean;
  end;

  request_r: record
    valid: boolean;
    multicast: boolean;
    dest: queue_t;
    words: words_t;
  end;

  result_r: record
    status: status_e;
    accepted: array [queue_t] of boolean;
    entry: array [queue_t] of entry_r;
    grant: array [pool_t] of boolean;
    grant_to: array [pool_t] of queue_t;
    desc_taken: boolean;
    ref_set: array [queue_t] of boolean;
  end;

  stage_r: record
    valid: boolean;
    port: port_t;
    req: request_r;
    view: world_r;
  end;

var
  live: world_r;
  request: array [port_t] of request_r;
  rr: port_t;
  stage2: stage_r;

function dist(from: vpos_t; upto: vpos_t): count_t;
begin
  return (upto + VposMod - from) % VposMod;
end;

function touches(r: request_r; q: queue_t): boolean;
begin
  return r.multicast | r.dest = q;
end;

function held(w: world_r; q: queue_t): 0..2;
var n: 0..2;
begin
  n := 0;
  for s: pool_t do
    if w.owned[s] & w.owner[s] = q then
      n := n + 1;
    end;
  end;
  return n;
end;

-- one reservation decided against a view of the state
procedure place(var w: world_r; q: queue_t; n: words_t; var r: result_r; var ok: boolean);
var occupancy: count_t; held: 0..2; capacity: count_t; above: boolean; fresh: seg_t; found: boolean;
begin
  held := 0;
  for s: pool_t do
    if w.owned[s] & w.owner[s] = q then
      held := held + 1;
    end;
  end;
  occupancy := dist(w.release[q], w.entry[q].rsv_vpos);
  capacity := SegWords * (1 + held);
  above := occupancy * ThresholdDen > ThresholdNum * capacity;
  found := false;
  for s: pool_t do
    if !found & !w.owned[s] then
      fresh := s;
      found := true;
    end;
  end;
  ok := true;

  if occupancy + n > 3 * SegWords then
    ok := false;
    r.status := RsvQueueFull;
  elsif w.entry[q].seg = 0 then
    if above & found then
      w.owned[fresh] := true;
      w.owner[fresh] := q;
      r.grant[fresh] := true;
      r.grant_to[fresh] := q;
      w.entry[q].seg := fresh;
      w.entry[q].off := n;
    elsif occupancy + n > capacity then
      ok := false;
      r.status := above ? RsvPoolFull : RsvQueueFull;
    end;
  elsif w.entry[q].off + n <= SegWords then
    w.entry[q].off := w.entry[q].off + n;
  elsif above & found then
    w.owned[fresh] := true;
    w.owner[fresh] := q;
    r.grant[fresh] := true;
    r.grant_to[fresh] := q;
    w.entry[q].off := w.entry[q].off + n - SegWords;
    w.entry[q].seg := fresh;
  elsif occupancy + n <= capacity then
    w.entry[q].seg := 0;
    undefine w.entry[q].off;
  else
    ok := false;
    r.status := above ? RsvPoolFull : RsvQueueFull;
  end;

  if ok then
    w.entry[q].rsv_vpos := (w.entry[q].rsv_vpos + n) % VposMod;
  end;
end;

procedure decide(w0: world_r; req: request_r; var r: result_r);
var w: world_r; ok: boolean; any: boolean;
begin
  w := w0;
  undefine r;
  r.status := RsvOk;
  r.desc_taken := false;
  for s: pool_t do
    r.grant[s] := false;
  end;
  for q: queue_t do
    r.accepted[q] := false;
    r.ref_set[q] := false;
  end;

  if req.multicast then
    if !w.desc_free then
      r.status := RsvRingDrop;
    else
      any := false;
      for q: queue_t do
        place(w, q, 1, r, ok);
        if ok then
          r.ref_set[q] := true;
          r.accepted[q] := true;
          any := true;
        end;
      end;
      if any then
        r.status := RsvOk;
        r.desc_taken := true;
      else
        r.status := RsvQueueFull;
      end;
    end;
  else
    place(w, req.dest, req.words, r, ok);
    if ok then
      r.status := RsvOk;
      r.accepted[req.dest] := true;
    end;
  end;

  for q: queue_t do
    if r.accepted[q] then
      r.entry[q].rsv_vpos := w.entry[q].rsv_vpos;
      r.entry[q].seg := w.entry[q].seg;
      if w.entry[q].seg != 0 then
        r.entry[q].off := w.entry[q].off;
      end;
    end;
  end;
end;

-- stage 2 view: queue entries from stage 1, shared state as configured
procedure stage2_view(var w: world_r);
begin
  w := stage2.view;
  if LiveShared then
    w.owned := live.owned;
    w.owner := live.owner;
    w.desc_free := live.desc_free;
  end;
  if LiveRelease then
    w.release := live.release;
  end;
end;

procedure apply(r: result_r);
begin
  for s: pool_t do
    if r.grant[s] then
      assert !live.owned[s] "pool segment granted twice";
      live.owned[s] := true;
      live.owner[s] := r.grant_to[s];
    end;
  end;
  if r.desc_taken then
    assert live.desc_free "ring descriptor taken twice";
    live.desc_free := false;
  end;
  for q: queue_t do
    if r.accepted[q] then
      -- the reference flag is set here and cleared by the writer, never copied back
      live.entry[q].rsv_vpos := r.entry[q].rsv_vpos;
      live.entry[q].seg := r.entry[q].seg;
      if r.entry[q].seg = 0 then
        undefine live.entry[q].off;
      else
        live.entry[q].off := r.entry[q].off;
      end;
      live.entry[q].ref_pending := live.entry[q].ref_pending | r.ref_set[q];
      if live.entry[q].seg != 0 then
        assert live.owned[live.entry[q].seg] & live.owner[live.entry[q].seg] = q
          "queue reserves in a pool segment it does not own";
      end;
    end;
  end;
end;

function refused(p: port_t; pending: array [queue_t] of boolean): boolean;
begin
  return request[p].multicast & (pending[0] | pending[1]);
end;

startstate
begin
  for q: queue_t do
    live.entry[q].rsv_vpos := 0;
    live.entry[q].seg := 0;
    undefine live.entry[q].off;
    live.entry[q].ref_pending := false;
    live.release[q] := 0;
  end;
  for s: pool_t do
    live.owned[s] := false;
    undefine live.owner[s];
  end;
  live.desc_free := true;
  for p: port_t do
    undefine request[p];
    request[p].valid := false;
  end;
  rr := 0;
  undefine stage2;
  stage2.valid := false;
end;

-- new requests between cycles
ruleset p: port_t; kind: 0..2; n: words_t do
  rule "request"
    !request[p].valid & !(stage2.valid & stage2.port = p) & (kind = 2 -> n = 1)
  ==>
  begin
    request[p].valid := true;
    request[p].multicast := kind = 2;
    if kind = 2 then
      undefine request[p].dest;
    else
      request[p].dest := kind;
    end;
    request[p].words := n;
  end;
end;

-- one clock cycle with at most one egress event
ruleset event: 0..5; eq: queue_t; es: pool_t do
  rule "cycle"
    (event = 0 -> (eq = 0 & es = 1))
    & (event = 1 -> es = 1 & dist(live.release[eq], live.entry[eq].rsv_vpos) > 0)
    & (event = 2 -> live.owned[es] & live.owner[es] = eq & live.entry[eq].seg != es
                    & dist(live.release[eq], live.entry[eq].rsv_vpos) <= SegWords * held(live, eq))
    & (event = 3 -> es = 1 & live.entry[eq].seg != 0
                    & dist(live.release[eq], live.entry[eq].rsv_vpos) = 0)
    & (event = 4 -> es = 1 & live.entry[eq].ref_pending)
    & (event = 5 -> eq = 0 & es = 1 & !live.desc_free)
  ==>
  var start: world_r; view: world_r; pipe: result_r; seq: result_r;
      written: array [queue_t] of boolean; pending: array [queue_t] of boolean;
      taken: boolean; p: port_t; idle_seg: seg_t; busy: boolean; next: stage_r;
  begin
    start := live;
    busy := false;

    -- stage 2 decides and writes back
    for q: queue_t do
      written[q] := false;
    end;
    if stage2.valid then
      busy := event = 3 & touches(stage2.req, eq);
      stage2_view(view);
      decide(view, stage2.req, pipe);
      decide(live, stage2.req, seq);
      assert pipe = seq "pipelined result differs from one-at-a-time result";
      apply(pipe);
      for q: queue_t do
        written[q] := pipe.accepted[q];
      end;
    end;

    -- stage 1 reads the table, refusing a multicast with a reference pending
    for q: queue_t do
      pending[q] := start.entry[q].ref_pending | (ForwardQueue & written[q] & live.entry[q].ref_pending);
    end;
    undefine next;
    next.valid := false;
    taken := false;
    for k: 0..1 do
      p := (rr + k) % 2;
      if !taken & request[p].valid then
        taken := true;
        rr := (p + 1) % 2;
        if !refused(p, pending) then
          next.valid := true;
          next.port := p;
          next.req := request[p];
          next.view := start;
          if ForwardQueue then
            for q: queue_t do
              if written[q] then
                next.view.entry[q] := live.entry[q];
              end;
            end;
          end;

          -- keep only what stage 2 will use
          for q: queue_t do
            undefine next.view.entry[q].ref_pending;
            if !touches(next.req, q) then
              undefine next.view.entry[q];
            end;
          end;
          if LiveShared then
            undefine next.view.owned;
            undefine next.view.owner;
            undefine next.view.desc_free;
          end;
          if LiveRelease then
            undefine next.view.release;
          end;
          busy := busy | (event = 3 & touches(request[p], eq));
          undefine request[p];
          request[p].valid := false;
        end;
      end;
    end;
    stage2 := next;

    -- egress event at the end of the cycle
    switch event
    case 1:
      -- positions are kept relative to the release point, which stays at zero
      live.entry[eq].rsv_vpos := (live.entry[eq].rsv_vpos + VposMod - 1) % VposMod;
      if stage2.valid & touches(stage2.req, eq) then
        stage2.view.entry[eq].rsv_vpos := (stage2.view.entry[eq].rsv_vpos + VposMod - 1) % VposMod;
      end;
      if stage2.valid & !LiveRelease then
        stage2.view.release[eq] := (stage2.view.release[eq] + VposMod - 1) % VposMod;
      end;
    case 2:
      live.owned[es] := false;
      undefine live.owner[es];
    case 3:
      -- the pipeline owns the entry while a request for the queue is in flight
      if !(IdleInterlock & busy) then
        idle_seg := start.entry[eq].seg;
        live.entry[eq].seg := 0;
        undefine live.entry[eq].off;
        live.owned[idle_seg] := false;
        undefine live.owner[idle_seg];
      end;
    case 4:
      live.entry[eq].ref_pending := false;
    case 5:
      live.desc_free := true;
    else
    endswitch;
  end;
end;

invariant "queue segment owned by the queue"
  forall q: queue_t do
    live.entry[q].seg != 0 -> (live.owned[live.entry[q].seg] & live.owner[live.entry[q].seg] = q)
  endforall;

invariant "occupancy below the vpos range"
  forall q: queue_t do
    dist(live.release[q], live.entry[q].rsv_vpos) <= 3 * SegWords
  endforall;

liveness "requests drain"
  !request[0].valid & !request[1].valid & !stage2.valid;
