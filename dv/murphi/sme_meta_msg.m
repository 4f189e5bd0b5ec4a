-- Sangamon-MEE integrity metadata messages: tracker, sme_mcache, sme_walk, sme_rekey and key drain

const
  -- Defaults are the tree configuration. run.sh overrides them for the
  -- other configurations and for the rejected rules.
  CFG : 1;                -- 1 tree, 2 evict, 3 lockdown, 4 mac, 5 update, 6 build, 7 hold
  NUM_TRACKERS : 2;
  NUM_MSHRS : 3;
  NUM_WB : 2;
  NUM_WALKS : 2;
  NUM_WAYS : 2;
  MAJ_MAX : 1;
  ATTACKS : 1;
  OVERFLOW : true;
  KEY_UPDATES : 0;
  BUILDS : 0;
  MAC_CACHE : false;
  WARM_TREE : false;
  FOREIGN_LINE : false;
  CHECK_LIVENESS : false;

  -- Rule variants. The settled rules are 0.
  HOLD_RULE : 0;          -- 1: hold until sent to DRAM, 2: hold until a counter is taken
  EVICT_PARENT_RULE : 0;  -- 1: eviction walk takes over the demand walk's N0 fetch
  BUILD_RULE : 0;         -- 1: invalidate without draining, 2: keep the cache
  EVICT_FAIL_RULE : 0;    -- 1: drop the dirty line when its walk fails

  TREE : 1;
  EVICT : 2;
  LOCKDOWN : 3;
  MAC : 4;
  UPDATE : 5;
  BUILD : 6;
  HOLD : 7;

  -- metadata lines
  C0 : 0;
  C1 : 1;
  N0 : 2;
  M0 : 3;
  M1 : 4;
  X : 5;

  -- the data line that can overflow
  OVF_LINE : 1;

type
  trk_t : scalarset(NUM_TRACKERS);
  mshr_t : scalarset(NUM_MSHRS);
  wb_t : scalarset(NUM_WB);
  way_t : scalarset(NUM_WAYS);
  age_t : 0..NUM_TRACKERS - 1;
  dline_t : 0..2;
  page_t : 0..1;
  slot_t : 0..1;
  mline_t : 0..5;
  maj_t : 0..MAJ_MAX;
  epoch_t : 0..KEY_UPDATES + BUILDS;

  -- A 2-bit minor is one behaviour of zero, middle and top: an increment
  -- from the middle may stay there or reach the top.
  minor_t : enum { MN_ZERO, MN_MID, MN_TOP };

  -- Values are kept relative to the committed counters. NEXT is what a
  -- running re-encryption writes under major + 1. A tag under an old IV
  -- fails like any other wrong tag, so it is simply junk.
  data_t : enum { D_CUR, D_STALE, D_NEXT, D_OTHER_KEY };
  tag_t : enum { TG_CUR, TG_NEXT, TG_JUNK };

  -- Node versions are relative to the child's newest DRAM image: EQ matches
  -- it, GT is a bump whose child write is in flight, and LT is a stale
  -- parent against which an old image would verify.
  rel_t : enum { LT, EQ, GT };
  img_t : enum { IMG_CUR, IMG_OLD, IMG_POISON };

  line_val_t : record
    cur : boolean;
    ver : array [page_t] of rel_t;
    vld : array [slot_t] of boolean;
    tag : array [slot_t] of tag_t;
  end;

  counter_t : record
    maj : maj_t;
    mnr : array [slot_t] of minor_t;
  end;

  trk_st_t : enum { T_FREE, T_WAIT, T_RUN, T_OVF, T_CIPHER, T_POSTED };
  op_t : enum { OP_RD, OP_WR };
  trk_entry_t : record
    st : trk_st_t;
    op : op_t;
    line : dline_t;
    age : age_t;
    ep : epoch_t;
    wr_out : boolean;
    has_data : boolean;
    data : data_t;
    has_ctr : boolean;
    ctr_cur : boolean;
    ctr_zero : boolean;
    has_mac : boolean;
    mac : tag_t;
  end;

  way_entry_t : record
    valid : boolean;
    line : mline_t;
    dirty : boolean;
    pin : boolean;
    val : line_val_t;
  end;

  mshr_st_t : enum { MS_FREE, MS_WAIT, MS_ARRIVED, MS_VERIFIED };
  owner_t : enum { OWN_WALK, OWN_MAC, OWN_EVICT };
  mshr_entry_t : record
    st : mshr_st_t;
    owner : owner_t;
    line : mline_t;
    rd_out : boolean;
    wr_out : boolean;
    img : img_t;
    dirty : boolean;
    val : line_val_t;
  end;

  wb_st_t : enum { WB_FREE, WB_WAIT, WB_WALK, WB_SENT };
  wb_entry_t : record
    st : wb_st_t;
    line : mline_t;
    tries : 0..1;
    val : line_val_t;
  end;

  ew_st_t : enum { EW_IDLE, EW_FIND, EW_FETCH, EW_WRITE };
  ew_src_t : enum { SRC_NONE, SRC_BUF, SRC_MSHR };
  evict_walk_t : record
    st : ew_st_t;
    wb : wb_t;
    victim_done : boolean;
    src : ew_src_t;
    mshr : mshr_t;
  end;

  ebuf_st_t : enum { EB_FREE, EB_WAIT, EB_ARRIVED, EB_WRITE };
  ebuf_t : record
    st : ebuf_st_t;
    rd_out : boolean;
    wr_out : boolean;
    img : img_t;
    val : line_val_t;
  end;

  rk_st_t : enum { RK_IDLE, RK_HOLD, RK_LINE };
  rekey_t : record
    st : rk_st_t;
    page : page_t;
    idx : slot_t;
    ep : epoch_t;
    has_data : boolean;
    data : data_t;
    has_mac : boolean;
    mac : tag_t;
    done : boolean;
    tag_out : boolean;
    new_tag : tag_t;
    wr_out : boolean;
    new_data : data_t;
  end;

  kop_t : enum { K_NONE, K_UPDATE, K_BUILD, K_BUILD_FLUSH };

var
  trk : array [trk_t] of trk_entry_t;
  way : array [way_t] of way_entry_t;
  mway : way_entry_t;
  mshr : array [mshr_t] of mshr_entry_t;
  wb : array [wb_t] of wb_entry_t;
  ew : evict_walk_t;
  ebuf : ebuf_t;
  rk : rekey_t;
  top_rel : rel_t;
  dram : array [mline_t] of line_val_t;
  dram_data : array [dline_t] of data_t;
  mac_table : array [dline_t] of tag_t;
  epoch : epoch_t;
  kop : kop_t;
  key_updates : 0..KEY_UPDATES;
  builds : 0..BUILDS;
  locked : boolean;

  -- ghost state
  committed : array [page_t] of counter_t;
  tampered : boolean;
  attacks : 0..ATTACKS;

------------------------------------------------------------------------
-- Layout

function page_of(l : dline_t) : page_t;
begin
  return (l = 2 ? 1 : 0);
end;

function slot_of(l : dline_t) : slot_t;
begin
  return (l = 1 ? 1 : 0);
end;

function mac_of(l : dline_t) : mline_t;
begin
  return (l = 2 ? M1 : M0);
end;

function line_at(p : page_t; s : slot_t) : dline_t;
begin
  return (p = 1 ? 2 : s);
end;

function lines_in(p : page_t) : 1..2;
begin
  return (p = 0 ? 2 : 1);
end;

function is_ctr(x : mline_t) : boolean;
begin
  return x = C0 | x = C1;
end;

function is_mac(x : mline_t) : boolean;
begin
  return x = M0 | x = M1;
end;

function slot_used(x : mline_t; s : slot_t) : boolean;
begin
  return x = M0 | x = C0 | s = 0;
end;

function ctr_is_zero(l : dline_t) : boolean;
begin
  return committed[page_of(l)].maj = 0 & committed[page_of(l)].mnr[slot_of(l)] = MN_ZERO;
end;

function shifted(r : rel_t) : rel_t;
begin
  return (r = GT ? EQ : LT);
end;

function bumped(r : rel_t) : rel_t;
begin
  assert r = EQ "version bumped twice before its write";
  return GT;
end;

function tag_aged(t : tag_t) : tag_t;
begin
  return (t = TG_CUR ? TG_JUNK : t);
end;

function data_aged(d : data_t) : data_t;
begin
  return (d = D_CUR ? D_STALE : d);
end;

function tag_rekeyed(t : tag_t) : tag_t;
begin
  if t = TG_NEXT then
    return TG_CUR;
  endif;
  return tag_aged(t);
end;

function data_rekeyed(d : data_t) : data_t;
begin
  if d = D_NEXT then
    return D_CUR;
  endif;
  return data_aged(d);
end;

procedure zero_val(var v : line_val_t; x : mline_t);
begin
  undefine v;
  if is_ctr(x) then
    v.cur := true;
  elsif x = N0 then
    for p : page_t do
      v.ver[p] := EQ;
    endfor;
  elsif is_mac(x) then
    for s : slot_t do
      if slot_used(x, s) then
        v.vld[s] := false;
        v.tag[s] := TG_JUNK;
      endif;
    endfor;
  endif;
end;

------------------------------------------------------------------------
-- Slots

procedure free_trk(e : trk_t);
begin
  assert !trk[e].wr_out "tracker entry freed with a DRAM response owed";
  for f : trk_t do
    if trk[f].st != T_FREE & f != e & trk[f].age > trk[e].age then
      trk[f].age := trk[f].age - 1;
    endif;
  endfor;
  undefine trk[e];
  trk[e].st := T_FREE;
end;

procedure free_mshr(m : mshr_t);
begin
  assert !mshr[m].rd_out & !mshr[m].wr_out "MSHR freed with a DRAM response owed";
  undefine mshr[m];
  mshr[m].st := MS_FREE;
end;

procedure free_wb(b : wb_t);
begin
  assert wb[b].st != WB_SENT "write-back entry freed with a DRAM response owed";
  undefine wb[b];
  wb[b].st := WB_FREE;
end;

procedure free_way(var w : way_entry_t);
begin
  undefine w;
  w.valid := false;
  w.pin := false;
end;

procedure free_ebuf();
begin
  assert !ebuf.rd_out & !ebuf.wr_out "eviction buffer freed with a DRAM response owed";
  undefine ebuf;
  ebuf.st := EB_FREE;
end;

function active_trackers() : 0..NUM_TRACKERS;
var n : 0..NUM_TRACKERS;
begin
  n := 0;
  for e : trk_t do
    if trk[e].st != T_FREE then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function free_mshrs() : 0..NUM_MSHRS;
var n : 0..NUM_MSHRS;
begin
  n := 0;
  for m : mshr_t do
    if mshr[m].st = MS_FREE then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

function walks() : 0..NUM_MSHRS;
var n : 0..NUM_MSHRS;
begin
  n := 0;
  for m : mshr_t do
    if mshr[m].st != MS_FREE & mshr[m].owner = OWN_WALK & is_ctr(mshr[m].line) then
      n := n + 1;
    endif;
  endfor;
  return n;
end;

-- Free slots are wholly undefined, so under symmetry any free one will do.
function first_free_mshr() : mshr_t;
var f : mshr_t;
begin
  for m : mshr_t do
    if mshr[m].st = MS_FREE then
      f := m;
    endif;
  endfor;
  return f;
end;

function free_wb_exists() : boolean;
begin
  return exists b : wb_t do wb[b].st = WB_FREE endexists;
end;

procedure push_wb(var w : way_entry_t; st : wb_st_t);
var placed : boolean;
begin
  if is_mac(w.line) then
  endif;
  placed := false;
  for b : wb_t do
    if !placed & wb[b].st = WB_FREE then
      wb[b].st := st;
      wb[b].line := w.line;
      wb[b].val := w.val;
      wb[b].tries := 0;
      placed := true;
    endif;
  endfor;
  assert placed "write-back buffer overflow";
end;

------------------------------------------------------------------------
-- Where a metadata line is on chip

function in_way(x : mline_t) : boolean;
begin
  if is_mac(x) then
    return mway.valid & mway.line = x;
  endif;
  return exists w : way_t do way[w].valid & way[w].line = x endexists;
end;

function in_mshr(x : mline_t) : boolean;
begin
  return exists m : mshr_t do mshr[m].st != MS_FREE & mshr[m].line = x endexists;
end;

function in_wb(x : mline_t) : boolean;
begin
  return exists b : wb_t do wb[b].st != WB_FREE & wb[b].line = x endexists;
end;

function in_ebuf(x : mline_t) : boolean;
begin
  return x = N0 & ebuf.st != EB_FREE;
end;

function copies(x : mline_t) : 0..8;
var n : 0..8;
begin
  n := 0;
  if is_mac(x) then
    if mway.valid & mway.line = x then
      n := n + 1;
    endif;
  else
    for w : way_t do
      if way[w].valid & way[w].line = x then
        n := n + 1;
      endif;
    endfor;
  endif;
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
  if in_ebuf(x) then
    n := n + 1;
  endif;
  return n;
end;

function on_chip(x : mline_t) : boolean;
begin
  return in_way(x) | in_mshr(x) | in_wb(x) | in_ebuf(x);
end;

function node_trusted() : boolean;
begin
  return in_way(N0)
    | exists m : mshr_t do
        mshr[m].st = MS_VERIFIED & mshr[m].line = N0 & mshr[m].owner = OWN_WALK
      endexists;
end;

-- Version of child p in the authoritative copy of N0
function node_rel(p : page_t) : rel_t;
var r : rel_t;
begin
  r := dram[N0].ver[p];
  for w : way_t do
    if way[w].valid & way[w].line = N0 then
      r := way[w].val.ver[p];
    endif;
  endfor;
  for m : mshr_t do
    if mshr[m].st != MS_FREE & mshr[m].line = N0
        & (mshr[m].st = MS_VERIFIED | mshr[m].wr_out) then
      r := mshr[m].val.ver[p];
    endif;
  endfor;
  for b : wb_t do
    if wb[b].st != WB_FREE & wb[b].line = N0 then
      r := wb[b].val.ver[p];
    endif;
  endfor;
  if ebuf.st = EB_WRITE then
    r := ebuf.val.ver[p];
  endif;
  return r;
end;

function parent_rel(x : mline_t) : rel_t;
begin
  if x = N0 then
    return top_rel;
  elsif x = X then
    return EQ;
  endif;
  return node_rel(x);
end;

------------------------------------------------------------------------
-- Ghost bookkeeping

-- DRAM now holds a newer image of x, so every copy of its parent slides.
procedure child_written(x : mline_t);
begin
  if x = N0 then
    top_rel := shifted(top_rel);
  else
    dram[N0].ver[x] := shifted(dram[N0].ver[x]);
    for w : way_t do
      if way[w].valid & way[w].line = N0 then
        way[w].val.ver[x] := shifted(way[w].val.ver[x]);
      endif;
    endfor;
    for m : mshr_t do
      if mshr[m].st != MS_FREE & mshr[m].st != MS_WAIT & mshr[m].line = N0
          & mshr[m].img = IMG_CUR then
        mshr[m].val.ver[x] := shifted(mshr[m].val.ver[x]);
      endif;
    endfor;
    for b : wb_t do
      if wb[b].st != WB_FREE & wb[b].line = N0 then
        wb[b].val.ver[x] := shifted(wb[b].val.ver[x]);
      endif;
    endfor;
    if (ebuf.st = EB_ARRIVED | ebuf.st = EB_WRITE) & ebuf.img = IMG_CUR then
      ebuf.val.ver[x] := shifted(ebuf.val.ver[x]);
    endif;
  endif;
end;

-- A counter line (or node) goes to DRAM only under a freshly bumped version,
-- so no metadata IV repeats.
procedure meta_write_lands(x : mline_t; v : line_val_t);
begin
  if is_mac(x) then
    for s : slot_t do
      if slot_used(x, s) then
        if v.vld[s] then
          dram[x].tag[s] := v.tag[s];
        endif;
      endif;
    endfor;
  else
    assert parent_rel(x) = GT "metadata tag written under a version already used";
    dram[x] := v;
    child_written(x);
  endif;
end;

-- Counter page p changed on chip: every other copy of it is now stale.
procedure counter_changed(p : page_t);
begin
  dram[p].cur := false;
  for m : mshr_t do
    if mshr[m].st != MS_FREE & mshr[m].line = p & mshr[m].st != MS_WAIT then
      mshr[m].val.cur := false;
    endif;
  endfor;
  for b : wb_t do
    if wb[b].st != WB_FREE & wb[b].line = p then
      wb[b].val.cur := false;
    endif;
  endfor;
end;

procedure age_mac_slot(var v : line_val_t; s : slot_t; rekeyed : boolean);
begin
  if v.vld[s] then
    v.tag[s] := (rekeyed ? tag_rekeyed(v.tag[s]) : tag_aged(v.tag[s]));
  endif;
end;

-- Line l moved to a new IV: copies of its data and tag under the old one age.
procedure line_moved(l : dline_t; rekeyed : boolean);
var x : mline_t;
    s : slot_t;
begin
  x := mac_of(l);
  s := slot_of(l);
  dram_data[l] := (rekeyed ? data_rekeyed(dram_data[l]) : data_aged(dram_data[l]));
  if !MAC_CACHE then
    mac_table[l] := (rekeyed ? tag_rekeyed(mac_table[l]) : tag_aged(mac_table[l]));
  endif;
  dram[x].tag[s] := (rekeyed ? tag_rekeyed(dram[x].tag[s]) : tag_aged(dram[x].tag[s]));
  if mway.valid & mway.line = x then
    age_mac_slot(mway.val, s, rekeyed);
  endif;
  for m : mshr_t do
    if mshr[m].st != MS_FREE & mshr[m].line = x then
      age_mac_slot(mshr[m].val, s, rekeyed);
    endif;
  endfor;
  for b : wb_t do
    if wb[b].st != WB_FREE & wb[b].line = x then
      age_mac_slot(wb[b].val, s, rekeyed);
    endif;
  endfor;
  for e : trk_t do
    if trk[e].st != T_FREE & trk[e].line = l then
      if trk[e].has_data then
        trk[e].data := data_aged(trk[e].data);
      endif;
      if trk[e].has_mac then
        trk[e].mac := tag_aged(trk[e].mac);
      endif;
      if trk[e].has_ctr then
        trk[e].ctr_cur := false;
      endif;
    endif;
  endfor;
end;

------------------------------------------------------------------------
-- Tracker ordering and the page hold

function older_same_line(e : trk_t) : boolean;
begin
  return exists f : trk_t do
    trk[f].st != T_FREE & f != e & trk[f].line = trk[e].line & trk[f].age < trk[e].age
  endexists;
end;

function holdable(e : trk_t) : boolean;
begin
  if trk[e].st = T_WAIT then
    return true;
  endif;
  if HOLD_RULE = 1 then
    return trk[e].op = OP_WR & trk[e].st = T_CIPHER;
  elsif HOLD_RULE = 2 then
    return trk[e].op = OP_RD & trk[e].st = T_RUN & !trk[e].has_ctr;
  endif;
  return false;
end;

function held(e : trk_t) : boolean;
begin
  return rk.st != RK_IDLE & rk.page = page_of(trk[e].line) & holdable(e);
end;

function started_on(p : page_t) : boolean;
begin
  return exists e : trk_t do
    trk[e].st != T_FREE & trk[e].st != T_OVF & page_of(trk[e].line) = p & !holdable(e)
  endexists;
end;

function overflowing(l : dline_t) : boolean;
begin
  return exists e : trk_t do trk[e].st = T_OVF & trk[e].line = l endexists;
end;

-- A counter line that some request is waiting for
function wants_ctr(p : page_t) : boolean;
begin
  return exists e : trk_t do
    trk[e].st != T_FREE & page_of(trk[e].line) = p & !held(e)
    & ((trk[e].st = T_RUN & trk[e].op = OP_RD & !trk[e].has_ctr)
       | (trk[e].st = T_WAIT & trk[e].op = OP_WR & !older_same_line(e)))
  endexists;
end;

function rekey_line() : dline_t;
begin
  return line_at(rk.page, rk.idx);
end;

function rekey_needs_mac() : boolean;
begin
  return rk.st = RK_LINE & !rk.has_mac & !rk.done
    & !ctr_is_zero(rekey_line()) & !overflowing(rekey_line());
end;

-- A MAC slot that a read or the rekey is waiting for
function wants_mac(x : mline_t; s : slot_t) : boolean;
begin
  if rekey_needs_mac() & mac_of(rekey_line()) = x & slot_of(rekey_line()) = s then
    return true;
  endif;
  return exists e : trk_t do
    trk[e].st = T_RUN & trk[e].op = OP_RD & trk[e].has_ctr & !trk[e].has_mac
    & !trk[e].ctr_zero & mac_of(trk[e].line) = x & slot_of(trk[e].line) = s & !held(e)
  endexists;
end;

function mac_ready(l : dline_t) : boolean;
begin
  if !MAC_CACHE then
    return true;
  endif;
  return mway.valid & mway.line = mac_of(l) & mway.val.vld[slot_of(l)];
end;

function mac_value(l : dline_t) : tag_t;
begin
  if !MAC_CACHE then
    return mac_table[l];
  endif;
  return mway.val.tag[slot_of(l)];
end;

procedure read_check(e : trk_t; walk_failed : boolean);
begin
  assert !older_same_line(e) "same-line requests completed out of order";
  assert trk[e].ep = epoch "request ran under two keys";
  if walk_failed then
    assert tampered "counter walk failed without an attack";
  else
    assert trk[e].ctr_cur "read used a stale counter";
    if !trk[e].ctr_zero & !(trk[e].data = D_CUR & trk[e].mac = TG_CUR) then
      assert tampered | trk[e].data = D_OTHER_KEY "read failed without an attack";
    endif;
  endif;
  free_trk(e);
end;

procedure fail_ctr_waiters(p : page_t);
begin
  for e : trk_t do
    if trk[e].st != T_FREE & page_of(trk[e].line) = p & !held(e) then
      if trk[e].st = T_RUN & trk[e].op = OP_RD & !trk[e].has_ctr then
        read_check(e, true);
      elsif trk[e].st = T_WAIT & trk[e].op = OP_WR & !older_same_line(e) then
        free_trk(e);
      endif;
    endif;
  endfor;
end;

-- MAC write-validate: update the one on-chip copy, or allocate the way with
-- only this slot valid. A line in the write-back buffer waits for its B.
procedure mac_write(l : dline_t; t : tag_t; var ok : boolean);
var x : mline_t;
    s : slot_t;
begin
  x := mac_of(l);
  s := slot_of(l);
  ok := false;

  if !MAC_CACHE then
    mac_table[l] := t;
    ok := true;
    return;
  endif;

  if mway.valid & mway.line = x then
    mway.val.vld[s] := true;
    mway.val.tag[s] := t;
    mway.dirty := true;
    ok := true;
    return;
  endif;

  for m : mshr_t do
    if mshr[m].st != MS_FREE & mshr[m].line = x then
      mshr[m].val.vld[s] := true;
      mshr[m].val.tag[s] := t;
      mshr[m].dirty := true;
      ok := true;
    endif;
  endfor;
  if ok | in_wb(x) then
    return;
  endif;

  if mway.valid & mway.dirty then
    if !free_wb_exists() then
      return;
    endif;
    push_wb(mway, WB_SENT);
  endif;

  free_way(mway);
  mway.valid := true;
  mway.line := x;
  mway.dirty := true;
  zero_val(mway.val, x);
  mway.val.vld[s] := true;
  mway.val.tag[s] := t;
  ok := true;
end;

function quiescent() : boolean;
begin
  return forall e : trk_t do trk[e].st = T_FREE endforall
    & forall m : mshr_t do mshr[m].st = MS_FREE endforall
    & forall b : wb_t do wb[b].st = WB_FREE endforall
    & ew.st = EW_IDLE & rk.st = RK_IDLE & kop = K_NONE;
end;

procedure reset_engine();
var x : mline_t;
begin
  for e : trk_t do
    undefine trk[e];
    trk[e].st := T_FREE;
  endfor;
  for w : way_t do
    free_way(way[w]);
  endfor;
  free_way(mway);
  for m : mshr_t do
    undefine mshr[m];
    mshr[m].st := MS_FREE;
  endfor;
  for b : wb_t do
    undefine wb[b];
    wb[b].st := WB_FREE;
  endfor;
  undefine ew;
  ew.st := EW_IDLE;
  undefine ebuf;
  ebuf.st := EB_FREE;
  undefine rk;
  rk.st := RK_IDLE;
  top_rel := EQ;
  for x : mline_t do
    zero_val(dram[x], x);
  endfor;
  for l : dline_t do
    dram_data[l] := D_OTHER_KEY;
    mac_table[l] := TG_JUNK;
  endfor;
  for p : page_t do
    committed[p].maj := 0;
    for s : slot_t do
      committed[p].mnr[s] := MN_ZERO;
    endfor;
  endfor;
  epoch := 0;
  kop := K_NONE;
  key_updates := 0;
  builds := 0;
  locked := false;
  tampered := false;
  attacks := 0;

  -- Start with C0, C1 and N0 verified in bank C
  if WARM_TREE then
    x := C0;
    for w : way_t do
      if x <= N0 then
        way[w].valid := true;
        way[w].line := x;
        way[w].dirty := false;
        zero_val(way[w].val, x);
        x := x + 1;
      endif;
    endfor;
  endif;
end;

startstate
begin
  reset_engine();
end;

------------------------------------------------------------------------
-- Requests from the tracker

function first_free_trk() : trk_t;
var f : trk_t;
begin
  for e : trk_t do
    if trk[e].st = T_FREE then
      f := e;
    endif;
  endfor;
  return f;
end;

ruleset l : dline_t; o : op_t do
  rule "accept"
    !locked & kop = K_NONE & key_updates = 0 & builds = 0 & active_trackers() < NUM_TRACKERS
  ==>
  var e : trk_t;
  begin
    e := first_free_trk();
    trk[e].age := active_trackers();
    trk[e].st := T_WAIT;
    trk[e].op := o;
    trk[e].line := l;
    trk[e].ep := epoch;
    trk[e].wr_out := false;
    trk[e].has_data := false;
    trk[e].has_ctr := false;
    trk[e].has_mac := false;
  end;
endruleset;

ruleset e : trk_t do
  alias r : trk[e] do

  -- The DRAM data is taken at issue: no write to the line can land while
  -- the read is in flight, so the response carries the same image.
  rule "read issues its DRAM fetch"
    !locked & r.st = T_WAIT & r.op = OP_RD & !older_same_line(e) & !held(e)
  ==>
  begin
    r.st := T_RUN;
    r.has_data := true;
    r.data := dram_data[r.line];
  end;

  rule "read takes its counter"
    !locked & r.st = T_RUN & r.op = OP_RD & !r.has_ctr & !held(e)
    & in_way(page_of(r.line))
  ==>
  begin
    for w : way_t do
      if way[w].valid & way[w].line = page_of(r.line) then
        r.ctr_cur := way[w].val.cur;
      endif;
    endfor;
    r.ctr_zero := ctr_is_zero(r.line);
    r.has_ctr := true;
    if !r.ctr_zero & mac_ready(r.line) then
      r.mac := mac_value(r.line);
      r.has_mac := true;
    endif;
    if r.ctr_zero | r.has_mac then
      read_check(e, false);
    endif;
  end;

  rule "read takes its MAC slot"
    !locked & r.st = T_RUN & r.op = OP_RD & r.has_ctr & !r.ctr_zero & !r.has_mac
    & !held(e) & mac_ready(r.line)
  ==>
  begin
    r.mac := mac_value(r.line);
    r.has_mac := true;
    read_check(e, false);
  end;

  endalias;
endruleset;

-- The minor that a write takes: middle may stay or reach the top, except at
-- the last major that the model holds.
ruleset e : trk_t; up : boolean do
  alias r : trk[e] do

  rule "write takes its counter"
    !locked & r.st = T_WAIT & r.op = OP_WR & !older_same_line(e) & !held(e)
    & in_way(page_of(r.line))
    & (up -> (committed[page_of(r.line)].mnr[slot_of(r.line)] = MN_MID
              & committed[page_of(r.line)].maj < MAJ_MAX & OVERFLOW & r.line = OVF_LINE))
  ==>
  var s : slot_t;
      p : page_t;
  begin
    assert r.ep = epoch "request ran under two keys";
    s := slot_of(r.line);
    p := page_of(r.line);
    for w : way_t do
      if way[w].valid & way[w].line = p then
        assert way[w].val.cur "write incremented a stale counter, so an IV repeats";
        if committed[p].mnr[s] = MN_TOP then
          way[w].pin := true;
          r.st := T_OVF;
        else
          committed[p].mnr[s] := (up ? MN_TOP : MN_MID);
          way[w].dirty := true;
          counter_changed(p);
          line_moved(r.line, false);
          r.has_ctr := true;
          r.ctr_cur := true;
          r.ctr_zero := false;
          r.st := T_CIPHER;
        endif;
      endif;
    endfor;
  end;

  endalias;
endruleset;

ruleset e : trk_t do
  alias r : trk[e] do

  rule "write updates its MAC slot"
    !locked & r.st = T_CIPHER & !held(e) & !in_wb(mac_of(r.line))
  ==>
  var ok : boolean;
  begin
    mac_write(r.line, (r.ctr_cur ? TG_CUR : TG_JUNK), ok);
    if ok then
      r.st := T_POSTED;
      r.wr_out := true;
    endif;
  end;

  rule "data write response"
    !locked & r.st != T_FREE & r.wr_out
  ==>
  begin
    if r.st != T_POSTED then
      error "data write response that the entry does not expect";
    endif;
    r.wr_out := false;
    assert !older_same_line(e) "same-line requests completed out of order";
    dram_data[r.line] := (r.ctr_cur ? D_CUR : D_STALE);
    free_trk(e);
  end;

  endalias;
endruleset;

------------------------------------------------------------------------
-- Demand walks

function walk_can_start(p : page_t) : boolean;
begin
  return !on_chip(p) & walks() < NUM_WALKS & wants_ctr(p)
    & !in_wb(N0) & !in_ebuf(N0)
    & !exists m : mshr_t do
        mshr[m].st != MS_FREE & mshr[m].line = N0 & mshr[m].owner = OWN_EVICT
      endexists;
end;

procedure walk_fetch(m : mshr_t; x : mline_t);
begin
  mshr[m].st := MS_WAIT;
  mshr[m].owner := OWN_WALK;
  mshr[m].line := x;
  mshr[m].rd_out := true;
  mshr[m].wr_out := false;
  mshr[m].dirty := false;
end;

-- A walk gets its whole missing chain at once. It stops below a cached N0
-- and merges with an N0 fetch that another walk owns.
ruleset p : page_t do
  rule "demand walk starts below an on-chip N0"
    !locked & free_mshrs() >= 1 & on_chip(N0) & walk_can_start(p)
  ==>
  begin
    walk_fetch(first_free_mshr(), p);
  end;

  rule "demand walk starts with N0"
    !locked & free_mshrs() >= 2 & !on_chip(N0) & walk_can_start(p)
  ==>
  begin
    walk_fetch(first_free_mshr(), p);
    walk_fetch(first_free_mshr(), N0);
  end;
endruleset;

-- A leaf whose parent has left the chip fetches it again.
rule "demand walk refetches its parent"
  !locked & free_mshrs() >= 1 & !on_chip(N0)
  & exists c : mshr_t do
      mshr[c].st = MS_ARRIVED & mshr[c].owner = OWN_WALK & is_ctr(mshr[c].line)
    endexists
==>
begin
  walk_fetch(first_free_mshr(), N0);
end;

-- Line X stands for a line of another subtree in the same set. Its install
-- evicts a victim while N0 is still being fetched for a walk.
ruleset v : way_t do
  rule "a line from another subtree is installed into bank C"
    !locked & FOREIGN_LINE & !in_way(X) & walks() > 0
    & (!way[v].valid | (!way[v].pin & (!way[v].dirty | free_wb_exists())))
  ==>
  begin
    if way[v].valid & way[v].dirty then
      push_wb(way[v], WB_WAIT);
    endif;
    free_way(way[v]);
    way[v].valid := true;
    way[v].line := X;
    way[v].dirty := false;
  end;
endruleset;

-- DRAM may answer a metadata read with its newest image, an older one, or poison.
ruleset m : mshr_t; i : img_t do
  rule "metadata read response"
    !locked & mshr[m].st != MS_FREE & mshr[m].rd_out
    & (i = IMG_CUR | attacks < ATTACKS)
  ==>
  var x : mline_t;
  begin
    if mshr[m].st != MS_WAIT then
      error "metadata read response that the MSHR does not expect";
    endif;
    x := mshr[m].line;
    mshr[m].rd_out := false;
    mshr[m].img := i;
    mshr[m].st := MS_ARRIVED;
    if i != IMG_CUR then
      tampered := true;
      attacks := attacks + 1;
    endif;
    if is_mac(x) then
      if i != IMG_POISON then
        for s : slot_t do
          if slot_used(x, s) then
            if !mshr[m].val.vld[s] then
              mshr[m].val.tag[s] := (i = IMG_CUR ? dram[x].tag[s] : TG_JUNK);
              mshr[m].val.vld[s] := true;
            endif;
          endif;
        endfor;
      endif;
    elsif i = IMG_CUR then
      mshr[m].val := dram[x];
    else
      undefine mshr[m].val;
      if is_ctr(x) then
        mshr[m].val.cur := false;
      endif;
    endif;
  end;
endruleset;

procedure fail_walk_leaf(c : mshr_t);
var p : page_t;
begin
  p := mshr[c].line;
  free_mshr(c);
  fail_ctr_waiters(p);
end;

-- Every level is checked against the version in its parent. N0 waits for
-- the leaves below it, so that a failure drops the whole chain.
ruleset m : mshr_t do
  rule "walk verifies N0 against the on-chip top"
    !locked & mshr[m].st = MS_ARRIVED & mshr[m].line = N0 & mshr[m].owner = OWN_WALK
    & !exists c : mshr_t do mshr[c].st = MS_WAIT & is_ctr(mshr[c].line) endexists
  ==>
  begin
    if mshr[m].img = IMG_CUR & top_rel = EQ then
      mshr[m].st := MS_VERIFIED;
    elsif mshr[m].img = IMG_OLD & top_rel = LT then
      error "replayed tree node accepted";
    else
      assert mshr[m].img != IMG_CUR "current tree node failed its check";
      free_mshr(m);
      for c : mshr_t do
        if mshr[c].st != MS_FREE & mshr[c].owner = OWN_WALK & is_ctr(mshr[c].line) then
          fail_walk_leaf(c);
        endif;
      endfor;
    endif;
  end;

  rule "walk verifies a counter line against N0"
    !locked & mshr[m].st = MS_ARRIVED & is_ctr(mshr[m].line) & mshr[m].owner = OWN_WALK
    & node_trusted()
  ==>
  var r : rel_t;
  begin
    r := node_rel(mshr[m].line);
    if mshr[m].img = IMG_CUR & r = EQ then
      mshr[m].st := MS_VERIFIED;
    elsif mshr[m].img = IMG_OLD & r = LT then
      error "replayed counter line accepted";
    else
      assert mshr[m].img != IMG_CUR "current counter line failed its check";
      fail_walk_leaf(m);
    endif;
  end;
endruleset;

-- A dirty victim moves to the write-back buffer at once, so an install never
-- waits for a write-back.
ruleset m : mshr_t; v : way_t do
  rule "install a verified line into bank C"
    !locked & mshr[m].st = MS_VERIFIED & mshr[m].owner = OWN_WALK
    & (!way[v].valid | (!way[v].pin & (!way[v].dirty | free_wb_exists())))
  ==>
  begin
    if way[v].valid & way[v].dirty then
      push_wb(way[v], WB_WAIT);
    endif;
    free_way(way[v]);
    way[v].valid := true;
    way[v].line := mshr[m].line;
    way[v].dirty := mshr[m].dirty;
    way[v].val := mshr[m].val;
    free_mshr(m);
  end;
endruleset;

------------------------------------------------------------------------
-- MAC lines

-- One MSHR stays kept for walks. A partly valid line moves into the MSHR
-- for its fill, so it still has one on-chip copy.
ruleset x : mline_t; s : slot_t do
  rule "MAC miss allocates an MSHR"
    !locked & MAC_CACHE & is_mac(x) & slot_used(x, s) & free_mshrs() > 1
    & !in_mshr(x) & !in_wb(x) & !(mway.valid & mway.line = x & mway.val.vld[s])
    & wants_mac(x, s)
  ==>
  var m : mshr_t;
  begin
    m := first_free_mshr();
    mshr[m].st := MS_WAIT;
    mshr[m].owner := OWN_MAC;
    mshr[m].line := x;
    mshr[m].rd_out := true;
    mshr[m].wr_out := false;
    if mway.valid & mway.line = x then
      mshr[m].dirty := mway.dirty;
      mshr[m].val := mway.val;
      free_way(mway);
    else
      mshr[m].dirty := false;
      zero_val(mshr[m].val, x);
    endif;
  end;
endruleset;

-- A poisoned fill merges nothing. Its valid slots are kept, because they may
-- be dirty, and whoever waits on a missing slot fails.
ruleset m : mshr_t do
  rule "install a MAC line into bank M"
    !locked & mshr[m].st = MS_ARRIVED & mshr[m].owner = OWN_MAC
    & (!mway.valid | !mway.dirty | free_wb_exists())
  ==>
  var x : mline_t;
  begin
    x := mshr[m].line;
    if mshr[m].img = IMG_POISON then
      for e : trk_t do
        if trk[e].st = T_RUN & trk[e].op = OP_RD & trk[e].has_ctr & !trk[e].has_mac
            & !trk[e].ctr_zero & mac_of(trk[e].line) = x then
          if !mshr[m].val.vld[slot_of(trk[e].line)] then
            trk[e].has_mac := true;
            trk[e].mac := TG_JUNK;
            read_check(e, false);
          endif;
        endif;
      endfor;
      if rekey_needs_mac() & mac_of(rekey_line()) = x then
        if !mshr[m].val.vld[slot_of(rekey_line())] then
          rk.has_mac := true;
          rk.mac := TG_JUNK;
        endif;
      endif;
    endif;
    if mway.valid & mway.dirty then
      push_wb(mway, WB_SENT);
    endif;
    free_way(mway);
    if mshr[m].dirty | mshr[m].img != IMG_POISON then
      mway.valid := true;
      mway.line := x;
      mway.dirty := mshr[m].dirty;
      mway.val := mshr[m].val;
    endif;
    free_mshr(m);
  end;
endruleset;

------------------------------------------------------------------------
-- Write-back buffer and eviction walk

-- Victim N0 has its version in the on-chip top. Victim Cp has it in N0,
-- which is bumped wherever it sits on chip. While a demand walk still
-- fetches N0 the eviction walk waits for its check, and an N0 that is off
-- chip is fetched into the eviction buffer.
procedure find_parent();
var x : mline_t;
    done : boolean;
begin
  x := wb[ew.wb].line;
  done := false;

  if x = N0 then
    top_rel := bumped(top_rel);
    done := true;
  else
    for w : way_t do
      if way[w].valid & way[w].line = N0 then
        way[w].val.ver[x] := bumped(way[w].val.ver[x]);
        way[w].dirty := true;
        done := true;
      endif;
    endfor;
    for b : wb_t do
      if wb[b].st = WB_WAIT & wb[b].line = N0 then
        wb[b].val.ver[x] := bumped(wb[b].val.ver[x]);
        done := true;
      endif;
    endfor;
    for m : mshr_t do
      if mshr[m].st = MS_VERIFIED & mshr[m].line = N0 & mshr[m].owner = OWN_WALK then
        mshr[m].val.ver[x] := bumped(mshr[m].val.ver[x]);
        mshr[m].dirty := true;
        done := true;
      elsif (mshr[m].st = MS_WAIT | mshr[m].st = MS_ARRIVED) & mshr[m].line = N0
          & mshr[m].owner = OWN_WALK & EVICT_PARENT_RULE = 1 then
        -- Take over the MSHR itself: its ID stays, so the DRAM response
        -- still routes to it.
        mshr[m].owner := OWN_EVICT;
        ew.src := SRC_MSHR;
        ew.mshr := m;
        ew.st := EW_FETCH;
      endif;
    endfor;
    if !done & ew.st = EW_FIND & !on_chip(N0) then
      ebuf.st := EB_WAIT;
      ebuf.rd_out := true;
      ebuf.wr_out := false;
      ew.src := SRC_BUF;
      ew.st := EW_FETCH;
    endif;
  endif;

  if done then
    wb[ew.wb].st := WB_SENT;
    ew.st := EW_WRITE;
  endif;
end;

rule "eviction walk finds the parent"
  !locked & ew.st = EW_FIND
==>
begin
  find_parent();
end;

ruleset b : wb_t do
  rule "write-back response"
    !locked & wb[b].st = WB_SENT
  ==>
  begin
    meta_write_lands(wb[b].line, wb[b].val);
    if ew.st = EW_WRITE & ew.wb = b then
      ew.victim_done := true;
    endif;
    undefine wb[b];
    wb[b].st := WB_FREE;
  end;

  rule "eviction walk takes a dirty victim"
    !locked & ew.st = EW_IDLE & wb[b].st = WB_WAIT & (kop != K_BUILD_FLUSH | BUILD_RULE != 0)
  ==>
  begin
    wb[b].st := WB_WALK;
    undefine ew;
    ew.st := EW_FIND;
    ew.wb := b;
    ew.victim_done := false;
    ew.src := SRC_NONE;
    find_parent();
  end;
endruleset;

ruleset i : img_t do
  rule "eviction buffer read response"
    !locked & ebuf.st != EB_FREE & ebuf.rd_out & (i = IMG_CUR | attacks < ATTACKS)
  ==>
  begin
    if ebuf.st != EB_WAIT then
      error "metadata read response that the eviction buffer does not expect";
    endif;
    ebuf.rd_out := false;
    ebuf.st := EB_ARRIVED;
    ebuf.img := i;
    if i = IMG_CUR then
      ebuf.val := dram[N0];
    else
      tampered := true;
      attacks := attacks + 1;
      undefine ebuf.val;
    endif;
  end;
endruleset;

-- A failed parent keeps the dirty line in the write-back buffer for one
-- retry, and a second failure locks integrity mode down.
rule "eviction walk verifies the fetched parent"
  !locked & ew.st = EW_FETCH
  & ((ew.src = SRC_BUF & ebuf.st = EB_ARRIVED)
     | (ew.src = SRC_MSHR & mshr[ew.mshr].st = MS_ARRIVED))
==>
var i : img_t;
    x : mline_t;
begin
  x := wb[ew.wb].line;
  i := (ew.src = SRC_BUF ? ebuf.img : mshr[ew.mshr].img);

  if i = IMG_CUR & top_rel = EQ then
    top_rel := bumped(top_rel);
    if ew.src = SRC_BUF then
      ebuf.val.ver[x] := bumped(ebuf.val.ver[x]);
      ebuf.st := EB_WRITE;
      ebuf.wr_out := true;
    else
      mshr[ew.mshr].val.ver[x] := bumped(mshr[ew.mshr].val.ver[x]);
      mshr[ew.mshr].wr_out := true;
    endif;
    wb[ew.wb].st := WB_SENT;
    ew.st := EW_WRITE;
  elsif i = IMG_OLD & top_rel = LT then
    error "replayed tree node accepted by an eviction walk";
  else
    assert i != IMG_CUR "current tree node failed an eviction walk";
    if ew.src = SRC_BUF then
      free_ebuf();
    else
      free_mshr(ew.mshr);
    endif;
    if EVICT_FAIL_RULE = 1 then
      free_wb(ew.wb);
    elsif wb[ew.wb].tries = 0 then
      wb[ew.wb].tries := 1;
      wb[ew.wb].st := WB_WAIT;
    else
      locked := true;
    endif;
    undefine ew;
    ew.st := EW_IDLE;
  endif;
end;

rule "eviction buffer write response"
  !locked & ebuf.st != EB_FREE & ebuf.wr_out
==>
begin
  if ebuf.st != EB_WRITE then
    error "write response that the eviction buffer does not expect";
  endif;
  ebuf.wr_out := false;
  meta_write_lands(N0, ebuf.val);
  free_ebuf();
end;

ruleset m : mshr_t do
  rule "taken-over MSHR write response"
    !locked & mshr[m].st != MS_FREE & mshr[m].wr_out
  ==>
  begin
    if mshr[m].owner != OWN_EVICT then
      error "write response that the MSHR does not expect";
    endif;
    mshr[m].wr_out := false;
    meta_write_lands(N0, mshr[m].val);
    free_mshr(m);
  end;
endruleset;

-- The walk waits for the B of its own victim write. The victim's buffer slot
-- can be refilled in the same clock that it frees.
rule "eviction walk finishes"
  !locked & ew.st = EW_WRITE & ew.victim_done & ebuf.st = EB_FREE
  & !exists m : mshr_t do mshr[m].st != MS_FREE & mshr[m].owner = OWN_EVICT endexists
==>
begin
  undefine ew;
  ew.st := EW_IDLE;
end;

------------------------------------------------------------------------
-- Re-encryption on minor overflow

ruleset p : page_t do
  rule "rekey takes an overflowing page"
    !locked & rk.st = RK_IDLE
    & exists e : trk_t do trk[e].st = T_OVF & page_of(trk[e].line) = p endexists
  ==>
  begin
    undefine rk;
    rk.st := RK_HOLD;
    rk.page := p;
    rk.ep := epoch;
    rk.wr_out := false;
  end;
endruleset;

procedure rekey_open_line(s : slot_t);
begin
  rk.idx := s;
  rk.has_data := true;
  rk.data := dram_data[line_at(rk.page, s)];
  rk.has_mac := false;
  rk.done := false;
  rk.tag_out := false;
  rk.wr_out := false;
  undefine rk.mac;
  undefine rk.new_tag;
  undefine rk.new_data;
end;

function rekey_way_cur() : boolean;
begin
  return exists w : way_t do
    way[w].valid & way[w].line = rk.page & way[w].pin & way[w].val.cur
  endexists;
end;

rule "rekey gets the page"
  !locked & rk.st = RK_HOLD & !started_on(rk.page)
==>
begin
  assert rekey_way_cur() "held page has no pinned, current counter line";
  rk.st := RK_LINE;
  rekey_open_line(0);
end;

rule "rekey takes a MAC slot"
  !locked & rekey_needs_mac()
  & mac_ready(rekey_line())
==>
begin
  rk.mac := mac_value(rekey_line());
  rk.has_mac := true;
end;

-- Lines never written and lines that a full-line write overflows need no
-- check. A line that fails is rewritten under an inverted tag.
rule "rekey re-encrypts a line"
  !locked & rk.st = RK_LINE & rk.has_data & !rk.done
  & (rk.has_mac | ctr_is_zero(rekey_line()) | overflowing(rekey_line()))
==>
var l : dline_t;
    pass : boolean;
begin
  l := rekey_line();
  assert rk.ep = epoch "rekey ran under two keys";
  assert rekey_way_cur() "rekey used a stale counter";
  if overflowing(l) | ctr_is_zero(l) then
    pass := true;
  else
    pass := rk.data = D_CUR & rk.mac = TG_CUR;
    if !pass then
      assert tampered | rk.data = D_OTHER_KEY "re-encryption check failed without an attack";
    endif;
  endif;
  rk.done := true;
  rk.tag_out := true;
  rk.new_tag := (pass ? TG_NEXT : TG_JUNK);
  rk.new_data := ((pass | rk.data != D_OTHER_KEY) ? D_NEXT : D_OTHER_KEY);
  rk.wr_out := true;
end;

rule "rekey writes a MAC slot"
  !locked & rk.st = RK_LINE & rk.done & rk.tag_out & !in_wb(mac_of(rekey_line()))
==>
var ok : boolean;
begin
  mac_write(rekey_line(), rk.new_tag, ok);
  if ok then
    rk.tag_out := false;
  endif;
end;

rule "rekey data write response"
  !locked & rk.st != RK_IDLE & rk.wr_out
==>
begin
  if rk.st != RK_LINE | !rk.done then
    error "data write response that the rekey does not expect";
  endif;
  rk.wr_out := false;
  dram_data[rekey_line()] := rk.new_data;
end;

-- After the last line the counter line takes major + 1 with zero minors, the
-- overflowing writes finish and the page is released.
rule "rekey moves on"
  !locked & rk.st = RK_LINE & rk.done & !rk.tag_out & !rk.wr_out
==>
var p : page_t;
begin
  if rk.idx + 1 < lines_in(rk.page) then
    rekey_open_line(rk.idx + 1);
  else
    p := rk.page;
    assert committed[p].maj < MAJ_MAX "model bound on the major counter reached";
    committed[p].maj := committed[p].maj + 1;
    for s : slot_t do
      committed[p].mnr[s] := MN_ZERO;
    endfor;
    for w : way_t do
      if way[w].valid & way[w].line = p then
        way[w].dirty := true;
        way[w].pin := false;
      endif;
    endfor;
    counter_changed(p);
    for s : slot_t do
      if s < lines_in(p) then
        line_moved(line_at(p, s), true);
      endif;
    endfor;
    for e : trk_t do
      if trk[e].st = T_OVF & page_of(trk[e].line) = p then
        assert !older_same_line(e) "same-line requests completed out of order";
        assert trk[e].ep = epoch "request ran under two keys";
        free_trk(e);
      endif;
    endfor;
    undefine rk;
    rk.st := RK_IDLE;
  endif;
end;

------------------------------------------------------------------------
-- Key update and region build

rule "key update requested"
  !locked & kop = K_NONE & key_updates < KEY_UPDATES
==>
begin
  kop := K_UPDATE;
end;

rule "key update applied after the drain"
  !locked & kop = K_UPDATE & active_trackers() = 0 & rk.st = RK_IDLE
==>
begin
  epoch := epoch + 1;
  key_updates := key_updates + 1;
  for l : dline_t do
    dram_data[l] := D_OTHER_KEY;
  endfor;
  kop := K_NONE;
end;

rule "region build requested"
  !locked & kop = K_NONE & builds < BUILDS
==>
begin
  kop := K_BUILD;
end;

rule "region build drains requests"
  !locked & kop = K_BUILD & active_trackers() = 0 & rk.st = RK_IDLE
==>
begin
  kop := K_BUILD_FLUSH;
end;

-- New internal and data keys, counter lines and nodes zero under version 0
rule "region build writes the tree"
  !locked & kop = K_BUILD_FLUSH
  & (BUILD_RULE != 0
     | (ew.st = EW_IDLE & forall b : wb_t do wb[b].st != WB_SENT endforall))
==>
begin
  if BUILD_RULE = 2 then
    for w : way_t do
      if way[w].valid & is_ctr(way[w].line) then
        way[w].val.cur := way[w].val.cur & committed[way[w].line].maj = 0
          & forall s : slot_t do committed[way[w].line].mnr[s] = MN_ZERO endforall;
      endif;
    endfor;
  else
    for w : way_t do
      free_way(way[w]);
    endfor;
    free_way(mway);
    for b : wb_t do
      free_wb(b);
    endfor;
    for m : mshr_t do
      if mshr[m].st != MS_FREE then
        free_mshr(m);
      endif;
    endfor;
  endif;
  for x : mline_t do
    zero_val(dram[x], x);
  endfor;
  top_rel := EQ;
  for p : page_t do
    committed[p].maj := 0;
    for s : slot_t do
      committed[p].mnr[s] := MN_ZERO;
    endfor;
  endfor;
  for l : dline_t do
    dram_data[l] := D_OTHER_KEY;
  endfor;
  epoch := epoch + 1;
  builds := builds + 1;
  kop := K_NONE;
end;

-- Reset returns the whole engine to its reset state. It is offered only
-- where nothing else can run, so that the deadlock check sees through it.
rule "reset after lockdown or the last key operation"
  locked | (quiescent() & (key_updates > 0 | builds > 0))
==>
begin
  reset_engine();
end;

------------------------------------------------------------------------
-- Properties

invariant "one on-chip copy of each metadata line"
  locked | forall x : mline_t do copies(x) <= 1 endforall;

invariant "trusted counter lines hold the committed value"
  locked | forall p : page_t do
    (forall w : way_t do (way[w].valid & way[w].line = p) -> way[w].val.cur endforall)
    & (forall m : mshr_t do (mshr[m].st = MS_VERIFIED & mshr[m].line = p)
         -> mshr[m].val.cur endforall)
    & (forall b : wb_t do (wb[b].st != WB_FREE & wb[b].line = p) -> wb[b].val.cur endforall)
    & (!on_chip(p) -> dram[p].cur)
  endforall;

invariant "clean cached lines match DRAM"
  locked | forall w : way_t do
    (way[w].valid & !way[w].dirty) ->
      ((is_ctr(way[w].line) -> dram[way[w].line].cur)
       & (way[w].line = N0 -> (way[w].val.ver[0] = dram[N0].ver[0]
                               & way[w].val.ver[1] = dram[N0].ver[1])))
  endforall;

invariant "versions never go back"
  locked | (top_rel != LT & node_rel(0) != LT & node_rel(1) != LT);

invariant "a bumped version has its child write in flight"
  locked | ((top_rel = GT -> (in_wb(N0) | in_ebuf(N0)
                              | exists m : mshr_t do mshr[m].st != MS_FREE & mshr[m].wr_out endexists))
            & forall p : page_t do node_rel(p) = GT -> in_wb(p) endforall);

invariant "cached lines have a verified ancestor chain"
  locked | forall w : way_t do way[w].valid -> parent_rel(way[w].line) = EQ endforall;

invariant "tracker ages are distinct"
  forall e : trk_t do forall f : trk_t do
    (e != f & trk[e].st != T_FREE & trk[f].st != T_FREE) -> trk[e].age != trk[f].age
  endforall endforall;

cover "walk rejects an old counter line"
  CFG != TREE | exists m : mshr_t do
    mshr[m].st = MS_ARRIVED & is_ctr(mshr[m].line) & mshr[m].img = IMG_OLD endexists;

cover "eviction walk bumps N0 in the write-back buffer"
  CFG != TREE | exists b : wb_t do
    wb[b].st = WB_WAIT & wb[b].line = N0 & (wb[b].val.ver[0] = GT | wb[b].val.ver[1] = GT) endexists;

cover "eviction walk bumps N0 in a verified MSHR"
  CFG != TREE | exists m : mshr_t do
    mshr[m].st = MS_VERIFIED & mshr[m].line = N0
    & (mshr[m].val.ver[0] = GT | mshr[m].val.ver[1] = GT) endexists;

cover "eviction walk fetches N0 into its buffer"
  CFG != TREE | ebuf.st != EB_FREE;

cover "eviction walk retried after a failed parent"
  CFG != TREE | exists b : wb_t do wb[b].st != WB_FREE & wb[b].tries = 1 endexists;

cover "integrity mode locked down"
  CFG != LOCKDOWN | locked;

cover "page re-encrypted"
  (CFG != HOLD & CFG != MAC) | committed[page_of(OVF_LINE)].maj = 1;

cover "eviction walk takes over an N0 fetch"
  CFG != EVICT | EVICT_PARENT_RULE != 1 | exists m : mshr_t do
    mshr[m].st != MS_FREE & mshr[m].owner = OWN_EVICT endexists;

cover "partly valid MAC line written back"
  CFG != MAC | exists b : wb_t do
    wb[b].st = WB_SENT & is_mac(wb[b].line)
    & (!wb[b].val.vld[0] | (wb[b].line = M0 & !wb[b].val.vld[1])) endexists;

cover "fill of a partly valid MAC line"
  CFG != MAC | exists m : mshr_t do
    mshr[m].st = MS_WAIT & mshr[m].owner = OWN_MAC
    & (mshr[m].val.vld[0] | (mshr[m].line = M0 & mshr[m].val.vld[1])) endexists;

cover "poisoned MAC fill with dirty slots"
  CFG != MAC | exists m : mshr_t do
    mshr[m].st = MS_ARRIVED & mshr[m].owner = OWN_MAC & mshr[m].img = IMG_POISON
    & mshr[m].dirty endexists;

cover "key update applied"
  CFG != UPDATE | key_updates = 1;

cover "region build about to drop a queued dirty victim"
  CFG != BUILD | (kop = K_BUILD_FLUSH & ew.st = EW_IDLE
    & exists b : wb_t do wb[b].st = WB_WAIT endexists);

cover "overflow while a write with its counter is in flight on the page"
  CFG != HOLD | (rk.st = RK_HOLD & exists e : trk_t do
    trk[e].st != T_FREE & trk[e].op = OP_WR & page_of(trk[e].line) = rk.page
    & (trk[e].st = T_CIPHER | trk[e].st = T_POSTED) endexists);

cover "overflow while a read with its fetch out waits for its counter"
  CFG != HOLD | (rk.st = RK_HOLD & exists e : trk_t do
    trk[e].st = T_RUN & trk[e].op = OP_RD & page_of(trk[e].line) = rk.page
    & !trk[e].has_ctr endexists);

cover "demand walks merge on one N0 fetch"
  CFG != TREE | (walks() = 2 & exists m : mshr_t do
    mshr[m].st != MS_FREE & mshr[m].line = N0 & mshr[m].owner = OWN_WALK endexists);

cover "eviction walk waits for the check of an N0 that a demand walk fetches"
  CFG != EVICT | EVICT_PARENT_RULE != 0 | (ew.st = EW_FIND & exists m : mshr_t do
    (mshr[m].st = MS_WAIT | mshr[m].st = MS_ARRIVED) & mshr[m].line = N0
    & mshr[m].owner = OWN_WALK endexists);

cover "a read waits for its MAC line's write-back"
  CFG != MAC | exists e : trk_t do
    trk[e].st = T_RUN & trk[e].op = OP_RD & trk[e].has_ctr & !trk[e].ctr_zero
    & !trk[e].has_mac & in_wb(mac_of(trk[e].line)) endexists;

cover "key update waits for a running rekey"
  CFG != UPDATE | (kop = K_UPDATE & rk.st != RK_IDLE);

cover "region build waits for a running eviction walk"
  CFG != BUILD | (kop = K_BUILD_FLUSH & ew.st != EW_IDLE);

liveness "every request and eviction can finish" CHECK_LIVENESS -> (locked | quiescent());
