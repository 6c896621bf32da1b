-- The demand lookup pipeline, cycle by cycle. A request reads the tile index
-- in cycle 0, the ring returns the entry in cycle 2 with writes of cycles 0
-- and 1 forwarded, the fetch engine classifies it in cycle 2 and the request
-- enters the dispatch queue in cycle 3. A prefetch fill of the same tile may
-- complete in any cycle and writes the entry PRESENT in that cycle. The fetch
-- engine snoops fill completions in cycles 2 and 3, so a request that saw
-- INFLIGHT but whose fill has since completed enters the queue as a hit.

const
  REQUESTS: 3;

type
  entry_e: enum { EMPTY, INFLIGHT, PRESENT };
  kind_e: enum { NONE, HIT, MERGE, MISS };

  request_t: record
    valid: boolean;
    seen: entry_e;
    snooped: boolean;
  end;

var
  ram: entry_e;
  fill_inflight: boolean;
  issued: 0..REQUESTS;
  pipe: array [0..3] of request_t;
  queued: kind_e;
  waiting: boolean;

procedure vacate(s: 0..3);
begin
  undefine pipe[s];
  pipe[s].valid := false;
end;

startstate
begin
  ram := EMPTY;
  fill_inflight := false;
  issued := 0;
  for s: 0..3 do vacate(s); endfor;
  queued := NONE;
  waiting := false;
end;

-- One clock edge. complete: the fill ends in this cycle. start: the
-- prefetcher starts a fill in this cycle. issue: a new request reads the
-- index in this cycle.
ruleset complete: boolean; start: boolean; issue: boolean do
  rule "clock"
    (!complete | fill_inflight) & (!start | (!fill_inflight & ram = EMPTY & !complete)) &
    (!issue | issued < REQUESTS)
  ==>
  var next_ram: entry_e;
  begin
    next_ram := ram;
    if start then next_ram := INFLIGHT; endif;
    if complete then next_ram := PRESENT; endif;

    -- queue entry in cycle 3
    if pipe[3].valid then
      if pipe[3].seen = PRESENT | pipe[3].snooped | (pipe[3].seen = INFLIGHT & complete) then
        queued := HIT;
        waiting := false;
      elsif pipe[3].seen = INFLIGHT then
        queued := MERGE;
        waiting := true;
      else
        queued := MISS;
        waiting := false;
      endif;
    endif;

    -- a merge in the queue wakes on the fill's completion
    if queued = MERGE & waiting & complete then waiting := false; endif;

    -- advance the pipeline
    pipe[3] := pipe[2];
    if pipe[3].valid & pipe[3].seen = INFLIGHT & complete then pipe[3].snooped := true; endif;
    pipe[2] := pipe[1];
    if pipe[2].valid then
      -- result in cycle 2 with the writes of cycles 0 and 1 forwarded
      pipe[2].seen := next_ram;
      pipe[2].snooped := false;
    endif;
    pipe[1] := pipe[0];
    if issue then
      pipe[0].valid := true;
      undefine pipe[0].seen;
      pipe[0].snooped := false;
      issued := issued + 1;
    else
      vacate(0);
    endif;

    ram := next_ram;
    if start then fill_inflight := true; endif;
    if complete then fill_inflight := false; endif;
  end;
endruleset;

invariant "a merge never waits on a fill that has completed"
  (queued = MERGE & waiting) -> fill_inflight;

invariant "a hit only reads a present entry"
  queued = HIT -> ram = PRESENT;
