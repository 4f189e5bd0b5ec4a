-- Sangamon-MEE bank C pipeline: lookup, RAM read, modify, write, clock by clock

const
  NUM_LINES : 3;
  NUM_MSHRS : 1;
  NUM_WB : 1;
  NUM_WAYS : 2;
  PINS : true;     -- false: no way is pinned for re-encryption

  -- Rule variants. The settled rules are 0.
  FWD_RULE : 0;    -- 1: forward from the write stage only
  DIRTY_RULE : 0;  -- 1: set the dirty bit when the RAM is written
  FILL_RULE : 0;   -- 1: a fill does not forward into its victim copy

type
  way_t : scalarset(NUM_WAYS);
  line_t : scalarset(NUM_LINES);
  mshr_t : scalarset(NUM_MSHRS);
  wb_t : scalarset(NUM_WB);

  -- Three minors in two 64-bit columns: minors 0 and 1 share column 0.
  minor_t : 0..2;
  col_t : 0..1;
  stage_idx_t : 0..2;
  hist_idx_t : 1..2;

  -- A cell is true when it holds the committed value.
  cells_t : array [minor_t] of boolean;

  kind_t : enum { OP_NONE, OP_INC, OP_FILL };

  stage_t : record
    kind : kind_t;
    way : way_t;
    line : line_t;
    minor : minor_t;
    data : cells_t;
    victim : boolean;
    vline : line_t;
    vdata : cells_t;
    wb : wb_t;
  end;

  -- A write done in one of the two clocks before. Its data is in the RAM
  -- now, and no newer write to the column has landed, or that one would be
  -- the youngest match.
  hist_t : record
    valid : boolean;
    way : way_t;
    all_cols : boolean;
    col : col_t;
  end;

  tag_t : record
    valid : boolean;
    line : line_t;
    dirty : boolean;
    pin : boolean;
  end;

  mshr_st_t : enum { MS_FREE, MS_READY };
  mshr_entry_t : record
    st : mshr_st_t;
    line : line_t;
    data : cells_t;
  end;

  wb_st_t : enum { WB_FREE, WB_PEND, WB_FULL };
  wb_entry_t : record
    st : wb_st_t;
    line : line_t;
    data : cells_t;
  end;

var
  pipe : array [stage_idx_t] of stage_t;
  hist : array [hist_idx_t] of hist_t;
  tag : array [way_t] of tag_t;
  ram : array [way_t] of cells_t;
  mshr : array [mshr_t] of mshr_entry_t;
  wb : array [wb_t] of wb_entry_t;
  dram : array [line_t] of cells_t;

function col_of(j : minor_t) : col_t;
begin
  return (j = 2 ? 1 : 0);
end;

function on_chip(x : line_t) : boolean;
begin
  return (exists w : way_t do tag[w].valid & tag[w].line = x endexists)
    | (exists m : mshr_t do mshr[m].st != MS_FREE & mshr[m].line = x endexists)
    | (exists b : wb_t do wb[b].st != WB_FREE & wb[b].line = x endexists);
end;

function copies(x : line_t) : 0..7;
var n : 0..7;
begin
  n := 0;
  for w : way_t do
    if tag[w].valid & tag[w].line = x then
      n := n + 1;
    endif;
  endfor;
  for m : mshr_t do
    if mshr[m].st != MS_FREE & mshr[m].line = x then
      n := n + 1;
    endif;
  endfor;
  for b : wb_t do
    if wb[b].st != WB_FREE & wb[b].line = x then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function free_wb() : boolean;
begin
  return exists b : wb_t do wb[b].st = WB_FREE endexists;
end;

function first_free_wb() : wb_t;
var f : wb_t;
begin
  for b : wb_t do
    if wb[b].st = WB_FREE then
      f := b;
    endif;
  endfor;
  return f;
end;

function pipe_empty() : boolean;
begin
  return (forall i : stage_idx_t do pipe[i].kind = OP_NONE endforall)
    & (forall k : hist_idx_t do !hist[k].valid endforall);
end;

procedure clear_stage(var s : stage_t);
begin
  undefine s;
  s.kind := OP_NONE;
end;

procedure clear_hist(var h : hist_t);
begin
  undefine h;
  h.valid := false;
end;

-- The write stage writes column c of way w
function write_stage_hits(w : way_t; c : col_t) : boolean;
begin
  if pipe[2].kind = OP_FILL then
    return pipe[2].way = w;
  elsif pipe[2].kind = OP_INC then
    return pipe[2].way = w & col_of(pipe[2].minor) = c;
  endif;
  return false;
end;

-- Youngest write to column c of way w that the RAM read at lookup missed:
-- the write stage, then the two writes before it.
procedure forward(w : way_t; c : col_t; var d : cells_t);
var found : boolean;
begin
  found := false;
  if write_stage_hits(w, c) then
    for j : minor_t do
      if col_of(j) = c then
        d[j] := pipe[2].data[j];
      endif;
    endfor;
    found := true;
  endif;
  if FWD_RULE = 0 then
    for k : hist_idx_t do
      if !found & hist[k].valid then
        if hist[k].way = w & (hist[k].all_cols | hist[k].col = c) then
          for j : minor_t do
            if col_of(j) = c then
              d[j] := ram[w][j];
            endif;
          endfor;
          found := true;
        endif;
      endif;
    endfor;
  endif;
end;

-- An increment commits minor j of line x: every other copy of it is now old.
procedure committed(x : line_t; w : way_t; j : minor_t);
begin
  ram[w][j] := false;
  for i : stage_idx_t do
    if i != 1 & pipe[i].kind = OP_INC then
      if pipe[i].way = w & col_of(pipe[i].minor) = col_of(j) then
        pipe[i].data[j] := false;
      endif;
    elsif i != 1 & pipe[i].kind = OP_FILL then
      if pipe[i].way = w & (i = 2 | pipe[i].victim) then
        if i = 2 then
          pipe[i].data[j] := false;
        else
          pipe[i].vdata[j] := false;
        endif;
      endif;
    endif;
  endfor;
  for m : mshr_t do
    if mshr[m].st = MS_READY & mshr[m].line = x then
      mshr[m].data[j] := false;
    endif;
  endfor;
  for b : wb_t do
    if wb[b].st = WB_FULL & wb[b].line = x then
      wb[b].data[j] := false;
    endif;
  endfor;
  dram[x][j] := false;
end;

procedure reset_bank();
begin
  for i : stage_idx_t do
    clear_stage(pipe[i]);
  endfor;
  for k : hist_idx_t do
    clear_hist(hist[k]);
  endfor;
  for w : way_t do
    undefine tag[w];
    tag[w].valid := false;
    tag[w].pin := false;
    for j : minor_t do
      ram[w][j] := false;
    endfor;
  endfor;
  for m : mshr_t do
    undefine mshr[m];
    mshr[m].st := MS_FREE;
  endfor;
  for b : wb_t do
    undefine wb[b];
    wb[b].st := WB_FREE;
  endfor;
  for x : line_t do
    for j : minor_t do
      dram[x][j] := true;
    endfor;
  endfor;
end;

startstate
begin
  reset_bank();
end;

-- One clock for the stages behind lookup: modify, write, then shift. The
-- caller has already done this clock's RAM read for the new operation.
procedure advance(op : stage_t);
var last : hist_t;
begin
  -- modify
  if pipe[1].kind = OP_INC then
    forward(pipe[1].way, col_of(pipe[1].minor), pipe[1].data);
    assert pipe[1].data[pipe[1].minor] "increment read an old counter, so an IV repeats";
    committed(pipe[1].line, pipe[1].way, pipe[1].minor);
    pipe[1].data[pipe[1].minor] := true;
  elsif pipe[1].kind = OP_FILL & pipe[1].victim then
    if FILL_RULE = 0 then
      for c : col_t do
        forward(pipe[1].way, c, pipe[1].vdata);
      endfor;
    endif;
    wb[pipe[1].wb].data := pipe[1].vdata;
    wb[pipe[1].wb].st := WB_FULL;
  endif;

  -- write
  clear_hist(last);
  if pipe[2].kind = OP_INC then
    for k : minor_t do
      if col_of(k) = col_of(pipe[2].minor) then
        ram[pipe[2].way][k] := pipe[2].data[k];
      endif;
    endfor;
    if DIRTY_RULE = 1 then
      tag[pipe[2].way].dirty := true;
    endif;
    last.valid := true;
    last.way := pipe[2].way;
    last.all_cols := false;
    last.col := col_of(pipe[2].minor);
  elsif pipe[2].kind = OP_FILL then
    ram[pipe[2].way] := pipe[2].data;
    last.valid := true;
    last.way := pipe[2].way;
    last.all_cols := true;
  endif;

  -- shift
  hist[2] := hist[1];
  hist[1] := last;
  pipe[2] := pipe[1];
  pipe[1] := pipe[1];
  pipe[1] := pipe[0];
  pipe[0] := op;
end;

rule "clock with no new operation"
  true
==>
var op : stage_t;
begin
  clear_stage(op);
  advance(op);
end;

-- The lookup reads the RAM before this clock's write lands. Tags and the
-- dirty bit change at lookup, so the next lookup already sees them.
ruleset w : way_t; j : minor_t do
  rule "clock with a counter increment"
    tag[w].valid
  ==>
  var op : stage_t;
  begin
    clear_stage(op);
    op.kind := OP_INC;
    op.way := w;
    op.line := tag[w].line;
    op.minor := j;
    for k : minor_t do
      if col_of(k) = col_of(j) then
        op.data[k] := ram[w][k];
      endif;
    endfor;
    advance(op);
    if DIRTY_RULE = 0 then
      tag[w].dirty := true;
    endif;
  end;
endruleset;

-- A fill needs a victim that is not pinned and, if dirty, a free write-back entry.
ruleset w : way_t; m : mshr_t do
  rule "clock with a fill"
    mshr[m].st = MS_READY
    & (!tag[w].valid | (!tag[w].pin & (!tag[w].dirty | free_wb())))
  ==>
  var op : stage_t;
      b : wb_t;
  begin
    clear_stage(op);
    op.kind := OP_FILL;
    op.way := w;
    op.line := mshr[m].line;
    op.data := mshr[m].data;
    op.victim := tag[w].valid & tag[w].dirty;
    if op.victim then
      op.vline := tag[w].line;
      op.vdata := ram[w];
      b := first_free_wb();
      wb[b].st := WB_PEND;
      wb[b].line := op.vline;
      op.wb := b;
    endif;
    advance(op);
    tag[w].valid := true;
    tag[w].line := op.line;
    tag[w].dirty := false;
    tag[w].pin := false;
    undefine mshr[m];
    mshr[m].st := MS_FREE;
  end;
endruleset;

------------------------------------------------------------------------
-- Around the pipeline

-- The walk that fetches and verifies a missing line is one step here.
ruleset x : line_t; m : mshr_t do
  rule "verified fill arrives in an MSHR"
    mshr[m].st = MS_FREE & !on_chip(x)
  ==>
  begin
    mshr[m].st := MS_READY;
    mshr[m].line := x;
    mshr[m].data := dram[x];
  end;
endruleset;

ruleset b : wb_t do
  rule "write-back reaches DRAM"
    wb[b].st = WB_FULL
  ==>
  begin
    dram[wb[b].line] := wb[b].data;
    undefine wb[b];
    wb[b].st := WB_FREE;
  end;
endruleset;

ruleset w : way_t do
  rule "pin a way"
    PINS & tag[w].valid & !exists v : way_t do tag[v].pin endexists
  ==>
  begin
    tag[w].pin := true;
  end;

  rule "unpin a way"
    tag[w].pin
  ==>
  begin
    tag[w].pin := false;
  end;
endruleset;

------------------------------------------------------------------------
-- Properties

invariant "one on-chip copy of each line"
  forall x : line_t do copies(x) <= 1 endforall;

invariant "a line off chip is current in DRAM"
  forall x : line_t do
    !on_chip(x) -> forall j : minor_t do dram[x][j] endforall
  endforall;

invariant "a clean way is current in DRAM"
  forall w : way_t do
    (tag[w].valid & !tag[w].dirty) -> forall j : minor_t do dram[tag[w].line][j] endforall
  endforall;

invariant "write-back entries are current"
  forall b : wb_t do
    wb[b].st = WB_FULL -> forall j : minor_t do wb[b].data[j] endforall
  endforall;

invariant "a drained bank holds current lines"
  pipe_empty() -> forall w : way_t do
    tag[w].valid -> forall j : minor_t do ram[w][j] endforall
  endforall;

cover "back-to-back increments of one column"
  pipe[0].kind = OP_INC & pipe[1].kind = OP_INC & pipe[0].way = pipe[1].way
  & col_of(pipe[0].minor) = col_of(pipe[1].minor) & pipe[0].minor != pipe[1].minor;

cover "increment two clocks behind another of its column"
  pipe[0].kind = OP_INC & pipe[2].kind = OP_INC & pipe[0].way = pipe[2].way
  & col_of(pipe[0].minor) = col_of(pipe[2].minor);

cover "fill evicts a line with an increment in flight"
  pipe[0].kind = OP_FILL & pipe[0].victim & pipe[1].kind = OP_INC & pipe[1].way = pipe[0].way;

cover "increment right behind the fill of its line"
  pipe[0].kind = OP_INC & pipe[1].kind = OP_FILL & pipe[0].way = pipe[1].way;

cover "fill evicts the line that the previous fill installed"
  pipe[0].kind = OP_FILL & pipe[1].kind = OP_FILL & pipe[0].way = pipe[1].way;
