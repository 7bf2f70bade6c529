-- Read-modify-write pipeline of one join bank, cycle by cycle.

-- SIZES
const
  NUM_KEYS   : 3;
  NUM_BKT    : 2;    -- buckets a table
  NUM_WAY    : 2;
  NUM_TQ     : 1;
  WINDOW     : 0;    -- inclusive
  -- The load and compare stages of the bank take the write stage's row
  -- exactly as the ram stage does on its way out, so the ram stage stands
  -- for all three.
  NUM_STAGES : 3;    -- ram, decide, write
  ST_RAM     : 0;
  ST_DEC     : 1;
  ST_WR      : 2;

type
  key_t   : 0..NUM_KEYS-1;
  bkt_t   : 0..NUM_BKT-1;
  way_t   : 0..NUM_WAY-1;
  tbl_t   : 0..1;
  tq_t    : 0..NUM_TQ-1;
  slot_t  : scalarset(2);   -- only compared for equality
  stage_t : 0..NUM_STAGES-1;
  delay_t : 1-NUM_TQ..NUM_TQ-1;

  entry_t : record
    valid : boolean;
    key   : key_t;
    tq    : tq_t;
    slot  : slot_t;  -- first slot, also the mask while one member is in
  end;

  row_t : record
    way   : array [way_t] of entry_t;
    older : boolean;  -- way 0 inserted before way 1, true unless the row is full
  end;

  op_kind_t : enum { OP_LOOK, OP_SWEEP };
  op_t : record
    kind : op_kind_t;
    key  : key_t;
    slot : slot_t;
    tq   : tq_t;
    bkt  : array [tbl_t] of bkt_t;
    cut  : 1..NUM_TQ;  -- sweep ages entries with tq below cut
  end;

  res_kind_t : enum { R_MATCH, R_DUP, R_INSERT, R_AGED_INSERT, R_EVICT_INSERT, R_SWEEP };
  res_t : record
    kind   : res_kind_t;
    tbl    : tbl_t;
    way    : way_t;
    first  : tq_t;
    delay  : delay_t;
    victim : key_t;
    freed  : 0..2*NUM_WAY;
  end;

  rows_t : array [tbl_t] of row_t;
  table_t : array [tbl_t] of array [bkt_t] of row_t;

  pipe_t : record
    busy : boolean;
    op   : op_t;
    rows : rows_t;                     -- data held by the stage
    fwd  : array [tbl_t] of boolean;   -- ram stage only: write seen at issue
  end;

var
  ram  : table_t;
  ref  : table_t;   -- one-at-a-time model, updated as operations are decided
  pipe : array [stage_t] of pipe_t;
  live : 0..2*NUM_BKT*NUM_WAY;   -- entries in according to the decide stage

-- KEY TO BUCKETS
-- Key 1 is (0, 1), key 2 is (1, 0) and every other key (0, 0). Both rows of
-- a key only fill when 2 x NUM_WAY other keys can reach them, so with that
-- many keys key 2 moves to (0, 0) as well.
function bucket(t : tbl_t; k : key_t) : bkt_t;
begin
  if t = 0 then
    if k = 2 & NUM_KEYS <= 2*NUM_WAY then return 1; else return 0; endif;
  else
    if k = 1 then return 1; else return 0; endif;
  endif;
end;

-- ENTRY HELPERS
procedure clear_entry(var e : entry_t);
begin
  e.valid := false;
  undefine e.key;
  undefine e.tq;
  undefine e.slot;
end;

function count(r : row_t) : 0..NUM_WAY;
var n : 0..NUM_WAY;
begin
  n := 0;
  for w : way_t do
    if r.way[w].valid then n := n + 1; endif;
  endfor;
  return n;
end;

function oldest(r : row_t) : way_t;
begin
  if r.older then return 0; endif;
  return NUM_WAY-1;
end;

-- The age bit of a row that is not full is never read, so it is held at
-- one value to keep equal rows equal.
procedure settle(var r : row_t);
begin
  if count(r) < NUM_WAY then r.older := true; endif;
end;

procedure place(var r : row_t; w : way_t; op : op_t);
begin
  r.way[w].valid := true;
  r.way[w].key := op.key;
  r.way[w].tq := op.tq;
  r.way[w].slot := op.slot;
  r.older := (w = NUM_WAY-1);
end;

function free_way(r : row_t) : way_t;
begin
  for w : way_t do
    if !r.way[w].valid then return w; endif;
  endfor;
  return 0;
end;

-- ONE OPERATION ON TWO ROWS
procedure decide(op : op_t; var rows : rows_t; var res : res_t);
var hit : boolean;
var ht : tbl_t;
var hw : way_t;
var d : delay_t;
var t : tbl_t;
var n0 : 0..NUM_WAY;
var n1 : 0..NUM_WAY;
var o0 : way_t;
var o1 : way_t;
begin
  undefine res;
  res.freed := 0;

  -- sweep
  if op.kind = OP_SWEEP then
    res.kind := R_SWEEP;
    for tb : tbl_t do
      for w : way_t do
        if rows[tb].way[w].valid then
          if rows[tb].way[w].tq < op.cut then
            clear_entry(rows[tb].way[w]);
            res.freed := res.freed + 1;
          endif;
        endif;
      endfor;
      settle(rows[tb]);
    endfor;
    return;
  endif;

  -- search both rows
  hit := false;
  for tb : tbl_t do
    for w : way_t do
      if !hit & rows[tb].way[w].valid then
        if rows[tb].way[w].key = op.key then
          hit := true; ht := tb; hw := w;
        endif;
      endif;
    endfor;
  endfor;

  -- hit
  if hit then
    d := op.tq - rows[ht].way[hw].tq;
    res.tbl := ht;
    res.way := hw;
    if d <= WINDOW & d >= -WINDOW then
      if rows[ht].way[hw].slot = op.slot then
        res.kind := R_DUP;
        res.first := rows[ht].way[hw].tq;
      else
        -- two members, so a match always completes
        res.kind := R_MATCH;
        if d < 0 then
          res.first := op.tq;
          res.delay := -d;
        else
          res.first := rows[ht].way[hw].tq;
          res.delay := d;
        endif;
        clear_entry(rows[ht].way[hw]);
        settle(rows[ht]);
      endif;
    else
      res.kind := R_AGED_INSERT;
      res.first := rows[ht].way[hw].tq;
      place(rows[ht], hw, op);
    endif;
    return;
  endif;

  -- miss
  n0 := count(rows[0]);
  n1 := count(rows[1]);
  res.first := op.tq;
  if n0 < NUM_WAY & n0 <= n1 then
    res.kind := R_INSERT; res.tbl := 0; res.way := free_way(rows[0]);
    place(rows[0], res.way, op);
    settle(rows[0]);
  elsif n1 < NUM_WAY then
    res.kind := R_INSERT; res.tbl := 1; res.way := free_way(rows[1]);
    place(rows[1], res.way, op);
    settle(rows[1]);
  else
    o0 := oldest(rows[0]);
    o1 := oldest(rows[1]);
    if rows[1].way[o1].tq < rows[0].way[o0].tq then t := 1; else t := 0; endif;
    res.kind := R_EVICT_INSERT;
    res.tbl := t;
    if t = 0 then res.way := o0; else res.way := o1; endif;
    res.victim := rows[t].way[res.way].key;
    place(rows[t], res.way, op);
  endif;
end;

function total(tables : table_t) : 0..2*NUM_BKT*NUM_WAY;
var n : 0..2*NUM_BKT*NUM_WAY;
begin
  n := 0;
  for t : tbl_t do
    for b : bkt_t do n := n + count(tables[t][b]); endfor;
  endfor;
  return n;
end;

-- COMPARES
function same_res(a : res_t; b : res_t) : boolean;
begin
  if a.kind != b.kind then return false; endif;
  if a.kind = R_SWEEP then return a.freed = b.freed; endif;
  if a.tbl != b.tbl | a.way != b.way | a.first != b.first then return false; endif;
  if a.kind = R_MATCH & a.delay != b.delay then return false; endif;
  if a.kind = R_EVICT_INSERT & a.victim != b.victim then return false; endif;
  return true;
end;

function same_entry(a : entry_t; b : entry_t) : boolean;
begin
  if a.valid != b.valid then return false; endif;
  if !a.valid then return true; endif;
  return a.key = b.key & a.tq = b.tq & a.slot = b.slot;
end;

function same_row(a : row_t; b : row_t) : boolean;
begin
  for w : way_t do
    if !same_entry(a.way[w], b.way[w]) then return false; endif;
  endfor;
  return a.older = b.older;
end;

procedure clear_stage(var p : pipe_t);
begin
  p.busy := false;
  undefine p.op;
  undefine p.rows;
  for t : tbl_t do p.fwd[t] := false; endfor;
end;

-- ONE CLOCK
-- Every next value is computed from the state at the start of the cycle.
-- The write stage writes the rows decided one cycle earlier, and the same
-- rows are forwarded to every younger stage that holds their address.
procedure clock(busy : boolean; op : op_t);
var nxt : array [stage_t] of pipe_t;
var wr : pipe_t;
var r : rows_t;
var res : res_t;
var rrows : rows_t;
var rres : res_t;
begin
  wr := pipe[ST_WR];
  for s : stage_t do clear_stage(nxt[s]); endfor;
  cover pipe[ST_RAM].busy & (pipe[ST_RAM].fwd[0] | pipe[ST_RAM].fwd[1]) "row captured beside the ram";

  -- decide, with the forward from the write stage
  if pipe[ST_DEC].busy then
    r := pipe[ST_DEC].rows;
    for t : tbl_t do
      if wr.busy then
        if wr.op.bkt[t] = pipe[ST_DEC].op.bkt[t] then r[t] := wr.rows[t]; endif;
      endif;
    endfor;
    decide(pipe[ST_DEC].op, r, res);

    -- one-at-a-time model, in decide order, which is issue order
    for t : tbl_t do rrows[t] := ref[t][pipe[ST_DEC].op.bkt[t]]; endfor;
    decide(pipe[ST_DEC].op, rrows, rres);
    for t : tbl_t do ref[t][pipe[ST_DEC].op.bkt[t]] := rrows[t]; endfor;
    assert same_res(res, rres) "result differs from the one-at-a-time model";
    assert same_row(r[0], rrows[0]) & same_row(r[1], rrows[1])
      "new rows differ from the one-at-a-time model";

    -- reached cases
    cover res.kind = R_DUP "duplicate";
    cover res.kind = R_MATCH "match";
    cover res.kind = R_INSERT & res.tbl = 1 "insert into table 1";
    cover res.kind = R_SWEEP & res.freed > 0 "sweep ages an entry";
    cover wr.busy & wr.op.bkt[0] = pipe[ST_DEC].op.bkt[0] & wr.op.bkt[1] = pipe[ST_DEC].op.bkt[1] "forward of both rows into decide";

    if res.kind = R_INSERT then
      live := live + 1;
    elsif res.kind = R_MATCH then
      live := live - 1;
    elsif res.kind = R_SWEEP then
      live := live - res.freed;
    endif;

    -- the write stage keeps only the addresses and the rows
    nxt[ST_WR].busy := true;
    nxt[ST_WR].op.bkt := pipe[ST_DEC].op.bkt;
    nxt[ST_WR].rows := r;
  endif;

  -- ram stage output, with the write as it happens
  if pipe[ST_RAM].busy then
    nxt[ST_DEC] := pipe[ST_RAM];
    for t : tbl_t do
      nxt[ST_DEC].fwd[t] := false;
      if wr.busy then
        if wr.op.bkt[t] = pipe[ST_RAM].op.bkt[t] then nxt[ST_DEC].rows[t] := wr.rows[t]; endif;
      endif;
    endfor;
  endif;

  -- issue: the ram returns the old row when the write hits the same address
  if busy then
    nxt[ST_RAM].busy := true;
    nxt[ST_RAM].op := op;
    for t : tbl_t do
      nxt[ST_RAM].rows[t] := ram[t][op.bkt[t]];
      if wr.busy then
        if wr.op.bkt[t] = op.bkt[t] then
          nxt[ST_RAM].fwd[t] := true;
          nxt[ST_RAM].rows[t] := wr.rows[t];
        endif;
      endif;
    endfor;
  endif;

  -- write
  if wr.busy then
    for t : tbl_t do
      ram[t][wr.op.bkt[t]] := wr.rows[t];
    endfor;
  endif;

  for s : stage_t do pipe[s] := nxt[s]; endfor;
end;

-- START
startstate "reset"
  for t : tbl_t do
    for b : bkt_t do
      for w : way_t do clear_entry(ram[t][b].way[w]); clear_entry(ref[t][b].way[w]); endfor;
      ram[t][b].older := true;
      ref[t][b].older := true;
    endfor;
  endfor;
  for s : stage_t do clear_stage(pipe[s]); endfor;
  live := 0;
endstartstate;

-- TRAFFIC
ruleset k : key_t; s : slot_t; q : tq_t do
  rule "lookup"
  true ==>
  var op : op_t;
  begin
    undefine op;
    op.kind := OP_LOOK;
    op.key := k;
    op.slot := s;
    op.tq := q;
    op.bkt[0] := bucket(0, k);
    op.bkt[1] := bucket(1, k);
    clock(true, op);
  end;
endruleset;

ruleset b : bkt_t; c : 1..NUM_TQ do
  rule "sweep"
  true ==>
  var op : op_t;
  begin
    undefine op;
    op.kind := OP_SWEEP;
    op.bkt[0] := b;
    op.bkt[1] := b;
    op.cut := c;
    clock(true, op);
  end;
endruleset;

rule "idle"
true ==>
var op : op_t;
begin
  undefine op;
  clock(false, op);
end;

-- CHECKS
invariant "drained pipeline leaves the tables of the one-at-a-time model"
  (exists s : stage_t do pipe[s].busy endexists)
  | (forall t : tbl_t do forall b : bkt_t do same_row(ram[t][b], ref[t][b]) endforall endforall);

invariant "every entry that went in has left once or is still in the table"
  (exists s : stage_t do pipe[s].busy endexists)
  | live = total(ram);
