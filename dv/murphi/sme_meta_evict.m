-- Sangamon-MEE concurrent eviction walks: joins, write-back bumps and shared walk slots

const
  -- Defaults are the fork. run.sh overrides them for the other trees and
  -- for the rejected rules.
  TREE : 2;               -- 1: C0, C1 under N0. 2: C0 under N1, C1 under N2. 3: C0 to C2 under N1
  NUM_WAYS : 1;
  NUM_WB : 3;
  NUM_EVICT : 2;
  NUM_SLOTS : 3;

  -- Rule variants. The settled rules are 0.
  JOIN_RULE : 0;        -- 1: join a shared line after its hash
  WB_BUMP_RULE : 0;     -- 1: bump into a write-back entry until it is sent
  EVICT_COPY_RULE : 0;  -- 1: eviction walk does not look in the other eviction buffers
  DEMAND_RULE : 0;      -- 1: demand walk does not look in the eviction buffers
  SLOT_RULE : 0;        -- 1: demand walks may take every walk slot, 2: they leave one,
                        -- 3: they leave one and a waiting eviction walk gives its slot back

  -- metadata lines
  C0 : 0;
  C1 : 1;
  C2 : 2;
  N1 : 3;
  N2 : 4;
  N0 : 5;
  FOREIGN : 6;
  TOP : 7;

type
  way_t : scalarset(NUM_WAYS);
  wb_t : scalarset(NUM_WB);
  ev_t : scalarset(NUM_EVICT);
  tline_t : C0..N0;
  node_t : N1..N0;
  line_t : C0..FOREIGN;
  above_t : N1..TOP;
  child_t : 0..2;
  slot_count_t : 0..NUM_SLOTS;

  -- Counter lines are current or stale against the committed counters. A
  -- node version is relative to its child's newest DRAM image: EQ matches
  -- it, GT is a bump whose child write is in flight, LT has gone back.
  rel_t : enum { LT, EQ, GT };
  line_val_t : record
    cur : boolean;
    ver : array [child_t] of rel_t;
  end;

  way_entry_t : record
    valid : boolean;
    line : line_t;
    dirty : boolean;
    val : line_val_t;
  end;

  mshr_st_t : enum { MS_FREE, MS_WAIT, MS_ARRIVED, MS_VERIFIED };
  mshr_entry_t : record
    st : mshr_st_t;
    dirty : boolean;
    val : line_val_t;
  end;

  -- WB_WALK: the victim's walk is climbing. WB_HASH: a node victim's own
  -- walk has taken the entry for its tag, and the write is not sent yet.
  wb_st_t : enum { WB_FREE, WB_WAIT, WB_WALK, WB_HASH, WB_SENT };
  wb_entry_t : record
    st : wb_st_t;
    line : tline_t;
    val : line_val_t;
  end;

  -- BUF_OPEN: checked and bumped, still taking joiners. BUF_WRITE: hashed
  -- and sent, so the content is fixed.
  buf_st_t : enum { BUF_FREE, BUF_WAIT, BUF_ARRIVED, BUF_OPEN, BUF_WRITE };
  buf_entry_t : record
    st : buf_st_t;
    val : line_val_t;
  end;

  ev_st_t : enum { EV_IDLE, EV_CLIMB, EV_WRITE };
  evict_walk_t : record
    st : ev_st_t;
    victim : wb_t;
    line : tline_t;
    victim_done : boolean;
    buf : array [node_t] of buf_entry_t;
  end;

  -- where a climbing walk finds the next level
  anchor_t : enum { ANC_TOP, ANC_BUMP, ANC_LOST, ANC_WAIT, ANC_OFF };

var
  way : array [way_t] of way_entry_t;
  mshr : array [tline_t] of mshr_entry_t;
  wb : array [wb_t] of wb_entry_t;
  ev : array [ev_t] of evict_walk_t;
  foreign_walks : slot_count_t;
  top_rel : rel_t;
  dram : array [tline_t] of line_val_t;

------------------------------------------------------------------------
-- Tree

function is_ctr(x : line_t) : boolean;
begin
  return x <= C2;
end;

function in_tree(x : line_t) : boolean;
begin
  if x = FOREIGN then
    return false;
  elsif TREE = 1 then
    return x = C0 | x = C1 | x = N0;
  elsif TREE = 2 then
    return x != C2;
  endif;
  return x != N2;
end;

function parent_of(x : tline_t) : above_t;
begin
  if x = N0 then
    return TOP;
  elsif TREE = 1 | x = N1 | x = N2 then
    return N0;
  elsif TREE = 2 & x = C1 then
    return N2;
  endif;
  return N1;
end;

function slot_of(x : tline_t) : child_t;
begin
  if TREE = 2 & is_ctr(x) then
    return 0;
  elsif x = C2 then
    return 2;
  endif;
  return ((x = C1 | x = N2) ? 1 : 0);
end;

function bumped(r : rel_t) : rel_t;
begin
  assert r = EQ "version bumped twice before its write";
  return GT;
end;

function shifted(r : rel_t) : rel_t;
begin
  return (r = GT ? EQ : LT);
end;

procedure zero_val(var v : line_val_t; x : tline_t);
begin
  undefine v;
  if is_ctr(x) then
    v.cur := true;
  else
    for c : child_t do
      v.ver[c] := EQ;
    endfor;
  endif;
end;

------------------------------------------------------------------------
-- Where a line is on chip

function in_way(x : line_t) : boolean;
begin
  return exists w : way_t do way[w].valid & way[w].line = x endexists;
end;

function in_mshr(x : tline_t) : boolean;
begin
  return mshr[x].st != MS_FREE;
end;

function in_wb(x : tline_t) : boolean;
begin
  return exists b : wb_t do wb[b].st != WB_FREE & wb[b].line = x endexists;
end;

function in_ebuf(x : tline_t) : boolean;
begin
  return !is_ctr(x) & exists e : ev_t do ev[e].buf[x].st != BUF_FREE endexists;
end;

function copies(x : tline_t) : 0..NUM_WAYS + 1 + NUM_WB + NUM_EVICT;
var n : 0..NUM_WAYS + 1 + NUM_WB + NUM_EVICT;
begin
  n := 0;
  for w : way_t do
    if way[w].valid & way[w].line = x then
      n := n + 1;
    endif;
  endfor;
  if in_mshr(x) then
    n := n + 1;
  endif;
  for b : wb_t do
    if wb[b].st != WB_FREE & wb[b].line = x then
      n := n + 1;
    endif;
  endfor;
  if !is_ctr(x) then
    for e : ev_t do
      if ev[e].buf[x].st != BUF_FREE then
        n := n + 1;
      endif;
    endfor;
  endif;
  return n;
end;

function on_chip(x : tline_t) : boolean;
begin
  return in_way(x) | in_mshr(x) | in_wb(x) | in_ebuf(x);
end;

function trusted(x : tline_t) : boolean;
begin
  return in_way(x) | mshr[x].st = MS_VERIFIED;
end;

-- Version of x in the copy of its parent that will reach DRAM next
function rel_of(x : tline_t) : rel_t;
var p : above_t;
    s : child_t;
    r : rel_t;
begin
  p := parent_of(x);
  if p = TOP then
    return top_rel;
  endif;
  s := slot_of(x);
  r := dram[p].ver[s];
  for w : way_t do
    if way[w].valid & way[w].line = p then
      r := way[w].val.ver[s];
    endif;
  endfor;
  if mshr[p].st = MS_VERIFIED then
    r := mshr[p].val.ver[s];
  endif;
  for b : wb_t do
    if wb[b].st != WB_FREE & wb[b].line = p then
      r := wb[b].val.ver[s];
    endif;
  endfor;
  for e : ev_t do
    if ev[e].buf[p].st = BUF_OPEN | ev[e].buf[p].st = BUF_WRITE then
      r := ev[e].buf[p].val.ver[s];
    endif;
  endfor;
  return r;
end;

------------------------------------------------------------------------
-- Ghost bookkeeping

-- DRAM now holds a newer image of x, so every copy of its parent slides.
procedure child_written(x : tline_t);
var p : above_t;
    s : child_t;
begin
  p := parent_of(x);
  if p = TOP then
    top_rel := shifted(top_rel);
    return;
  endif;
  s := slot_of(x);
  dram[p].ver[s] := shifted(dram[p].ver[s]);
  for w : way_t do
    if way[w].valid & way[w].line = p then
      way[w].val.ver[s] := shifted(way[w].val.ver[s]);
    endif;
  endfor;
  if mshr[p].st = MS_ARRIVED | mshr[p].st = MS_VERIFIED then
    mshr[p].val.ver[s] := shifted(mshr[p].val.ver[s]);
  endif;
  for b : wb_t do
    if wb[b].st != WB_FREE & wb[b].line = p then
      wb[b].val.ver[s] := shifted(wb[b].val.ver[s]);
    endif;
  endfor;
  for e : ev_t do
    if ev[e].buf[p].st != BUF_FREE & ev[e].buf[p].st != BUF_WAIT then
      ev[e].buf[p].val.ver[s] := shifted(ev[e].buf[p].val.ver[s]);
    endif;
  endfor;
end;

procedure meta_write_lands(x : tline_t; v : line_val_t);
begin
  assert rel_of(x) = GT "metadata tag written under a version already used";
  dram[x] := v;
  child_written(x);
end;

startstate
begin
  for w : way_t do
    undefine way[w];
    way[w].valid := false;
  endfor;
  for x : tline_t do
    undefine mshr[x];
    mshr[x].st := MS_FREE;
    zero_val(dram[x], x);
  endfor;
  for b : wb_t do
    undefine wb[b];
    wb[b].st := WB_FREE;
  endfor;
  for e : ev_t do
    undefine ev[e];
    ev[e].st := EV_IDLE;
    for n : node_t do
      ev[e].buf[n].st := BUF_FREE;
    endfor;
  endfor;
  foreign_walks := 0;
  top_rel := EQ;
end;

------------------------------------------------------------------------
-- Walk slots

function demand_walks() : 0..3 + NUM_SLOTS;
var n : 0..3 + NUM_SLOTS;
begin
  n := foreign_walks;
  for x : tline_t do
    if is_ctr(x) & in_mshr(x) then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function evict_walks() : 0..NUM_EVICT;
var n : 0..NUM_EVICT;
begin
  n := 0;
  for e : ev_t do
    if ev[e].st != EV_IDLE then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function slot_free() : boolean;
begin
  return demand_walks() + evict_walks() < NUM_SLOTS;
end;

-- Demand walks leave a slot for every eviction walk that can run. One
-- spare slot is not enough, because an eviction walk can hold it while it
-- waits for a demand walk's check, and that check can wait for a node whose
-- own eviction walk then finds no slot.
function demand_limit() : 0..NUM_SLOTS;
begin
  if SLOT_RULE = 1 then
    return NUM_SLOTS;
  elsif SLOT_RULE = 2 | SLOT_RULE = 3 then
    return NUM_SLOTS - 1;
  endif;
  return NUM_SLOTS - NUM_EVICT;
end;

function demand_slot_free() : boolean;
begin
  return slot_free() & demand_walks() < demand_limit();
end;

------------------------------------------------------------------------
-- Counter writes

ruleset w : way_t do
  rule "write increments a cached counter line"
    way[w].valid & is_ctr(way[w].line) & !(way[w].dirty & !dram[way[w].line].cur)
  ==>
  begin
    way[w].dirty := true;
    dram[way[w].line].cur := false;
  end;
endruleset;

------------------------------------------------------------------------
-- Demand walks

-- The search climbs from the parent of x to the first level in a way or an
-- MSHR, or to the top. A level in the write-back buffer or in an eviction
-- buffer makes it wait for that line's B.
function search_clear(x : tline_t) : boolean;
var y : above_t;
begin
  y := parent_of(x);
  while y != TOP & !in_way(y) & !in_mshr(y) do
    if in_wb(y) | (DEMAND_RULE = 0 & in_ebuf(y)) then
      return false;
    endif;
    y := parent_of(y);
  endwhile;
  return true;
end;

-- The walk is granted every missing level at once.
procedure fetch_above(x : tline_t);
var y : above_t;
begin
  y := parent_of(x);
  while y != TOP & !in_way(y) & !in_mshr(y) do
    mshr[y].st := MS_WAIT;
    mshr[y].dirty := false;
    y := parent_of(y);
  endwhile;
end;

function chain_missing(x : tline_t) : boolean;
var p : above_t;
begin
  p := parent_of(x);
  return p != TOP & !in_way(p) & !in_mshr(p);
end;

ruleset c : tline_t do
  rule "demand walk starts"
    in_tree(c) & is_ctr(c) & !on_chip(c) & demand_slot_free()
  ==>
  begin
    mshr[c].st := MS_WAIT;
    mshr[c].dirty := false;
    if search_clear(c) then
      fetch_above(c);
    endif;
  end;
endruleset;

ruleset x : tline_t do
  rule "demand walk fetches the levels it waited for"
    in_tree(x) & (mshr[x].st = MS_WAIT | mshr[x].st = MS_ARRIVED)
    & chain_missing(x) & search_clear(x)
  ==>
  begin
    fetch_above(x);
  end;

  rule "metadata read response"
    in_tree(x) & mshr[x].st = MS_WAIT
  ==>
  begin
    mshr[x].st := MS_ARRIVED;
    mshr[x].val := dram[x];
  end;

  rule "demand walk checks a line against its parent"
    in_tree(x) & mshr[x].st = MS_ARRIVED
    & (parent_of(x) = TOP | trusted(parent_of(x)))
  ==>
  begin
    assert rel_of(x) = EQ & (is_ctr(x) -> mshr[x].val.cur) "current line failed its check";
    mshr[x].st := MS_VERIFIED;
  end;
endruleset;

function way_free_for_install(v : way_t) : boolean;
begin
  return !way[v].valid | !way[v].dirty | exists b : wb_t do wb[b].st = WB_FREE endexists;
end;

procedure evict_way(v : way_t);
var placed : boolean;
begin
  if way[v].valid & way[v].dirty then
    placed := false;
    for b : wb_t do
      if !placed & wb[b].st = WB_FREE then
        wb[b].st := WB_WAIT;
        wb[b].line := way[v].line;
        wb[b].val := way[v].val;
        placed := true;
      endif;
    endfor;
    assert placed "write-back buffer overflow";
  endif;
  undefine way[v];
  way[v].valid := false;
end;

ruleset x : tline_t; v : way_t do
  rule "install a verified line"
    in_tree(x) & mshr[x].st = MS_VERIFIED & way_free_for_install(v)
  ==>
  begin
    evict_way(v);
    way[v].valid := true;
    way[v].line := x;
    way[v].dirty := mshr[x].dirty;
    way[v].val := mshr[x].val;
    undefine mshr[x];
    mshr[x].st := MS_FREE;
  end;
endruleset;

-- Lines of other subtrees are clean and need nothing here, but their walks
-- hold walk slots until they install.
rule "demand walk for another subtree starts"
  demand_slot_free()
==>
begin
  foreign_walks := foreign_walks + 1;
end;

ruleset v : way_t do
  rule "install a line of another subtree"
    foreign_walks > 0 & way_free_for_install(v)
  ==>
  begin
    evict_way(v);
    way[v].valid := true;
    way[v].line := FOREIGN;
    way[v].dirty := false;
    foreign_walks := foreign_walks - 1;
  end;
endruleset;

------------------------------------------------------------------------
-- Eviction walks

-- Highest level that the walk holds in its own buffer, or its victim
function frontier(e : ev_t) : tline_t;
var y : tline_t;
begin
  y := ev[e].line;
  while parent_of(y) != TOP & ev[e].buf[parent_of(y)].st != BUF_FREE do
    y := parent_of(y);
  endwhile;
  return y;
end;

function own_fetch_out(e : ev_t) : boolean;
begin
  return exists n : node_t do ev[e].buf[n].st = BUF_WAIT endexists;
end;

-- A bump may go into a way, a verified MSHR, a write-back entry whose own
-- walk has not taken it for its tag, or another walk's buffer that has been
-- checked and is not hashed yet. Any other copy on chip is waited for.
function anchor(e : ev_t; p : above_t) : anchor_t;
begin
  if p = TOP then
    return ANC_TOP;
  endif;
  if in_way(p) then
    return ANC_BUMP;
  endif;
  if in_mshr(p) then
    return (mshr[p].st = MS_VERIFIED ? ANC_BUMP : ANC_WAIT);
  endif;
  for b : wb_t do
    if wb[b].st != WB_FREE & wb[b].line = p then
      if wb[b].st = WB_WAIT | wb[b].st = WB_WALK then
        return ANC_BUMP;
      elsif wb[b].st = WB_HASH & WB_BUMP_RULE = 1 then
        return ANC_LOST;
      endif;
      return ANC_WAIT;
    endif;
  endfor;
  if EVICT_COPY_RULE = 0 then
    for f : ev_t do
      if f != e & ev[f].buf[p].st != BUF_FREE then
        if ev[f].buf[p].st = BUF_OPEN then
          return ANC_BUMP;
        elsif ev[f].buf[p].st = BUF_WRITE & JOIN_RULE = 1 then
          return ANC_LOST;
        endif;
        return ANC_WAIT;
      endif;
    endfor;
  endif;
  return ANC_OFF;
end;

-- Check x against its version in the anchor, then bump it there. A lost
-- anchor is a copy whose tag is already taken: what lands is the hashed
-- content, so the bump never reaches DRAM.
procedure bump_at_anchor(e : ev_t; x : tline_t; a : anchor_t; check : boolean);
var p : above_t;
    s : child_t;
begin
  p := parent_of(x);
  s := slot_of(x);
  if check then
    assert rel_of(x) = EQ "current line failed an eviction walk's check";
  endif;
  if a = ANC_TOP then
    top_rel := bumped(top_rel);
  elsif a = ANC_BUMP then
    for w : way_t do
      if way[w].valid & way[w].line = p then
        way[w].val.ver[s] := bumped(way[w].val.ver[s]);
        way[w].dirty := true;
      endif;
    endfor;
    if mshr[p].st = MS_VERIFIED then
      mshr[p].val.ver[s] := bumped(mshr[p].val.ver[s]);
      mshr[p].dirty := true;
    endif;
    for b : wb_t do
      if (wb[b].st = WB_WAIT | wb[b].st = WB_WALK) & wb[b].line = p then
        wb[b].val.ver[s] := bumped(wb[b].val.ver[s]);
      endif;
    endfor;
    for f : ev_t do
      if f != e & ev[f].buf[p].st = BUF_OPEN then
        ev[f].buf[p].val.ver[s] := bumped(ev[f].buf[p].val.ver[s]);
      endif;
    endfor;
  endif;
end;

-- The walk checks its own levels top down against the anchor and bumps
-- each one in the level above. The victim is then taken for its tag.
procedure climb_done(e : ev_t; a : anchor_t);
var y : tline_t;
    p : above_t;
begin
  y := ev[e].line;
  p := parent_of(y);
  while p != TOP & ev[e].buf[p].st = BUF_ARRIVED do
    if y != ev[e].line then
      assert ev[e].buf[p].val.ver[slot_of(y)] = EQ
        "current line failed an eviction walk's check";
    endif;
    ev[e].buf[p].val.ver[slot_of(y)] := bumped(ev[e].buf[p].val.ver[slot_of(y)]);
    ev[e].buf[p].st := BUF_OPEN;
    y := p;
    p := parent_of(p);
  endwhile;
  bump_at_anchor(e, y, a, y != ev[e].line);

  wb[ev[e].victim].st := (is_ctr(ev[e].line) ? WB_SENT : WB_HASH);
  ev[e].st := EV_WRITE;
end;

procedure climb(e : ev_t);
var f : tline_t;
    p : above_t;
    a : anchor_t;
begin
  f := frontier(e);
  p := parent_of(f);
  a := anchor(e, p);
  if a = ANC_OFF then
    ev[e].buf[p].st := BUF_WAIT;
  elsif a != ANC_WAIT then
    climb_done(e, a);
  elsif SLOT_RULE = 3 then
    for n : node_t do
      if ev[e].buf[n].st = BUF_ARRIVED then
        undefine ev[e].buf[n].val;
        ev[e].buf[n].st := BUF_FREE;
      endif;
    endfor;
    wb[ev[e].victim].st := WB_WAIT;
    undefine ev[e];
    ev[e].st := EV_IDLE;
    for n : node_t do
      ev[e].buf[n].st := BUF_FREE;
    endfor;
  endif;
end;

ruleset b : wb_t do
  rule "eviction walk takes a dirty victim"
    wb[b].st = WB_WAIT & slot_free() & evict_walks() < NUM_EVICT
  ==>
  var e : ev_t;
  begin
    for f : ev_t do
      if ev[f].st = EV_IDLE then
        e := f;
      endif;
    endfor;
    ev[e].st := EV_CLIMB;
    ev[e].victim := b;
    ev[e].line := wb[b].line;
    ev[e].victim_done := false;
    wb[b].st := WB_WALK;
    climb(e);
  end;

  rule "write-back sent"
    wb[b].st = WB_HASH
  ==>
  begin
    wb[b].st := WB_SENT;
  end;

  rule "write-back response"
    wb[b].st = WB_SENT
  ==>
  begin
    meta_write_lands(wb[b].line, wb[b].val);
    for e : ev_t do
      if ev[e].st = EV_WRITE & !ev[e].victim_done then
        if ev[e].victim = b then
          ev[e].victim_done := true;
          undefine ev[e].victim;
        endif;
      endif;
    endfor;
    undefine wb[b];
    wb[b].st := WB_FREE;
  end;
endruleset;

ruleset e : ev_t do
  rule "eviction walk climbs"
    ev[e].st = EV_CLIMB & !own_fetch_out(e)
  ==>
  begin
    climb(e);
  end;
endruleset;

ruleset e : ev_t; n : node_t do
  rule "eviction buffer read response"
    in_tree(n) & ev[e].buf[n].st = BUF_WAIT
  ==>
  begin
    ev[e].buf[n].st := BUF_ARRIVED;
    ev[e].buf[n].val := dram[n];
  end;

  rule "eviction walk hashes and writes a buffered line"
    in_tree(n) & ev[e].buf[n].st = BUF_OPEN
  ==>
  begin
    ev[e].buf[n].st := BUF_WRITE;
  end;

  rule "eviction buffer write response"
    in_tree(n) & ev[e].buf[n].st = BUF_WRITE
  ==>
  begin
    meta_write_lands(n, ev[e].buf[n].val);
    undefine ev[e].buf[n].val;
    ev[e].buf[n].st := BUF_FREE;
  end;
endruleset;

ruleset e : ev_t do
  rule "eviction walk finishes on its last B"
    ev[e].st = EV_WRITE & ev[e].victim_done
    & forall n : node_t do ev[e].buf[n].st = BUF_FREE endforall
  ==>
  begin
    undefine ev[e];
    ev[e].st := EV_IDLE;
    for n : node_t do
      ev[e].buf[n].st := BUF_FREE;
    endfor;
  end;
endruleset;

------------------------------------------------------------------------
-- Properties

function quiescent() : boolean;
begin
  return foreign_walks = 0
    & forall x : tline_t do mshr[x].st = MS_FREE endforall
    & forall b : wb_t do wb[b].st = WB_FREE endforall
    & forall e : ev_t do ev[e].st = EV_IDLE endforall;
end;

-- a write whose tag is taken or whose content is final
function write_committed(x : tline_t) : boolean;
begin
  return (exists b : wb_t do
            wb[b].st != WB_FREE & wb[b].line = x
            & (wb[b].st = WB_SENT | wb[b].st = WB_HASH) endexists)
    | (!is_ctr(x) & exists e : ev_t do
         ev[e].buf[x].st = BUF_OPEN | ev[e].buf[x].st = BUF_WRITE endexists);
end;

invariant "one on-chip copy of each metadata line, eviction buffers included"
  forall x : tline_t do copies(x) <= 1 endforall;

invariant "trusted counter lines hold the committed value"
  forall x : tline_t do is_ctr(x) ->
    ((forall w : way_t do (way[w].valid & way[w].line = x) -> way[w].val.cur endforall)
     & (mshr[x].st = MS_VERIFIED -> mshr[x].val.cur)
     & (forall b : wb_t do (wb[b].st != WB_FREE & wb[b].line = x) -> wb[b].val.cur endforall)
     & (!on_chip(x) -> dram[x].cur))
  endforall;

invariant "clean cached lines match DRAM"
  forall w : way_t do
    (way[w].valid & !way[w].dirty & way[w].line != FOREIGN) ->
      ((is_ctr(way[w].line) -> dram[way[w].line].cur)
       & (!is_ctr(way[w].line) -> forall c : child_t do
                                     way[w].val.ver[c] = dram[way[w].line].ver[c] endforall))
  endforall;

invariant "versions never go back"
  forall x : tline_t do in_tree(x) -> rel_of(x) != LT endforall;

invariant "a bumped version has its child write in flight"
  forall x : tline_t do (in_tree(x) & rel_of(x) = GT) -> write_committed(x) endforall;

-- A line's tag is computed under its bumped version, so once the tag is
-- taken the copy of the parent that will land must carry the bump.
invariant "no version bump lost"
  forall x : tline_t do (in_tree(x) & write_committed(x)) -> rel_of(x) = GT endforall;

invariant "cached lines have a verified ancestor chain"
  forall w : way_t do
    (way[w].valid & way[w].line != FOREIGN) -> rel_of(way[w].line) = EQ
  endforall;

invariant "walk slots are never overbooked"
  demand_walks() + evict_walks() <= NUM_SLOTS;

cover "two eviction walks at once"
  evict_walks() = 2;

cover "two victims bumped in one eviction buffer"
  exists e : ev_t do exists n : node_t do
    ev[e].buf[n].st = BUF_OPEN & exists c : child_t do exists d : child_t do
      c != d & ev[e].buf[n].val.ver[c] = GT & ev[e].buf[n].val.ver[d] = GT endexists endexists
  endexists endexists;

cover "walk joins another walk at a shared grandparent"
  TREE != 2 | exists e : ev_t do exists f : ev_t do
    e != f & ev[e].buf[N1].st = BUF_OPEN & ev[f].buf[N2].st = BUF_OPEN
  endexists endexists;

cover "walk holds two levels in its buffer"
  TREE = 1 | exists e : ev_t do
    ev[e].buf[N0].st != BUF_FREE & (ev[e].buf[N1].st != BUF_FREE | ev[e].buf[N2].st != BUF_FREE)
  endexists;

cover "walk waits for another walk's fetch"
  SLOT_RULE = 3 | exists e : ev_t do exists f : ev_t do
    ev[e].st = EV_CLIMB & !own_fetch_out(e) & parent_of(frontier(e)) != TOP
    & (ev[f].buf[parent_of(frontier(e))].st = BUF_WAIT
       | ev[f].buf[parent_of(frontier(e))].st = BUF_ARRIVED) endexists endexists;

cover "walk waits for a hashed eviction buffer"
  SLOT_RULE = 3 | exists e : ev_t do exists f : ev_t do
    ev[e].st = EV_CLIMB & !own_fetch_out(e) & parent_of(frontier(e)) != TOP
    & ev[f].buf[parent_of(frontier(e))].st = BUF_WRITE endexists endexists;

cover "victim bumps a node in the write-back buffer"
  exists b : wb_t do
    (wb[b].st = WB_WAIT | wb[b].st = WB_WALK) & !is_ctr(wb[b].line)
    & exists c : child_t do wb[b].val.ver[c] = GT endexists
  endexists;

cover "victim bumps a node whose own walk is climbing"
  TREE = 1 | exists b : wb_t do
    wb[b].st = WB_WALK & !is_ctr(wb[b].line) & exists c : child_t do wb[b].val.ver[c] = GT endexists
  endexists;

cover "walk waits for a hashed write-back entry"
  SLOT_RULE = 3 | exists e : ev_t do exists b : wb_t do
    ev[e].st = EV_CLIMB & !own_fetch_out(e) & wb[b].st = WB_HASH
    & wb[b].line = parent_of(frontier(e)) endexists endexists;

cover "walk waits for a demand walk's check"
  SLOT_RULE = 3 | exists e : ev_t do
    ev[e].st = EV_CLIMB & !own_fetch_out(e) & parent_of(frontier(e)) != TOP
    & (mshr[parent_of(frontier(e))].st = MS_WAIT | mshr[parent_of(frontier(e))].st = MS_ARRIVED)
  endexists;

cover "victim bumps a verified MSHR copy"
  exists x : tline_t do
    !is_ctr(x) & mshr[x].st = MS_VERIFIED & exists c : child_t do mshr[x].val.ver[c] = GT endexists
  endexists;

cover "demand walk waits for an eviction buffer"
  exists x : tline_t do
    in_tree(x) & (mshr[x].st = MS_WAIT | mshr[x].st = MS_ARRIVED) & chain_missing(x)
    & in_ebuf(parent_of(x)) endexists;

cover "eviction walk runs while demand walks hold all they may"
  demand_walks() = demand_limit() & evict_walks() > 0;

cover "victim's parent waits in a demand walk for a node in the write-back buffer"
  TREE != 3 | demand_limit() < 2 | exists b : wb_t do
    (wb[b].st = WB_WAIT | wb[b].st = WB_WALK) & is_ctr(wb[b].line)
    & mshr[parent_of(wb[b].line)].st = MS_ARRIVED & in_wb(N0)
  endexists;

cover "dirty victim waits for a walk slot"
  !slot_free() & exists b : wb_t do wb[b].st = WB_WAIT endexists;

liveness "every walk and write-back can finish" quiescent();
