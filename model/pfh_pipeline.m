-- Pigeonhole-FH pipeline model: tracker decision slots against a framer
-- that runs concurrently, with deferred copies, end reports, give-back
-- behind a fence, the store drain and its hand-back, in header order

const
  UNITS: 4;
  LINES: 2;
  PACKETS: 2;
  FIFO_DEPTH: 2;
  QUEUE_DEPTH: 4;
  -- Entries a decision or a deadline leaves free for end reports
  END_RESERVE: 2;

type
  unit_t: 0..UNITS-1;
  pos_t: 0..UNITS;
  line_t: 0..LINES-1;
  packet_t: 0..PACKETS-1;
  fifo_index_t: 0..FIFO_DEPTH-1;
  queue_index_t: 0..QUEUE_DEPTH-1;
  command_kind_t: enum { EMIT, DRAIN, FENCE };
  verdict_t: enum { UNDECIDED, DEFERRED, TO_EMIT, TO_STORE, TO_DROP };
  stamp_t: 0..LINES * PACKETS;

  -- Packet p of every line carries units 2p and 2p+1
  entry_t: record
    valid: boolean;
    packet: packet_t;
    stamp: stamp_t;
    tail_in: boolean;
    frame_error: boolean;
    verdict: verdict_t;
  end;

  command_t: record
    valid: boolean;
    kind: command_kind_t;
    line: line_t;
    first: unit_t;
    last: unit_t;
  end;

var
  sent: array [line_t] of 0..PACKETS;
  fifo: array [line_t] of array [fifo_index_t] of entry_t;
  queue: array [queue_index_t] of command_t;
  tail: pos_t;
  committed: array [unit_t] of boolean;
  in_flight: array [unit_t] of boolean;
  held: array [unit_t] of boolean;
  gap_open: boolean;
  gap_first: unit_t;
  gap_last: unit_t;
  gap_filling: boolean;
  discarding: boolean;
  framing: boolean;
  frame_pos: pos_t;
  end_pending: boolean;
  end_short: boolean;
  end_first: unit_t;
  end_next: pos_t;
  end_last: unit_t;
  end_fence: boolean;
  end_cut: boolean;
  cut_count: 0..QUEUE_DEPTH + 1;
  emitted: array [unit_t] of 0..2;
  gap_records: array [unit_t] of 0..2;
  last_live: -1..UNITS-1;
  errors_left: 0..1;
  good: array [unit_t] of boolean;
  fence_outstanding: boolean;
  stamp_next: stamp_t;
  room: array [line_t] of boolean;

function first_unit(p: packet_t): unit_t;
begin
  return 2 * p;
end;

function queue_count(): 0..QUEUE_DEPTH;
var n: 0..QUEUE_DEPTH;
begin
  n := 0;
  for i: queue_index_t do
    if queue[i].valid then n := n + 1; endif;
  endfor;
  return n;
end;

procedure push_command(kind: command_kind_t; line: line_t; first: unit_t; last: unit_t);
var n: 0..QUEUE_DEPTH;
begin
  n := queue_count();
  assert n < QUEUE_DEPTH "command queue overflow";
  queue[n].valid := true;
  queue[n].kind := kind;
  queue[n].line := line;
  queue[n].first := first;
  queue[n].last := last;
  if kind = EMIT then cut_count := cut_count + 1; endif;
end;

procedure pop_command();
begin
  for i: queue_index_t do
    if i < QUEUE_DEPTH - 1 then
      queue[i] := queue[i + 1];
    endif;
  endfor;
  undefine queue[QUEUE_DEPTH - 1];
  queue[QUEUE_DEPTH - 1].valid := false;
end;

procedure pop_fifo(l: line_t);
begin
  fifo[l][0] := fifo[l][1];
  undefine fifo[l][1];
  fifo[l][1].valid := false;
end;

function direct(): boolean;
begin
  if gap_open then return false; endif;
  for u: unit_t do
    if held[u] then return false; endif;
  endfor;
  return true;
end;

-- A unit is useful when nothing holds, emits or has given it up
function useful(u: unit_t): boolean;
begin
  return !committed[u] & gap_records[u] = 0;
end;

function overlaps_flight(p: packet_t): boolean;
begin
  return in_flight[first_unit(p)] | in_flight[first_unit(p) + 1];
end;

-- Header order: an older head of another line that has no verdict yet goes
-- first, unless it is deferred or its verdict queue is full
function older_head_waits(l: line_t): boolean;
begin
  for m: line_t do
    if m != l & fifo[m][0].valid & fifo[m][0].verdict = UNDECIDED & room[m]
       & fifo[m][0].stamp < fifo[l][0].stamp then
      return true;
    endif;
  endfor;
  return false;
end;

-- Emission and checks
procedure emit_live(u: unit_t);
begin
  assert emitted[u] = 0 "unit emitted twice";
  assert last_live < u "live units out of order";
  emitted[u] := 1;
  last_live := u;
end;

procedure drain_run();
var stop: pos_t;
    first: pos_t;
    last: pos_t;
    found: boolean;
begin
  stop := tail;
  if gap_open then stop := gap_first; endif;
  found := false;
  for u: unit_t do
    if held[u] & u < stop then
      if !found then first := u; found := true; endif;
      last := u;
    endif;
  endfor;
  if found then
    for u: unit_t do
      if first <= u & u <= last then held[u] := false; in_flight[u] := true; endif;
    endfor;
    push_command(DRAIN, 0, first, last);
  endif;
end;

-- Tracker slot: decide the head of one line
procedure decide(l: line_t; i: fifo_index_t);
var p: packet_t;
    a: unit_t;
    b: unit_t;
    run_first: unit_t;
    run_last: unit_t;
    found: boolean;
begin
  p := fifo[l][i].packet;
  a := first_unit(p);
  b := a + 1;
  found := false;
  for u: unit_t do
    if a <= u & u <= b & useful(u) then
      if !found then run_first := u; found := true; endif;
      if found & u = run_first + (u - run_first) then run_last := u; endif;
    endif;
  endfor;
  -- A copy waits only while a cut-through packet is in flight, since a drained
  -- packet is given back only behind the short end of one
  if !found then
    if overlaps_flight(p) & cut_count > 0 then
      fifo[l][i].verdict := DEFERRED;
    else
      fifo[l][i].verdict := TO_DROP;
    endif;
    return;
  endif;
  if run_first = tail & direct() then
    for u: unit_t do
      if run_first <= u & u <= run_last then committed[u] := true; in_flight[u] := true; endif;
    endfor;
    tail := run_last + 1;
    fifo[l][i].verdict := TO_EMIT;
    push_command(EMIT, l, run_first, run_last);
  elsif gap_open & !gap_filling & run_first = gap_first & run_last <= gap_last then
    for u: unit_t do
      if run_first <= u & u <= run_last then committed[u] := true; in_flight[u] := true; endif;
    endfor;
    gap_filling := true;
    fifo[l][i].verdict := TO_EMIT;
    push_command(EMIT, l, run_first, run_last);
  elsif fifo[l][i].tail_in then
    if fifo[l][i].frame_error then
      fifo[l][i].verdict := TO_DROP;
      return;
    endif;
    if run_first >= tail then
      if run_first > tail & !gap_open then
        gap_open := true;
        gap_first := tail;
        gap_last := run_first - 1;
        gap_filling := false;
      endif;
      tail := run_last + 1;
    endif;
    for u: unit_t do
      if run_first <= u & u <= run_last then committed[u] := true; held[u] := true; endif;
    endfor;
    fifo[l][i].verdict := TO_STORE;
  endif;
end;

-- Tracker slot: an end report
procedure take_end_report();
var give_first: unit_t;
begin
  end_pending := false;
  if end_fence then
    fence_outstanding := false;
    return;
  endif;
  if end_cut then
    assert cut_count > 0 "cut-through end report not counted";
    cut_count := cut_count - 1;
  endif;
  for u: unit_t do
    if end_first <= u & u <= end_last then in_flight[u] := false; endif;
  endfor;
  if end_short then
    for u: unit_t do
      if end_next <= u & u <= end_last then committed[u] := false; endif;
    endfor;
    if !fence_outstanding then
      push_command(FENCE, 0, 0, 0);
      fence_outstanding := true;
    endif;
    give_first := end_next;
    if give_first < tail then
      if gap_open & gap_first <= give_first & give_first <= gap_last + 1 then
        gap_filling := false;
        gap_first := give_first;
      elsif !gap_open | give_first < gap_first then
        tail := give_first;
        gap_open := false;
        for u: unit_t do
          if u >= give_first then
            if held[u] then held[u] := false; committed[u] := false; endif;
          endif;
        endfor;
      endif;
    endif;
  elsif gap_open & gap_filling & end_first = gap_first then
    gap_filling := false;
    if end_last = gap_last then
      gap_open := false;
      drain_run();
    else
      gap_first := end_last + 1;
    endif;
  endif;
end;

startstate "reset"
begin
  for l: line_t do
    sent[l] := 0;
    for i: fifo_index_t do
      fifo[l][i].valid := false;
    endfor;
  endfor;
  for i: queue_index_t do
    queue[i].valid := false;
  endfor;
  tail := 0;
  stamp_next := 0;
  for l: line_t do
    room[l] := true;
  endfor;
  for u: unit_t do
    committed[u] := false;
    in_flight[u] := false;
    held[u] := false;
    emitted[u] := 0;
    gap_records[u] := 0;
    good[u] := false;
  endfor;
  gap_open := false;
  gap_filling := false;
  discarding := false;
  fence_outstanding := false;
  framing := false;
  frame_pos := 0;
  end_pending := false;
  end_short := false;
  end_fence := false;
  end_cut := false;
  cut_count := 0;
  last_live := -1;
  errors_left := 1;
end;

-- Lines: a packet's header arrives, later its tail
ruleset l: line_t do
  rule "header arrives"
    sent[l] < PACKETS & !fifo[l][FIFO_DEPTH - 1].valid
  ==>
  var i: fifo_index_t;
  begin
    if fifo[l][0].valid then i := 1; else i := 0; endif;
    fifo[l][i].valid := true;
    fifo[l][i].packet := sent[l];
    fifo[l][i].stamp := stamp_next;
    stamp_next := stamp_next + 1;
    fifo[l][i].tail_in := false;
    fifo[l][i].frame_error := false;
    fifo[l][i].verdict := UNDECIDED;
    sent[l] := sent[l] + 1;
  end;

  rule "line loses a packet"
    sent[l] < PACKETS
  ==>
  begin
    sent[l] := sent[l] + 1;
  end;

  -- The line's verdict queue fills with verdicts of other feeds and empties again
  rule "verdict queue fills"
    room[l]
  ==>
  begin
    room[l] := false;
  end;

  rule "verdict queue empties"
    !room[l]
  ==>
  begin
    room[l] := true;
  end;

  ruleset i: fifo_index_t do
    ruleset bad: boolean do
      rule "tail arrives"
        fifo[l][i].valid & !fifo[l][i].tail_in & (!bad | errors_left > 0)
        & (i = 0 | fifo[l][0].tail_in)
      ==>
      begin
        fifo[l][i].tail_in := true;
        fifo[l][i].frame_error := bad;
        if !bad then
          good[first_unit(fifo[l][i].packet)] := true;
          good[first_unit(fifo[l][i].packet) + 1] := true;
        endif;
        if bad then errors_left := 0; endif;
      end;
    end;
  end;

  -- Decisions in FIFO order: only the head of a line is decided
  rule "tracker decides a head"
    !end_pending & fifo[l][0].valid & room[l] & !older_head_waits(l)
    & (fifo[l][0].verdict = UNDECIDED) & queue_count() < QUEUE_DEPTH - END_RESERVE
  ==>
  begin
    decide(l, 0);
  end;

  rule "dropped head leaves"
    fifo[l][0].valid & fifo[l][0].verdict = TO_DROP & fifo[l][0].tail_in
  ==>
  begin
    pop_fifo(l);
  end;

  rule "stored head is copied"
    fifo[l][0].valid & fifo[l][0].verdict = TO_STORE
    & (gap_open | queue_count() < QUEUE_DEPTH - END_RESERVE)
  ==>
  begin
    pop_fifo(l);
    if !gap_open then drain_run(); endif;
  end;
end;

-- End reports take the tracker slot before any new decision. The framer and
-- a drain that spans several packets wait for the report, so a report needs
-- room only when it pushes a fence or the drain behind a closed fill.
function end_may_push(): boolean;
begin
  if end_fence then return false; endif;
  if end_short then return !fence_outstanding; endif;
  return gap_open & gap_filling & end_first = gap_first;
end;

rule "tracker takes an end report"
  end_pending & (queue_count() < QUEUE_DEPTH | !end_may_push())
==>
begin
  take_end_report();
  for l: line_t do
    if fifo[l][0].valid & fifo[l][0].verdict = DEFERRED then
      fifo[l][0].verdict := UNDECIDED;
    endif;
  endfor;
end;

-- Framer: the head command, one unit per step
rule "framer starts or discards a command"
  queue[0].valid & !framing & !end_pending
==>
begin
  if queue[0].kind = FENCE then
    discarding := false;
    end_pending := true;
    end_fence := true;
    end_cut := false;
    pop_command();
  elsif discarding then
    if queue[0].kind = EMIT then
      assert fifo[queue[0].line][0].valid & fifo[queue[0].line][0].verdict = TO_EMIT
        "discarded packet is not at its line head";
      pop_fifo(queue[0].line);
    endif;
    end_pending := true;
    end_fence := false;
    end_cut := queue[0].kind = EMIT;
    end_short := true;
    end_first := queue[0].first;
    end_next := queue[0].first;
    end_last := queue[0].last;
    pop_command();
  else
    framing := true;
    frame_pos := queue[0].first;
  endif;
end;

rule "framer emits a unit"
  framing & frame_pos <= queue[0].last
  & !(queue[0].kind = DRAIN & frame_pos < queue[0].last & end_pending)
  & (queue[0].kind = DRAIN
     | (fifo[queue[0].line][0].valid & fifo[queue[0].line][0].verdict = TO_EMIT
        & (frame_pos % 2 = 0 | fifo[queue[0].line][0].tail_in)))
==>
begin
  if queue[0].kind = EMIT & frame_pos % 2 = 1 & fifo[queue[0].line][0].frame_error then
    framing := false;
    discarding := true;
    end_pending := true;
    end_fence := false;
    end_cut := true;
    end_short := true;
    end_first := queue[0].first;
    end_next := frame_pos;
    end_last := queue[0].last;
    pop_fifo(queue[0].line);
    pop_command();
  else
    emit_live(frame_pos);
    -- Each unit of a drain stands for one packet of a longer run. It reports
    -- its end, and the command stays until the last one.
    if queue[0].kind = DRAIN & frame_pos < queue[0].last then
      end_pending := true;
      end_fence := false;
      end_cut := false;
      end_short := false;
      end_first := frame_pos;
      end_next := frame_pos + 1;
      end_last := frame_pos;
    endif;
    frame_pos := frame_pos + 1;
  endif;
end;

rule "framer ends a packet"
  framing & frame_pos > queue[0].last & !end_pending
==>
begin
  framing := false;
  if queue[0].kind = EMIT then
    pop_fifo(queue[0].line);
  endif;
  end_pending := true;
  end_fence := false;
  end_cut := queue[0].kind = EMIT;
  end_short := false;
  end_first := queue[0].first;
  if queue[0].kind = DRAIN then end_first := queue[0].last; endif;
  end_next := frame_pos;
  end_last := queue[0].last;
  pop_command();
end;

-- Abandon deadline of the gap under the stall policy, reached only after
-- both lines have passed the gap, as the hold time covers the line skew
function lines_passed(): boolean;
begin
  for l: line_t do
    if sent[l] * 2 <= gap_last then return false; endif;
    for i: fifo_index_t do
      if fifo[l][i].valid & first_unit(fifo[l][i].packet) + 1 >= gap_first
         & first_unit(fifo[l][i].packet) <= gap_last then
        return false;
      endif;
    endfor;
  endfor;
  return true;
end;

-- A declaration waits until no emitted unit is in flight
function flight_empty(): boolean;
begin
  for u: unit_t do
    if in_flight[u] then return false; endif;
  endfor;
  return true;
end;

rule "abandon deadline"
  gap_open & !gap_filling & lines_passed() & flight_empty()
  & queue_count() < QUEUE_DEPTH - END_RESERVE
==>
begin
  for u: unit_t do
    if gap_first <= u & u <= gap_last then
      assert !good[u] "gap record although a line delivered the unit";
      assert gap_records[u] = 0 "unit in two gap records";
      gap_records[u] := 1;
      if last_live < u then last_live := u; endif;
    endif;
  endfor;
  gap_open := false;
  drain_run();
end;

rule "restart"
  sent[0] = PACKETS & sent[1] = PACKETS & !fifo[0][0].valid & !fifo[1][0].valid
  & !queue[0].valid & !framing & !end_pending & !gap_open
==>
begin
  for u: unit_t do
    assert !held[u] & !in_flight[u] "state left behind";
    assert cut_count = 0 "cut-through count left behind";
    assert u >= tail | emitted[u] = 1 | gap_records[u] = 1 "unit below the tail neither emitted nor declared";
  endfor;
  for l: line_t do
    sent[l] := 0;
  endfor;
  tail := 0;
  stamp_next := 0;
  for u: unit_t do
    committed[u] := false;
    emitted[u] := 0;
    gap_records[u] := 0;
    good[u] := false;
  endfor;
  last_live := -1;
  errors_left := 1;
  discarding := false;
end;

invariant "a unit leaves at most once"
  forall u: unit_t do emitted[u] + gap_records[u] <= 1 end;

invariant "units below the tail are committed, emitted or declared"
  forall u: unit_t do
    u < tail -> (committed[u] | emitted[u] = 1 | gap_records[u] = 1 | (gap_open & gap_first <= u & u <= gap_last))
  end;
