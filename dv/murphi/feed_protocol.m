-- Feed protocol of one sequencer at message level, one rule a clock cycle.

const
  NUM_SEQ: 3;           -- numbers 1 to NUM_SEQ in every session
  NUM_PKT: 2;           -- packets (1,2) (3)
  START_SEQ: 1;         -- first number of a new session
  NUM_SESS: 2;
  LINE_A: 0;
  LINE_B: 1;
  LINE_R: 2;

type
  seq_t: 0..NUM_SEQ + 1;
  idx_t: 0..2;
  pkt_t: 0..NUM_PKT;    -- NUM_PKT: source finished
  sess_t: 0..NUM_SESS;  -- 0: none
  line_t: 0..2;
  kind_t: enum {EV_NONE, EV_PKT, EV_HB, EV_MSG, EV_END};
  verdict_t: enum {VD_DELIVER, VD_DUP, VD_DROP};

  -- one line of the venue
  source_t: record
    sess: sess_t;
    pkt: pkt_t;
    open: boolean;
    idx: idx_t;
    trunc: boolean;
    hb_left: 0..1;
    switch_left: 0..1;
  end;

  -- what the sequencer keeps for each line
  line_state_t: record
    open: boolean;
    sess: sess_t;
    first: seq_t;
    count: idx_t;
    hb_pending: boolean;
    hb_seq: seq_t;
  end;

  event_t: record
    kind: kind_t;
    sess: sess_t;
    first: seq_t;
    count: idx_t;
    idx: idx_t;
  end;

var
  src: array [line_t] of source_t;
  recov_left: 0..1;

  -- sequencer
  started: boolean;
  expected: seq_t;
  cur: sess_t;
  prev: sess_t;
  prev_expected: seq_t;
  silent: boolean;
  owner_valid: boolean;
  owner_line: line_t;
  owner_end: seq_t;
  ln: array [line_t] of line_state_t;

  -- scoreboard
  delivered: array [sess_t] of array [seq_t] of boolean;
  lost: array [sess_t] of array [seq_t] of 0..2;
  low: array [sess_t] of seq_t;       -- numbers below are outside the check

-- PACKET LAYOUT
function pkt_first(p: pkt_t): seq_t;
begin
  if p = 0 then return 1; else return 3; endif;
end;

function pkt_count(p: pkt_t): idx_t;
begin
  if p = 0 then return 2; else return 1; endif;
end;

function next_first(p: pkt_t): seq_t;
begin
  if p = NUM_PKT then return NUM_SEQ + 1; else return pkt_first(p); endif;
end;

-- SCOREBOARD
procedure declare_lost(s: sess_t; lo: seq_t; hi: seq_t);
begin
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
  assert lost[s][n] = 0 "lost number delivered";
  for m: seq_t do
    assert !(m > n & delivered[s][m]) "delivery out of order";
  endfor;
  delivered[s][n] := true;
end;

-- SEQUENCER STEPS
-- The session change is taken in the PKT step, after the cycle's message decisions.
procedure session_change(s: sess_t; first: seq_t);
var takeback: boolean;
var old_prev_expected: seq_t;
begin
  takeback := (s = prev);
  old_prev_expected := prev_expected;
  prev := cur;
  prev_expected := expected;
  cur := s;
  if takeback then
    expected := old_prev_expected;
  elsif !started then
    expected := first;
    low[s] := first;
  else
    expected := START_SEQ;
    low[s] := START_SEQ;
  endif;
  started := true;
  silent := false;
  owner_valid := false;
  undefine owner_line;
  undefine owner_end;
  for l: line_t do
    if ln[l].hb_pending then
      ln[l].hb_pending := false;
      undefine ln[l].hb_seq;
    endif;
  endfor;
end;

-- returns true when the packet belongs to the current session after the step
function classify(s: sess_t; first: seq_t): boolean;
begin
  if !started | s != cur & (s != prev | silent) then
    session_change(s, first);
    return true;
  endif;
  if s = cur then
    silent := false;
    return true;
  endif;
  return false;
end;

function owner_open(): boolean;
begin
  return owner_valid & expected <= owner_end;
end;

procedure cycle(ev: array [line_t] of event_t);
var
  seq: array [line_t] of seq_t;
  cand: array [line_t] of boolean;
  vd: array [line_t] of verdict_t;
  win: 0..3;
  win_seq: seq_t;
  win_end: seq_t;
  hb_win: 0..3;
  cur_pkt: boolean;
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
  win := 3;
  for l: line_t do
    cand[l] := false;
    undefine seq[l];
    undefine vd[l];
    if ev[l].kind = EV_MSG then
      seq[l] := ln[l].first + ev[l].idx;
      if ln[l].sess != cur then
        vd[l] := VD_DROP;
      elsif owner_open() & owner_line != l & seq[l] <= owner_end then
        vd[l] := VD_DUP;
      elsif seq[l] < expected then
        vd[l] := VD_DUP;
      elsif owner_open() & owner_line != l then
        vd[l] := VD_DROP;
      else
        cand[l] := true;
        if win = 3 then
          win := l;
        elsif seq[l] < seq[win] then
          win := l;
        endif;
      endif;
    endif;
  endfor;

  if win != 3 then
    win_seq := seq[win];
    win_end := ln[win].first + ln[win].count - 1;
    if win_seq > expected then
      declare_lost(cur, expected, win_seq - 1);
    endif;
    deliver(cur, win_seq);
    vd[win] := VD_DELIVER;
    expected := win_seq + 1;
    owner_valid := true;
    owner_line := win;
    owner_end := win_end;
    for l: line_t do
      if cand[l] & l != win then
        if seq[l] <= win_end then
          vd[l] := VD_DUP;
        else
          vd[l] := VD_DROP;
        endif;
      endif;
    endfor;
  else
    -- a heartbeat takes its hole only in a cycle without a message candidate
    hb_win := 3;
    for l: line_t do
      if ln[l].hb_pending & hb_win = 3 then
        if ln[l].hb_seq <= expected then
          ln[l].hb_pending := false;
          undefine ln[l].hb_seq;
        elsif !owner_open() then
          hb_win := l;
        endif;
      endif;
    endfor;
    if hb_win != 3 then
      declare_lost(cur, expected, ln[hb_win].hb_seq - 1);
      expected := ln[hb_win].hb_seq;
      owner_valid := false;
      undefine owner_line;
      undefine owner_end;
      ln[hb_win].hb_pending := false;
      undefine ln[hb_win].hb_seq;
    endif;
  endif;

  -- packet ends
  for l: line_t do
    if ev[l].kind = EV_END then
      if owner_valid & owner_line = l then
        owner_valid := false;
        undefine owner_line;
        undefine owner_end;
      endif;
      ln[l].open := false;
      undefine ln[l].sess;
      undefine ln[l].first;
      undefine ln[l].count;
    endif;
  endfor;

  -- packet starts, sessions
  for l: line_t do
    if ev[l].kind = EV_PKT | ev[l].kind = EV_HB then
      ln[l].hb_pending := false;
      undefine ln[l].hb_seq;
      cur_pkt := classify(ev[l].sess, ev[l].first);
      if ev[l].kind = EV_PKT then
        ln[l].open := true;
        ln[l].sess := ev[l].sess;
        ln[l].first := ev[l].first;
        ln[l].count := ev[l].count;
      elsif cur_pkt then
        ln[l].hb_pending := true;
        ln[l].hb_seq := ev[l].first;
      endif;
    endif;
  endfor;

end;

-- SOURCES
function next_event(l: line_t; want_hb: boolean): event_t;
var ev: event_t;
begin
  undefine ev;
  ev.kind := EV_NONE;
  if l = LINE_R then
    return ev;
  endif;
  if !src[l].open then
    if want_hb then
      if src[l].hb_left > 0 then
        ev.kind := EV_HB;
        ev.sess := src[l].sess;
        ev.first := next_first(src[l].pkt);
      endif;
    elsif src[l].pkt < NUM_PKT then
      ev.kind := EV_PKT;
      ev.sess := src[l].sess;
      ev.first := pkt_first(src[l].pkt);
      ev.count := pkt_count(src[l].pkt);
    endif;
  elsif !src[l].trunc & src[l].idx < pkt_count(src[l].pkt) then
    ev.kind := EV_MSG;
    ev.idx := src[l].idx;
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
    src[l].pkt := src[l].pkt + 1;
    undefine src[l].idx;
    undefine src[l].trunc;
  else
  endswitch;
end;

-- RECOVERY LINE
-- Line R retransmits the first packet of the current session once.
var recov_pkt: pkt_t;
var recov_phase: 0..3;
var finished_tick: boolean;

function recov_event(): event_t;
var ev: event_t;
begin
  undefine ev;
  ev.kind := EV_NONE;
  switch recov_phase
  case 1:
    ev.kind := EV_PKT;
    ev.sess := cur;
    ev.first := pkt_first(recov_pkt);
    ev.count := pkt_count(recov_pkt);
  case 2:
    ev.kind := EV_MSG;
    ev.idx := 0;
  case 3:
    ev.kind := EV_END;
  else
  endswitch;
  return ev;
end;

-- RULES
ruleset oa: boolean; ob: boolean; orr: boolean; ha: boolean do
  rule "cycle"
    (oa | ob | orr | ln[LINE_A].hb_pending)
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
    -- an offered line with nothing to send idles
    cycle(ev);
    if oa then advance(LINE_A, ev[LINE_A]); endif;
    if ob then advance(LINE_B, ev[LINE_B]); endif;
    if orr then
      switch recov_phase
      case 1: recov_phase := 2;
      case 2: recov_phase := 3;
      case 3: recov_phase := 0; undefine recov_pkt;
      else
      endswitch;
    endif;
  endrule;
endruleset;

-- Losses and truncations are taken on line A only, to keep the run short.
rule "packet lost on line A"
  !src[LINE_A].open & src[LINE_A].pkt < NUM_PKT
==>
  src[LINE_A].pkt := src[LINE_A].pkt + 1;
endrule;

rule "packet truncated on line A"
  src[LINE_A].open & !src[LINE_A].trunc & src[LINE_A].idx < pkt_count(src[LINE_A].pkt)
==>
  src[LINE_A].trunc := true;
endrule;

-- Line B keeps the session it starts with, which may differ from A's.
rule "venue changes session on line A"
  !src[LINE_A].open & src[LINE_A].switch_left > 0
==>
  src[LINE_A].sess := NUM_SESS + 1 - src[LINE_A].sess;
  src[LINE_A].pkt := 0;
  src[LINE_A].switch_left := 0;
endrule;

rule "retransmission requested"
  recov_left > 0 & recov_phase = 0 & started & !ln[LINE_R].open
==>
  recov_left := 0;
  recov_phase := 1;
  recov_pkt := 0;
endrule;

rule "current session silent"
  prev != 0 & !silent
==>
  silent := true;
endrule;

-- Both sources ran out and nothing is pending. The toggle keeps this state
-- from being reported as a deadlock, so any other stuttering state is one.
rule "sources finished"
  forall l: line_t do
    !src[l].open & (l = LINE_R | src[l].pkt = NUM_PKT) & !ln[l].open & !ln[l].hb_pending
  endforall
  & recov_phase = 0
==>
  finished_tick := !finished_tick;
endrule;

-- START
ruleset sa: 1..NUM_SESS; sb: 1..NUM_SESS do
  startstate "enable"
  begin
    for l: line_t do
      undefine src[l];
      src[l].open := false;
      src[l].hb_left := 0;
      src[l].switch_left := 0;
      ln[l].open := false;
      ln[l].hb_pending := false;
    endfor;
    src[LINE_A].hb_left := 1;
    src[LINE_A].switch_left := 1;
    src[LINE_A].sess := sa;
    src[LINE_A].pkt := 0;
    src[LINE_B].sess := sb;
    src[LINE_B].pkt := 0;
    src[LINE_R].sess := 1;
    src[LINE_R].pkt := NUM_PKT;
    src[LINE_R].hb_left := 0;
    src[LINE_R].switch_left := 0;
    recov_left := 1;
    recov_phase := 0;
    finished_tick := false;
    started := false;
    expected := 0;
    cur := 0;
    prev := 0;
    prev_expected := 0;
    silent := false;
    owner_valid := false;
    for s: sess_t do
      for n: seq_t do
        delivered[s][n] := false;
        lost[s][n] := 0;
      endfor;
      low[s] := 0;
    endfor;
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

invariant "an open owner is a line with an open packet of the current session"
  owner_valid -> (ln[owner_line].open & ln[owner_line].sess = cur);
