-- Read protocol of the fetch engine and the ring at the smallest size where
-- requests collide: two tiles in two tile rows of one plane, one tracker with
-- a generation bit, three DRAM response slots, a two-entry dispatch queue and
-- a cycle of three jobs. Data is modelled as the (job, tile) pair it belongs to, and
-- the CRC and frame tag checks as a comparison of that pair on arrival.

const
  TILES: 2;
  SLOTS: 3;
  QUEUE: 2;
  JOBS: 3;

type
  tile_t: 0..TILES-1;
  job_t: 0..JOBS-1;
  slot_t: scalarset(SLOTS);
  qindex_t: 0..QUEUE-1;
  gen_t: 0..1;
  entry_e: enum { EMPTY, INFLIGHT, PRESENT, FAULTED };
  use_e: enum { IDLE, FILL, MISS };
  kind_e: enum { HIT, MERGE, MISSED, CONCEAL };

  data_t: record
    valid: boolean;
    job: job_t;
    tile: tile_t;
  end;

  tracker_t: record
    use: use_e;
    tile: tile_t;
    gen: gen_t;
    quarantined: boolean;
  end;

  response_t: record
    valid: boolean;
    gen: gen_t;
    data: data_t;
  end;

  request_t: record
    valid: boolean;
    kind: kind_e;
    tile: tile_t;
    ready: boolean;
    faulted: boolean;
    before: boolean;
    data: data_t;
  end;

var
  job: job_t;
  window_first: tile_t;
  index: array [tile_t] of entry_e;
  ring: array [tile_t] of data_t;
  tracker: tracker_t;
  network: array [slot_t] of response_t;
  queue: array [qindex_t] of request_t;
  demands: 0..3;
  retire_pending: boolean;

function queue_count(): 0..QUEUE;
var n: 0..QUEUE;
begin
  n := 0;
  for i: qindex_t do
    if queue[i].valid then n := n + 1; endif;
  endfor;
  return n;
end;

function network_free(): boolean;
begin
  for s: slot_t do
    if !network[s].valid then return true; endif;
  endfor;
  return false;
end;

procedure send(g: gen_t; t: tile_t);
var placed: boolean;
begin
  placed := false;
  for s: slot_t do
    if !placed & !network[s].valid then
      network[s].valid := true;
      network[s].gen := g;
      network[s].data.valid := true;
      network[s].data.job := job;
      network[s].data.tile := t;
      placed := true;
    endif;
  endfor;
  assert placed "no DRAM slot";
end;

procedure enqueue(k: kind_e; t: tile_t);
var placed: boolean;
begin
  placed := false;
  for i: qindex_t do
    if !placed & !queue[i].valid then
      undefine queue[i];
      queue[i].valid := true;
      queue[i].kind := k;
      queue[i].tile := t;
      queue[i].ready := (k = HIT) | (k = CONCEAL);
      queue[i].faulted := (k = CONCEAL);
      queue[i].before := false;
      undefine queue[i].data;
      placed := true;
    endif;
  endfor;
  assert placed "queue overflow";
end;

-- Requests leave the queue in order, so the head is the lowest valid index
-- after compaction.
procedure pop_head();
begin
  queue[0] := queue[1];
  undefine queue[1];
  queue[1].valid := false;
end;

-- A fill or miss response, checked as the CRC and tag would check it
procedure deliver(t: tile_t; d: data_t);
begin
  if tracker.use = FILL then
    if d.job = job & d.tile = t then
      ring[t] := d;
      index[t] := PRESENT;
    else
      index[t] := FAULTED;
    endif;
    for i: qindex_t do
      if queue[i].valid & queue[i].kind = MERGE & queue[i].tile = t then
        queue[i].ready := true;
        queue[i].faulted := (index[t] = FAULTED);
      endif;
    endfor;
  else
    for i: qindex_t do
      if queue[i].valid & queue[i].kind = MISSED & queue[i].tile = t & !queue[i].ready then
        queue[i].ready := true;
        queue[i].faulted := !(d.job = job & d.tile = t);
        queue[i].data := d;
      endif;
    endfor;
  endif;
end;

startstate
begin
  job := 0;
  window_first := 0;
  for t: tile_t do
    index[t] := EMPTY;
    undefine ring[t];
    ring[t].valid := false;
  endfor;
  undefine tracker;
  tracker.use := IDLE;
  tracker.gen := 0;
  tracker.quarantined := false;
  for s: slot_t do
    undefine network[s];
    network[s].valid := false;
  endfor;
  for i: qindex_t do
    undefine queue[i];
    queue[i].valid := false;
  endfor;
  demands := 0;
  retire_pending := false;
end;

-- Prefetch walks the window in order
ruleset t: tile_t do
  rule "prefetch"
    t >= window_first & index[t] = EMPTY & tracker.use = IDLE & !tracker.quarantined &
    network_free() & (t = window_first | index[window_first] != EMPTY)
  ==>
  begin
    index[t] := INFLIGHT;
    tracker.use := FILL;
    tracker.tile := t;
    send(tracker.gen, t);
  end;
endruleset;

-- Codec demand read, looked up in the index
ruleset t: tile_t do
  rule "demand"
    demands < 3 & queue_count() < QUEUE
  ==>
  begin
    -- the retire marker waits for the requests queued ahead of it
    if t = 1 & window_first = 0 then
      for i: qindex_t do
        if queue[i].valid then queue[i].before := true; endif;
      endfor;
    endif;
    demands := demands + 1;
    if t < window_first then
      if tracker.use = IDLE & !tracker.quarantined & network_free() then
        enqueue(MISSED, t);
        tracker.use := MISS;
        tracker.tile := t;
        send(tracker.gen, t);
      else
        demands := demands - 1;
      endif;
    elsif index[t] = PRESENT then
      enqueue(HIT, t);
    elsif index[t] = INFLIGHT then
      enqueue(MERGE, t);
    elsif index[t] = FAULTED then
      enqueue(CONCEAL, t);
    else
      if tracker.use = IDLE & !tracker.quarantined & network_free() then
        enqueue(MISSED, t);
        tracker.use := MISS;
        tracker.tile := t;
        send(tracker.gen, t);
      else
        demands := demands - 1;
      endif;
    endif;
    -- a read of row 1 moves the window past row 0
    if t = 1 & window_first = 0 then
      window_first := 1;
      retire_pending := true;
    endif;
  end;
endruleset;

-- DRAM answers in any order, possibly after a timeout
ruleset s: slot_t do
  rule "response"
    network[s].valid
  ==>
  begin
    if tracker.use != IDLE & network[s].gen = tracker.gen then
      deliver(tracker.tile, network[s].data);
      tracker.use := IDLE;
    else
      -- stale: dropped and counted, and it ends a quarantine
      tracker.quarantined := false;
    endif;
    undefine network[s];
    network[s].valid := false;
  end;
endruleset;

rule "timeout"
  tracker.use != IDLE
==>
begin
  if tracker.use = FILL then
    index[tracker.tile] := FAULTED;
    for i: qindex_t do
      if queue[i].valid & queue[i].kind = MERGE & queue[i].tile = tracker.tile then
        queue[i].ready := true;
        queue[i].faulted := true;
      endif;
    endfor;
  else
    for i: qindex_t do
      if queue[i].valid & queue[i].kind = MISSED & queue[i].tile = tracker.tile & !queue[i].ready then
        queue[i].ready := true;
        queue[i].faulted := true;
      endif;
    endfor;
  endif;
  tracker.use := IDLE;
  tracker.gen := 1 - tracker.gen;
  tracker.quarantined := true;
end;

rule "quarantine ends after a second timeout period"
  tracker.quarantined
==>
begin
  tracker.quarantined := false;
end;

-- Dispatch in order: the head is served when its data is ready. A hit or
-- merge loads its record from the ring at dispatch.
rule "dispatch"
  queue[0].valid & queue[0].ready
==>
begin
  if !queue[0].faulted then
    if queue[0].kind = MISSED then
      assert queue[0].data.valid & queue[0].data.job = job & queue[0].data.tile = queue[0].tile
        "wrong data returned as good";
    else
      assert ring[queue[0].tile].valid & ring[queue[0].tile].job = job &
        ring[queue[0].tile].tile = queue[0].tile "wrong data returned as good";
    endif;
  endif;
  pop_head();
end;

-- Physical retirement of row 0 once the requests queued ahead of the marker
-- have been served and their loads are done, and no fill is pending. Later
-- requests go on meanwhile.
rule "retire"
  retire_pending & !(tracker.use = FILL & tracker.tile = 0) &
  forall i: qindex_t do !(queue[i].valid & queue[i].before) endforall
==>
begin
  index[0] := EMPTY;
  undefine ring[0];
  ring[0].valid := false;
  retire_pending := false;
end;

-- Job switch once every DRAM read has ended and the queue is empty
rule "job switch"
  tracker.use = IDLE & queue_count() = 0 & !retire_pending
==>
begin
  job := (job = JOBS - 1) ? 0 : job + 1;
  window_first := 0;
  demands := 0;
  for t: tile_t do
    index[t] := EMPTY;
    undefine ring[t];
    ring[t].valid := false;
  endfor;
end;

invariant "present entries hold their own tile of this job"
  forall t: tile_t do
    index[t] = PRESENT -> (ring[t].valid & ring[t].job = job & ring[t].tile = t)
  endforall;

invariant "a merge only waits on a fill in flight"
  forall i: qindex_t do
    (queue[i].valid & queue[i].kind = MERGE & !queue[i].ready) ->
      (index[queue[i].tile] = INFLIGHT & tracker.use = FILL & tracker.tile = queue[i].tile)
  endforall;

invariant "a miss only waits on its own read"
  forall i: qindex_t do
    (queue[i].valid & queue[i].kind = MISSED & !queue[i].ready) ->
      (tracker.use = MISS & tracker.tile = queue[i].tile)
  endforall;
