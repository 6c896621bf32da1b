-- Demand lookup pipeline and fill-end path of one tile, cycle by cycle
--
-- The tile's last fill event goes from the tracker's event register through
-- the ring's fill queue, bank arbitration and written pulse, the fetch engine's
-- fill-end queue and pulse counter and the index write register, into the
-- lookup's forwarding and the dispatch queue's fill done. The tile starts in
-- flight with its walk write already in the index, so the ring index's walk
-- register and row slots are left out, and the prefetcher's read stage counts
-- as part of the tracker. Other tiles appear only as words, ends and one mark,
-- and the tracker loads nothing after the tile's last event, since later
-- traffic queues behind it and cannot delay it.
--
-- A decompressor's mark of the tile needs a decode of its ring data, which
-- cannot start before the last beat. We let those marks arrive from the cycle
-- that beat enters the event register, or from the cycle a timeout end fires,
-- which is earlier than any decode. A verify mark can arrive at any time,
-- because its verify read may follow the decode of a miss of the tile while
-- the fill is in flight. Also left out are the second mark FIFO (one FIFO
-- takes the marks of both decompressors), the retirement busy terms, the miss
-- path and the load engines, whose bank read we put one cycle after dispatch.

const
  REQUESTS: 3;
  RING_DEPTH: 2;
  END_DEPTH: 4;
  MARK_DEPTH: 2;

  -- The last word reaches its bank at most this many cycles after the ring
  -- accepts it.
  BANK_LIMIT: 3;

  -- A mark or verify mark waits while the last fill event of its tile is in
  -- the tracker's event register (offered to the ring or firing) or in the
  -- fill-end queue, so a mark that arrives after the fill's last beat is
  -- written after its fill end. Marks of other tiles do not wait.
  MARKS_WAIT: true;

  -- Written pulses are counted, because a pulse can arrive while a timeout end
  -- is at the head of the fill-end queue.
  PULSE_COUNT: true;

  -- A mark of the tile on the index write register (the RTL compares a copy
  -- of it in a register of its own) is taken along by its fill while the fill
  -- is in the tracker, also into the event loaded in that cycle, or while its
  -- last event waits in the event register. The fill end then writes the
  -- entry faulted.
  MARKS_CARRIED: true;

type
  entry_e: enum { EMPTY, INFLIGHT, PRESENT, FAULTED };
  word_e: enum { WORD, OTHER_LAST, OUR_LAST };
  end_e: enum { OTHER_BEAT, OTHER_TIMEOUT, OUR_BEAT, OUR_FAILED, OUR_TIMEOUT };
  event_e: enum { EV_NONE, EV_WORD, EV_OTHER_LAST, EV_OTHER_TIMEOUT,
                  EV_OUR_LAST, EV_OUR_FAILED, EV_OUR_TIMEOUT };
  port_e: enum { PORT_IDLE, PORT_FILL_PRESENT, PORT_FILL_FAULTED, PORT_MARK, PORT_VERIFY };
  class_e: enum { HIT, MERGE, CONCEAL };
  fill_e: enum { FLYING, HELD, ACCEPTED, INDEXED, DONE };
  mark_e: enum { MARK_NONE, MARK_WAITING, MARK_WRITTEN };

  -- The tracker's step loads an event into its register (LOAD_NONE loads
  -- nothing) or holds a failed last event while the fault FIFO is full, and
  -- the marks that reach the fetch engine in a cycle are one of a few sets.
  -- Both are single choices to keep the clock ruleset small.
  step_e: enum { LOAD_NONE, LOAD_WORD, LOAD_OTHER_LAST, LOAD_OTHER_TIMEOUT,
                 LOAD_OUR_LAST, LOAD_OUR_FAILED, LOAD_OUR_TIMEOUT, FAULT_FULL };
  arrival_e: enum { NO_MARK, OUR_MARK, OUR_VERIFY, OUR_MARK_AND_VERIFY, OTHER_MARK,
                    OTHER_MARK_AND_OUR_VERIFY };

  lookup_t: record
    valid: boolean;
    entry: entry_e;
  end;

  request_t: record
    class: class_e;
    wait: boolean;
  end;

var
  -- index and bank
  ram: entry_e;
  bank_written: boolean;
  accept_age: 0..BANK_LIMIT;

  -- tracker event register, and the mark the tile's fill carries in the
  -- tracker, the event register and the fill-end queue
  event_reg: event_e;
  carried: boolean;
  event_marked: boolean;
  end_marked: boolean;

  -- ring fill queue and written pulse
  ring_count: 0..RING_DEPTH;
  ring_queue: array [0..RING_DEPTH-1] of word_e;
  turned_away: boolean;
  written: boolean;
  written_ours: boolean;

  -- fetch fill-end queue and pulses not yet matched
  end_count: 0..END_DEPTH;
  end_queue: array [0..END_DEPTH-1] of end_e;
  pulse_count: 0..END_DEPTH;
  pulse_ours: array [0..END_DEPTH-1] of boolean;

  -- marks
  mark_count: 0..MARK_DEPTH;
  mark_queue: array [0..MARK_DEPTH-1] of boolean;
  verify_pending: boolean;
  other_mark_used: boolean;

  -- index write register and fill-done
  port: port_e;
  fill_done: boolean;
  fill_done_failed: boolean;

  -- lookup stages
  issued: 0..REQUESTS;
  lookup_s1: lookup_t;
  write_s1: port_e;
  result: lookup_t;

  -- dispatch queue and the load of the last dispatched request
  queue_count: 0..REQUESTS;
  queue: array [0..REQUESTS-1] of request_t;
  load_pending: boolean;

  -- history
  fill: fill_e;
  mark: mark_e;
  verify: mark_e;

function our_end(e: event_e): boolean;
begin
  return e = EV_OUR_LAST | e = EV_OUR_FAILED | e = EV_OUR_TIMEOUT;
end;

function has_beat(e: event_e): boolean;
begin
  return e = EV_WORD | e = EV_OTHER_LAST | e = EV_OUR_LAST | e = EV_OUR_FAILED;
end;

function is_end(e: event_e): boolean;
begin
  return e = EV_OTHER_LAST | e = EV_OTHER_TIMEOUT | our_end(e);
end;

-- Failed last events push a fault record. Another tile's last beat can fail too.
function needs_fault(e: event_e): boolean;
begin
  return e = EV_OTHER_LAST | e = EV_OTHER_TIMEOUT | e = EV_OUR_FAILED | e = EV_OUR_TIMEOUT;
end;

-- The ring's ready is its fill queue's room from the count flops
function fires(e: event_e; count: 0..RING_DEPTH; fault_full: boolean): boolean;
begin
  return e != EV_NONE & (!has_beat(e) | count < RING_DEPTH) & !(fault_full & needs_fault(e));
end;

function loaded(t: step_e): event_e;
begin
  switch t
  case LOAD_WORD: return EV_WORD;
  case LOAD_OTHER_LAST: return EV_OTHER_LAST;
  case LOAD_OTHER_TIMEOUT: return EV_OTHER_TIMEOUT;
  case LOAD_OUR_LAST: return EV_OUR_LAST;
  case LOAD_OUR_FAILED: return EV_OUR_FAILED;
  case LOAD_OUR_TIMEOUT: return EV_OUR_TIMEOUT;
  else return EV_NONE;
  endswitch;
end;

function end_beat(e: end_e): boolean;
begin
  return e = OTHER_BEAT | e = OUR_BEAT | e = OUR_FAILED;
end;

function end_ours(e: end_e): boolean;
begin
  return e = OUR_BEAT | e = OUR_FAILED | e = OUR_TIMEOUT;
end;

function written_value(p: port_e): entry_e;
begin
  if p = PORT_FILL_PRESENT then return PRESENT; endif;
  return FAULTED;
end;

startstate
begin
  ram := INFLIGHT;
  bank_written := false;
  undefine accept_age;
  event_reg := EV_NONE;
  carried := false;
  event_marked := false;
  end_marked := false;
  ring_count := 0;
  undefine ring_queue;
  turned_away := false;
  written := false;
  undefine written_ours;
  end_count := 0;
  undefine end_queue;
  pulse_count := 0;
  undefine pulse_ours;
  mark_count := 0;
  undefine mark_queue;
  verify_pending := false;
  other_mark_used := false;
  port := PORT_IDLE;
  fill_done := false;
  undefine fill_done_failed;
  issued := 0;
  undefine lookup_s1;
  lookup_s1.valid := false;
  undefine write_s1;
  undefine result;
  result.valid := false;
  queue_count := 0;
  undefine queue;
  load_pending := false;
  fill := FLYING;
  mark := MARK_NONE;
  verify := MARK_NONE;
end;

-- One clock edge. step: what the tracker does with its event register.
-- conflict: a load wants the bank of the ring queue's head. issue: a lookup of
-- the tile reads the index. arrival: marks reaching the fetch engine. stall:
-- no decompressor takes the dispatch head.
ruleset step: step_e; conflict: boolean; issue: boolean; arrival: arrival_e;
        stall: boolean do
  alias
    load: loaded(step);
    fault_full: step = FAULT_FULL;
    our_mark: arrival = OUR_MARK | arrival = OUR_MARK_AND_VERIFY;
    our_verify: arrival = OUR_VERIFY | arrival = OUR_MARK_AND_VERIFY |
                arrival = OTHER_MARK_AND_OUR_VERIFY;
    other_mark: arrival = OTHER_MARK | arrival = OTHER_MARK_AND_OUR_VERIFY;
  do
  rule "clock"
    (!fault_full | needs_fault(event_reg)) &
    (load = EV_NONE | (fill = FLYING &
                       (event_reg = EV_NONE | fires(event_reg, ring_count, fault_full)))) &
    (!conflict | ring_count > 0) &
    (!stall | queue_count > 0) &
    (!issue | issued < REQUESTS) &
    (!our_mark |
     fill = ACCEPTED | fill = INDEXED | fill = DONE |
     (fill = HELD & (has_beat(event_reg) | fires(event_reg, ring_count, fault_full))) |
     (our_end(load) & has_beat(load))) &
    (!our_mark | mark = MARK_NONE) &
    (!our_verify | verify = MARK_NONE) &
    (!other_mark | !other_mark_used)
  ==>
  var
    fire: boolean;
    event: event_e;
    ring_write: boolean;
    ring_word: word_e;
    ours_in_ring: boolean;
    pulse_available: boolean;
    pulse_is_ours: boolean;
    end_leave: boolean;
    beat_leave: boolean;
    end_head: end_e;
    mark_pop: boolean;
    ours_tracked: boolean;
    strobe: boolean;
    pushed_marked: boolean;
    port_next: port_e;
    ram_next: entry_e;
    lookup_entry: entry_e;
    class: class_e;
    from_queue: boolean;
    dispatch: boolean;
  begin
    -- hit loads read the bank one cycle after dispatch
    if load_pending then
      assert bank_written "a hit load reads the bank before its fill wrote the word";
    endif;
    load_pending := false;

    -- a mark of the tile leaving the index write register, compared with the
    -- fill in the tracker, the event register and the event it fires
    strobe := MARKS_CARRIED & (port = PORT_MARK | port = PORT_VERIFY);

    -- tracker event register, which fires into the ring and the fill-end queue
    fire := fires(event_reg, ring_count, fault_full);
    event := EV_NONE;
    if fire then
      event := event_reg;
    endif;

    -- bank write of the ring queue head
    ours_in_ring := false;
    for i: 0..RING_DEPTH-1 do
      if i < ring_count then
        if ring_queue[i] = OUR_LAST then
          ours_in_ring := true;
        endif;
      endif;
    endfor;
    ring_write := ring_count > 0 & (!conflict | turned_away);
    if ring_write then
      ring_word := ring_queue[0];
    endif;
    if ours_in_ring then
      if ring_write & ring_word = OUR_LAST then
        bank_written := true;
        undefine accept_age;
      else
        assert accept_age < BANK_LIMIT "the last word waits too long for its bank";
        accept_age := accept_age + 1;
      endif;
    endif;
    turned_away := ring_count > 0 & !ring_write;

    -- written pulse against the fill-end queue head
    pulse_available := written;
    if written then
      pulse_is_ours := written_ours;
    endif;
    if PULSE_COUNT & pulse_count > 0 then
      pulse_available := true;
      pulse_is_ours := pulse_ours[0];
    endif;

    end_leave := false;
    beat_leave := false;
    if end_count > 0 then
      end_head := end_queue[0];
      if !end_beat(end_head) then
        end_leave := true;
      elsif pulse_available then
        end_leave := true;
        beat_leave := true;
        assert pulse_is_ours = end_ours(end_head) "a written pulse pops another fill's end";
      endif;
    endif;
    if !PULSE_COUNT & written then
      assert beat_leave "a written pulse arrives with no fill end waiting for it";
    endif;

    -- the tile's last event in the event register or the fill-end queue
    ours_tracked := our_end(event_reg) & (has_beat(event_reg) | fire);
    for i: 0..END_DEPTH-1 do
      if i < end_count then
        if end_ours(end_queue[i]) then
          ours_tracked := true;
        endif;
      endif;
    endfor;

    -- index write mux
    mark_pop := false;
    port_next := PORT_IDLE;
    if end_leave then
      if end_ours(end_head) then
        if end_head = OUR_BEAT & !end_marked then
          port_next := PORT_FILL_PRESENT;
        else
          port_next := PORT_FILL_FAULTED;
        endif;
      endif;
    elsif mark_count > 0 & !(MARKS_WAIT & ours_tracked & mark_queue[0]) then
      mark_pop := true;
      if mark_queue[0] then
        port_next := PORT_MARK;
      endif;
    elsif verify_pending & !(MARKS_WAIT & ours_tracked) then
      verify_pending := false;
      port_next := PORT_VERIFY;
    endif;

    -- index RAM write from the register
    ram_next := ram;
    if port != PORT_IDLE then
      ram_next := written_value(port);
    endif;
    if port = PORT_FILL_PRESENT | port = PORT_FILL_FAULTED then
      assert fill = ACCEPTED "the tile's fill ends twice";
      fill := INDEXED;
    endif;
    if port = PORT_FILL_PRESENT then
      assert mark != MARK_WRITTEN & verify != MARK_WRITTEN
        "the fill end overwrites a mark";
    endif;
    if port = PORT_MARK then
      mark := MARK_WRITTEN;
    endif;
    if port = PORT_VERIFY then
      verify := MARK_WRITTEN;
    endif;

    -- dispatch of the head register
    dispatch := false;
    if queue_count > 0 then
      if !queue[0].wait & !stall then
        dispatch := true;
        if queue[0].class != CONCEAL then
          load_pending := true;
        endif;
      endif;
    endif;

    -- fill-done reaches requests already in the queue or the head register
    if fill_done then
      for q: 0..REQUESTS-1 do
        if q < queue_count then
          if queue[q].wait then
            queue[q].wait := false;
            if fill_done_failed then
              queue[q].class := CONCEAL;
            endif;
          endif;
        endif;
      endfor;
      fill := DONE;
    endif;

    if dispatch then
      for q: 0..REQUESTS-2 do
        if q + 1 < queue_count then
          queue[q] := queue[q + 1];
        endif;
      endfor;
      undefine queue[queue_count - 1];
      queue_count := queue_count - 1;
    endif;

    -- result in the third cycle, pushed into the dispatch queue
    if result.valid then
      assert result.entry != EMPTY "a lookup misses while the tile's fill is in flight or done";
      if result.entry = PRESENT then
        class := HIT;
      elsif result.entry = INFLIGHT then
        class := MERGE;
      else
        class := CONCEAL;
      endif;
      queue[queue_count].class := class;
      queue[queue_count].wait := class = MERGE;
      queue_count := queue_count + 1;
    endif;

    -- second cycle, writes of the read cycle and of this cycle forwarded
    if lookup_s1.valid then
      lookup_entry := lookup_s1.entry;
      if write_s1 != PORT_IDLE then
        lookup_entry := written_value(write_s1);
      endif;
      if port != PORT_IDLE then
        lookup_entry := written_value(port);
      endif;
      result.valid := true;
      result.entry := lookup_entry;
    else
      undefine result;
      result.valid := false;
    endif;

    -- read cycle, the RAM returns the entry before this cycle's write
    if issue then
      lookup_s1.valid := true;
      lookup_s1.entry := ram;
      write_s1 := port;
      issued := issued + 1;
    else
      undefine lookup_s1;
      lookup_s1.valid := false;
      undefine write_s1;
    endif;

    -- fill-done one cycle after the index write
    fill_done := port = PORT_FILL_PRESENT | port = PORT_FILL_FAULTED;
    if fill_done then
      fill_done_failed := port = PORT_FILL_FAULTED;
    else
      undefine fill_done_failed;
    endif;
    port := port_next;
    ram := ram_next;

    -- written pulse and pulse counter
    if PULSE_COUNT then
      from_queue := false;
      if beat_leave & pulse_count > 0 then
        for i: 0..END_DEPTH-2 do
          if i + 1 < pulse_count then
            pulse_ours[i] := pulse_ours[i + 1];
          endif;
        endfor;
        undefine pulse_ours[pulse_count - 1];
        pulse_count := pulse_count - 1;
        from_queue := true;
      endif;
      if written & (from_queue | !beat_leave) then
        assert pulse_count < END_DEPTH "the pulse counter overflows";
        pulse_ours[pulse_count] := written_ours;
        pulse_count := pulse_count + 1;
      endif;
    endif;
    written := false;
    undefine written_ours;
    if ring_write then
      if ring_word != WORD then
        written := true;
        written_ours := ring_word = OUR_LAST;
      endif;
    endif;

    -- ring fill queue
    if ring_write then
      for i: 0..RING_DEPTH-2 do
        if i + 1 < ring_count then
          ring_queue[i] := ring_queue[i + 1];
        endif;
      endfor;
      undefine ring_queue[ring_count - 1];
      ring_count := ring_count - 1;
    endif;
    if has_beat(event) then
      if event = EV_WORD then
        ring_queue[ring_count] := WORD;
      elsif event = EV_OTHER_LAST then
        ring_queue[ring_count] := OTHER_LAST;
      else
        ring_queue[ring_count] := OUR_LAST;
        accept_age := 1;
      endif;
      ring_count := ring_count + 1;
    endif;

    -- fetch fill-end queue
    -- The tracker sees no room signal. A push into a full queue is safe only
    -- while the head leaves in the same cycle, because the tail slot is then
    -- the head slot being read out.
    if is_end(event) then
      assert end_count < END_DEPTH | end_leave "the fill-end queue overflows";
    endif;
    if end_leave then
      if end_ours(end_head) then
        end_marked := false;
      endif;
      for i: 0..END_DEPTH-2 do
        if i + 1 < end_count then
          end_queue[i] := end_queue[i + 1];
        endif;
      endfor;
      undefine end_queue[end_count - 1];
      end_count := end_count - 1;
    endif;
    pushed_marked := event_marked | strobe;
    if our_end(event) then
      end_marked := pushed_marked;
    endif;
    if is_end(event) then
      if event = EV_OTHER_LAST then
        end_queue[end_count] := OTHER_BEAT;
      elsif event = EV_OTHER_TIMEOUT then
        end_queue[end_count] := OTHER_TIMEOUT;
      elsif event = EV_OUR_LAST then
        end_queue[end_count] := OUR_BEAT;
      elsif event = EV_OUR_FAILED then
        end_queue[end_count] := OUR_FAILED;
      else
        end_queue[end_count] := OUR_TIMEOUT;
      endif;
      end_count := end_count + 1;
    endif;

    -- event register load, after a fire or into an empty register. A held
    -- event of the tile takes the mark, and so does the tile's fill in the
    -- tracker, which hands it to its last event.
    if our_end(event) then
      fill := ACCEPTED;
    endif;
    if our_end(event_reg) & !fire & strobe then
      event_marked := true;
    endif;
    if event_reg = EV_NONE | fire then
      event_reg := load;
      event_marked := false;
    endif;
    if our_end(load) then
      fill := HELD;
      event_marked := carried | strobe;
      carried := false;
    elsif fill = FLYING & strobe then
      carried := true;
    endif;

    -- mark FIFO, whose room is the count before this cycle's pop
    if our_mark | other_mark then
      assert mark_count < MARK_DEPTH "the mark FIFO overflows";
    endif;
    if mark_pop then
      for i: 0..MARK_DEPTH-2 do
        if i + 1 < mark_count then
          mark_queue[i] := mark_queue[i + 1];
        endif;
      endfor;
      undefine mark_queue[mark_count - 1];
      mark_count := mark_count - 1;
    endif;
    if other_mark then
      mark_queue[mark_count] := false;
      mark_count := mark_count + 1;
      other_mark_used := true;
    endif;
    if our_mark then
      mark_queue[mark_count] := true;
      mark_count := mark_count + 1;
      mark := MARK_WAITING;
    endif;
    if our_verify then
      verify_pending := true;
      verify := MARK_WAITING;
    endif;
  end;
  endalias;
endruleset;

invariant "no request waits on a fill whose fill-done has passed"
  forall q: 0..REQUESTS-1 do
    q < queue_count -> (queue[q].wait -> fill != DONE)
  end;

invariant "a hit is only dispatched after the bank write"
  forall q: 0..REQUESTS-1 do
    q < queue_count -> ((queue[q].class = HIT & !queue[q].wait) -> bank_written)
  end;

invariant "the entry is faulted after a mark"
  (fill = DONE & (mark = MARK_WRITTEN | verify = MARK_WRITTEN)) -> ram = FAULTED;

liveness "every request reaches dispatch and every mark is written"
  issued = REQUESTS & !lookup_s1.valid & !result.valid & queue_count = 0 & fill = DONE & mark != MARK_WAITING & verify != MARK_WAITING;
