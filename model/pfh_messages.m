-- Pigeonhole-FH message model: one feed, two lines, the recovery input,
-- two gap entries, a small store and one session change

const
  MODULUS: 16;
  FIRST_SEQ: 14;
  UNITS: 4;
  STORE_BLOCKS: 4;
  HIGH_WATER: 1;
  GAPS: 2;
  A_PACKETS: 6;
  B_PACKETS: 3;

type
  seq_t: 0..MODULUS-1;
  off_t: 0..UNITS-1;
  len_t: 0..UNITS;
  session_t: 0..1;
  policy_t: enum { STALL, PUBLISH };
  gap_state_t: enum { OPEN, REQUESTED, PUBLISHED };
  gap_index_t: 0..GAPS-1;
  count_t: 0..2;
  blocks_t: 0..STORE_BLOCKS;
  live_t: -1..UNITS-1;

  gap_t: record
    valid: boolean;
    first: off_t;
    last: off_t;
    state: gap_state_t;
  end;

  parked_t: record
    valid: boolean;
    first: off_t;
    count: len_t;
  end;

var
  policy: policy_t;
  session: session_t;
  tail: seq_t;
  line_a: 0..A_PACKETS;
  line_b: 0..B_PACKETS;
  gaps: array [gap_index_t] of gap_t;
  held: array [off_t] of boolean;
  parked: array [off_t] of parked_t;
  free: blocks_t;
  requested: array [off_t] of boolean;
  emitted: array [session_t] of array [off_t] of count_t;
  gap_records: array [session_t] of array [off_t] of count_t;
  abandoned: array [session_t] of array [off_t] of boolean;
  last_live: array [session_t] of live_t;
  session_records: count_t;
  ends_short: boolean;

-- Line A carries one unit a packet, line B two
function a_session(i: 0..A_PACKETS-1): session_t;
begin
  if i < 4 then return 0; else return 1; endif;
end;

function a_first(i: 0..A_PACKETS-1): off_t;
begin
  if i < 4 then return i; else return i - 4; endif;
end;

function b_session(i: 0..B_PACKETS-1): session_t;
begin
  if i < 2 then return 0; else return 1; endif;
end;

function b_first(i: 0..B_PACKETS-1): off_t;
begin
  if i = 1 then return 2; else return 0; endif;
end;

function b_count(i: 0..B_PACKETS-1): len_t;
begin
  return 2;
end;

function session_units(s: session_t): len_t;
begin
  if s = 0 then return 4; else return 2; endif;
end;

-- Serial arithmetic on wire sequences
function seq_of(o: off_t): seq_t;
begin
  return (FIRST_SEQ + o) % MODULUS;
end;

function off_of(q: seq_t): off_t;
begin
  return (q + MODULUS - FIRST_SEQ) % MODULUS;
end;

function before(a: seq_t; b: seq_t): boolean;
begin
  return ((a + MODULUS - b) % MODULUS) >= MODULUS / 2;
end;

function tail_off(): len_t;
begin
  return (tail + MODULUS - FIRST_SEQ) % MODULUS;
end;

function held_blocks(): blocks_t;
var n: blocks_t;
begin
  n := 0;
  for o: off_t do
    if held[o] then n := n + 1; endif;
    if parked[o].valid then n := n + parked[o].count; endif;
  endfor;
  return n;
end;

function direct(): boolean;
begin
  for g: gap_index_t do
    if gaps[g].valid & gaps[g].state != PUBLISHED then return false; endif;
  endfor;
  for o: off_t do
    if held[o] then return false; endif;
  endfor;
  return true;
end;

function gap_count(): 0..GAPS;
var n: 0..GAPS;
begin
  n := 0;
  for g: gap_index_t do
    if gaps[g].valid then n := n + 1; endif;
  endfor;
  return n;
end;

function oldest_unpublished(g: gap_index_t): boolean;
begin
  for i: gap_index_t do
    if i < g & gaps[i].valid & gaps[i].state != PUBLISHED then return false; endif;
  endfor;
  return gaps[g].state != PUBLISHED;
end;

function in_gap(o: off_t): boolean;
begin
  for g: gap_index_t do
    if gaps[g].valid & gaps[g].first <= o & o <= gaps[g].last then return true; endif;
  endfor;
  return false;
end;

-- Output
procedure emit_live(o: off_t);
begin
  assert emitted[session][o] = 0 "unit emitted twice";
  assert last_live[session] < o "live units out of order";
  emitted[session][o] := emitted[session][o] + 1;
  last_live[session] := o;
end;

procedure emit_out_of_order(o: off_t);
begin
  assert emitted[session][o] = 0 "unit emitted twice";
  assert gap_records[session][o] = 1 "out-of-order unit without its gap record";
  emitted[session][o] := emitted[session][o] + 1;
end;

procedure gap_record(first: off_t; last: off_t);
begin
  for o: off_t do
    if first <= o & o <= last then
      assert gap_records[session][o] = 0 "unit in two gap records";
      gap_records[session][o] := 1;
    endif;
  endfor;
end;

procedure abandon_units(first: off_t; last: off_t);
begin
  for o: off_t do
    if first <= o & o <= last then abandoned[session][o] := true; endif;
  endfor;
end;

-- Gap table, kept in sequence order
procedure remove_gap(g: gap_index_t);
begin
  if g = 0 & gaps[1].valid then
    gaps[0] := gaps[1];
  else
    gaps[g].valid := false;
  endif;
  gaps[GAPS-1].valid := false;
  undefine gaps[GAPS-1];
  gaps[GAPS-1].valid := false;
end;

-- Drain the held run in front of the next unresolved gap
procedure drain();
var stop: len_t;
begin
  stop := tail_off();
  for g: gap_index_t do
    if gaps[g].valid & gaps[g].state != PUBLISHED & gaps[g].first < stop then
      stop := gaps[g].first;
    endif;
  endfor;
  for o: off_t do
    if held[o] & o < stop then
      held[o] := false;
      free := free + 1;
      if emitted[session][o] = 0 then emit_live(o); endif;
    endif;
  endfor;
end;

-- Declare the oldest gap early or at its abandon deadline
procedure declare_oldest();
begin
  if gaps[0].state = PUBLISHED then
    abandon_units(gaps[0].first, gaps[0].last);
  else
    gap_record(gaps[0].first, gaps[0].last);
    if policy = PUBLISH then
      gaps[0].state := PUBLISHED;
      for o: off_t do
        if gaps[0].first <= o & o <= gaps[0].last then requested[o] := false; endif;
      endfor;
      drain();
      return;
    endif;
    abandon_units(gaps[0].first, gaps[0].last);
  endif;
  for o: off_t do
    if gaps[0].first <= o & o <= gaps[0].last then requested[o] := false; endif;
  endfor;
  remove_gap(0);
  drain();
end;

procedure add_gap(first: off_t; last: off_t; state: gap_state_t);
begin
  if gap_count() = GAPS then declare_oldest(); endif;
  if gaps[0].valid then
    assert !gaps[1].valid "gap table overflow";
    gaps[1].valid := true;
    gaps[1].first := first;
    gaps[1].last := last;
    gaps[1].state := state;
  else
    gaps[0].valid := true;
    gaps[0].first := first;
    gaps[0].last := last;
    gaps[0].state := state;
  endif;
end;

-- Return given-back units to the table in sequence order
procedure insert_gap(first: off_t; last: off_t; state: gap_state_t);
begin
  assert gap_count() < GAPS "gap table overflow";
  if gaps[0].valid & first < gaps[0].first then
    gaps[1] := gaps[0];
    gaps[0].first := first;
    gaps[0].last := last;
    gaps[0].state := state;
  elsif gaps[0].valid then
    gaps[1].valid := true;
    gaps[1].first := first;
    gaps[1].last := last;
    gaps[1].state := state;
  else
    gaps[0].valid := true;
    gaps[0].first := first;
    gaps[0].last := last;
    gaps[0].state := state;
  endif;
end;

procedure open_gap(first: off_t; last: off_t);
begin
  add_gap(first, last, OPEN);
end;

-- Store a run; the caller moves the tail first, so a declaration drains it too
function fits(first: off_t; last: off_t): boolean;
begin
  return held_blocks() + (last - first + 1) <= STORE_BLOCKS;
end;

procedure store(first: off_t; last: off_t);
begin
  for o: off_t do
    if first <= o & o <= last then
      held[o] := true;
      free := free - 1;
    endif;
  endfor;
end;

procedure check_quota();
begin
  if held_blocks() >= STORE_BLOCKS - HIGH_WATER & gaps[0].valid then declare_oldest(); endif;
end;

-- Decide one accepted run of the current session
procedure decide_run(first: off_t; last: off_t; from_recovery: boolean);
var g: gap_index_t;
    found: boolean;
    gap_first: off_t;
    gap_last: off_t;
    state: gap_state_t;
    start: seq_t;
begin
  start := seq_of(first);
  if ends_short & !before(start, tail) then
    return;
  endif;
  if start = tail then
    if direct() then
      for o: off_t do
        if first <= o & o <= last then emit_live(o); endif;
      endfor;
      tail := (seq_of(last) + 1) % MODULUS;
    elsif fits(first, last) then
      store(first, last);
      tail := (seq_of(last) + 1) % MODULUS;
      check_quota();
    endif;
  elsif before(tail, start) then
    if fits(first, last) then
      store(first, last);
      open_gap(tail_off(), first - 1);
      tail := (seq_of(last) + 1) % MODULUS;
      check_quota();
    endif;
  else
    found := false;
    for i: gap_index_t do
      if !found & gaps[i].valid & gaps[i].first <= first & last <= gaps[i].last then
        found := true;
        g := i;
      endif;
    endfor;
    assert found "run below the tail outside every gap";
    gap_first := gaps[g].first;
    gap_last := gaps[g].last;
    state := gaps[g].state;
    if state = PUBLISHED then
      for o: off_t do
        if first <= o & o <= last & !ends_short then emit_out_of_order(o); endif;
        if first <= o & o <= last then requested[o] := false; endif;
      endfor;
      if !ends_short then abandon_units(first, last); endif;
      if first = gap_first & last = gap_last then
        remove_gap(g);
      elsif first = gap_first then
        gaps[g].first := last + 1;
      elsif last = gap_last then
        gaps[g].last := first - 1;
      else
        gaps[g].last := first - 1;
        add_gap(last + 1, gap_last, state);
      endif;
      -- Units of a short end go back to a published gap that owes its request,
      -- or with a full table into an abandoned-gap record
      if ends_short then
        if gap_count() < GAPS then
          insert_gap(first, last, PUBLISHED);
          for o: off_t do
            if first <= o & o <= last then requested[o] := true; endif;
          endfor;
        else
          abandon_units(first, last);
        endif;
      endif;
    elsif ends_short then
      -- Any other packet that ends short returns its units unseen
      return;
    elsif oldest_unpublished(g) & first = gap_first then
      for o: off_t do
        if first <= o & o <= last then emit_live(o); requested[o] := false; endif;
      endfor;
      if last = gap_last then
        remove_gap(g);
        drain();
      else
        gaps[g].first := last + 1;
      endif;
    elsif fits(first, last) then
      store(first, last);
      for o: off_t do
        if first <= o & o <= last then requested[o] := false; endif;
      endfor;
      if first = gap_first & last = gap_last then
        remove_gap(g);
        drain();
      elsif first = gap_first then
        gaps[g].first := last + 1;
      elsif last = gap_last then
        gaps[g].last := first - 1;
      else
        gaps[g].last := first - 1;
        add_gap(last + 1, gap_last, state);
      endif;
      check_quota();
    endif;
  endif;
end;

function useful(o: off_t): boolean;
begin
  return emitted[session][o] = 0 & !held[o] & !abandoned[session][o]
         & !(gap_records[session][o] = 1 & !in_gap(o) & before(seq_of(o), tail));
end;

function parked_unit(u: off_t): boolean;
begin
  for o: off_t do
    if parked[o].valid & parked[o].first <= u & u < parked[o].first + parked[o].count then
      return true;
    endif;
  endfor;
  return false;
end;

function parked_times(u: off_t): 0..UNITS;
var n: 0..UNITS;
begin
  n := 0;
  for o: off_t do
    if parked[o].valid & parked[o].first <= u & u < parked[o].first + parked[o].count then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

procedure park(u: off_t);
var done: boolean;
begin
  done := false;
  for o: off_t do
    if !done & !parked[o].valid & held_blocks() + 1 <= STORE_BLOCKS then
      parked[o].valid := true;
      parked[o].first := u;
      parked[o].count := 1;
      free := free - 1;
      done := true;
    endif;
  endfor;
end;

function gap_ends_at(o: off_t): boolean;
begin
  for g: gap_index_t do
    if gaps[g].valid & gaps[g].last = o then return true; endif;
  endfor;
  return false;
end;

-- Decide a packet, one run at a time
procedure decide(s: session_t; first: off_t; count: len_t; from_recovery: boolean);
var run_first: off_t;
    run_last: off_t;
    active: boolean;
    slot: off_t;
begin
  if s < session then return; endif;
  -- A pending session keeps each unit once, so a copy parks only the units
  -- not parked yet and one that holds nothing else is a duplicate
  if s > session then
    if ends_short then return; endif;
    for u: off_t do
      if first <= u & u < first + count & !parked_unit(u) then
        park(u);
      endif;
    endfor;
    return;
  endif;
  active := false;
  for o: off_t do
    if first <= o & o < first + count then
      if useful(o) then
        if !active then
          active := true;
          run_first := o;
        endif;
        run_last := o;
        -- A run never crosses the end of a gap, as adjacent gaps stay apart
        if gap_ends_at(o) then
          decide_run(run_first, run_last, from_recovery);
          active := false;
        endif;
      elsif active then
        decide_run(run_first, run_last, from_recovery);
        active := false;
      endif;
    endif;
  endfor;
  if active then decide_run(run_first, run_last, from_recovery); endif;
end;

-- Close the old session and replay the parked packets
procedure change_session();
var first: off_t;
    count: len_t;
begin
  while gaps[0].valid do
    if gaps[0].state != PUBLISHED then gap_record(gaps[0].first, gaps[0].last); endif;
    abandon_units(gaps[0].first, gaps[0].last);
    for o: off_t do
      if gaps[0].first <= o & o <= gaps[0].last then requested[o] := false; endif;
    endfor;
    remove_gap(0);
  endwhile;
  drain();
  session_records := session_records + 1;
  session := 1;
  tail := FIRST_SEQ;
  for o: off_t do
    if parked[o].valid then
      first := parked[o].first;
      count := parked[o].count;
      parked[o].valid := false;
      undefine parked[o].first;
      undefine parked[o].count;
      free := free + count;
      decide(1, first, count, false);
    endif;
  endfor;
end;

ruleset p: policy_t do
  startstate "enable"
  begin
    policy := p;
    session := 0;
    tail := FIRST_SEQ;
    line_a := 0;
    line_b := 0;
    free := STORE_BLOCKS;
    session_records := 0;
    ends_short := false;
    for g: gap_index_t do
      gaps[g].valid := false;
    endfor;
    for o: off_t do
      held[o] := false;
      parked[o].valid := false;
      requested[o] := false;
    endfor;
    for s: session_t do
      last_live[s] := -1;
      for o: off_t do
        emitted[s][o] := 0;
        gap_records[s][o] := 0;
        abandoned[s][o] := false;
      endfor;
    endfor;
  end;
end;

-- Lines deliver or lose their next packet
rule "line A delivers"
  line_a < A_PACKETS
==>
begin
  decide(a_session(line_a), a_first(line_a), 1, false);
  line_a := line_a + 1;
end;

rule "line A loses"
  line_a < A_PACKETS
==>
begin
  line_a := line_a + 1;
end;

rule "line B delivers"
  line_b < B_PACKETS
==>
begin
  decide(b_session(line_b), b_first(line_b), b_count(line_b), false);
  line_b := line_b + 1;
end;

rule "line B loses"
  line_b < B_PACKETS
==>
begin
  line_b := line_b + 1;
end;

rule "line B delivers a packet that ends short"
  line_b < B_PACKETS
==>
begin
  ends_short := true;
  decide(b_session(line_b), b_first(line_b), b_count(line_b), false);
  ends_short := false;
  line_b := line_b + 1;
end;

-- Hold deadline of the oldest open gap
ruleset g: gap_index_t do
  rule "hold deadline"
    gaps[g].valid & gaps[g].state = OPEN & (g = 0 | gaps[0].state != OPEN)
  ==>
  begin
    for o: off_t do
      if gaps[g].first <= o & o <= gaps[g].last then requested[o] := true; endif;
    endfor;
    if policy = STALL then
      gaps[g].state := REQUESTED;
    else
      gap_record(gaps[g].first, gaps[g].last);
      gaps[g].state := PUBLISHED;
      drain();
    endif;
  end;
end;

-- Abandon deadline of the oldest gap
rule "abandon deadline"
  gaps[0].valid & gaps[0].state != OPEN
==>
begin
  declare_oldest();
end;

-- Recovery server answers or loses one requested unit
ruleset o: off_t do
  rule "recovery delivers"
    requested[o]
  ==>
  begin
    requested[o] := false;
    decide(session, o, 1, true);
  end;

  rule "recovery loses"
    requested[o]
  ==>
  begin
    requested[o] := false;
  end;

  rule "recovery delivers a packet that ends short"
    requested[o]
  ==>
  begin
    requested[o] := false;
    ends_short := true;
    decide(session, o, 1, true);
    ends_short := false;
  end;
end;

-- Old session ends one hold time after the new one appeared
rule "session boundary"
  session = 0 & exists o: off_t do parked[o].valid end
==>
begin
  change_session();
end;

-- Start again once everything is resolved
rule "restart"
  line_a = A_PACKETS & line_b = B_PACKETS & !gaps[0].valid & !gaps[1].valid
  & forall o: off_t do !requested[o] & !parked[o].valid end
==>
begin
  for o: off_t do
    assert !held[o] "held data left behind";
  endfor;
  line_a := 0;
  line_b := 0;
  session := 0;
  tail := FIRST_SEQ;
  session_records := 0;
  for s: session_t do
    last_live[s] := -1;
    for o: off_t do
      emitted[s][o] := 0;
      gap_records[s][o] := 0;
      abandoned[s][o] := false;
    endfor;
  endfor;
end;

invariant "held plus free blocks equal the total"
  held_blocks() + free = STORE_BLOCKS;

invariant "every unit below the tail is emitted, held, in an open gap or in one gap record"
  forall o: off_t do
    (o < tail_off() & o < session_units(session)) ->
      (emitted[session][o] = 1 | held[o] | in_gap(o) | gap_records[session][o] = 1)
  end;

invariant "a unit is emitted at most once"
  forall s: session_t do
    forall o: off_t do
      emitted[s][o] <= 1 & gap_records[s][o] <= 1
    end
  end;

invariant "a unit named by a gap record is emitted, in a gap or abandoned"
  forall o: off_t do
    (o < session_units(session) & gap_records[session][o] = 1) ->
      (emitted[session][o] = 1 | in_gap(o) | abandoned[session][o])
  end;

invariant "a pending session holds each unit once"
  forall o: off_t do parked_times(o) <= 1 end;

invariant "direct mode holds nothing"
  direct() -> held_blocks() = 0 | session = 0;
