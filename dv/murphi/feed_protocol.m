-- Feed protocol of one sequencer at message level, one rule a clock cycle.

const
  NUM_SEQ: 3;           -- numbers 1 to NUM_SEQ in every session
  NUM_PKT: 3;           -- most packets a line sends in a session
  WINDOW: 2;            -- largest window, insert stage included
  STAGE: 3;
  START_SEQ: 1;         -- first number of a new session
  NUM_SESS: 2;
  LINE_A: 0;
  LINE_B: 1;
  LINE_R: 2;
  NO_LINE: 3;
  NONE: NUM_SEQ + 2;    -- no hole mark

type
  seq_t: 0..NUM_SEQ + 2;
  idx_t: 0..NUM_SEQ;
  pkt_t: 0..NUM_PKT;
  sess_t: 0..NUM_SESS;
  line_t: 0..2;
  lref_t: 0..3;
  slot_t: 0..WINDOW - 1;
  fill_t: 0..WINDOW;
  spos_t: 0..STAGE - 1;
  owed_t: 0..7;
  kind_t: enum {EV_NONE, EV_PKT, EV_HB, EV_MSG, EV_END};
  verdict_t: enum {VD_DELIVER, VD_DUP, VD_HELD, VD_DROP};
  role_t: enum {RO_LIVE, RO_HELD, RO_COPY, RO_DROP};

  -- one line of the venue
  source_t: record
    sess: sess_t;
    pos: pkt_t;         -- packets sent or lost
    open: boolean;
    idx: idx_t;
    trunc: boolean;
    hb_left: 0..1;
    switch_left: 0..1;
  end;

  -- what the sequencer keeps for the packet a line is in
  line_state_t: record
    open: boolean;
    sess: sess_t;
    first: seq_t;
    count: idx_t;
    rcvd: idx_t;
    role: role_t;
    cov: seq_t;         -- held or copy: covered number
    cov_line: lref_t;   -- coverer still arriving on this line
    out_at_end: boolean;
  end;

  -- held index and insert stage, sorted by session, first number and start
  entry_t: record
    sess: sess_t;
    first: seq_t;
    last: seq_t;
    line: line_t;
    done: boolean;      -- range final (ended or cut)
    ended: boolean;     -- END taken, payload complete
    cov: seq_t;
    cov_line: lref_t;
    staged: boolean;
    spos: spos_t;
  end;

  event_t: record
    kind: kind_t;
    sess: sess_t;
    first: seq_t;
    count: idx_t;
  end;

var
  src: array [line_t] of source_t;
  window: 1..WINDOW;
  layout: 0..2;         -- packets (1) (2,3), (1) (2) (3) or (1,2) (3)
  recov_left: 0..1;
  recov_phase: 0..1;
  recov_first: seq_t;
  recov_count: idx_t;
  recov_sess: sess_t;
  finished_tick: boolean;

  -- sequencer
  started: boolean;
  expected: seq_t;
  cur: sess_t;
  prev: sess_t;
  prev_expected: seq_t;
  silent: boolean;
  silence_left: 0..1;   -- the current session falls silent once in a run
  owner_line: lref_t;
  owner_end: seq_t;
  ln: array [line_t] of line_state_t;
  ent: array [slot_t] of entry_t;
  ent_n: fill_t;
  stage_n: 0..STAGE;
  hb_mark: seq_t;       -- NONE when clear
  gap_end: seq_t;       -- hole reported while expected <= gap_end
  flush_to: sess_t;     -- 0: no flush
  flush_back: boolean;
  flush_expected: seq_t; -- E of the new session

  -- scoreboard
  delivered: array [sess_t] of array [seq_t] of boolean;
  lost: array [sess_t] of array [seq_t] of 0..2;
  joined: array [sess_t] of array [seq_t] of 0..2;
  received: array [sess_t] of array [seq_t] of boolean;   -- a kept packet has the message
  low: array [sess_t] of seq_t;       -- numbers below are outside the check
  owed: owed_t;                       -- packets started and still without an outcome

-- PACKET LAYOUT
function num_pkt(): pkt_t;
begin
  if layout = 1 then return 3; else return 2; endif;
end;

function pkt_first(p: pkt_t): seq_t;
begin
  switch layout
  case 0: if p = 0 then return 1; else return 2; endif;
  case 1: return p + 1;
  else if p = 0 then return 1; else return 3; endif;
  endswitch;
end;

function pkt_count(p: pkt_t): idx_t;
begin
  switch layout
  case 0: if p = 0 then return 1; else return 2; endif;
  case 1: return 1;
  else if p = 0 then return 2; else return 1; endif;
  endswitch;
end;

-- SCOREBOARD
procedure declare_lost(s: sess_t; lo: seq_t; hi: seq_t);
begin
  assert lo <= hi "empty lost record";
  for n: seq_t do
    if n >= lo & n <= hi then
      assert !delivered[s][n] "lost number was delivered";
      assert lost[s][n] = 0 "number inside two lost records";
      lost[s][n] := lost[s][n] + 1;
    endif;
  endfor;
end;

procedure deliver(s: sess_t; n: seq_t);
begin
  assert !delivered[s][n] "number delivered twice";
  assert received[s][n] "number delivered with no message behind it";
  assert lost[s][n] = 0 "lost number delivered";
  for m: seq_t do
    assert !(m > n & delivered[s][m]) "delivery out of order";
  endfor;
  delivered[s][n] := true;
end;

procedure join(s: sess_t; n: seq_t);
begin
  assert joined[s][n] = 0 "number joined twice";
  joined[s][n] := joined[s][n] + 1;
end;

procedure send_outcome(count_zero: boolean; ended: boolean);
begin
  assert !(count_zero & !ended) "cells freed before the packet ended";
  assert owed > 0 "more outcomes than packets";
  owed := owed - 1;
end;

-- INDEX
function carries(e: entry_t; n: seq_t): boolean;
begin
  return e.first <= n & n <= e.last;
end;

function entry_carries(s: sess_t; n: seq_t): boolean;
begin
  for i: slot_t do
    if i < ent_n then
      if ent[i].sess = s & carries(ent[i], n) then return true; endif;
    endif;
  endfor;
  return false;
end;

function entry_claims(s: sess_t; n: seq_t): boolean;
begin
  for i: slot_t do
    if i < ent_n then
      if ent[i].sess = s & carries(ent[i], n) & n > ent[i].cov then return true; endif;
    endif;
  endfor;
  return false;
end;

function head_first(s: sess_t): seq_t;
begin
  for i: slot_t do
    if i < ent_n then
      if ent[i].sess = s then return ent[i].first; endif;
    endif;
  endfor;
  return NONE;
end;

function has_entries(s: sess_t): boolean;
begin
  return head_first(s) != NONE;
end;

function find_entry(l: line_t): fill_t;
begin
  for i: slot_t do
    if i < ent_n then
      if !ent[i].ended then
        if ent[i].line = l then return i; endif;
      endif;
    endif;
  endfor;
  return WINDOW;
end;

procedure remove_entry(k: slot_t);
var staged: boolean;
var spos: spos_t;
begin
  staged := ent[k].staged;
  if staged then spos := ent[k].spos; endif;
  for i: slot_t do
    if i >= k & i + 1 < ent_n then
      ent[i] := ent[i + 1];
    endif;
  endfor;
  ent_n := ent_n - 1;
  undefine ent[ent_n];
  if staged then
    stage_n := stage_n - 1;
    for i: slot_t do
      if i < ent_n then
        if ent[i].staged & ent[i].spos > spos then ent[i].spos := ent[i].spos - 1; endif;
      endif;
    endfor;
  endif;
end;

-- Old session before new, then first number; a tie goes behind, so start order holds.
function goes_before(a: entry_t; b: entry_t): boolean;
begin
  if a.sess != b.sess then return a.sess = cur; endif;
  return a.first < b.first;
end;

procedure insert_entry(e: entry_t);
var k: fill_t;
begin
  assert ent_n < window "window exceeded";
  assert stage_n < STAGE "insert stage overflow";
  k := ent_n;
  for i: slot_t do
    if i < ent_n & k = ent_n then
      if goes_before(e, ent[i]) then k := i; endif;
    endif;
  endfor;
  for j: slot_t do
    if WINDOW - 1 - j > k & WINDOW - 1 - j <= ent_n then
      ent[WINDOW - 1 - j] := ent[WINDOW - 2 - j];
    endif;
  endfor;
  ent[k] := e;
  ent[k].staged := true;
  ent[k].spos := stage_n;
  ent_n := ent_n + 1;
  stage_n := stage_n + 1;
  cover stage_n = 2 "two packets in the insert stage";
end;

procedure drain_stage();
begin
  if stage_n > 0 then
    for i: slot_t do
      if i < ent_n then
        if ent[i].staged then
          if ent[i].spos = 0 then
            ent[i].staged := false;
            undefine ent[i].spos;
          else
            ent[i].spos := ent[i].spos - 1;
          endif;
        endif;
      endif;
    endfor;
    stage_n := stage_n - 1;
  endif;
end;

-- Covered number of a new held packet: the owner and earlier entries that carry f.
procedure coverage(s: sess_t; f: seq_t; base: seq_t; var c: seq_t; var cl: lref_t);
begin
  c := base;
  cl := NO_LINE;
  if s = cur & owner_line != NO_LINE & expected <= owner_end & flush_to = 0 then
    if ln[owner_line].first <= f & f <= owner_end & owner_end > c then
      c := owner_end;
      cl := owner_line;
    endif;
  endif;
  for i: slot_t do
    if i < ent_n then
      if ent[i].sess = s & carries(ent[i], f) & ent[i].last > c then
        c := ent[i].last;
        if ent[i].done then cl := NO_LINE; else cl := ent[i].line; endif;
      endif;
    endif;
  endfor;
end;

-- SEQUENCER STATE
function owner_open(): boolean;
begin
  return owner_line != NO_LINE & expected <= owner_end;
end;

function live_carries_expected(): boolean;
begin
  for l: line_t do
    if ln[l].open & ln[l].role = RO_LIVE & ln[l].sess = cur then
      if ln[l].first <= expected & expected < ln[l].first + ln[l].count then return true; endif;
    endif;
  endfor;
  return false;
end;

function hole_end_mark(): seq_t;
var x: seq_t;
begin
  x := head_first(cur);
  if hb_mark != NONE & hb_mark < x then x := hb_mark; endif;
  return x;
end;

function hole_open(): boolean;
var x: seq_t;
begin
  x := hole_end_mark();
  return started & !owner_open() & !live_carries_expected() & !entry_carries(cur, expected)
         & x != NONE & x > expected;
end;

-- Marks below E are of no further use and are cleared to keep states few.
procedure set_expected(n: seq_t);
begin
  expected := n;
  for m: seq_t do
    if m < expected then received[cur][m] := false; endif;
  endfor;
  if hb_mark != NONE & hb_mark <= expected then hb_mark := NONE; endif;
  if gap_end < expected then gap_end := 0; endif;
end;

-- One hole, E to x - 1: a gap record unless reported, then its lost record.
procedure declare_hole(x: seq_t);
begin
  declare_lost(cur, expected, x - 1);
  gap_end := x - 1;
  set_expected(x);
end;

-- Holes from E up to limit - 1, one at a time, split at the heartbeat mark.
procedure declare_upto(limit: seq_t);
var x: seq_t;
begin
  while expected < limit do
    x := limit;
    if hb_mark != NONE & hb_mark > expected & hb_mark < x then x := hb_mark; endif;
    declare_hole(x);
  end;
end;

-- A live packet that already received E delivers from it when nothing else carries E.
procedure takeover();
var done: boolean;
begin
  done := false;
  if started & flush_to = 0 & !owner_open() & !entry_carries(cur, expected) then
    for l: line_t do
      if !done & ln[l].open & ln[l].role = RO_LIVE & ln[l].sess = cur then
        if ln[l].first <= expected & expected < ln[l].first + ln[l].rcvd then
          for n: seq_t do
            if n >= expected & n < ln[l].first + ln[l].rcvd then deliver(cur, n); endif;
          endfor;
          cover true "live copy takes over at expected";
          owner_line := l;
          owner_end := ln[l].first + ln[l].count - 1;
          set_expected(ln[l].first + ln[l].rcvd);
          done := true;
        endif;
      endif;
    endfor;
  endif;
end;

-- A coverer's range is final: copies it covered are claimed past its valid end.
procedure coverer_final(l: line_t; valid_last: seq_t);
begin
  for k: line_t do
    if ln[k].open & ln[k].cov_line = l then
      cover ln[k].cov > valid_last & ln[k].role = RO_HELD "arriving copy claims the rest of a truncated coverer";
      if ln[k].cov > valid_last then ln[k].cov := valid_last; endif;
      ln[k].cov_line := NO_LINE;
    endif;
  endfor;
  for i: slot_t do
    if i < ent_n then
      if ent[i].cov_line = l then
        cover ent[i].cov > valid_last & ent[i].ended "ended copy claims the rest of a truncated coverer";
        if ent[i].cov > valid_last then ent[i].cov := valid_last; endif;
        ent[i].cov_line := NO_LINE;
      endif;
    endif;
  endfor;
end;

-- Release step: the head is passed, or released when it carries E and is final.
procedure release_step();
var h: entry_t;
begin
  if ent_n > 0 & !owner_open() then
    h := ent[0];
    if h.sess = cur & !h.staged then
      if h.last < expected then
        cover !h.ended "arriving held packet passed";
        if h.ended then
          send_outcome(true, true);
        else
          ln[h.line].out_at_end := true;
        endif;
        remove_entry(0);
      elsif h.first <= expected & h.done then
        cover h.first < expected "held packet released from inside its range";
        cover h.last < h.first + 1 & h.first = expected & h.ended "held packet released";
        for n: seq_t do
          if n >= expected & n <= h.last then deliver(cur, n); endif;
        endfor;
        send_outcome(false, h.ended);
        set_expected(h.last + 1);
        remove_entry(0);
      endif;
    endif;
  endif;
end;

-- The old session becomes the previous one and the new one starts.
procedure session_switch();
begin
  cover has_entries(flush_to) "new-session packets held behind the flush";
  cover flush_back "previous session taken back";
  for m: seq_t do
    received[cur][m] := false;
  endfor;
  prev := cur;
  prev_expected := expected;
  cur := flush_to;
  set_expected(flush_expected);
  if !flush_back then low[cur] := START_SEQ; endif;
  hb_mark := NONE;
  gap_end := 0;
  silent := false;
  flush_to := 0;
  flush_back := false;
  undefine flush_expected;
end;

function flush_done(): boolean;
begin
  return !has_entries(cur) & (hb_mark = NONE | hb_mark <= expected);
end;

-- Session flush, one step a cycle, then the switch.
procedure flush_step();
begin
  if hole_open() then
    cover true "session flush declares a hole";
    declare_hole(hole_end_mark());
  elsif has_entries(cur) then
    cover true "session flush releases or passes a held packet";
    release_step();
  else
    session_switch();
  endif;
end;

-- A session change cuts the old session's packets on the other lines.
procedure session_change(l: line_t; s: sess_t);
var k: fill_t;
var valid_last: seq_t;
begin
  for o: line_t do
    if o != l & ln[o].open & ln[o].sess = cur then
      valid_last := ln[o].first + ln[o].rcvd - 1;
      if ln[o].role = RO_HELD then
        k := find_entry(o);
        cover k != WINDOW "session change cuts an arriving held packet";
        if k != WINDOW then
          ent[k].last := valid_last;
          ent[k].done := true;
        endif;
      endif;
      coverer_final(o, valid_last);
      if owner_line = o then
        send_outcome(false, false);
        ln[o].out_at_end := false;
      endif;
      ln[o].role := RO_DROP;
    endif;
  endfor;
  owner_line := NO_LINE;
  undefine owner_end;
  flush_to := s;
  flush_back := (s = prev);
  if flush_back then flush_expected := prev_expected; else flush_expected := START_SEQ; endif;
end;

procedure first_session(s: sess_t; first: seq_t);
begin
  cur := s;
  started := true;
  expected := first;
  low[s] := first;
  silent := false;
end;

-- Returns the role class of a start: 0 current, 1 stale, 2 new session held
function classify(l: line_t; s: sess_t; first: seq_t): 0..2;
begin
  if !started then
    first_session(s, first);
    return 0;
  endif;
  if flush_to != 0 then
    if s = flush_to then return 2; else return 1; endif;
  endif;
  if s = cur then
    silent := false;
    return 0;
  endif;
  if s = prev & !silent then return 1; endif;
  session_change(l, s);
  if flush_done() then
    session_switch();
    return 0;
  endif;
  return 2;
end;

procedure new_entry(l: line_t; s: sess_t; c: seq_t; cl: lref_t);
var e: entry_t;
begin
  undefine e;
  e.sess := s;
  e.first := ln[l].first;
  e.last := ln[l].first + ln[l].count - 1;
  e.line := l;
  e.done := false;
  e.ended := false;
  e.cov := c;
  e.cov_line := cl;
  insert_entry(e);
  ln[l].role := RO_HELD;
  ln[l].cov := c;
  ln[l].cov_line := cl;
  ln[l].out_at_end := false;
end;

procedure packet_start(l: line_t; ev: event_t);
var class: 0..2;
var f: seq_t;
var last: seq_t;
var c: seq_t;
var cl: lref_t;
var h: seq_t;
begin
  owed := owed + 1;
  class := classify(l, ev.sess, ev.first);
  f := ev.first;
  last := ev.first + ev.count - 1;
  ln[l].open := true;
  ln[l].sess := ev.sess;
  ln[l].first := f;
  ln[l].count := ev.count;
  ln[l].rcvd := 0;
  ln[l].cov_line := NO_LINE;
  ln[l].out_at_end := true;
  undefine ln[l].cov;
  if class = 1 then
    ln[l].role := RO_DROP;
  elsif class = 2 & last < flush_expected then
    ln[l].role := RO_COPY;
    ln[l].cov := last;
  elsif class = 2 then
    if ent_n < window then
      coverage(ev.sess, f, flush_expected - 1, c, cl);
      new_entry(l, ev.sess, c, cl);
    else
      ln[l].role := RO_DROP;
    endif;
  elsif last < expected then
    ln[l].role := RO_COPY;
    ln[l].cov := last;
  elsif f <= expected then
    ln[l].role := RO_LIVE;
  else
    coverage(cur, f, expected - 1, c, cl);
    h := head_first(cur);
    if ent_n < window then
      cover c >= last "wholly covered copy held";
      new_entry(l, cur, c, cl);
    elsif c >= f then
      cover true "window full, covered copy not held";
      ln[l].role := RO_COPY;
      ln[l].cov := c;
      ln[l].cov_line := cl;
    elsif !owner_open() & f < h then
      cover h != NONE "window full, packet below the head";
      declare_upto(f);
      ln[l].role := RO_LIVE;
    elsif !owner_open() & ent[0].done & !ent[0].staged then
      cover true "window full, packet above the head";
      declare_upto(h);
      release_step();
      assert ent_n < window "window-full release freed no slot";
      new_entry(l, cur, c, cl);
    else
      cover true "window full, reorder drop";
      ln[l].role := RO_DROP;
    endif;
  endif;
end;

procedure heartbeat(l: line_t; ev: event_t);
var class: 0..2;
begin
  class := classify(l, ev.sess, ev.first);
  if class = 0 & ev.first > expected then
    if hb_mark = NONE | ev.first > hb_mark then hb_mark := ev.first; endif;
  endif;
end;

procedure cycle(ev: array [line_t] of event_t);
var
  seq: array [line_t] of seq_t;
  vd: array [line_t] of verdict_t;
  cand: array [line_t] of boolean;
  conv: array [line_t] of boolean;
  conv_c: array [line_t] of seq_t;
  conv_cl: array [line_t] of lref_t;
  win: lref_t;
  k: fill_t;
  valid_last: seq_t;
  was_owner: boolean;
begin
  -- protocol order on every line
  for l: line_t do
    switch ev[l].kind
    case EV_MSG, EV_END:
      assert ln[l].open "message or end outside a packet";
    case EV_PKT, EV_HB:
      assert !ln[l].open "packet inside a packet";
    else
    endswitch;
  endfor;

  -- message decisions on the state at the start of the cycle
  win := NO_LINE;
  for l: line_t do
    cand[l] := false;
    conv[l] := false;
    undefine conv_c[l];
    undefine conv_cl[l];
    undefine seq[l];
    undefine vd[l];
    if ev[l].kind = EV_MSG then
      seq[l] := ln[l].first + ln[l].rcvd;
      if ln[l].role != RO_DROP then received[ln[l].sess][seq[l]] := true; endif;
      switch ln[l].role
      case RO_DROP:
        vd[l] := VD_DROP;
      case RO_COPY:
        if seq[l] <= ln[l].cov then vd[l] := VD_DUP; else vd[l] := VD_DROP; endif;
      case RO_HELD:
        if seq[l] > ln[l].cov then vd[l] := VD_HELD; else vd[l] := VD_DUP; endif;
      case RO_LIVE:
        if seq[l] < expected then
          vd[l] := VD_DUP;
        elsif owner_open() & owner_line != l & seq[l] <= owner_end then
          vd[l] := VD_DUP;
        elsif seq[l] > expected & entry_carries(cur, seq[l]) then
          vd[l] := VD_DUP;
        elsif seq[l] > expected & (owner_open() & owner_line != l | entry_carries(cur, expected)) then
          conv[l] := true;
          coverage(cur, expected, expected - 1, conv_c[l], conv_cl[l]);
        elsif seq[l] = expected & owner_line != l & entry_carries(cur, expected) then
          vd[l] := VD_DUP;
        else
          assert seq[l] = expected "live message ahead of expected with nothing carrying it";
          cand[l] := true;
          if win = NO_LINE then win := l; endif;
        endif;
      endswitch;
    endif;
  endfor;

  -- one delivery at E, through held ranges
  if win != NO_LINE then
    cover entry_claims(cur, seq[win]) "owner delivers through a held range";
    deliver(cur, seq[win]);
    if entry_claims(cur, seq[win]) then vd[win] := VD_DUP; else vd[win] := VD_DELIVER; endif;
    if !owner_open() then
      owner_line := win;
      owner_end := ln[win].first + ln[win].count - 1;
    endif;
    set_expected(seq[win] + 1);
    for l: line_t do
      if cand[l] & l != win then vd[l] := VD_DUP; endif;
    endfor;
  endif;

  -- live copies that run past the owner are held there
  for l: line_t do
    if conv[l] then
      cover owner_line = NO_LINE "live copy held past an arriving held head";
      cover owner_line != NO_LINE "live copy held past the owner";
      if ent_n < window then
        new_entry(l, cur, conv_c[l], conv_cl[l]);
        vd[l] := VD_HELD;
      else
        ln[l].role := RO_DROP;
        vd[l] := VD_DROP;
      endif;
    endif;
  endfor;

  for l: line_t do
    if ev[l].kind = EV_MSG then
      if (vd[l] = VD_DELIVER | vd[l] = VD_HELD) & l != LINE_R then
        join(ln[l].sess, seq[l]);
      endif;
      ln[l].rcvd := ln[l].rcvd + 1;
    endif;
  endfor;

  -- packet ends
  for l: line_t do
    if ev[l].kind = EV_END then
      valid_last := ln[l].first + ln[l].rcvd - 1;
      k := find_entry(l);
      if k != WINDOW then
        if !ent[k].done then ent[k].last := valid_last; endif;
        ent[k].done := true;
        ent[k].ended := true;
        undefine ent[k].line;
      endif;
      was_owner := (owner_line = l);
      if was_owner then
        owner_line := NO_LINE;
        undefine owner_end;
      endif;
      coverer_final(l, valid_last);
      if ln[l].out_at_end then send_outcome(!was_owner, true); endif;
      undefine ln[l];
      ln[l].open := false;
      ln[l].cov_line := NO_LINE;
      ln[l].out_at_end := false;
    endif;
  endfor;
  takeover();

  -- release or flush, then the insert stage
  if flush_to != 0 then
    flush_step();
  else
    release_step();
    takeover();
  endif;
  drain_stage();

  -- packet starts and heartbeats, in line order
  cover forall l: line_t do ev[l].kind = EV_PKT endforall "three lines start packets in one cycle";
  cover ev[LINE_A].kind = EV_PKT & ev[LINE_B].kind = EV_PKT & stage_n = 0 & ent_n = 0 & expected = 1 & started "two starts in one cycle on an empty index";
  for l: line_t do
    if ev[l].kind = EV_PKT then
      packet_start(l, ev[l]);
    elsif ev[l].kind = EV_HB then
      heartbeat(l, ev[l]);
    endif;
  endfor;
end;

-- SOURCES
function next_event(l: line_t; want_hb: boolean): event_t;
var ev: event_t;
var p: pkt_t;
begin
  undefine ev;
  ev.kind := EV_NONE;
  if !src[l].open then
    if want_hb then
      if src[l].hb_left > 0 then
        ev.kind := EV_HB;
        ev.sess := src[l].sess;
        if src[l].pos = num_pkt() then
          ev.first := NUM_SEQ + 1;
        else
          ev.first := pkt_first(src[l].pos);
        endif;
      endif;
    elsif src[l].pos < num_pkt() then
      p := src[l].pos;
      ev.kind := EV_PKT;
      ev.sess := src[l].sess;
      ev.first := pkt_first(p);
      ev.count := pkt_count(p);
    endif;
  elsif !src[l].trunc & src[l].idx < pkt_count(src[l].pos) then
    ev.kind := EV_MSG;
  else
    ev.kind := EV_END;
  endif;
  return ev;
end;

procedure advance(l: line_t; ev: event_t);
begin
  switch ev.kind
  case EV_PKT:
    src[l].open := true;
    src[l].idx := 0;
    src[l].trunc := false;
  case EV_HB:
    src[l].hb_left := 0;
  case EV_MSG:
    src[l].idx := src[l].idx + 1;
  case EV_END:
    src[l].open := false;
    src[l].pos := src[l].pos + 1;
    undefine src[l].idx;
    undefine src[l].trunc;
  else
  endswitch;
end;

-- Line R sends one retransmission: (1,2,3), (2) or (2,3) by set-up.
function recov_event(): event_t;
var ev: event_t;
begin
  undefine ev;
  ev.kind := EV_NONE;
  if recov_phase = 1 then
    if !ln[LINE_R].open then
      ev.kind := EV_PKT;
      ev.sess := recov_sess;
      ev.first := recov_first;
      ev.count := recov_count;
    elsif ln[LINE_R].rcvd < recov_count then
      ev.kind := EV_MSG;
    else
      ev.kind := EV_END;
    endif;
  endif;
  return ev;
end;

function pending_work(): boolean;
begin
  return ent_n > 0 | flush_to != 0;
end;

-- An offered line must have something to send, so no two rules give one step.
function offer_ok(oa: boolean; ob: boolean; orr: boolean; ha: boolean): boolean;
begin
  if ha & !(oa & !src[LINE_A].open & src[LINE_A].hb_left > 0) then return false; endif;
  for l: line_t do
    if (l = LINE_A & oa | l = LINE_B & ob) & !src[l].open & src[l].pos = num_pkt() & !(l = LINE_A & ha) then
      return false;
    endif;
  endfor;
  if orr & recov_phase = 0 then return false; endif;
  return oa | ob | orr | pending_work();
end;

-- RULES
ruleset oa: boolean; ob: boolean; orr: boolean; ha: boolean do
  rule "cycle"
    offer_ok(oa, ob, orr, ha)
  ==>
  var ev: array [line_t] of event_t;
  begin
    for l: line_t do
      undefine ev[l];
      ev[l].kind := EV_NONE;
    endfor;
    if oa then ev[LINE_A] := next_event(LINE_A, ha); endif;
    if ob then ev[LINE_B] := next_event(LINE_B, false); endif;
    if orr then ev[LINE_R] := recov_event(); endif;
    cycle(ev);
    if oa then advance(LINE_A, ev[LINE_A]); endif;
    if ob then advance(LINE_B, ev[LINE_B]); endif;
    if orr & ev[LINE_R].kind = EV_END then
      recov_phase := 0;
      undefine recov_first;
      undefine recov_count;
      undefine recov_sess;
    endif;
  endrule;
endruleset;

-- Line B loses packets only with one-message packets, to keep the run short.
ruleset l: 0..1 do
  rule "packet lost"
    !src[l].open & src[l].pos < num_pkt() & (l = LINE_A | layout = 1)
  ==>
    src[l].pos := src[l].pos + 1;
  endrule;
endruleset;

rule "packet truncated on line A"
  layout != 1 & src[LINE_A].open & !src[LINE_A].trunc & src[LINE_A].idx < pkt_count(src[LINE_A].pos)
==>
  src[LINE_A].trunc := true;
endrule;

-- Line B keeps the old session. Line A sends only (2,3) in the new one, so the
-- new session opens with a hole at START_SEQ.
rule "venue changes session on line A"
  !src[LINE_A].open & src[LINE_A].switch_left > 0
==>
  src[LINE_A].sess := NUM_SESS + 1 - src[LINE_A].sess;
  src[LINE_A].pos := 1;
  src[LINE_A].switch_left := 0;
endrule;

rule "retransmission requested"
  recov_left > 0 & recov_phase = 0 & started & flush_to = 0 & !ln[LINE_R].open
==>
  recov_left := 0;
  recov_phase := 1;
  recov_sess := cur;
  switch layout
  case 0:
    recov_first := 1;
    recov_count := 3;
  case 1:
    recov_first := 2;
    recov_count := 1;
  else
    recov_first := 2;
    recov_count := 2;
  endswitch;
endrule;

rule "current session silent"
  prev != 0 & !silent & flush_to = 0 & silence_left > 0
==>
  silent := true;
  silence_left := 0;
endrule;

-- Timeouts are free events: any open hole may reach either age at any time.
rule "reorder timeout"
  flush_to = 0 & hole_open() & !(gap_end >= expected)
==>
  cover hb_mark != NONE & hb_mark < head_first(cur) "hole ends below a heartbeat under the head";
  gap_end := hole_end_mark() - 1;
endrule;

rule "recovery timeout"
  flush_to = 0 & hole_open() & gap_end >= expected
==>
  cover has_entries(cur) "lost timeout below a held head";
  declare_hole(hole_end_mark());
endrule;

rule "quota refusal with held packets"
  flush_to = 0 & has_entries(cur) & hole_open() & hole_end_mark() <= head_first(cur)
==>
  declare_upto(head_first(cur));
endrule;

-- Every source ran out and nothing is held or open. The toggle keeps this
-- state from being reported as a deadlock, so any other stuttering state is one.
rule "sources finished"
  forall l: line_t do
    !src[l].open & (l = LINE_R | src[l].pos = num_pkt()) & !ln[l].open
  endforall
  & recov_phase = 0 & ent_n = 0 & flush_to = 0 & !hole_open()
==>
  assert owed = 0 "packet without an outcome";
  finished_tick := !finished_tick;
endrule;

-- START
-- Three set-ups: window 2 with packets (1) (2,3), truncation, a heartbeat and a
-- session change on A, retransmission (1,2,3); window 1 with packets (1) (2) (3),
-- losses on A and B, retransmission (2); window 2 with packets (1,2) (3),
-- truncation on A, retransmission (2,3).
ruleset c: 0..2 do
  startstate "enable"
  begin
    layout := c;
    if c = 1 then window := 1; else window := 2; endif;
    for l: line_t do
      undefine src[l];
      src[l].open := false;
      src[l].hb_left := 0;
      src[l].switch_left := 0;
      src[l].pos := NUM_PKT;
      undefine ln[l];
      ln[l].open := false;
      ln[l].cov_line := NO_LINE;
      ln[l].out_at_end := false;
    endfor;
    if c = 0 then
      src[LINE_A].hb_left := 1;
      src[LINE_A].switch_left := 1;
    endif;
    src[LINE_A].sess := 1;
    src[LINE_A].pos := 0;
    src[LINE_B].sess := 1;
    src[LINE_B].pos := 0;
    recov_left := 1;
    recov_phase := 0;
    undefine recov_first;
    undefine recov_count;
    undefine recov_sess;
    finished_tick := false;
    started := false;
    expected := 0;
    cur := 0;
    prev := 0;
    prev_expected := 0;
    silent := false;
    silence_left := 1;
    owner_line := NO_LINE;
    undefine owner_end;
    undefine ent;
    ent_n := 0;
    stage_n := 0;
    hb_mark := NONE;
    gap_end := 0;
    flush_to := 0;
    flush_back := false;
    undefine flush_expected;
    for s: sess_t do
      for n: seq_t do
        delivered[s][n] := false;
        lost[s][n] := 0;
        joined[s][n] := 0;
        received[s][n] := false;
      endfor;
      low[s] := 0;
    endfor;
    owed := 0;
  end;
endruleset;

-- PROPERTIES
invariant "every number below expected is delivered or in exactly one lost record"
  forall s: sess_t do
    forall n: seq_t do
      (s != 0 & n >= low[s] & (s = cur & n < expected | s = prev & n < prev_expected))
        -> (delivered[s][n] ? lost[s][n] = 0 : lost[s][n] = 1)
    endforall
  endforall;

invariant "nothing at or above expected is delivered or lost"
  forall n: seq_t do
    (started & n >= expected) -> (!delivered[cur][n] & lost[cur][n] = 0)
  endforall;

invariant "an open owner is a live packet of the current session"
  owner_line != NO_LINE -> (ln[owner_line].open & ln[owner_line].sess = cur & ln[owner_line].role = RO_LIVE);

invariant "the window counts the insert stage"
  ent_n <= window & stage_n <= ent_n;
