-- Event engine, release step and R stage of one sequencer, one rule a clock cycle.

const
  NUM_SEQ: 3;           -- numbers 1 to NUM_SEQ, one session
  PAST: NUM_SEQ + 1;
  INDEX_SIZE: 3;
  WINDOW: 1;
  MAX_PKT: 4;           -- most packets a line sends
  MAX_COUNT: 2;         -- most messages a packet announces
  QUEUE_DEPTH: 8;       -- END queue

  -- PIPELINE
  -- A cycle of the model is a decide cycle. A start is decided in the cycle
  -- after it enters the start lane, and its first message meets the R stage
  -- in the cycle after that at the earliest. A view of age a shows the state
  -- at the end of cycle D - a.
  START_LEAD: 2;
  END_WAIT: 2;          -- cycles from a close into the END queue to its decision
  LINE_SPACING: 3;      -- cycles from a line's start to its next start
  RUN_AGE: 2;           -- R and E, raised by the losses of the last two decisions
  COPY_AGE: 2;          -- copy match, with the last decision forwarded
  ARRIVING_AGE: 3;      -- a ready entry arriving
  ARRIVING_FORWARD: 2;  -- decisions forwarded into it
  SLOT_AGE: 4;          -- window slots, plus the slots of three decisions
  LOW_AGE: 5;           -- L, lowered to the early inserts of four decisions
  RELEASE_AGE: 3;       -- the release step's index and E
  MASK_CYCLES: 2;       -- cycles an entry stays masked after the release step acted on it
  HISTORY: 5;

  LINE_A: 0;
  LINE_B: 1;
  LINE_R: 2;

  -- set-ups
  SU_SINGLES: 0;        -- A (1) (2) (3), B (1), R (2,3)
  SU_PAIRS: 1;          -- A (1,2) (3), B (1) (2), R (2,3)
  FIRST_SETUP: 0;       -- set-ups checked, the others are run by hand
  NUM_SETUPS: 1;

type
  seq_t: 0..PAST;
  cnt_t: 0..MAX_COUNT;
  line_t: 0..2;
  pos_t: 0..MAX_PKT;
  slot_t: 0..INDEX_SIZE - 1;
  fill_t: 0..INDEX_SIZE;
  qpos_t: 0..QUEUE_DEPTH - 1;
  qfill_t: 0..QUEUE_DEPTH;
  age_t: 2..HISTORY;
  recent_t: 1..HISTORY - 1;
  mask_t: 1..MASK_CYCLES;

  event_kind_t: enum {EV_START, EV_HB, EV_REFUSED, EV_END};
  event_t: record
    kind: event_kind_t;
    line: line_t;
    first: seq_t;       -- H for a heartbeat
    count: cnt_t;
    valid: cnt_t;       -- END only
    fresh: boolean;     -- END only: the packet received a number
    trunc: boolean;     -- END only
    entry: boolean;     -- END only: the packet has an entry
    hold: 0..END_WAIT;  -- END only: cycles before it can be decided
  end;

  entry_t: record
    line: line_t;
    first: seq_t;
    last: seq_t;        -- announced while arriving, last valid after the END
    early: boolean;
    slot: boolean;      -- holds its first number's window slot
    ended: boolean;
    fresh: boolean;
  end;

  index_t: record
    n: fill_t;
    e: array [slot_t] of entry_t;   -- in start order
  end;

  -- what the views of each age need, the rest undefined
  snap_t: record
    run: seq_t;                          -- age 2
    copies: array [seq_t] of fill_t;     -- age 2: entries of each first number
    index: index_t;                      -- age 3, for the release step
    expected: seq_t;                     -- age 3
    arriving: array [line_t] of seq_t;   -- age 3: the line's ready entry still arriving, 0 when none
    slots: fill_t;                       -- age 4
    low: seq_t;                          -- age 5, 0 when none
    low_ended: boolean;                  -- age 5
  end;

  decision_t: enum {D_NONE, D_DUP, D_DROP, D_RUN, D_COPY, D_EARLY, D_LOSS_RUN, D_LOSS_EARLY,
                    D_END, D_VOID, D_END_BARE, D_MARK, D_LOSS};

  -- what an event did to the index, for the forwarding
  recent_ev_t: record
    insert: boolean;
    first: seq_t;
    early: boolean;
    slot: boolean;
    ready: boolean;     -- inserted at the run
    line: line_t;
    ended: boolean;     -- an END of line's entry
    freed: boolean;     -- the END freed its entry
    loss: seq_t;        -- upper end of the loss posted, 0 when none
  end;

  step_kind_t: enum {ST_NONE, ST_RELEASE, ST_PASS};
  step_t: record
    kind: step_kind_t;
    line: line_t;
    first: seq_t;
  end;

  port_kind_t: enum {PK_WAIT, PK_ENTRY, PK_DUP, PK_DROP};
  port_t: record
    open: boolean;
    kind: port_kind_t;
    first: seq_t;
    count: cnt_t;
    rcvd: cnt_t;        -- messages sent
    fresh: boolean;
    floor: seq_t;       -- R + 1 as its start saw it
  end;

  source_t: record
    pos: pos_t;
    open: boolean;
    idx: cnt_t;
    trunc: boolean;
    since: 0..LINE_SPACING;   -- cycles since its last start
    hb_due: boolean;
    refused: boolean;
  end;

  view_t: record
    run: seq_t;         -- R for the event's own numbers
    count: fill_t;
    slots: 0..INDEX_SIZE + HISTORY;
    low: seq_t;         -- L's first number, 0 when none
    low_ended: boolean;
    arriving: boolean;  -- a ready entry is arriving
    copy: boolean;      -- an entry with the event's first number
  end;

var
  setup: 0..NUM_SETUPS - 1;

  -- venue
  src: array [line_t] of source_t;
  faults_left: 0..2;
  hb_left: 0..1;
  finished_tick: boolean;

  -- registers
  run: seq_t;           -- R after the last R stage
  expected: seq_t;
  mark: seq_t;          -- heartbeat mark, 0 when clear
  index: index_t;
  count: fill_t;        -- changed at the event that changes it
  past: array [age_t] of snap_t;   -- state at the end of cycle t - age
  recent: array [recent_t] of recent_ev_t;   -- the events decided in the last cycles, 1 the latest
  acted: array [mask_t] of step_t;           -- the release step's last actions, 1 the latest
  port: array [line_t] of port_t;
  lane: event_t;        -- start lane
  lane_full: boolean;
  queue: array [qpos_t] of event_t;
  queued: qfill_t;
  posted_loss: seq_t;   -- decided in the last cycle, applied in this one

  -- scoreboard
  received: array [seq_t] of boolean;
  lost: array [seq_t] of boolean;
  streamed: array [seq_t] of boolean;
  owed: 0..15;

-- VENUE LAYOUT
function pattern_count(l: line_t; p: pos_t): cnt_t;
begin
  switch setup
  case SU_SINGLES:
    if l = LINE_A then
      if p < 3 then return 1; endif;
    elsif l = LINE_B then
      if p = 0 then return 1; endif;
    elsif p = 0 then
      return 2;
    endif;
  case SU_PAIRS:
    if l = LINE_A then
      if p = 0 then return 2; endif;
      if p = 1 then return 1; endif;
    elsif l = LINE_B then
      if p < 2 then return 1; endif;
    elsif p = 0 then
      return 2;
    endif;
  endswitch;
  return 0;
end;

function pattern_first(l: line_t; p: pos_t): seq_t;
var f: seq_t;
begin
  if l = LINE_R then return 2; endif;
  f := 1;
  for q: pos_t do
    if q < p then f := f + pattern_count(l, q); endif;
  endfor;
  return f;
end;

-- the number a line will send next
function line_next(l: line_t): seq_t;
begin
  if pattern_count(l, src[l].pos) = 0 then return PAST; endif;
  return pattern_first(l, src[l].pos);
end;

-- 0 none, 1 MSG, 2 END, 3 PKT, 4 heartbeat, 5 REFUSED
function next_event(l: line_t): 0..5;
begin
  if src[l].open then
    if !src[l].trunc & src[l].idx < pattern_count(l, src[l].pos) then
      if src[l].since >= START_LEAD then return 1; endif;
      return 0;
    endif;
    return 2;
  endif;
  if src[l].since < LINE_SPACING then return 0; endif;
  if src[l].hb_due then return 4; endif;
  if pattern_count(l, src[l].pos) = 0 then return 0; endif;
  if src[l].refused then return 5; endif;
  return 3;
end;

function starts(e: 0..5): boolean;
begin
  return e >= 3;
end;

-- INDEX
function is_ready(x: entry_t; r: seq_t): boolean;
begin
  return !x.early | x.first <= r + 1;
end;

function find(ix: index_t; l: line_t; f: seq_t): fill_t;
begin
  for i: slot_t do
    if i < ix.n then
      if ix.e[i].line = l & ix.e[i].first = f then return i; endif;
    endif;
  endfor;
  return INDEX_SIZE;
end;

procedure remove(l: line_t; f: seq_t);
var k: fill_t;
begin
  k := find(index, l, f);
  assert k != INDEX_SIZE "release or pass of an entry that is not in the index";
  for i: slot_t do
    if i >= k & i + 1 < index.n then index.e[i] := index.e[i + 1]; endif;
  endfor;
  index.n := index.n - 1;
  undefine index.e[index.n];
end;

-- VIEWS
function slots_of(ix: index_t; r: seq_t): fill_t;
var n: fill_t;
begin
  n := 0;
  for i: slot_t do
    if i < ix.n then
      if ix.e[i].slot & !is_ready(ix.e[i], r) then n := n + 1; endif;
    endif;
  endfor;
  return n;
end;

-- L: the lowest slot holder that is not ready, INDEX_SIZE when none
function low_of(ix: index_t; r: seq_t): fill_t;
var k: fill_t;
begin
  k := INDEX_SIZE;
  for i: slot_t do
    if i < ix.n then
      if ix.e[i].slot & !is_ready(ix.e[i], r) then
        if k = INDEX_SIZE then
          k := i;
        elsif ix.e[i].first < ix.e[k].first then
          k := i;
        endif;
      endif;
    endif;
  endfor;
  return k;
end;

-- SNAPSHOTS
function make_snap(): snap_t;
var s: snap_t;
var k: fill_t;
begin
  s.run := run;
  for n: seq_t do s.copies[n] := 0; endfor;
  for i: slot_t do
    if i < index.n then s.copies[index.e[i].first] := s.copies[index.e[i].first] + 1; endif;
  endfor;
  s.index := index;
  s.expected := expected;
  for l: line_t do s.arriving[l] := 0; endfor;
  for i: slot_t do
    if i < index.n then
      if is_ready(index.e[i], run) & !index.e[i].ended then s.arriving[index.e[i].line] := index.e[i].first; endif;
    endif;
  endfor;
  s.slots := slots_of(index, run);
  k := low_of(index, run);
  s.low := 0;
  s.low_ended := false;
  if k != INDEX_SIZE then
    s.low := index.e[k].first;
    s.low_ended := index.e[k].ended;
  endif;
  return s;
end;

procedure age_snap(var s: snap_t; a: age_t);
begin
  if a > RUN_AGE then
    undefine s.run;
    undefine s.copies;
  endif;
  if a <= RELEASE_AGE then
    for i: slot_t do
      undefine s.index.e[i].early;
      undefine s.index.e[i].slot;
      undefine s.index.e[i].fresh;
    endfor;
  endif;
  if a > RELEASE_AGE then
    undefine s.index;
    undefine s.expected;
    undefine s.arriving;
  endif;
  if a > SLOT_AGE then undefine s.slots; endif;
end;

-- the view of a decision in this cycle, from the state at the end of earlier cycles
function engine_view(f: seq_t): view_t;
var v: view_t;
var k: fill_t;
begin
  v.run := past[RUN_AGE].run;
  for j: recent_t do
    if j <= RUN_AGE & recent[j].loss > v.run then v.run := recent[j].loss; endif;
  endfor;
  v.count := count;

  -- copy match
  k := past[COPY_AGE].copies[f];
  if recent[1].freed & recent[1].first = f then k := k - 1; endif;
  v.copy := k > 0 | (recent[1].insert & recent[1].first = f);

  -- arriving
  v.arriving := false;
  for l: line_t do
    if past[ARRIVING_AGE].arriving[l] != 0
       & !exists j: recent_t do j <= ARRIVING_FORWARD & recent[j].ended & recent[j].line = l
                                & recent[j].first = past[ARRIVING_AGE].arriving[l] endexists then
      v.arriving := true;
    endif;
  endfor;
  for j: recent_t do
    if j <= ARRIVING_FORWARD & recent[j].insert & recent[j].ready
       & !exists i: recent_t do i < j & recent[i].ended & recent[i].line = recent[j].line
                                & recent[i].first = recent[j].first endexists then
      v.arriving := true;
    endif;
  endfor;

  -- window slots
  v.slots := past[SLOT_AGE].slots;
  for j: recent_t do
    if j < SLOT_AGE & recent[j].insert & recent[j].slot then v.slots := v.slots + 1; endif;
  endfor;

  -- L
  v.low := past[LOW_AGE].low;
  v.low_ended := past[LOW_AGE].low_ended;
  for j: recent_t do
    if j < LOW_AGE & recent[j].insert & recent[j].early & (v.low = 0 | recent[j].first < v.low) then
      v.low := recent[j].first;
      v.low_ended := false;
    endif;
  endfor;
  return v;
end;

-- R with every loss decided and not yet applied
function posted_run(): seq_t;
begin
  if posted_loss > run then return posted_loss; endif;
  return run;
end;

-- the upper end of the open hole, 0 when none
function hole_top(v: view_t): seq_t;
var x: seq_t;
begin
  if v.arriving then return 0; endif;
  x := v.low;
  if mark > v.run + 1 & (x = 0 | mark < x) then x := mark; endif;
  if x <= v.run + 1 then return 0; endif;
  return x - 1;
end;

-- DECISIONS
-- u is the posted loss's upper end, 0 when none
procedure decide(ev: event_t; v: view_t; timer: boolean; var d: decision_t; var u: seq_t);
var k: seq_t;
begin
  u := 0;
  d := D_NONE;
  if timer then
    u := hole_top(v);
    if u != 0 then d := D_LOSS; endif;
    return;
  endif;
  switch ev.kind
  case EV_START:
    if ev.first + ev.count - 1 <= v.run then
      d := D_DUP;
    elsif v.count = INDEX_SIZE then
      d := D_DROP;
    elsif ev.first <= v.run + 1 then
      d := D_RUN;
    elsif v.copy then
      d := D_COPY;
    elsif v.slots < WINDOW then
      d := D_EARLY;
    elsif v.arriving then
      d := D_DROP;
    elsif v.low = 0 | ev.first < v.low then
      d := D_LOSS_RUN;
      u := ev.first - 1;
    elsif v.low_ended then
      d := D_LOSS_EARLY;
      u := v.low - 1;
    else
      d := D_DROP;
    endif;
  case EV_END:
    if !ev.entry then
      d := D_END_BARE;
    elsif ev.fresh then
      d := D_END;
    else
      d := D_VOID;
    endif;
  case EV_HB:
    if ev.first > v.run + 1 then d := D_MARK; endif;
  case EV_REFUSED:
    if !v.arriving & v.low != 0 then
      d := D_LOSS;
      u := v.low - 1;
    endif;
  endswitch;

  -- A loss ends below the lowest settled number above R + 1, so only that part
  -- of it is compared, and a loss that is empty does nothing.
  if u != 0 then
    k := v.run + 1;
    while k <= u & k <= NUM_SEQ & !received[k] & !lost[k] do k := k + 1; end;
    if k <= u then u := k - 1; endif;
  endif;
  if u != 0 & u <= v.run then
    u := 0;
    if d = D_LOSS then d := D_NONE; endif;
    if d = D_LOSS_EARLY then d := D_EARLY; endif;
  endif;
end;

-- ENGINE
-- A start decided after its packet's END leaves the line's next packet alone.
procedure set_kind(ev: event_t; k: port_kind_t; r: seq_t);
begin
  if port[ev.line].open & port[ev.line].first = ev.first then
    port[ev.line].kind := k;
    port[ev.line].floor := r + 1;
  endif;
end;

procedure engine_step(timer: boolean; var posted: seq_t);
var ev: event_t;
var v: view_t;
var d: decision_t;
var u: seq_t;
var x: entry_t;
var k: fill_t;
var h: fill_t;
var rec: recent_ev_t;
begin
  posted := 0;
  undefine rec;
  rec.insert := false;
  rec.ended := false;
  rec.freed := false;
  rec.loss := 0;

  -- the start lane first, then the END queue, then a step
  if lane_full then
    ev := lane;
    lane_full := false;
    undefine lane;
  elsif queued > 0 & queue[0].hold = 0 then
    ev := queue[0];
    for i: qpos_t do
      if i + 1 < queued then queue[i] := queue[i + 1]; endif;
    endfor;
    queued := queued - 1;
    undefine queue[queued];
  elsif timer then
    undefine ev;
  else
    for j: recent_t do
      if j > 1 then recent[HISTORY + 1 - j] := recent[HISTORY - j]; endif;
    endfor;
    recent[1] := rec;
    return;
  endif;
  if timer then v := engine_view(0); else v := engine_view(ev.first); endif;

  -- what the view must hold of every earlier decision
  if !timer then
    assert v.copy = exists i: slot_t do i < index.n & index.e[i].first = ev.first & index.e[i].early endexists
           | !(ev.first > v.run + 1) "copy match misses an earlier decision";
  endif;
  assert v.arriving | !exists i: slot_t do i < index.n & !index.e[i].early & !index.e[i].ended endexists
    "arriving misses an entry decided at the run";
  decide(ev, v, timer, d, u);
  posted := u;
  rec.loss := u;

  switch d
  case D_DUP, D_DROP:
    owed := owed + 1;
    set_kind(ev, (d = D_DUP ? PK_DUP : PK_DROP), v.run);
    cover d = D_DROP & v.count = INDEX_SIZE "index full";
    cover d = D_DROP & v.count < INDEX_SIZE "reorder drop, window full";
  case D_RUN, D_COPY, D_EARLY, D_LOSS_RUN, D_LOSS_EARLY:
    owed := owed + 1;
    count := count + 1;
    set_kind(ev, PK_ENTRY, v.run);
    x.line := ev.line;
    x.first := ev.first;
    x.last := ev.first + ev.count - 1;
    x.early := (d = D_COPY | d = D_EARLY | d = D_LOSS_EARLY);
    x.slot := (d = D_EARLY | d = D_LOSS_EARLY);
    x.ended := false;
    x.fresh := false;
    assert index.n < INDEX_SIZE "index overflow";
    index.e[index.n] := x;
    index.n := index.n + 1;
    rec.insert := true;
    rec.line := x.line;
    rec.first := x.first;
    rec.early := x.early;
    rec.slot := x.slot;
    rec.ready := !x.early;
    cover d = D_COPY "copy";
    cover d = D_LOSS_EARLY "window full, L made ready";
  case D_END, D_VOID:
    k := find(index, ev.line, ev.first);
    assert k != INDEX_SIZE "END of an entry that is not in the index";
    assert !index.e[k].ended "second END of an entry";
    index.e[k].ended := true;
    index.e[k].last := ev.first + ev.valid - 1;
    index.e[k].fresh := ev.fresh;
    rec.line := ev.line;
    rec.first := ev.first;
    rec.ended := true;
    if d = D_VOID then
      cover true "END with nothing received frees its entry";

      -- the copy that started first takes over the slot
      if index.e[k].slot then
        h := INDEX_SIZE;
        for i: slot_t do
          if i < index.n & h = INDEX_SIZE & i != k then
            if index.e[i].first = index.e[k].first then h := i; endif;
          endif;
        endfor;
        if h != INDEX_SIZE then
          cover true "copy takes over the slot of a freed entry";
          index.e[h].slot := true;
        endif;
      endif;
      rec.freed := true;
      remove(ev.line, ev.first);
      count := count - 1;
      owed := owed - 1;
    endif;
  case D_END_BARE:
    owed := owed - 1;
    cover queued > 0 "END of a packet without an entry behind another END";
  case D_MARK:
    if ev.first > mark then mark := ev.first; endif;
  case D_LOSS:
    cover timer "timer loss";
    cover !timer "quota loss";
  else
  endswitch;

  if !timer then
    if ev.kind = EV_END then
      if ev.trunc & ev.first + ev.count > v.run + 1 & ev.first + ev.count > mark then
        cover true "truncated END raises the mark";
        mark := ev.first + ev.count;
      endif;
    endif;
  endif;

  for j: recent_t do
    if j > 1 then recent[HISTORY + 1 - j] := recent[HISTORY - j]; endif;
  endfor;
  recent[1] := rec;
end;

-- RELEASE STEP
function skip_lost(e: seq_t): seq_t;
var n: seq_t;
begin
  n := e;
  while n <= NUM_SEQ & lost[n] do n := n + 1; end;
  return n;
end;

function masked(x: entry_t): boolean;
begin
  for j: mask_t do
    if acted[j].kind != ST_NONE then
      if acted[j].line = x.line & acted[j].first = x.first then return true; endif;
    endif;
  endfor;
  return false;
end;

-- the reached entry that is not passed and started first
function head_of(ix: index_t; e: seq_t; use_mask: boolean): fill_t;
begin
  for i: slot_t do
    if i < ix.n then
      if ix.e[i].first <= e & ix.e[i].last >= e & !(use_mask & masked(ix.e[i])) then
        return i;
      endif;
    endif;
  endfor;
  return INDEX_SIZE;
end;

function passable(x: entry_t; e: seq_t): boolean;
begin
  return x.ended & x.last < e;
end;

-- a release that the summaries do not show yet
function release_in_flight(): boolean;
begin
  for j: mask_t do
    if acted[j].kind = ST_RELEASE then return true; endif;
  endfor;
  return false;
end;

procedure release_step();
var e: seq_t;
var k: fill_t;
var s: step_t;
var ix: index_t;
var g: seq_t;
var h: fill_t;
begin
  undefine s;
  s.kind := ST_NONE;
  ix := past[RELEASE_AGE].index;
  e := skip_lost(past[RELEASE_AGE].expected);
  k := head_of(ix, e, true);
  if k != INDEX_SIZE & !release_in_flight() then
    if ix.e[k].ended then
      s.kind := ST_RELEASE;
      s.line := ix.e[k].line;
      s.first := ix.e[k].first;
    endif;
  endif;
  if s.kind = ST_NONE then
    for i: slot_t do
      if i < ix.n & s.kind = ST_NONE then
        if passable(ix.e[i], e) & !masked(ix.e[i]) then
          s.kind := ST_PASS;
          s.line := ix.e[i].line;
          s.first := ix.e[i].first;
        endif;
      endif;
    endfor;
  endif;

  -- against the index with every earlier result
  if s.kind != ST_NONE then
    g := skip_lost(expected);
    k := find(index, s.line, s.first);
    assert k != INDEX_SIZE "entry released or passed twice";
    assert index.e[k].ended "entry released or passed before its END";
    if s.kind = ST_RELEASE then
      h := head_of(index, g, false);
      assert e = g "release from an E that misses a release in flight";
      assert h = k "release of an entry that is not the head";
      for n: seq_t do
        if n >= g & n <= index.e[k].last then
          assert received[n] "number streamed with no message behind it";
          assert !lost[n] "lost number streamed";
          assert !streamed[n] "number streamed twice";
          streamed[n] := true;
        endif;
      endfor;
      cover g > index.e[k].first "release from inside an entry";
      expected := skip_lost(index.e[k].last + 1);
    else
      assert passable(index.e[k], g) "pass of an entry that is not passed";
      cover true "entry passed";
    endif;
    remove(s.line, s.first);
    owed := owed - 1;
    count := count - 1;
  endif;
  for j: mask_t do
    if j > 1 then acted[MASK_CYCLES + 2 - j] := acted[MASK_CYCLES + 1 - j]; endif;
  endfor;
  acted[1] := s;
end;

-- R STAGE
function run_end(): seq_t;
var n: seq_t;
begin
  n := run;
  while n < NUM_SEQ & (received[n + 1] | lost[n + 1]) do n := n + 1; end;
  return n;
end;

procedure r_stage(ev: array [line_t] of 0..5; kind: array [line_t] of port_kind_t; u: seq_t);
var n: seq_t;
var lo: seq_t;
var hi: seq_t;
begin
  -- messages in line order
  for l: line_t do
    if ev[l] = 1 then
      n := port[l].first + port[l].rcvd;
      assert kind[l] != PK_WAIT "message judged before its start was decided";
      if kind[l] = PK_ENTRY | kind[l] = PK_DUP then
        if n > run & !received[n] & !lost[n] then
          assert kind[l] = PK_ENTRY "duplicate packet received a number";
          received[n] := true;
          port[l].fresh := true;
        endif;
      endif;
      port[l].rcvd := port[l].rcvd + 1;
    endif;
  endfor;

  -- posted loss as a fourth line
  if u != 0 then
    lo := run_end() + 1;
    hi := lo;
    while hi <= u & hi <= NUM_SEQ & !received[hi] & !lost[hi] do hi := hi + 1; end;
    for m: seq_t do
      if m >= lo & m < hi then
        assert !streamed[m] "streamed number declared lost";
        for l: line_t do
          if port[l].open & port[l].kind = PK_ENTRY then
            assert !(m >= port[l].floor & m >= port[l].first + port[l].rcvd & m < port[l].first + port[l].count)
              "loss of a number that an arriving packet still announces";
          endif;
        endfor;
        lost[m] := true;
      endif;
    endfor;
  endif;
end;

-- LINES
procedure line_event(l: line_t; e: 0..5);
var ev: event_t;
begin
  undefine ev;
  ev.line := l;
  switch e
  case 1:
    src[l].idx := src[l].idx + 1;
    return;
  case 2:
    ev.kind := EV_END;
    ev.first := port[l].first;
    ev.count := port[l].count;
    ev.valid := port[l].rcvd;
    ev.fresh := port[l].fresh;
    ev.trunc := port[l].rcvd < port[l].count;
    assert port[l].kind != PK_WAIT "END closed before its start was decided";
    ev.entry := port[l].kind = PK_ENTRY;
    ev.hold := END_WAIT - 1;
    src[l].open := false;
    src[l].pos := src[l].pos + 1;
    undefine src[l].idx;
    undefine src[l].trunc;
    assert queued < QUEUE_DEPTH "END queue overflow";
    queue[queued] := ev;
    queued := queued + 1;
    undefine port[l];
    port[l].open := false;
    return;
  case 3, 5:
    ev.kind := (e = 3 ? EV_START : EV_REFUSED);
    ev.first := pattern_first(l, src[l].pos);
    ev.count := pattern_count(l, src[l].pos);
    if e = 3 then
      src[l].open := true;
      src[l].idx := 0;
      src[l].trunc := false;
      port[l].open := true;
      port[l].kind := PK_WAIT;
      port[l].first := ev.first;
      port[l].count := ev.count;
      port[l].rcvd := 0;
      port[l].fresh := false;
    else
      src[l].refused := false;
      src[l].pos := src[l].pos + 1;
    endif;
  case 4:
    ev.kind := EV_HB;
    ev.first := line_next(l);
    ev.count := 0;
    src[l].hb_due := false;
  endswitch;
  src[l].since := 0;
  assert !lane_full "two starts in one cycle";
  lane := ev;
  lane_full := true;
end;

-- CYCLE
procedure cycle(ev: array [line_t] of 0..5; timer: boolean);
var kind: array [line_t] of port_kind_t;
var u: seq_t;
var posted: seq_t;
var now: snap_t;
begin
  now := make_snap();

  -- the R stage sees the decisions of earlier cycles only
  for l: line_t do
    if port[l].open then kind[l] := port[l].kind; else undefine kind[l]; endif;
  endfor;
  u := posted_loss;
  engine_step(timer, posted);
  posted_loss := posted;
  release_step();
  r_stage(ev, kind, u);

  run := run_end();

  -- clear what lies below E
  for n: seq_t do
    if n >= now.expected & n < expected then
      assert streamed[n] != lost[n] "number below E neither streamed nor lost, or both";
    endif;
  endfor;
  expected := skip_lost(expected);
  for n: seq_t do
    if n >= now.expected & n < expected & !streamed[n] then
      assert lost[n] "number below E neither streamed nor lost";
    endif;
    if n < expected then
      received[n] := false;
      lost[n] := false;
      streamed[n] := false;
    endif;
  endfor;
  if run < expected - 1 then run := expected - 1; endif;
  if mark != 0 & mark <= run + 1 then mark := 0; endif;

  for i: qpos_t do
    if i < queued then
      if queue[i].hold > 0 then queue[i].hold := queue[i].hold - 1; endif;
    endif;
  endfor;

  -- history of the views
  for j: 0..HISTORY - 3 do
    past[HISTORY - j] := past[HISTORY - j - 1];
    age_snap(past[HISTORY - j], HISTORY - j);
  endfor;
  age_snap(now, 2);
  past[2] := now;

  for l: line_t do
    if src[l].since < LINE_SPACING then src[l].since := src[l].since + 1; endif;
  endfor;
  for l: line_t do
    if ev[l] != 0 then line_event(l, ev[l]); endif;
  endfor;
end;

function quiet(): boolean;
begin
  if lane_full | queued > 0 | index.n > 0 then return false; endif;
  if posted_loss != 0 then return false; endif;
  for l: line_t do
    if src[l].since < LINE_SPACING then return false; endif;
  endfor;
  for j: recent_t do
    if recent[j].insert | recent[j].ended | recent[j].loss != 0 then return false; endif;
  endfor;
  for j: mask_t do
    if acted[j].kind != ST_NONE then return false; endif;
  endfor;
  for a: age_t do
    if a <= RUN_AGE then
      if past[a].run != run | exists n: seq_t do past[a].copies[n] != 0 endexists then return false; endif;
    endif;
    if a = RELEASE_AGE then
      if past[a].index.n > 0 | past[a].expected != expected then return false; endif;
    endif;
    if a = SLOT_AGE then
      if past[a].slots != 0 then return false; endif;
    endif;
    if a = LOW_AGE then
      if past[a].low != 0 then return false; endif;
    endif;
  endfor;
  return true;
end;

-- A line offered must have an event, and one start a cycle takes the grant.
function cycle_ok(a: boolean; b: boolean; c: boolean; t: boolean): boolean;
var n: 0..3;
begin
  if a & next_event(LINE_A) = 0 then return false; endif;
  if b & next_event(LINE_B) = 0 then return false; endif;
  if c & next_event(LINE_R) = 0 then return false; endif;
  n := 0;
  if a & starts(next_event(LINE_A)) then n := n + 1; endif;
  if b & starts(next_event(LINE_B)) then n := n + 1; endif;
  if c & starts(next_event(LINE_R)) then n := n + 1; endif;
  if n > 1 then return false; endif;
  if t then
    if lane_full | queued > 0 | hole_top(engine_view(0)) = 0 then return false; endif;
    for j: recent_t do
      if recent[j].loss != 0 then return false; endif;
    endfor;
  endif;
  return a | b | c | t | !quiet();
end;

-- RULES
ruleset a: boolean; b: boolean; c: boolean; t: boolean do
  rule "cycle"
    cycle_ok(a, b, c, t)
  ==>
  var ev: array [line_t] of 0..5;
  begin
    ev[LINE_A] := (a ? next_event(LINE_A) : 0);
    ev[LINE_B] := (b ? next_event(LINE_B) : 0);
    ev[LINE_R] := (c ? next_event(LINE_R) : 0);
    cover starts(ev[LINE_A]) & ev[LINE_B] = 2 & ev[LINE_R] = 2 "a start and two ENDs in one cycle";
    cycle(ev, t);
  endrule;
endruleset;

-- Faults hit line A only.
ruleset l: LINE_A..LINE_A do
  rule "packet lost"
    faults_left > 0 & !src[l].open & !src[l].hb_due & pattern_count(l, src[l].pos) > 0
  ==>
    faults_left := faults_left - 1;
    src[l].pos := src[l].pos + 1;
    src[l].refused := false;
  endrule;

  rule "packet refused"
    faults_left > 0 & !src[l].open & !src[l].refused & pattern_count(l, src[l].pos) > 0 & l != LINE_R
  ==>
    faults_left := faults_left - 1;
    src[l].refused := true;
  endrule;

  rule "packet truncated"
    faults_left > 0 & src[l].open & !src[l].trunc & src[l].idx < pattern_count(l, src[l].pos)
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
endruleset;

-- Every line sent its packets and nothing is left in flight. The toggle keeps
-- this state from being reported as a deadlock, so any other stuttering state
-- is one.
rule "lines finished"
  forall l: line_t do next_event(l) = 0 & !src[l].open endforall
  & quiet() & hole_top(engine_view(0)) = 0
==>
  assert owed = 0 "packet without an outcome";
  finished_tick := !finished_tick;
endrule;

-- START
ruleset u: FIRST_SETUP..NUM_SETUPS - 1 do
  startstate "enable"
  begin
    setup := u;
    for l: line_t do
      undefine src[l];
      src[l].pos := 0;
      src[l].open := false;
      src[l].hb_due := false;
      src[l].refused := false;
      src[l].since := LINE_SPACING;
      undefine port[l];
      port[l].open := false;
    endfor;
    faults_left := 1;
    hb_left := (u = SU_PAIRS ? 1 : 0);
    finished_tick := false;
    run := 0;
    expected := 1;
    mark := 0;
    undefine index;
    index.n := 0;
    count := 0;
    for a: age_t do
      past[a] := make_snap();
      age_snap(past[a], a);
    endfor;
    undefine recent;
    for j: recent_t do
      recent[j].insert := false;
      recent[j].ended := false;
      recent[j].freed := false;
      recent[j].loss := 0;
    endfor;
    undefine acted;
    for j: mask_t do acted[j].kind := ST_NONE; endfor;
    undefine lane;
    lane_full := false;
    undefine queue;
    queued := 0;
    posted_loss := 0;
    for n: seq_t do
      received[n] := false;
      lost[n] := false;
      streamed[n] := false;
    endfor;
    owed := 0;
  end;
endruleset;

-- PROPERTIES
invariant "no number at or above E is streamed"
  forall n: seq_t do n >= expected -> !streamed[n] endforall;

invariant "the index count is the entries in the index"
  count = index.n;

invariant "waiting first numbers within the window"
  slots_of(index, posted_run()) <= WINDOW;

function view_slots(): 0..INDEX_SIZE + HISTORY;
var v: view_t;
begin
  v := engine_view(0);
  return v.slots;
end;

invariant "a view never counts fewer slots than are taken"
  view_slots() >= slots_of(index, posted_run());
