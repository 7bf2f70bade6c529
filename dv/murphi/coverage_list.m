-- Coverage list of one feed with the lines' cursors, one rule a clock cycle.

const
  NUM_SEQ: 4;           -- numbers 1 to NUM_SEQ in the current context
  PAST: NUM_SEQ + 1;
  -- The old context's number n has the key OLD_BASE + n. The unused key
  -- between the contexts keeps their intervals apart, as the tag does.
  OLD_BASE: NUM_SEQ + 1;
  OLD_SEQ: 1;
  TOP: OLD_BASE + OLD_SEQ;
  NO_NEXT: TOP + 2;     -- cursor with no interval above it
  LIST_SIZE: 3;         -- two intervals of the current context and one of the old
  LINE_A: 0;
  LINE_B: 1;
  LINE_R: 2;

type
  num_t: 0..NO_NEXT;
  ctx_t: 0..1;          -- 0 current, 1 old
  line_t: 0..2;
  slot_t: 0..LIST_SIZE - 1;
  pos_t: 0..LIST_SIZE;
  pkt_t: 0..2;
  change_t: enum {CH_EXTEND, CH_MERGE, CH_LOWER, CH_INSERT, CH_DROP};

  interval_t: record
    lo: num_t;
    hi: num_t;
  end;

  -- a line's open packet and its cursor
  line_state_t: record
    open: boolean;
    next: num_t;        -- number of the line's next message
    ready: boolean;     -- searched
    hi: num_t;          -- every number up to hi is covered or below E
    inside: boolean;    -- hi is the end of interval at - 1
    at: pos_t;          -- first interval above hi
    sent: pkt_t;
  end;

var
  expected: array [ctx_t] of num_t;
  list: array [slot_t] of interval_t;
  count: pos_t;
  line: array [line_t] of line_state_t;
  queue: array [0..2] of line_t;        -- starts waiting for the search port, oldest first
  queued: 0..3;
  received: array [num_t] of boolean;   -- plain sets of the numbers at or above E
  declared: array [num_t] of boolean;
  last: array [line_t] of array [pkt_t] of num_t;   -- last received key of each packet, 0 when none
  release_left: 0..1;
  loss_left: 0..1;
  lost_from: num_t;     -- R + 1 before a loss, until the next cycle
  released_from: num_t; -- E before a release, until the next cycle
  finished_tick: boolean;

-- CONTEXTS
function ctx_of(n: num_t): ctx_t;
begin
  if n > OLD_BASE then return 1; endif;
  return 0;
end;

function top_of(c: ctx_t): num_t;
begin
  if c = 0 then return NUM_SEQ; endif;
  return TOP;
end;

function below(n: num_t): boolean;
begin
  return n < expected[ctx_of(n)];
end;

-- LIST
function next_start(at: pos_t): num_t;
begin
  if at < count then return list[at].lo; endif;
  return NO_NEXT;
end;

function covered(n: num_t): boolean;
begin
  return !below(n) & n <= top_of(ctx_of(n)) & (received[n] | declared[n]);
end;

-- R + 1: the lowest number that is not settled
function run_next(c: ctx_t): num_t;
var n: num_t;
begin
  n := expected[c];
  while n <= top_of(c) & (received[n] | declared[n]) do n := n + 1; end;
  return n;
end;

procedure remove_at(p: pos_t);
begin
  for q: slot_t do
    if q >= p & q + 1 < count then list[q] := list[q + 1]; endif;
  endfor;
  count := count - 1;
  undefine list[count];
end;

procedure insert_at(p: pos_t; n: num_t);
begin
  assert count < LIST_SIZE "coverage list overflow";
  for j: slot_t do
    if LIST_SIZE - 1 - j > p & LIST_SIZE - 1 - j <= count then
      list[LIST_SIZE - 1 - j] := list[LIST_SIZE - 2 - j];
    endif;
  endfor;
  list[p].lo := n;
  list[p].hi := n;
  count := count + 1;
end;

-- BROADCAST
-- Every change reaches every cursor, including those searched in this cycle.
-- EXTEND: interval p now ends at n; MERGE: interval p absorbed interval p + 1;
-- LOWER: interval p now starts at n; INSERT: a new interval at p from n to hi;
-- DROP: interval p, the first of its context, left below E.
procedure broadcast(ch: change_t; p: pos_t; n: num_t; hi: num_t);
begin
  for l: line_t do
    if line[l].open & line[l].ready then
      switch ch
      case CH_EXTEND:
        if line[l].at = p + 1 & line[l].hi <= n then
          line[l].hi := n;
          line[l].inside := true;
        endif;
      case CH_MERGE:
        if line[l].at = p + 1 then
          line[l].hi := list[p].hi;
          line[l].inside := true;
        elsif line[l].at > p + 1 then
          line[l].at := line[l].at - 1;
        endif;
      case CH_LOWER:
        if line[l].at = p & line[l].hi + 1 >= n then
          line[l].hi := list[p].hi;
          line[l].inside := true;
          line[l].at := p + 1;
        endif;
      case CH_INSERT:
        if line[l].at = p & line[l].hi + 1 >= n & line[l].hi <= hi then
          line[l].hi := hi;
          line[l].inside := true;
          line[l].at := p + 1;
        elsif line[l].at > p | line[l].hi > hi then
          line[l].at := line[l].at + 1;
        endif;
      case CH_DROP:
        if line[l].at = p + 1 then line[l].inside := false; endif;
        if line[l].at > p then line[l].at := line[l].at - 1; endif;
      endswitch;
    endif;
  endfor;
end;

-- Settle lo to hi, which lie just above the interval at p - 1 (if any) and below interval p.
procedure settle_range(p: pos_t; inside: boolean; lo: num_t; hi: num_t);
begin
  if inside then
    list[p - 1].hi := hi;
    if hi + 1 = next_start(p) then
      cover true "intervals merge";
      list[p - 1].hi := list[p].hi;
      remove_at(p);
      broadcast(CH_MERGE, p - 1, hi, 0);
    else
      broadcast(CH_EXTEND, p - 1, hi, 0);
    endif;
  elsif hi + 1 = next_start(p) then
    cover true "interval grows downwards";
    list[p].lo := lo;
    broadcast(CH_LOWER, p, lo, 0);
  else
    cover count = LIST_SIZE - 1 "list reaches its bound";
    insert_at(p, lo);
    list[p].hi := hi;
    broadcast(CH_INSERT, p, lo, hi);
  endif;
end;

-- E MOVES
-- Keys below E leave the plain set and the context's first interval is trimmed or dropped.
procedure set_expected(c: ctx_t; v: num_t);
var p: pos_t;
begin
  expected[c] := v;
  while expected[c] <= top_of(c) & declared[expected[c]] do expected[c] := expected[c] + 1; end;
  for n: num_t do
    if ctx_of(n) = c & n < expected[c] then
      received[n] := false;
      declared[n] := false;
    endif;
  endfor;
  for l: line_t do
    for q: pkt_t do
      if last[l][q] != 0 & below(last[l][q]) then last[l][q] := 0; endif;
    endfor;
  endfor;
  p := 0;
  for q: slot_t do
    if q < count then
      if ctx_of(list[q].lo) < c then p := q + 1; endif;
    endif;
  endfor;
  if p < count then
    if ctx_of(list[p].lo) = c then
      if list[p].hi < expected[c] then
        remove_at(p);
        broadcast(CH_DROP, p, 0, 0);
      elsif list[p].lo < expected[c] then
        list[p].lo := expected[c];
      endif;
    endif;
  endif;
end;

-- LOSSES
procedure apply_loss(c: ctx_t; r: num_t; v: num_t);
var stop: num_t;
var p: pos_t;
begin
  stop := v;
  p := 0;
  for q: slot_t do
    if q < count then
      if list[q].lo < r then p := q + 1; endif;
    endif;
  endfor;
  if next_start(p) < stop then
    cover true "loss cut at an interval made since the hole was seen";
    stop := next_start(p);
  endif;
  for n: num_t do
    if n >= r & n < stop then
      assert !received[n] "received number declared lost";
      declared[n] := true;
    endif;
  endfor;
  lost_from := r;
  if r = expected[c] then
    set_expected(c, stop);
  else
    cover true "loss above E";
    settle_range(p, true, r, stop - 1);
  endif;
end;

-- SEARCH
-- Place a cursor for first number f on the list as it stands.
procedure search(l: line_t; f: num_t);
var done: boolean;
begin
  done := false;
  line[l].ready := true;
  for q: slot_t do
    if !done & q < count then
      if list[q].lo <= f & f <= list[q].hi + 1 then
        line[l].hi := list[q].hi;
        line[l].inside := true;
        line[l].at := q + 1;
        done := true;
      elsif list[q].lo > f then
        line[l].hi := f - 1;
        line[l].inside := false;
        line[l].at := q;
        done := true;
      endif;
    endif;
  endfor;
  if !done then
    line[l].hi := f - 1;
    line[l].inside := false;
    line[l].at := count;
  endif;
end;

procedure search_port();
begin
  if queued > 0 then
    if line[queue[0]].open then search(queue[0], line[queue[0]].next); endif;
    for i: 0..1 do
      if i + 1 < queued then queue[i] := queue[i + 1]; endif;
    endfor;
    queued := queued - 1;
    undefine queue[queued];
  endif;
end;

-- LINES
function max_sent(l: line_t): pkt_t;
begin
  if l = LINE_A then return 2; endif;
  return 1;
end;

-- two first numbers to choose from at each start: A 1 or 2, then 3 or 4; B 1 or 3; R 2 or 4,
-- or the old context's 1
function start_number(l: line_t; e: 3..5): num_t;
begin
  if e = 5 then return OLD_BASE + 1; endif;
  switch l
  case LINE_A:
    if line[l].sent = 0 then return e - 2; endif;
    return e;
  case LINE_B:
    return 2 * e - 5;
  else
    return 2 * e - 4;
  endswitch;
end;

-- 0 none, 1 MSG, 2 END, 3 to 5 PKT; a line's messages wait for its search
function event_ok(l: line_t; e: 0..5): boolean;
begin
  switch e
  case 0:
    return true;
  case 1:
    return line[l].open & line[l].ready & line[l].next <= top_of(ctx_of(line[l].next));
  case 2:
    return line[l].open & line[l].ready;
  case 5:
    return l = LINE_R & !line[l].open & line[l].sent < max_sent(l);
  else
    return !line[l].open & line[l].sent < max_sent(l);
  endswitch;
end;

-- MESSAGES
-- Cursor and list after a message; returns true for a first copy.
function advance(l: line_t): boolean;
var n: num_t;
var p: pos_t;
begin
  n := line[l].next;
  p := line[l].at;
  if below(n) then
    if n > line[l].hi then
      line[l].hi := n;
      line[l].inside := false;
    endif;
    return false;
  endif;
  if n <= line[l].hi then return false; endif;
  assert n = line[l].hi + 1 "cursor behind its line";
  if n = next_start(p) then
    cover true "cursor enters the next interval";
    line[l].hi := list[p].hi;
    line[l].inside := true;
    line[l].at := p + 1;
    return false;
  endif;

  -- first copy
  settle_range(p, line[l].inside, n, n);
  return true;
end;

procedure cycle(ev: array [line_t] of 0..5);
var n: num_t;
var verdict: array [line_t] of boolean;
var plain: boolean;
var first: boolean;
begin
  search_port();

  -- verdicts: two compares against the cursor, and the same-cycle numbers of the lines before
  for l: line_t do
    undefine verdict[l];
    if ev[l] = 1 then
      n := line[l].next;
      verdict[l] := !below(n) & n > line[l].hi & n != next_start(line[l].at);
      for k: line_t do
        if k < l & ev[k] = 1 then
          if verdict[k] & line[k].next = n then
            cover true "same-cycle first copy on an earlier line";
            verdict[l] := false;
          endif;
        endif;
      endfor;
      cover !isundefined(lost_from) & n >= lost_from & (below(n) | declared[n]) "message of a number lost in the cycle before";
      cover !isundefined(released_from) & n >= released_from & below(n) "message of a number released in the cycle before";
      cover ctx_of(n) = 1 & count > 0 "old-context message beside current-context intervals";
      plain := !covered(n) & !below(n);
      assert verdict[l] = plain "verdict differs from first arrival";
      if plain then received[n] := true; endif;
    endif;
  endfor;
  cover ev[LINE_A] = 1 & ev[LINE_B] = 1 & ev[LINE_R] = 1 "messages on three lines in one cycle";

  -- cursor and list updates in line order
  for l: line_t do
    if ev[l] = 1 then
      first := advance(l);
      assert first = verdict[l] "list update disagrees with the verdict";
      last[l][line[l].sent - 1] := line[l].next;
      line[l].next := line[l].next + 1;
    endif;
  endfor;

  -- ends and starts
  for l: line_t do
    if ev[l] = 2 then
      undefine line[l].next;
      undefine line[l].hi;
      undefine line[l].inside;
      undefine line[l].at;
      undefine line[l].ready;
      line[l].open := false;
    elsif ev[l] >= 3 then
      line[l].open := true;
      line[l].next := start_number(l, ev[l]);
      line[l].ready := false;
      undefine line[l].hi;
      undefine line[l].inside;
      undefine line[l].at;
      line[l].sent := line[l].sent + 1;
      last[l][line[l].sent - 1] := 0;
      queue[queued] := l;
      queued := queued + 1;
    endif;
  endfor;
  cover ev[LINE_A] = 1 & ev[LINE_B] = 1 & ev[LINE_R] >= 3 "a start beside messages of both other lines";
  undefine lost_from;
  undefine released_from;
end;

-- RULES
ruleset a: 0..4; b: 0..4; r: 0..5 do
  rule "cycle"
    event_ok(LINE_A, a) & event_ok(LINE_B, b) & event_ok(LINE_R, r) & (a != 0 | b != 0 | r != 0 | queued > 0)
    & (a >= 3 ? 1 : 0) + (b >= 3 ? 1 : 0) + (r >= 3 ? 1 : 0) <= 1
  ==>
  var ev: array [line_t] of 0..5;
  begin
    ev[LINE_A] := a;
    ev[LINE_B] := b;
    ev[LINE_R] := r;
    cycle(ev);
  endrule;
endruleset;

-- A release streams received numbers from E, and E then skips lost ones. It
-- never changes R + 1.
ruleset c: ctx_t; v: 2..NO_NEXT do
  rule "release"
    release_left > 0 & v > expected[c] & v <= top_of(c) + 1
    & forall n: num_t do (n >= expected[c] & n < v) -> received[n] endforall
  ==>
  var r: num_t;
  begin
    release_left := release_left - 1;
    r := run_next(c);
    cover v < r "release inside the run";
    cover c = 1 "release in the old context";
    released_from := expected[c];
    set_expected(c, v);
    assert run_next(c) = r "a release moved R + 1";
  endrule;
endruleset;

-- The hole timer works on an old view, so its end may lie past intervals made
-- since. The loss is cut at the list as it stands, after the messages of its
-- cycle, and declares from R + 1.
ruleset c: ctx_t; v: 2..NO_NEXT do
  rule "loss"
    loss_left > 0 & v > run_next(c) & run_next(c) <= top_of(c) & v <= top_of(c) + 1
  ==>
    loss_left := loss_left - 1;
    cover c = 1 "loss in the old context";
    apply_loss(c, run_next(c), v);
  endrule;
endruleset;

-- Every line sent its packets and closed them. The toggle keeps this state from
-- being reported as a deadlock, so any other stuttering state is one.
rule "lines finished"
  forall l: line_t do !line[l].open & line[l].sent = max_sent(l) endforall
==>
  finished_tick := !finished_tick;
endrule;

startstate
begin
  finished_tick := false;
  expected[0] := 1;
  expected[1] := OLD_BASE + 1;
  undefine list;
  count := 0;
  for l: line_t do
    undefine line[l];
    line[l].open := false;
    line[l].sent := 0;
    for p: pkt_t do last[l][p] := 0; endfor;
  endfor;
  undefine queue;
  queued := 0;
  for n: num_t do
    received[n] := false;
    declared[n] := false;
  endfor;
  release_left := 1;
  loss_left := 1;
  undefine lost_from;
  undefine released_from;
end;

-- PROPERTIES
function list_ok(): boolean;
begin
  for q: slot_t do
    if q < count then
      if below(list[q].lo) | list[q].lo > list[q].hi | list[q].hi > top_of(ctx_of(list[q].lo)) then return false; endif;
      if ctx_of(list[q].lo) != ctx_of(list[q].hi) then return false; endif;
      if q + 1 < count then
        if list[q].hi + 1 >= list[q + 1].lo then return false; endif;
      endif;
    endif;
  endfor;
  for n: num_t do
    if !below(n) & n <= top_of(ctx_of(n)) & n != OLD_BASE then
      if covered(n) != exists q: slot_t do q < count & list[q].lo <= n & n <= list[q].hi endexists then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

function cursor_ok(l: line_t): boolean;
var h: num_t;
var n: num_t;
begin
  if !line[l].open | !line[l].ready then return true; endif;
  h := line[l].hi;
  n := line[l].next;
  if h + 1 < n then return false; endif;
  for m: num_t do
    if m >= n & m <= h & !below(m) & !covered(m) then return false; endif;
  endfor;
  if covered(h + 1) & next_start(line[l].at) != h + 1 then return false; endif;
  for q: slot_t do
    if q < count then
      if (q < line[l].at) != (list[q].lo <= h) then return false; endif;
    endif;
  endfor;
  if line[l].inside then
    if line[l].at = 0 then return false; endif;
    if list[line[l].at - 1].hi != h then return false; endif;
  endif;
  return true;
end;

-- packets that received a number at or above E, each of them an index entry
function holders(): 0..5;
var k: 0..5;
begin
  k := 0;
  for l: line_t do
    for p: pkt_t do
      if last[l][p] != 0 & !below(last[l][p]) then k := k + 1; endif;
    endfor;
  endfor;
  return k;
end;

invariant "the list holds exactly the settled numbers at or above E, merged"
  list_ok();

invariant "every cursor agrees with the list"
  forall l: line_t do cursor_ok(l) endforall;

invariant "at most one interval per index entry, both contexts together"
  count <= holders();
