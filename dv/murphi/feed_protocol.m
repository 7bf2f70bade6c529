-- Feed protocol of one sequencer at message level, one rule a clock cycle.

const
  NUM_SEQ: 3;           -- numbers 1 to NUM_SEQ in a session
  PAST: NUM_SEQ + 1;
  NUM_SESS: 2;
  MAX_PKT: 3;           -- most packets a line sends in a session
  INDEX_SIZE: 4;        -- index entries; a start beyond is a reorder drop
  START_SEQ: 1;
  LINE_A: 0;
  LINE_B: 1;
  LINE_R: 2;
  NONE: INDEX_SIZE;

  -- set-ups
  SU_REORDER: 0;        -- window 2, (1) (2,3) on A and B, R (1,2,3)
  SU_CUTS: 1;           -- window 2, A (1,2) (3), B (1) (2,3), R (2)
  SU_SINGLE: 2;         -- window 1, (1) (2) (3) on A and B, R (2)
  SU_NO_WINDOW: 3;      -- window 0, (1,2) (3) on A and B, R (3)
  SU_IMMEDIATE: 4;      -- window 2, both timeouts 0, (1) (2,3) on A and B, R (2)
  SU_SESSION: 5;        -- window 1, (1) (2) in two sessions, A changes first
  SU_TAKEBACK: 6;       -- window 2, (1) (2) on A and B, one stray packet (1) on A
  NUM_SETUPS: 7;

type
  seq_t: 0..PAST;
  cnt_t: 0..NUM_SEQ;
  sess_t: 0..NUM_SESS;
  line_t: 0..2;
  slot_t: 0..INDEX_SIZE - 1;
  fill_t: 0..INDEX_SIZE;
  pos_t: 0..MAX_PKT;
  ctx_t: 0..1;          -- 0 current session, 1 old session in its drain and flush
  kind_t: enum {EV_NONE, EV_PKT, EV_HB, EV_MSG, EV_END};
  class_t: enum {CL_CURRENT, CL_OLD, CL_STALE};
  -- ENTRY: has an index entry, DUPLICATE: duplicate packet, DROPPED: stale or
  -- reorder drop, outcome at END; CUT: cut at the drain end, outcome from its entry
  port_kind_t: enum {PK_ENTRY, PK_DUPLICATE, PK_DROPPED, PK_CUT};

  -- one line of the venue
  source_t: record
    sess: sess_t;
    pos: pos_t;         -- next packet of the line's layout
    open: boolean;
    idx: cnt_t;
    trunc: boolean;
    hb_due: boolean;
  end;

  -- the packet a line is in, as the sequencer sees it
  port_t: record
    open: boolean;
    kind: port_kind_t;
    sess: sess_t;
    first: seq_t;
    count: cnt_t;
    rcvd: cnt_t;
  end;

  context_t: record
    sess: sess_t;       -- 0: closed
    expected: seq_t;
    received: array [seq_t] of boolean;   -- at or above E
    declared: array [seq_t] of boolean;   -- lost, at or above E
    mark: seq_t;        -- heartbeat mark, 0 when clear
    gap_end: seq_t;     -- the hole is reported while R + 1 <= gap_end
  end;

  -- index entries in start order
  entry_t: record
    sess: sess_t;
    first: seq_t;
    last: seq_t;        -- announced while arriving, last valid after the END
    line: line_t;       -- until its END
    ended: boolean;     -- range final: END or cut
    written: boolean;   -- END taken
    early: boolean;
    copy: boolean;
    fresh: boolean;     -- received a message
  end;

var
  setup: 0..NUM_SETUPS - 1;
  window: 0..2;
  immediate: boolean;   -- both timeouts 0

  -- venue
  src: array [line_t] of source_t;
  faults_left: 0..2;
  hb_left: 0..1;
  rec_left: 0..1;
  stray_left: 0..1;
  stray_pos: pos_t;
  silence_left: 0..1;
  finished_tick: boolean;

  -- sequencer
  ctx: array [ctx_t] of context_t;
  flushing: boolean;
  prev: sess_t;
  prev_expected: seq_t;
  silent: boolean;
  port: array [line_t] of port_t;
  ent: array [slot_t] of entry_t;
  ent_n: fill_t;

  -- scoreboard
  arrived: array [sess_t] of array [seq_t] of boolean;   -- received and not yet streamed or lost
  streamed: array [sess_t] of array [seq_t] of boolean;
  lost: array [sess_t] of array [seq_t] of boolean;
  gapped: array [sess_t] of array [seq_t] of boolean;
  joined: array [sess_t] of array [seq_t] of boolean;
  last_streamed: array [sess_t] of seq_t;
  low: array [sess_t] of seq_t;   -- numbers below are outside the check
  owed: 0..15;                    -- admitted packets without an outcome

-- VENUE LAYOUT
function pattern_count(l: line_t; s: sess_t; p: pos_t): cnt_t;
begin
  switch setup
  case SU_REORDER, SU_IMMEDIATE:
    if p = 0 then return 1; endif;
    if p = 1 then return 2; endif;
  case SU_CUTS:
    if l = LINE_A then
      if p = 0 then return 2; endif;
      if p = 1 then return 1; endif;
    else
      if p = 0 then return 1; endif;
      if p = 1 then return 2; endif;
    endif;
  case SU_SINGLE:
    if p < 3 then return 1; endif;
  case SU_NO_WINDOW:
    if p = 0 then return 2; endif;
    if p = 1 then return 1; endif;
  case SU_SESSION:
    if p < 2 then return 1; endif;
  case SU_TAKEBACK:
    if s = 2 then
      if p = 0 then return 1; endif;
    elsif p < 2 then
      return 1;
    endif;
  endswitch;
  return 0;
end;

-- the retransmission on line R
function rec_first(): seq_t;
begin
  switch setup
  case SU_REORDER: return 1;
  case SU_NO_WINDOW: return 3;
  else return 2;
  endswitch;
end;

function rec_count(): cnt_t;
begin
  if setup = SU_REORDER then return 3; endif;
  return 1;
end;

function pkt_first(l: line_t; s: sess_t; p: pos_t): seq_t;
var f: seq_t;
begin
  f := 1;
  for q: pos_t do
    if q < p then f := f + pattern_count(l, s, q); endif;
  endfor;
  return f;
end;

-- last number of a session's layout
function top(s: sess_t): seq_t;
var f: seq_t;
begin
  f := 0;
  for q: pos_t do
    f := f + pattern_count(LINE_A, s, q);
  endfor;
  return f;
end;

function src_count(l: line_t): cnt_t;
begin
  if l = LINE_R then
    if src[l].pos = 0 then return rec_count(); endif;
    return 0;
  endif;
  return pattern_count(l, src[l].sess, src[l].pos);
end;

function src_first(l: line_t): seq_t;
begin
  if l = LINE_R then return rec_first(); endif;
  return pkt_first(l, src[l].sess, src[l].pos);
end;

function next_kind(l: line_t): kind_t;
begin
  if src[l].open then
    if !src[l].trunc & src[l].idx < src_count(l) then return EV_MSG; endif;
    return EV_END;
  endif;
  if src[l].hb_due then return EV_HB; endif;
  if src_count(l) > 0 then return EV_PKT; endif;
  return EV_NONE;
end;

-- SCOREBOARD
procedure sb_message(s: sess_t; n: seq_t; first_copy: boolean; l: line_t);
var expect: boolean;
begin
  expect := n >= low[s] & !arrived[s][n] & !streamed[s][n] & !lost[s][n];
  assert first_copy = expect "verdict differs from first arrival";
  if first_copy & l != LINE_R then
    assert !joined[s][n] "number joined twice";
    joined[s][n] := true;
  endif;
  if !streamed[s][n] & !lost[s][n] then arrived[s][n] := true; endif;
end;

procedure sb_stream(s: sess_t; n: seq_t);
begin
  assert !streamed[s][n] "number streamed twice";
  assert !lost[s][n] "lost number streamed";
  assert arrived[s][n] "number streamed with no message behind it";
  assert n > last_streamed[s] "stream out of order";
  assert ctx[1].sess = 0 | ctx[1].sess = s "new session streamed ahead of the old one";
  streamed[s][n] := true;
  arrived[s][n] := false;
  last_streamed[s] := n;
end;

procedure sb_gap(s: sess_t; lo: seq_t; hi: seq_t);
begin
  assert lo <= hi "empty gap record";
  for n: seq_t do
    if n >= lo & n <= hi then
      assert !streamed[s][n] & !lost[s][n] "gap record of a settled number";
      assert !gapped[s][n] "number inside two gap records";
      gapped[s][n] := true;
    endif;
  endfor;
end;

procedure sb_lost(s: sess_t; lo: seq_t; hi: seq_t);
begin
  assert lo <= hi "empty lost record";
  for n: seq_t do
    if n >= lo & n <= hi then
      assert !streamed[s][n] "streamed number declared lost";
      assert !lost[s][n] "number inside two lost records";
      assert !arrived[s][n] "received number declared lost";
      assert gapped[s][n] "lost record without its gap record";
      lost[s][n] := true;
    endif;
  endfor;
end;

-- A count-0 outcome frees the cells, so it must wait for the writer's END.
procedure send_outcome(count_zero: boolean; ended: boolean; written: boolean);
begin
  assert ended "outcome before the packet's range is final";
  assert !count_zero | written "count-0 outcome before the packet's END";
  assert owed > 0 "more outcomes than packets";
  owed := owed - 1;
end;

-- CONTEXTS
function ctx_of(s: sess_t): ctx_t;
begin
  if ctx[1].sess != 0 & ctx[1].sess = s then return 1; endif;
  return 0;
end;

-- E of this context may move: the old context, or the current one with no old one
function ctx_live(c: ctx_t): boolean;
begin
  return ctx[c].sess != 0 & (c = 1 | ctx[1].sess = 0);
end;

function settled(c: ctx_t; n: seq_t): boolean;
begin
  return n < ctx[c].expected | ctx[c].received[n] | ctx[c].declared[n];
end;

-- R + 1: the lowest number that is not settled
function run_next(c: ctx_t): seq_t;
var n: seq_t;
begin
  n := ctx[c].expected;
  while n < PAST & (ctx[c].received[n] | ctx[c].declared[n]) do n := n + 1; end;
  return n;
end;

-- Settled marks below E are of no further use and are cleared to keep states few.
procedure set_expected(c: ctx_t; n: seq_t);
var e: seq_t;
begin
  e := n;
  while e < PAST & ctx[c].declared[e] do e := e + 1; end;
  ctx[c].expected := e;
  for m: seq_t do
    if m < e then
      ctx[c].received[m] := false;
      ctx[c].declared[m] := false;
    endif;
  endfor;
end;

-- The mark and the reported gap are cleared once R + 1 passes them.
procedure run_moved(c: ctx_t);
var r: seq_t;
begin
  r := run_next(c);
  if ctx[c].mark != 0 & ctx[c].mark <= r then ctx[c].mark := 0; endif;
  if ctx[c].gap_end < r then ctx[c].gap_end := 0; endif;
end;

procedure raise_mark(c: ctx_t; h: seq_t);
begin
  if h > run_next(c) then
    cover ctx[c].mark != 0 "mark raised again";
    if h > ctx[c].mark then ctx[c].mark := h; endif;
  endif;
end;

-- INDEX
function ready(k: slot_t): boolean;
begin
  return ent[k].first <= run_next(ctx_of(ent[k].sess));
end;

-- Window slots are counted in first numbers, so a copy keeps the slot when the
-- entry that took it is freed at its END.
function slots_taken(): fill_t;
var n: fill_t;
var seen: boolean;
begin
  n := 0;
  for k: slot_t do
    if k < ent_n then
      if ent[k].early & !ready(k) then
        seen := false;
        for i: slot_t do
          if i < k then
            if ent[i].early & ent[i].sess = ent[k].sess & ent[i].first = ent[k].first then seen := true; endif;
          endif;
        endfor;
        if !seen then n := n + 1; endif;
      endif;
    endif;
  endfor;
  return n;
end;

function same_first(k: slot_t): fill_t;
var n: fill_t;
begin
  n := 0;
  for i: slot_t do
    if i < ent_n then
      if ent[i].sess = ent[k].sess & ent[i].first = ent[k].first then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function early_entries(): fill_t;
var n: fill_t;
begin
  n := 0;
  for k: slot_t do
    if k < ent_n then
      if ent[k].early then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

function arriving_slot(l: line_t): fill_t;
begin
  for k: slot_t do
    if k < ent_n then
      if !ent[k].written then
        if ent[k].line = l then return k; endif;
      endif;
    endif;
  endfor;
  return NONE;
end;

function ready_arriving(c: ctx_t): boolean;
begin
  for k: slot_t do
    if k < ent_n then
      if ent[k].sess = ctx[c].sess & !ent[k].ended & ready(k) then return true; endif;
    endif;
  endfor;
  return false;
end;

-- lowest early entry of the session that is not ready
function lowest_waiting(c: ctx_t): fill_t;
var x: fill_t;
begin
  x := NONE;
  for k: slot_t do
    if k < ent_n then
      if ent[k].sess = ctx[c].sess & !ready(k) then
        if x = NONE then
          x := k;
        elsif ent[k].first < ent[x].first then
          x := k;
        endif;
      endif;
    endif;
  endfor;
  return x;
end;

function has_entry(s: sess_t; f: seq_t): boolean;
begin
  for k: slot_t do
    if k < ent_n then
      if ent[k].sess = s & ent[k].first = f then return true; endif;
    endif;
  endfor;
  return false;
end;

function valid_last(k: slot_t): seq_t;
begin
  if ent[k].ended then return ent[k].last; endif;
  return port[ent[k].line].first + port[ent[k].line].rcvd - 1;
end;

function carried(s: sess_t; n: seq_t): boolean;
begin
  for k: slot_t do
    if k < ent_n then
      if ent[k].sess = s & ent[k].first <= n & n <= valid_last(k) then return true; endif;
    endif;
  endfor;
  return false;
end;

procedure add_entry(l: line_t; s: sess_t; f: seq_t; n: cnt_t; early: boolean; copy: boolean);
begin
  undefine ent[ent_n];
  ent[ent_n].sess := s;
  ent[ent_n].first := f;
  ent[ent_n].last := f + n - 1;
  ent[ent_n].line := l;
  ent[ent_n].ended := false;
  ent[ent_n].written := false;
  ent[ent_n].early := early;
  ent[ent_n].copy := copy;
  ent[ent_n].fresh := false;
  ent_n := ent_n + 1;
  port[l].kind := PK_ENTRY;
end;

procedure delete_entry(k: slot_t);
begin
  for i: slot_t do
    if i >= k & i + 1 < ent_n then ent[i] := ent[i + 1]; endif;
  endfor;
  ent_n := ent_n - 1;
  undefine ent[ent_n];
end;

procedure release_entry(k: slot_t);
begin
  send_outcome(false, ent[k].ended, ent[k].written);
  delete_entry(k);
end;

-- An entry freed or passed before its END sends its outcome at the END.
procedure free_entry(k: slot_t);
begin
  if ent[k].written then
    send_outcome(true, ent[k].ended, true);
  else
    cover true "outcome of a cut packet waits for its END";
    port[ent[k].line].kind := PK_DROPPED;
  endif;
  delete_entry(k);
end;

-- HOLES
-- X: the lower of the lowest waiting entry's first number and the mark, 0 when neither
function hole_end(c: ctx_t): seq_t;
var k: fill_t;
var x: seq_t;
begin
  x := 0;
  k := lowest_waiting(c);
  if k != NONE then x := ent[k].first; endif;
  if ctx[c].mark != 0 & (x = 0 | ctx[c].mark < x) then x := ctx[c].mark; endif;
  return x;
end;

function hole_open(c: ctx_t): boolean;
begin
  if ctx[c].sess = 0 then return false; endif;
  return !ready_arriving(c) & hole_end(c) != 0;
end;

function reported(c: ctx_t): boolean;
begin
  return ctx[c].gap_end >= run_next(c);
end;

-- One lost record from R + 1 to hi, after a gap record when the hole has none.
procedure declare_hole(c: ctx_t; hi: seq_t);
var r: seq_t;
begin
  r := run_next(c);
  if !reported(c) then
    sb_gap(ctx[c].sess, r, hi);
    ctx[c].gap_end := hi;
  endif;
  sb_lost(ctx[c].sess, r, hi);
  for n: seq_t do
    if n >= r & n <= hi then ctx[c].declared[n] := true; endif;
  endfor;
  set_expected(c, ctx[c].expected);
  run_moved(c);
end;

-- Numbers from R + 1 up to limit - 1, cut at the mark and at the end of a reported gap.
procedure declare_upto(c: ctx_t; limit: seq_t);
var hi: seq_t;
begin
  while run_next(c) < limit do
    hi := limit - 1;
    if ctx[c].mark > run_next(c) & ctx[c].mark <= hi then
      cover true "loss cut at the heartbeat mark";
      hi := ctx[c].mark - 1;
    endif;
    if reported(c) & ctx[c].gap_end < hi then
      cover true "loss cut at the end of a reported gap";
      hi := ctx[c].gap_end;
    endif;
    declare_hole(c, hi);
  end;
end;

-- RELEASE
-- head: the reached entry that is not passed and started first
function head_slot(c: ctx_t): fill_t;
begin
  for k: slot_t do
    if k < ent_n then
      if ent[k].sess = ctx[c].sess & ent[k].first <= ctx[c].expected & ent[k].last >= ctx[c].expected then
        return k;
      endif;
    endif;
  endfor;
  return NONE;
end;

function pass_slot(c: ctx_t): fill_t;
begin
  for k: slot_t do
    if k < ent_n then
      if ent[k].sess = ctx[c].sess & ent[k].ended & ent[k].last < ctx[c].expected then return k; endif;
    endif;
  endfor;
  return NONE;
end;

function step_ready(c: ctx_t): boolean;
var k: fill_t;
begin
  k := head_slot(c);
  if k != NONE then
    if ent[k].ended then return true; endif;
  endif;
  return pass_slot(c) != NONE;
end;

-- one release or pass; returns false when neither was possible
function release_step(c: ctx_t): boolean;
var k: fill_t;
var e: seq_t;
begin
  e := ctx[c].expected;
  k := head_slot(c);
  if k != NONE then
    if ent[k].ended then
      cover ent[k].first < e "head released from inside its range";
      cover ent[k].early "early packet released";
      for n: seq_t do
        if n >= e & n <= ent[k].last then sb_stream(ctx[c].sess, n); endif;
      endfor;
      set_expected(c, ent[k].last + 1);
      cover ctx[c].expected > ent[k].last + 1 "E skips a lost record after a release";
      release_entry(k);
      return true;
    endif;
    cover step_ready(c) "ended entry waits behind an arriving head";
  endif;
  k := pass_slot(c);
  if k != NONE then
    cover true "entry passed";
    free_entry(k);
    return true;
  endif;
  return false;
end;

-- highest known number of the old context
function highest(c: ctx_t): seq_t;
var h: seq_t;
begin
  h := 0;
  for i: slot_t do
    if i < ent_n then
      if ent[i].sess = ctx[c].sess & ent[i].ended & ent[i].last > h then h := ent[i].last; endif;
    endif;
  endfor;
  if ctx[c].mark > 0 & ctx[c].mark - 1 > h then h := ctx[c].mark - 1; endif;
  return h;
end;

function has_entries(s: sess_t): boolean;
begin
  for i: slot_t do
    if i < ent_n then
      if ent[i].sess = s then return true; endif;
    endif;
  endfor;
  return false;
end;

-- One flush step of the old context: a release or pass, a hole, or the end of the flush.
procedure flush_step();
var h: seq_t;
var x: seq_t;
begin
  if release_step(1) then
    cover true "flush releases or passes an entry";
    return;
  endif;
  h := highest(1);
  if hole_open(1) then
    cover true "flush declares an open hole";
    cover lowest_waiting(1) = NONE "flush declares numbers only the mark showed";
    x := hole_end(1);
    if x > h + 1 then x := h + 1; endif;
    declare_upto(1, x);
  elsif !has_entries(ctx[1].sess) then
    cover true "flush ends";
    assert ctx[1].expected = run_next(1) "flush ends short of R + 1";
    prev := ctx[1].sess;
    prev_expected := ctx[1].expected;
    undefine ctx[1];
    ctx[1].sess := 0;
    flushing := false;
  else
    error "flush has nothing to do and entries left";
  endif;
end;

-- Old-session packets still arriving count as ended at the drain end.
procedure drain_end();
var k: fill_t;
begin
  flushing := true;
  for l: line_t do
    if port[l].open & port[l].sess = ctx[1].sess then
      cover port[l].kind = PK_ENTRY "arriving packet cut at the drain end";
      if port[l].kind = PK_ENTRY then
        k := arriving_slot(l);
        ent[k].ended := true;
        ent[k].last := port[l].first + port[l].rcvd - 1;
        port[l].kind := PK_CUT;
        if !ent[k].fresh then free_entry(k); endif;
      elsif port[l].kind = PK_DUPLICATE then
        port[l].kind := PK_DROPPED;
      endif;
    endif;
  endfor;
end;

-- SESSIONS
procedure open_context(s: sess_t; e: seq_t);
begin
  ctx[0].sess := s;
  ctx[0].expected := e;
  for n: seq_t do
    ctx[0].received[n] := false;
    ctx[0].declared[n] := false;
  endfor;
  ctx[0].mark := 0;
  ctx[0].gap_end := 0;
end;

procedure session_change(s: sess_t);
begin
  ctx[1] := ctx[0];
  flushing := false;
  if s = prev then
    cover true "previous session taken back";
    open_context(s, prev_expected);
    prev := 0;
    undefine prev_expected;
  else
    cover true "new session";
    open_context(s, START_SEQ);
    low[s] := START_SEQ;
  endif;
  silent := false;
end;

function classify(s: sess_t; f: seq_t): class_t;
begin
  if ctx[0].sess = 0 then
    open_context(s, f);
    low[s] := f;
    return CL_CURRENT;
  endif;
  if s = ctx[0].sess then
    silent := false;
    return CL_CURRENT;
  endif;
  if ctx[1].sess != 0 then
    if s = ctx[1].sess & !flushing then
      cover true "old-session start during the drain";
      return CL_OLD;
    endif;
    cover true "stale start during a drain or flush";
    return CL_STALE;
  endif;
  if s = prev & !silent then
    cover true "stale start of the previous session";
    return CL_STALE;
  endif;
  session_change(s);
  return CL_CURRENT;
end;

-- STARTS
procedure window_full(l: line_t; c: ctx_t; s: sess_t; f: seq_t; n: cnt_t);
var k: fill_t;
begin
  if !ctx_live(c) then
    cover true "window full in the new session during the drain";
    return;
  endif;
  if ready_arriving(c) then
    cover true "window full while a ready packet arrives";
    return;
  endif;
  k := lowest_waiting(c);
  if k = NONE then
    cover window = 0 "no window, hole below the start declared";
    declare_upto(c, f);
    add_entry(l, s, f, n, false, false);
  elsif f < ent[k].first then
    cover true "window full, start below the lowest waiting entry";
    declare_upto(c, f);
    add_entry(l, s, f, n, false, false);
  elsif ent[k].ended then
    cover true "window full, lowest waiting entry made ready";
    declare_upto(c, ent[k].first);
    add_entry(l, s, f, n, f > run_next(c), false);
  else
    cover true "window full, lowest waiting entry still arriving";
  endif;
end;

procedure packet_start(l: line_t; s: sess_t; f: seq_t; n: cnt_t);
var cl: class_t;
var c: ctx_t;
var r: seq_t;
begin
  owed := owed + 1;
  port[l].open := true;
  port[l].kind := PK_DROPPED;
  port[l].sess := s;
  port[l].first := f;
  port[l].count := n;
  port[l].rcvd := 0;
  cl := classify(s, f);
  if cl = CL_STALE then return; endif;
  if cl = CL_OLD then c := 1; else c := 0; endif;
  r := run_next(c);
  if f + n - 1 < r then
    cover l = LINE_R "late recovery";
    cover l != LINE_R "duplicate packet";
    port[l].kind := PK_DUPLICATE;
  elsif ent_n = INDEX_SIZE then
    cover true "index full";
  elsif f <= r then
    cover f > ctx[c].expected "start above E at the run";
    cover f < ctx[c].expected "start below E";
    add_entry(l, s, f, n, false, false);
  elsif has_entry(s, f) then
    cover slots_taken() = window "copy with every window slot taken";
    add_entry(l, s, f, n, true, true);
  elsif slots_taken() < window then
    cover ready_arriving(c) "early beside an arriving ready packet";
    add_entry(l, s, f, n, true, false);
  else
    window_full(l, c, s, f, n);
  endif;
  cover port[l].kind = PK_DROPPED "reorder drop";
  assert port[l].kind != PK_DROPPED | f > run_next(c) | ent_n = INDEX_SIZE
    "a packet that follows the settled numbers without a gap was dropped";
end;

procedure heartbeat(s: sess_t; h: seq_t);
var cl: class_t;
begin
  cl := classify(s, h);
  if cl = CL_CURRENT then
    raise_mark(0, h);
  elsif cl = CL_OLD then
    raise_mark(1, h);
  endif;
end;

-- CYCLE
procedure cycle(ev: array [line_t] of kind_t);
var c: ctx_t;
var n: seq_t;
var k: fill_t;
var fc: boolean;
var done: boolean;
begin
  -- protocol
  for l: line_t do
    switch ev[l]
    case EV_MSG, EV_END:
      assert port[l].open "message or END outside a packet";
    case EV_PKT, EV_HB:
      assert !port[l].open "start inside a packet";
    else
    endswitch;
  endfor;
  cover forall l: line_t do ev[l] = EV_MSG endforall "messages on three lines in one cycle";
  cover exists l: line_t do ev[l] = EV_PKT endexists
    & exists l: line_t do ev[l] = EV_END endexists "a start and an END in one cycle";

  -- messages in line order
  for l: line_t do
    if ev[l] = EV_MSG then
      n := port[l].first + port[l].rcvd;
      if port[l].kind = PK_ENTRY | port[l].kind = PK_DUPLICATE then
        c := ctx_of(port[l].sess);
        fc := !settled(c, n);
        cover !fc & n >= ctx[c].expected & ctx[c].received[n] "copy overtaken inside its packet";
        cover fc & l = LINE_R "first copy on the recovery line";
        sb_message(port[l].sess, n, fc, l);
        if port[l].kind = PK_DUPLICATE then
          assert !fc "duplicate packet received a number";
        else
          k := arriving_slot(l);
          cover fc & n > port[l].first & !ent[k].fresh "first copy after a duplicate in one packet";
          cover fc & ent[k].early "HELD";
          if fc then
            ctx[c].received[n] := true;
            ent[k].fresh := true;
            run_moved(c);
          endif;
        endif;
      else
        cover true "DROP";
      endif;
      port[l].rcvd := port[l].rcvd + 1;
    endif;
  endfor;

  -- ends
  for l: line_t do
    if ev[l] = EV_END then
      switch port[l].kind
      case PK_ENTRY:
        k := arriving_slot(l);
        c := ctx_of(port[l].sess);
        ent[k].ended := true;
        ent[k].written := true;
        ent[k].last := port[l].first + port[l].rcvd - 1;
        undefine ent[k].line;
        if port[l].rcvd < port[l].count then
          cover true "truncated END raises the mark";
          raise_mark(c, port[l].first + port[l].count);
        endif;
        if !ent[k].fresh then
          cover ent[k].copy "copy freed at its END";
          cover ent[k].early & !ent[k].copy & same_first(k) > 1 & !ready(k) "copy keeps the slot of an entry freed at its END";
          free_entry(k);
        endif;
      case PK_CUT:
        k := arriving_slot(l);
        if k != NONE then
          ent[k].written := true;
          undefine ent[k].line;
        endif;
      else
        send_outcome(true, true, true);
      endswitch;
      undefine port[l];
      port[l].open := false;
    endif;
  endfor;

  -- release or flush step
  if ctx[1].sess != 0 then
    if flushing then
      flush_step();
    else
      done := release_step(1);
    endif;
  elsif ctx[0].sess != 0 then
    done := release_step(0);
  endif;

  -- starts and heartbeats in line order
  for l: line_t do
    if ev[l] = EV_PKT then
      packet_start(l, src[l].sess, src_first(l), src_count(l));
    elsif ev[l] = EV_HB then
      if src_count(l) > 0 then
        heartbeat(src[l].sess, src_first(l));
      else
        heartbeat(src[l].sess, top(src[l].sess) + 1);
      endif;
    endif;
  endfor;
end;

procedure advance(l: line_t; ev: kind_t);
begin
  switch ev
  case EV_PKT:
    src[l].open := true;
    src[l].idx := 0;
    src[l].trunc := false;
  case EV_HB:
    src[l].hb_due := false;
  case EV_MSG:
    src[l].idx := src[l].idx + 1;
  case EV_END:
    src[l].open := false;
    src[l].pos := src[l].pos + 1;
    undefine src[l].idx;
    undefine src[l].trunc;
    if l = LINE_R then
      undefine src[l].sess;
    elsif l = LINE_A & setup = SU_TAKEBACK & src[l].sess = 2 then
      src[l].sess := 1;
      src[l].pos := stray_pos;
      undefine stray_pos;
    endif;
  else
  endswitch;
end;

function pending_work(): boolean;
begin
  if ctx[1].sess != 0 then return flushing | step_ready(1); endif;
  if ctx[0].sess != 0 then return step_ready(0); endif;
  return false;
end;

function starts(on: boolean; l: line_t): 0..1;
begin
  if on & (next_kind(l) = EV_PKT | next_kind(l) = EV_HB) then return 1; endif;
  return 0;
end;

-- An offered line must have an event, so no two rules give one step. The
-- admission grant passes one PKT or heartbeat a cycle for the whole block.
function offer_ok(a: boolean; b: boolean; r: boolean): boolean;
begin
  if a & next_kind(LINE_A) = EV_NONE then return false; endif;
  if b & next_kind(LINE_B) = EV_NONE then return false; endif;
  if r & next_kind(LINE_R) = EV_NONE then return false; endif;
  if starts(a, LINE_A) + starts(b, LINE_B) + starts(r, LINE_R) > 1 then return false; endif;
  return a | b | r | pending_work();
end;

-- RULES
ruleset a: boolean; b: boolean; r: boolean do
  rule "cycle"
    offer_ok(a, b, r)
  ==>
  var ev: array [line_t] of kind_t;
  begin
    for l: line_t do ev[l] := EV_NONE; endfor;
    if a then ev[LINE_A] := next_kind(LINE_A); endif;
    if b then ev[LINE_B] := next_kind(LINE_B); endif;
    if r then ev[LINE_R] := next_kind(LINE_R); endif;
    cycle(ev);
    for l: line_t do
      if ev[l] != EV_NONE then advance(l, ev[l]); endif;
    endfor;
  endrule;
endruleset;

ruleset l: line_t do
  rule "packet lost"
    faults_left > 0 & !src[l].open & src_count(l) > 0 & (l != LINE_A | src[l].sess != 2 | setup != SU_TAKEBACK)
  ==>
    faults_left := faults_left - 1;
    src[l].pos := src[l].pos + 1;
    if l = LINE_R then undefine src[l].sess; endif;
  endrule;

  rule "packet truncated"
    faults_left > 0 & src[l].open & !src[l].trunc & src[l].idx < src_count(l)
  ==>
    faults_left := faults_left - 1;
    src[l].trunc := true;
  endrule;
endruleset;

ruleset l: 0..1 do
  rule "heartbeat"
    hb_left > 0 & !src[l].open & !src[l].hb_due
  ==>
    hb_left := hb_left - 1;
    src[l].hb_due := true;
  endrule;

  -- line A changes session first, and B follows when it likes
  rule "line changes session"
    setup = SU_SESSION & !src[l].open & !src[l].hb_due & src[l].sess = 1 & (l = LINE_A | src[LINE_A].sess = 2)
  ==>
    src[l].sess := 2;
    src[l].pos := 0;
  endrule;
endruleset;

rule "stray packet on line A"
  stray_left > 0 & !src[LINE_A].open & !src[LINE_A].hb_due & ctx[0].sess != 0
==>
  stray_left := 0;
  stray_pos := src[LINE_A].pos;
  src[LINE_A].sess := 2;
  src[LINE_A].pos := 0;
endrule;

rule "current session silent"
  silence_left > 0 & prev != 0 & ctx[1].sess = 0 & !silent
  & forall l: line_t do !(port[l].open & port[l].sess = ctx[0].sess) endforall
==>
  silence_left := 0;
  silent := true;
endrule;

rule "retransmission"
  rec_left > 0 & src[LINE_R].pos = 1 & ctx[0].sess != 0 & ctx[1].sess = 0
==>
  rec_left := 0;
  src[LINE_R].pos := 0;
  src[LINE_R].sess := ctx[0].sess;
endrule;

rule "drain ends"
  ctx[1].sess != 0 & !flushing
==>
  drain_end();
endrule;

-- Timeouts are free events: a hole may reach either age at any time.
ruleset c: ctx_t do
  rule "reorder timeout"
    !immediate & ctx_live(c) & hole_open(c) & !reported(c)
  ==>
  var hi: seq_t;
  begin
    hi := hole_end(c) - 1;
    cover ctx[c].mark != 0 & lowest_waiting(c) != NONE "hole ends below a heartbeat under a waiting entry";
    cover ready_arriving(c) = false & head_slot(c) != NONE "hole above an ended head not yet released";
    sb_gap(ctx[c].sess, run_next(c), hi);
    ctx[c].gap_end := hi;
  endrule;

  rule "recovery timeout"
    !immediate & ctx_live(c) & hole_open(c) & reported(c)
  ==>
  var hi: seq_t;
  begin
    hi := hole_end(c) - 1;
    cover ctx[c].gap_end < hi "lost record ends at the reported gap";
    cover c = 1 "lost timeout in the old session";
    cover run_next(c) > ctx[c].expected "loss above E";
    if ctx[c].gap_end < hi then hi := ctx[c].gap_end; endif;
    declare_hole(c, hi);
  endrule;

  rule "hole declared at once"
    immediate & ctx_live(c) & hole_open(c)
  ==>
    declare_hole(c, hole_end(c) - 1);
  endrule;
endruleset;

rule "quota refusal"
  window > 0 & ctx[0].sess != 0 & ctx[1].sess = 0 & !ready_arriving(0) & lowest_waiting(0) != NONE
==>
  cover ctx[0].mark != 0 "quota refusal with a heartbeat mark";
  declare_upto(0, ent[lowest_waiting(0)].first);
endrule;

-- Every source ran out and nothing is held or open. The toggle keeps this
-- state from being reported as a deadlock, so any other stuttering state is one.
rule "sources finished"
  forall l: line_t do !src[l].open & !port[l].open & next_kind(l) = EV_NONE endforall
  & ent_n = 0 & ctx[1].sess = 0 & !hole_open(0)
==>
  assert owed = 0 "packet without an outcome";
  finished_tick := !finished_tick;
endrule;

-- START
ruleset u: 0..NUM_SETUPS - 1 do
  startstate "enable"
  begin
    setup := u;
    switch u
    case SU_SINGLE, SU_SESSION: window := 1;
    case SU_NO_WINDOW: window := 0;
    else window := 2;
    endswitch;
    immediate := (u = SU_IMMEDIATE);
    for l: line_t do
      undefine src[l];
      src[l].open := false;
      src[l].hb_due := false;
      src[l].sess := 1;
      src[l].pos := 0;
      undefine port[l];
      port[l].open := false;
    endfor;
    undefine src[LINE_R].sess;
    src[LINE_R].pos := 1;
    undefine stray_pos;
    switch u
    case SU_TAKEBACK, SU_NO_WINDOW: faults_left := 1;
    else faults_left := 2;
    endswitch;
    switch u
    case SU_SINGLE, SU_REORDER, SU_IMMEDIATE, SU_SESSION: hb_left := 1;
    else hb_left := 0;
    endswitch;
    if u = SU_SESSION | u = SU_TAKEBACK then rec_left := 0; else rec_left := 1; endif;
    if u = SU_TAKEBACK then stray_left := 1; silence_left := 1; else stray_left := 0; silence_left := 0; endif;
    finished_tick := false;

    undefine ctx;
    ctx[0].sess := 0;
    ctx[1].sess := 0;
    flushing := false;
    prev := 0;
    undefine prev_expected;
    silent := false;
    undefine ent;
    ent_n := 0;
    for s: sess_t do
      for n: seq_t do
        arrived[s][n] := false;
        streamed[s][n] := false;
        lost[s][n] := false;
        gapped[s][n] := false;
        joined[s][n] := false;
      endfor;
      last_streamed[s] := 0;
      low[s] := 0;
    endfor;
    owed := 0;
  end;
endruleset;

-- PROPERTIES
function accounted(s: sess_t; e: seq_t): boolean;
begin
  for n: seq_t do
    if n >= 1 & n <= NUM_SEQ then
      if n >= low[s] & n < e then
        if streamed[s][n] = lost[s][n] then return false; endif;
      elsif n >= e then
        if streamed[s][n] then return false; endif;
      endif;
    endif;
  endfor;
  return true;
end;

function received_kept(c: ctx_t): boolean;
begin
  if ctx[c].sess = 0 then return true; endif;
  for n: seq_t do
    if n >= ctx[c].expected & ctx[c].received[n] then
      if !carried(ctx[c].sess, n) then return false; endif;
    endif;
  endfor;
  return true;
end;

invariant "every number below E is streamed or in exactly one lost record, and none above is streamed"
  forall c: ctx_t do ctx[c].sess != 0 -> accounted(ctx[c].sess, ctx[c].expected) endforall
  & (prev != 0 -> accounted(prev, prev_expected));

invariant "every received number at or above E is carried by an entry"
  forall c: ctx_t do received_kept(c) endforall;

invariant "a joined number is never lost"
  forall s: sess_t do forall n: seq_t do joined[s][n] -> !lost[s][n] endforall endforall;

invariant "waiting first numbers within the window"
  slots_taken() <= window;

invariant "early entries within three times the window"
  early_entries() <= 3 * window;
