-- The demand lookup pipeline and the fill-end path of one tile, cycle by cycle.
-- The tile starts in flight with its walk write already in the index. Other
-- tiles show up only as words and ends in the queues and as one mark, and
-- their fill traffic stops at the tile's last word, since what comes later
-- queues behind it. Marks of the tile arrive from the cycle its last word is
-- accepted, because a mark only comes from a decode of its ring data.

const
  REQUESTS: 3;
  RING_DEPTH: 3;
  END_DEPTH: 4;
  MARK_DEPTH: 2;

  -- A fill end waits in the tracker while the fill-end queue is full. Timeout
  -- ends carry no word, so the ring queue's depth does not bound them.
  END_STALL: true;

  -- A mark or verify mark waits while a fill end of its tile is in the
  -- fill-end queue, so a mark that arrives after a fill's last word is written
  -- after its fill end. Marks of other tiles do not wait.
  MARKS_WAIT: true;

  -- Written pulses are counted, because a pulse can arrive while a timeout end
  -- is at the head of the fill-end queue.
  PULSE_COUNT: true;

type
  entry_e: enum { EMPTY, INFLIGHT, PRESENT, FAULTED };
  word_e: enum { WORD, OTHER_LAST, OUR_LAST };
  end_e: enum { OTHER_BEAT, OTHER_TIMEOUT, OUR_BEAT, OUR_FAILED, OUR_TIMEOUT };
  event_e: enum { EV_NONE, EV_WORD, EV_OTHER_LAST, EV_OTHER_TIMEOUT,
                  EV_OUR_LAST, EV_OUR_FAILED, EV_OUR_TIMEOUT };
  port_e: enum { PORT_IDLE, PORT_FILL_PRESENT, PORT_FILL_FAULTED, PORT_MARK, PORT_VERIFY };
  class_e: enum { HIT, MERGE, CONCEAL };
  fill_e: enum { FLYING, ACCEPTED, INDEXED, DONE };
  mark_e: enum { MARK_NONE, MARK_WAITING, MARK_WRITTEN };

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

-- One clock edge. event: the tracker's event in this cycle. conflict: a load
-- wants the bank of the ring queue's head. issue: a lookup of the tile reads
-- the index. our_mark, other_mark, our_verify: marks reaching the fetch.
-- stall: no decompressor takes the dispatch head.
ruleset event: event_e; conflict: boolean; issue: boolean; our_mark: boolean;
        other_mark: boolean; our_verify: boolean; stall: boolean do
  rule "clock"
    (event = EV_NONE | fill = FLYING) &
    (!conflict | ring_count > 0) &
    (!stall | queue_count > 0) &
    (!our_end(event) | fill = FLYING) &
    (!has_beat(event) | ring_count < RING_DEPTH) &
    (!is_end(event) | !END_STALL | end_count < END_DEPTH) &
    (!issue | issued < REQUESTS) &
    (!our_mark | (mark = MARK_NONE & (fill != FLYING | our_end(event)))) &
    (!our_verify | (verify = MARK_NONE & (fill != FLYING | our_end(event)))) &
    (!other_mark | (!other_mark_used & !our_mark))
  ==>
  var
    ring_write: boolean;
    ring_word: word_e;
    pulse_available: boolean;
    pulse_is_ours: boolean;
    end_leave: boolean;
    beat_leave: boolean;
    end_head: end_e;
    mark_pop: boolean;
    ours_queued: boolean;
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

    -- bank write of the ring queue head
    ring_write := ring_count > 0 & (!conflict | turned_away);
    if ring_write then
      ring_word := ring_queue[0];
      if ring_word = OUR_LAST then
        bank_written := true;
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

    -- index write priority mux
    ours_queued := false;
    for i: 0..END_DEPTH-1 do
      if i < end_count then
        if end_ours(end_queue[i]) then
          ours_queued := true;
        endif;
      endif;
    endfor;
    mark_pop := false;
    port_next := PORT_IDLE;
    if end_leave then
      if end_ours(end_head) then
        if end_head = OUR_BEAT then
          port_next := PORT_FILL_PRESENT;
        else
          port_next := PORT_FILL_FAULTED;
        endif;
      endif;
    elsif mark_count > 0 & !(MARKS_WAIT & ours_queued & mark_queue[0]) then
      mark_pop := true;
      if mark_queue[0] then
        port_next := PORT_MARK;
      endif;
    elsif verify_pending & !(MARKS_WAIT & ours_queued) then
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
      assert mark != MARK_WRITTEN & verify != MARK_WRITTEN
        "the fill end overwrites a mark that arrived after its last word";
      fill := INDEXED;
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

    -- written pulse and pulse queue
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
        assert pulse_count < END_DEPTH "the pulse queue overflows";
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
      endif;
      ring_count := ring_count + 1;
    endif;

    -- fetch fill-end queue, whose room is the count before this cycle's pop
    if is_end(event) then
      assert end_count < END_DEPTH "the fill-end queue overflows";
    endif;
    if end_leave then
      for i: 0..END_DEPTH-2 do
        if i + 1 < end_count then
          end_queue[i] := end_queue[i + 1];
        endif;
      endfor;
      undefine end_queue[end_count - 1];
      end_count := end_count - 1;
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
    if our_end(event) then
      fill := ACCEPTED;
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
