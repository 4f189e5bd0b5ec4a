-- Sangamon-MEE wait lists of one metadata bank: lookups through P, T, C and D, clock by clock

const
  -- Defaults are bank C. run.sh overrides them for bank M and the rejected rules.
  BANK : 0;               -- 0 bank C (counter lines), 1 bank M (MAC lines)
  NUM_TRACKERS : 3;
  NUM_MSHRS : 1;
  NUM_WB : 1;
  NUM_WALKS : 1;
  REQUESTS : 4;
  BAD_FILLS : 1;          -- failed walks in bank C, poisoned fills in bank M
  STUCK : 1;              -- write-back entries whose eviction walk fails twice
  PREFETCHES : 0;         -- counter prefetch passes, bank C only
  BUILDS : 0;             -- region builds or internal-key commits, with STUCK 0
  CHECK_LIVENESS : true;

  -- Rule variants. The settled rules are 0.
  FREE_RULE : 0;          -- 1: free the MSHR at D with its list empty, whatever is in T and C
  MAC_WRITE_RULE : 0;     -- 1: a MAC write that meets an MSHR waits on its list
  RETRY_RULE : 0;         -- 1: one re-lookup per walk slot release, 2: one per MSHR or walk slot release
  STUCK_RULE : 0;         -- 1: a stuck write-back entry keeps its list
  VICTIM_RULE : 0;        -- 1: D does not see the victim that the previous decision moved
  APPEND_RULE : 0;        -- 1: an install frees its MSHR without counting the append in flight
  HOLD_RULE : 0;          -- 1: a failed MSHR is freed once its own list is answered,
                          -- 2: it is held, but retry passes wait for a free MSHR and walk,
                          -- 3: a held poisoned MAC MSHR is freed without installing
  POSTED_RULE : 0;        -- 1: lookups do not compare the posted-write table
  PREFETCH_RULE : 0;      -- 1: prefetch goes on under a pending build, which waits for no fetch

  NUM_LINES : 2;
  NUM_SLOTS : 2;
  MINOR_TOP : 1;
  BANK_C : 0;
  BANK_M : 1;
  PF_FETCH : 0;
  PF_DROP : 1;
  PF_FOUND : 2;

type
  trk_t : scalarset(NUM_TRACKERS);
  mshr_t : scalarset(NUM_MSHRS);
  wb_t : scalarset(NUM_WB);
  line_t : 0..NUM_LINES - 1;
  slot_t : 0..NUM_SLOTS - 1;
  pos_t : 0..NUM_TRACKERS - 1;
  count_t : 0..NUM_TRACKERS;

  -- A counter slot holds its minor. A MAC slot holds the number of writes
  -- merged into it, so an old tag shows as a smaller number.
  val_t : 0..REQUESTS;
  copy_t : record
    val : array [slot_t] of val_t;
    vld : array [slot_t] of boolean;
  end;

  -- Tracker entries in append order. The banks thread the same lists through
  -- a table indexed by tracker entry, so an entry can be on one list only.
  list_t : record
    n : count_t;
    q : array [pos_t] of trk_t;
  end;

  op_t : enum { OP_READ, OP_INC, OP_MAC_WRITE };
  trk_st_t : enum { T_FREE, T_READY, T_PIPE, T_LIST };
  trk_entry_t : record
    st : trk_st_t;
    op : op_t;
    line : line_t;
    slot : slot_t;
  end;

  stage_kind_t : enum { S_NONE, S_LOOKUP, S_INSTALL, S_PREFETCH };
  res_t : enum { R_MISS, R_WAY, R_MSHR, R_WB, R_POSTED };
  stage_t : record
    kind : stage_kind_t;
    trk : trk_t;
    mshr : mshr_t;
    line : line_t;
    relook : boolean;       -- a re-lookup from the retry list
    set_hit : boolean;      -- tag compare on the set read at the end of P
    res : res_t;            -- compare in C, carried to D
    res_mshr : mshr_t;
    res_wb : wb_t;
  end;

  -- What the previous decision moved. The hits of C are a clock older.
  dec_t : record
    valid : boolean;
    alloc : boolean;        -- an MSHR for line alloc_line
    alloc_line : line_t;
    alloc_mshr : mshr_t;
    way_write : boolean;    -- line way_line written into the way
    write_validate : boolean;
    way_line : line_t;
    victim : boolean;       -- line victim_line moved to write-back entry victim_wb
    dropped : boolean;      -- or dropped clean
    victim_line : line_t;
    victim_wb : wb_t;
  end;

  way_entry_t : record
    valid : boolean;
    line : line_t;
    dirty : boolean;
    copy : copy_t;
  end;

  mshr_st_t : enum { MS_FREE, MS_FETCH, MS_TRUSTED, MS_FAILED };
  mshr_entry_t : record
    st : mshr_st_t;
    line : line_t;
    dirty : boolean;
    poisoned : boolean;
    install_out : boolean;
    epoch : boolean;
    retry_left : count_t;   -- retry list positions still to pass a failed fill
    copy : copy_t;
    list : list_t;
  end;

  -- WB_HELD is an entry not yet sent (its eviction walk runs in bank C).
  -- Once sent, the write is posted and the entry is free.
  wb_st_t : enum { WB_FREE, WB_HELD, WB_STUCK };
  wb_entry_t : record
    st : wb_st_t;
    line : line_t;
    copy : copy_t;
    list : list_t;
  end;

  -- A metadata write sent and waiting for its B. One per line, because
  -- every lookup of the line waits for that B.
  posted_entry_t : record
    valid : boolean;
    copy : copy_t;
    list : list_t;
  end;

  -- An MSHR append on its way to the list table
  hop_t : record
    valid : boolean;
    trk : trk_t;
    mshr : mshr_t;
  end;

var
  pipe_p : stage_t;
  pipe_t : stage_t;
  pipe_c : stage_t;
  pipe_d : stage_t;
  last : dec_t;
  trk : array [trk_t] of trk_entry_t;
  way : way_entry_t;
  mshr : array [mshr_t] of mshr_entry_t;
  wb : array [wb_t] of wb_entry_t;
  posted : array [line_t] of posted_entry_t;
  hop : hop_t;
  retry : list_t;
  retry_due : count_t;
  walks : 0..NUM_WALKS;
  dram : array [line_t] of array [slot_t] of val_t;

  -- ghost state
  committed : array [line_t] of array [slot_t] of val_t;
  used : array [line_t] of array [slot_t] of array [val_t] of boolean;
  requests : 0..REQUESTS;
  bad_fills : 0..BAD_FILLS;
  stuck : 0..STUCK;
  replayed : array [line_t] of boolean;
  saw_fail : array [trk_t] of boolean;
  prefetches : 0..PREFETCHES;
  builds : 0..BUILDS;
  build_pending : boolean;
  epoch : boolean;
  prefetch_seen : array [PF_FETCH..PF_FOUND] of boolean;

------------------------------------------------------------------------
-- Lists

procedure list_clear(var l : list_t);
begin
  undefine l;
  l.n := 0;
end;

procedure list_append(var l : list_t; e : trk_t);
begin
  if l.n = NUM_TRACKERS then
    error "list longer than the tracker";
  endif;
  l.q[l.n] := e;
  l.n := l.n + 1;
end;

procedure list_pop(var l : list_t);
begin
  for i : pos_t do
    if i + 1 < l.n then
      l.q[i] := l.q[i + 1];
    endif;
  endfor;
  l.n := l.n - 1;
  undefine l.q[l.n];
end;

function on_list(l : list_t; e : trk_t) : 0..NUM_TRACKERS;
var n : 0..NUM_TRACKERS;
begin
  n := 0;
  for i : pos_t do
    if i < l.n then
      if l.q[i] = e then
        n := n + 1;
      endif;
    endif;
  endfor;
  return n;
end;

function lists_holding(e : trk_t) : 0..7;
var n : 0..7;
begin
  n := on_list(retry, e);
  for m : mshr_t do
    if mshr[m].st != MS_FREE then
      n := n + on_list(mshr[m].list, e);
    endif;
  endfor;
  for b : wb_t do
    if wb[b].st != WB_FREE then
      n := n + on_list(wb[b].list, e);
    endif;
  endfor;
  for x : line_t do
    if posted[x].valid then
      n := n + on_list(posted[x].list, e);
    endif;
  endfor;
  if hop.valid & hop.trk = e then
    n := n + 1;
  endif;
  return n;
end;

------------------------------------------------------------------------
-- Where a line is

function copies(x : line_t) : 0..7;
var n : 0..7;
begin
  n := 0;
  if way.valid & way.line = x then
    n := n + 1;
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
  return n;
end;

function free_mshr() : boolean;
begin
  return exists m : mshr_t do mshr[m].st = MS_FREE endexists;
end;

function free_wb() : boolean;
begin
  return exists b : wb_t do wb[b].st = WB_FREE endexists;
end;

function pipe_empty() : boolean;
begin
  return pipe_p.kind = S_NONE & pipe_t.kind = S_NONE & pipe_c.kind = S_NONE
    & pipe_d.kind = S_NONE;
end;

function lookup_of(s : stage_t; x : line_t) : boolean;
begin
  return (s.kind = S_LOOKUP | s.kind = S_PREFETCH) & s.line = x;
end;

procedure clear_stage(var s : stage_t);
begin
  undefine s;
  s.kind := S_NONE;
end;

procedure clear_copy(var c : copy_t);
begin
  undefine c;
  for s : slot_t do
    c.vld[s] := false;
  endfor;
end;

------------------------------------------------------------------------
-- Tracker side

procedure trk_free(e : trk_t);
begin
  undefine trk[e];
  trk[e].st := T_FREE;
  saw_fail[e] := false;
end;

-- Every answer must find its entry waiting on the list that answers it.
procedure answer(e : trk_t);
begin
  if trk[e].st != T_LIST then
    error "answer that the tracker entry does not expect";
  endif;
  trk_free(e);
end;

procedure answer_from_pipe(e : trk_t);
begin
  if trk[e].st != T_PIPE then
    error "answer that the tracker entry does not expect";
  endif;
  trk_free(e);
end;

procedure check_read(e : trk_t; c : copy_t);
begin
  assert c.vld[trk[e].slot] "read answered from a slot that the copy does not hold";
  assert c.val[trk[e].slot] = committed[trk[e].line][trk[e].slot]
    "read answered with an old value";
end;

-- A counter write takes minor + 1 in the copy that answers it.
procedure increment(e : trk_t; var c : copy_t; var dirty : boolean);
var x : line_t;
    s : slot_t;
    v : val_t;
begin
  x := trk[e].line;
  s := trk[e].slot;
  assert c.val[s] = committed[x][s] "increment read an old counter, so an IV repeats";
  v := c.val[s] + 1;
  assert !used[x][s][v] "an IV was used twice";
  used[x][s][v] := true;
  committed[x][s] := v;
  c.val[s] := v;
  dirty := true;
end;

procedure merge_mac_write(e : trk_t; var c : copy_t; var dirty : boolean);
var x : line_t;
    s : slot_t;
begin
  x := trk[e].line;
  s := trk[e].slot;
  committed[x][s] := committed[x][s] + 1;
  c.val[s] := committed[x][s];
  c.vld[s] := true;
  dirty := true;
end;

-- Sent again with its own fields
procedure hand_back(e : trk_t);
begin
  if trk[e].st != T_LIST & trk[e].st != T_PIPE then
    error "hand-back that the tracker entry does not expect";
  endif;
  trk[e].st := T_READY;
end;

-- The requests still on an overflowing list go back to the tracker
-- unanswered, and the re-encryption hold takes them from there.
procedure hand_to_hold(var l : list_t);
begin
  for i : pos_t do
    if i < l.n then
      answer(l.q[i]);
    endif;
  endfor;
  list_clear(l);
end;

------------------------------------------------------------------------
-- Releases and the retry list

procedure released();
begin
  if RETRY_RULE != 0 & retry_due < retry.n then
    retry_due := retry_due + 1;
  endif;
end;

procedure mshr_released();
begin
  if RETRY_RULE != 1 then
    released();
  endif;
end;

function relook_in_flight() : boolean;
begin
  return (pipe_p.kind = S_LOOKUP & pipe_p.relook) | (pipe_t.kind = S_LOOKUP & pipe_t.relook)
    | (pipe_c.kind = S_LOOKUP & pipe_c.relook) | (pipe_d.kind = S_LOOKUP & pipe_d.relook);
end;

-- The head of the retry list goes again, ahead of new requests, whenever a
-- miss could start and no other re-lookup is on its way.
function held_for_retry() : boolean;
begin
  return exists m : mshr_t do mshr[m].st != MS_FREE & mshr[m].retry_left > 0 endexists;
end;

-- A failed fill is held until the retry list has passed the tail it
-- recorded. Those passes go on their own, because the held MSHR may be the
-- release that the retry list would otherwise wait for.
function retry_go() : boolean;
begin
  if held_for_retry() & HOLD_RULE != 2 then
    return true;
  elsif RETRY_RULE = 0 then
    return retry.n > 0 & free_mshr() & (BANK = BANK_M | walks < NUM_WALKS)
      & !relook_in_flight();
  else
    return retry_due > 0;
  endif;
end;

procedure walk_released();
begin
  walks := walks - 1;
  released();
end;

procedure to_retry(e : trk_t);
begin
  list_append(retry, e);
  trk[e].st := T_LIST;
end;

------------------------------------------------------------------------
-- Decision

procedure evict_way(var d : dec_t);
var b : wb_t;
begin
  if way.valid & way.dirty then
    assert free_wb() "no write-back entry for a dirty victim";
    for f : wb_t do
      if wb[f].st = WB_FREE then
        b := f;
      endif;
    endfor;
    wb[b].st := WB_HELD;
    wb[b].line := way.line;
    wb[b].copy := way.copy;
    list_clear(wb[b].list);
    d.victim := true;
    d.victim_line := way.line;
    d.victim_wb := b;
  elsif way.valid then
    d.dropped := true;
    d.victim_line := way.line;
    for s : slot_t do
      if way.copy.vld[s] then
        assert dram[way.line][s] = committed[way.line][s] "a clean victim is not current in DRAM";
      endif;
    endfor;
  endif;
  undefine way;
  way.valid := false;
end;

procedure alloc_mshr(x : line_t; var d : dec_t; var m : mshr_t);
begin
  for f : mshr_t do
    if mshr[f].st = MS_FREE then
      m := f;
    endif;
  endfor;
  mshr[m].st := MS_FETCH;
  mshr[m].line := x;
  mshr[m].dirty := false;
  mshr[m].poisoned := false;
  mshr[m].install_out := false;
  mshr[m].epoch := epoch;
  mshr[m].retry_left := 0;
  clear_copy(mshr[m].copy);
  list_clear(mshr[m].list);
  d.alloc := true;
  d.alloc_line := x;
  d.alloc_mshr := m;
end;

-- The append is written into the list table a clock after D.
procedure append_mshr(m : mshr_t; e : trk_t; var nhop : hop_t);
begin
  assert !nhop.valid "two MSHR appends in one clock";
  nhop.valid := true;
  nhop.trk := e;
  nhop.mshr := m;
  trk[e].st := T_LIST;
end;

procedure land_hop(h : hop_t);
begin
  if h.valid then
    if mshr[h.mshr].st = MS_FREE then
      error "an append reached an MSHR that was freed";
    endif;
    list_append(mshr[h.mshr].list, h.trk);
  endif;
end;

-- A pass in D acts on its compare in C, corrected for what the previous
-- decision moved, and for nothing else.
procedure correct(s : stage_t; var r : res_t; var m : mshr_t; var b : wb_t);
var x : line_t;
begin
  x := s.line;
  r := s.res;
  if r = R_MSHR then
    m := s.res_mshr;
  elsif r = R_WB then
    b := s.res_wb;
  endif;
  if last.valid then
    if last.alloc & last.alloc_line = x then
      r := R_MSHR;
      m := last.alloc_mshr;
    endif;
    if VICTIM_RULE = 0 then
      if last.victim & last.victim_line = x then
        r := R_WB;
        b := last.victim_wb;
      endif;
      if last.dropped & last.victim_line = x then
        r := R_MISS;
      endif;
    endif;
    if last.write_validate & last.way_line = x then
      r := R_WAY;
    endif;
  endif;
end;

procedure start_fetch(x : line_t; var d : dec_t; var m : mshr_t);
begin
  alloc_mshr(x, d, m);
  if BANK = BANK_C then
    walks := walks + 1;
  endif;
end;

procedure decide_lookup(s : stage_t; var d : dec_t; var nhop : hop_t);
var e : trk_t;
    x : line_t;
    r : res_t;
    m : mshr_t;
    b : wb_t;
    dirty : boolean;
begin
  e := s.trk;
  x := s.line;
  correct(s, r, m, b);

  cover "a MAC write merges into an MSHR copy that has a list"
    BANK = BANK_C | (r = R_MSHR & trk[e].op = OP_MAC_WRITE & mshr[m].st != MS_FREE
      & mshr[m].list.n > 0);
  cover "a MAC write merges into a write-back entry not yet sent"
    BANK = BANK_C | (r = R_WB & trk[e].op = OP_MAC_WRITE & wb[b].st = WB_HELD);
  cover "a MAC write waits on a posted write"
    BANK = BANK_C | (r = R_POSTED & trk[e].op = OP_MAC_WRITE & posted[x].valid);
  cover "a read of a partly valid line moves it into an MSHR"
    BANK = BANK_C | (r = R_WAY & way.valid & trk[e].op = OP_READ & !way.copy.vld[trk[e].slot]
      & free_mshr());
  cover "a lookup meets a stuck write-back entry"
    BANK = BANK_M | STUCK = 0 | (r = R_WB & wb[b].st = WB_STUCK);

  if r = R_WAY then
    if !(way.valid & way.line = x) then
      error "way hit on a line that has left the way";
    endif;
    if trk[e].op = OP_READ & way.copy.vld[trk[e].slot] then
      check_read(e, way.copy);
      answer_from_pipe(e);
    elsif trk[e].op = OP_INC then
      if way.copy.val[trk[e].slot] = MINOR_TOP then
        answer_from_pipe(e);
      else
        increment(e, way.copy, way.dirty);
        answer_from_pipe(e);
      endif;
    elsif trk[e].op = OP_MAC_WRITE then
      merge_mac_write(e, way.copy, way.dirty);
      answer_from_pipe(e);
    elsif free_mshr() then
      -- A slot missing from a partly valid line: the whole line moves into
      -- the MSHR for the fill.
      alloc_mshr(x, d, m);
      mshr[m].copy := way.copy;
      mshr[m].dirty := way.dirty;
      undefine way;
      way.valid := false;
      append_mshr(m, e, nhop);
    else
      to_retry(e);
    endif;

  elsif r = R_MSHR then
    if mshr[m].st = MS_FREE | mshr[m].line != x then
      error "lookup met an MSHR that no longer holds its line";
    endif;
    if trk[e].op = OP_MAC_WRITE & MAC_WRITE_RULE = 0 then
      merge_mac_write(e, mshr[m].copy, mshr[m].dirty);
      answer_from_pipe(e);
    else
      append_mshr(m, e, nhop);
      if trk[e].op = OP_MAC_WRITE then
        -- The rejected rule counts the write as taken once it is listed.
        trk_free(e);
      endif;
    endif;

  elsif r = R_WB then
    if wb[b].st = WB_FREE | wb[b].line != x then
      -- The entry's B came between C and D: go again like its list did.
      cover "a lookup reaches D after its write-back entry's response" true;
      hand_back(e);
    elsif wb[b].st = WB_STUCK & STUCK_RULE = 0 then
      answer_from_pipe(e);
    elsif trk[e].op = OP_MAC_WRITE & wb[b].st = WB_HELD then
      merge_mac_write(e, wb[b].copy, dirty);
      answer_from_pipe(e);
    else
      list_append(wb[b].list, e);
      trk[e].st := T_LIST;
    endif;

  elsif r = R_POSTED then
    if !posted[x].valid then
      cover "a lookup reaches D after its posted write's response" true;
      hand_back(e);
    else
      list_append(posted[x].list, e);
      trk[e].st := T_LIST;
    endif;

  else
    if copies(x) != 0 then
      error "lookup missed a line that is on chip";
    endif;
    if trk[e].op = OP_MAC_WRITE then
      -- Write-validate: a partly valid line into the way
      evict_way(d);
      way.valid := true;
      way.line := x;
      way.dirty := false;
      clear_copy(way.copy);
      merge_mac_write(e, way.copy, way.dirty);
      d.way_write := true;
      d.write_validate := true;
      d.way_line := x;
      answer_from_pipe(e);
    elsif free_mshr() & (BANK = BANK_M | walks < NUM_WALKS) then
      assert !saw_fail[e]
        "a request that waited for a failed fetch fetched the line again, so it is logged twice";
      start_fetch(x, d, m);
      append_mshr(m, e, nhop);
    else
      to_retry(e);
    endif;
  endif;
end;

-- A prefetch pass that finds its line anywhere does nothing, and one that
-- cannot start its fetch is dropped. It never waits on a list.
procedure decide_prefetch(s : stage_t; var d : dec_t);
var r : res_t;
    m : mshr_t;
    b : wb_t;
begin
  correct(s, r, m, b);
  if r = R_MISS then
    if copies(s.line) != 0 then
      error "prefetch missed a line that is on chip";
    endif;
    if free_mshr() & walks < NUM_WALKS then
      prefetch_seen[PF_FETCH] := true;
      start_fetch(s.line, d, m);
    else
      prefetch_seen[PF_DROP] := true;
    endif;
  else
    prefetch_seen[PF_FOUND] := true;
  endif;
end;

-- The install reaches D. The MSHR is freed only with its list empty and no
-- lookup of its line in T or C, because those compared, or will compare, the
-- MSHRs against a set read before this write.
procedure decide_install(s : stage_t; var d : dec_t);
var m : mshr_t;
    x : line_t;
    go : boolean;
begin
  m := s.mshr;
  x := s.line;
  if mshr[m].st != MS_TRUSTED & mshr[m].st != MS_FAILED then
    error "install of an MSHR that holds no finished fill";
  endif;
  mshr[m].install_out := false;
  go := mshr[m].list.n = 0;
  if APPEND_RULE = 0 then
    go := go & !(hop.valid & hop.mshr = m);
  endif;
  if FREE_RULE = 0 then
    go := go & !lookup_of(pipe_t, x) & !lookup_of(pipe_c, x);
  endif;
  if go then
    if mshr[m].st = MS_TRUSTED & !(mshr[m].poisoned & HOLD_RULE = 3) then
      evict_way(d);
      way.valid := true;
      way.line := x;
      way.dirty := mshr[m].dirty;
      way.copy := mshr[m].copy;
      d.way_write := true;
      d.way_line := x;
    endif;
    undefine mshr[m];
    mshr[m].st := MS_FREE;
    mshr_released();
  endif;
end;

------------------------------------------------------------------------
-- One clock of the bank: C compares, D decides, a fill list answers one
-- request, then the stages shift and P takes op.

procedure compare(var s : stage_t);
begin
  if s.kind = S_LOOKUP | s.kind = S_PREFETCH then
    s.res := R_MISS;
    if s.set_hit then
      s.res := R_WAY;
    endif;
    for m : mshr_t do
      if mshr[m].st != MS_FREE & mshr[m].line = s.line then
        s.res := R_MSHR;
        s.res_mshr := m;
      endif;
    endfor;
    for b : wb_t do
      if wb[b].st != WB_FREE & wb[b].line = s.line then
        s.res := R_WB;
        s.res_wb := b;
      endif;
    endfor;
    if posted[s.line].valid & POSTED_RULE = 0 then
      s.res := R_POSTED;
    endif;
    undefine s.set_hit;
  endif;
end;

procedure answer_one();
var done : boolean;
    e : trk_t;
begin
  done := false;
  for m : mshr_t do
    if !done & (mshr[m].st = MS_TRUSTED | mshr[m].st = MS_FAILED)
       & mshr[m].list.n > 0 then
      done := true;
      e := mshr[m].list.q[0];
      cover "a failed fill answers its list"
        BANK = BANK_M | (mshr[m].st = MS_FAILED & mshr[m].list.n > 1);
      cover "an overflow hands the rest of its list back"
        BANK = BANK_M | (mshr[m].st = MS_TRUSTED & trk[e].op = OP_INC
          & mshr[m].copy.val[trk[e].slot] = MINOR_TOP & mshr[m].list.n > 1);
      cover "a read of a slot that a poisoned fill did not bring fails"
        BANK = BANK_C | (mshr[m].poisoned & !mshr[m].copy.vld[trk[e].slot]);
      cover "a read of a merged slot is answered after a poisoned fill"
        BANK = BANK_C | (mshr[m].poisoned & mshr[m].copy.vld[trk[e].slot]);
      list_pop(mshr[m].list);
      if mshr[m].st = MS_FAILED then
        answer(e);
      elsif trk[e].st != T_LIST then
        error "answer that the tracker entry does not expect";
      elsif trk[e].op = OP_READ then
        if mshr[m].copy.vld[trk[e].slot] then
          check_read(e, mshr[m].copy);
        else
          assert mshr[m].poisoned "read failed without poison";
        endif;
        answer(e);
      elsif trk[e].op = OP_MAC_WRITE then
        merge_mac_write(e, mshr[m].copy, mshr[m].dirty);
        answer(e);
      elsif mshr[m].copy.val[trk[e].slot] = MINOR_TOP then
        answer(e);
        hand_to_hold(mshr[m].list);
      else
        increment(e, mshr[m].copy, mshr[m].dirty);
        answer(e);
      endif;
    endif;
  endfor;
end;

procedure clock(op : stage_t);
var d : dec_t;
    nhop : hop_t;
begin
  undefine nhop;
  nhop.valid := false;
  undefine d;
  d.valid := false;
  d.alloc := false;
  d.way_write := false;
  d.write_validate := false;
  d.victim := false;
  d.dropped := false;

  compare(pipe_c);

  if pipe_d.kind = S_LOOKUP then
    decide_lookup(pipe_d, d, nhop);
  elsif pipe_d.kind = S_INSTALL then
    decide_install(pipe_d, d);
  elsif pipe_d.kind = S_PREFETCH then
    decide_prefetch(pipe_d, d);
  endif;
  d.valid := d.alloc | d.way_write | d.victim | d.dropped;

  land_hop(hop);
  hop := nhop;

  answer_one();

  -- Tag forwarding from D into the sets held behind it
  if d.way_write | d.victim then
    if pipe_t.kind = S_LOOKUP | pipe_t.kind = S_PREFETCH then
      pipe_t.set_hit := way.valid & way.line = pipe_t.line;
    endif;
  endif;

  pipe_d := pipe_c;
  pipe_c := pipe_t;
  pipe_t := pipe_p;
  if pipe_t.kind = S_LOOKUP | pipe_t.kind = S_PREFETCH then
    pipe_t.set_hit := way.valid & way.line = pipe_t.line;
  endif;
  pipe_p := op;

  if d.valid then
    last := d;
  else
    undefine last;
    last.valid := false;
  endif;
end;

function answer_due() : boolean;
begin
  return exists m : mshr_t do
    (mshr[m].st = MS_TRUSTED | mshr[m].st = MS_FAILED) & mshr[m].list.n > 0
  endexists;
end;

function install_due(m : mshr_t) : boolean;
begin
  return (mshr[m].st = MS_TRUSTED | mshr[m].st = MS_FAILED) & mshr[m].list.n = 0
    & !mshr[m].install_out & mshr[m].retry_left = 0;
end;

------------------------------------------------------------------------
-- Start

procedure reset_bank();
begin
  clear_stage(pipe_p);
  clear_stage(pipe_t);
  clear_stage(pipe_c);
  clear_stage(pipe_d);
  undefine last;
  last.valid := false;
  for e : trk_t do
    trk_free(e);
  endfor;
  undefine way;
  way.valid := false;
  for m : mshr_t do
    undefine mshr[m];
    mshr[m].st := MS_FREE;
  endfor;
  for b : wb_t do
    undefine wb[b];
    wb[b].st := WB_FREE;
  endfor;
  for x : line_t do
    undefine posted[x];
    posted[x].valid := false;
    replayed[x] := false;
  endfor;
  undefine hop;
  hop.valid := false;
  list_clear(retry);
  retry_due := 0;
  walks := 0;
  for x : line_t do
    for s : slot_t do
      dram[x][s] := 0;
      committed[x][s] := 0;
      for v : val_t do
        used[x][s][v] := false;
      endfor;
    endfor;
  endfor;
  requests := 0;
  bad_fills := 0;
  stuck := 0;
  prefetches := 0;
  builds := 0;
  build_pending := false;
  epoch := false;
  for k : PF_FETCH..PF_FOUND do
    prefetch_seen[k] := false;
  endfor;
end;

startstate
begin
  reset_bank();
end;

------------------------------------------------------------------------
-- Clocks

rule "clock"
  !pipe_empty() | answer_due() | hop.valid
==>
var op : stage_t;
begin
  clear_stage(op);
  clock(op);
end;

-- The retry list goes ahead of new requests, one re-lookup per release.
ruleset e : trk_t do
  rule "clock with a request"
    trk[e].st = T_READY & !retry_go()
  ==>
  var op : stage_t;
  begin
    clear_stage(op);
    op.kind := S_LOOKUP;
    op.trk := e;
    op.line := trk[e].line;
    op.relook := false;
    trk[e].st := T_PIPE;
    clock(op);
  end;
endruleset;

rule "clock with a re-lookup from the retry list"
  retry_go()
==>
var op : stage_t;
    e : trk_t;
begin
  e := retry.q[0];
  list_pop(retry);
  for m : mshr_t do
    if mshr[m].st != MS_FREE & mshr[m].retry_left > 0 then
      mshr[m].retry_left := mshr[m].retry_left - 1;
    endif;
  endfor;
  if RETRY_RULE != 0 & retry_due > 0 then
    retry_due := retry_due - 1;
  endif;
  if trk[e].st != T_LIST then
    error "re-lookup that the tracker entry does not expect";
  endif;
  clear_stage(op);
  op.kind := S_LOOKUP;
  op.trk := e;
  op.line := trk[e].line;
  op.relook := true;
  trk[e].st := T_PIPE;
  clock(op);
end;

ruleset m : mshr_t do
  rule "clock with an install"
    install_due(m)
  ==>
  var op : stage_t;
  begin
    clear_stage(op);
    op.kind := S_INSTALL;
    op.mshr := m;
    op.line := mshr[m].line;
    mshr[m].install_out := true;
    clock(op);
  end;
endruleset;

ruleset x : line_t do
  rule "clock with a prefetch pass"
    BANK = BANK_C & prefetches < PREFETCHES & !retry_go()
    & (!build_pending | PREFETCH_RULE = 1)
  ==>
  var op : stage_t;
  begin
    prefetches := prefetches + 1;
    clear_stage(op);
    op.kind := S_PREFETCH;
    op.line := x;
    clock(op);
  end;
endruleset;

------------------------------------------------------------------------
-- Tracker

ruleset e : trk_t; o : op_t; x : line_t; s : slot_t do
  rule "tracker accepts a request"
    trk[e].st = T_FREE & requests < REQUESTS & !build_pending
    & (BANK = BANK_C ? o != OP_MAC_WRITE : o != OP_INC)
  ==>
  begin
    requests := requests + 1;
    trk[e].st := T_READY;
    trk[e].op := o;
    trk[e].line := x;
    trk[e].slot := s;
  end;
endruleset;

rule "start again"
  requests = REQUESTS & pipe_empty() & !hop.valid & !build_pending
  & forall e : trk_t do trk[e].st = T_FREE endforall
==>
begin
  reset_bank();
end;

------------------------------------------------------------------------
-- Fills, walks and write-backs

-- A bad fill in bank C is a replay that stays in DRAM until the line is
-- written, so every later fetch of the line fails as well.
ruleset m : mshr_t; good : boolean do
  rule "fill arrives"
    mshr[m].st = MS_FETCH
    & (good ? !replayed[mshr[m].line] : replayed[mshr[m].line] | bad_fills < BAD_FILLS)
  ==>
  var x : line_t;
  begin
    x := mshr[m].line;
    if mshr[m].epoch != epoch then
      error "a line fetched before a build or under the old internal key is checked after it";
    endif;
    if good then
      for s : slot_t do
        if !mshr[m].copy.vld[s] then
          assert dram[x][s] = committed[x][s] "fill brought an old value, so a counter or tag goes back";
          mshr[m].copy.val[s] := dram[x][s];
          mshr[m].copy.vld[s] := true;
        endif;
      endfor;
      mshr[m].st := MS_TRUSTED;
    else
      if !replayed[x] then
        bad_fills := bad_fills + 1;
        replayed[x] := true;
      endif;

      -- Requests on the retry list now will meet the held MSHR.
      if HOLD_RULE != 1 then
        mshr[m].retry_left := retry.n;
      endif;
      for i : pos_t do
        if i < retry.n then
          if trk[retry.q[i]].line = x then
            saw_fail[retry.q[i]] := true;
          endif;
        endif;
      endfor;
      cover "a failed fill is held for the retry list" retry.n > 0;
      cover "a failed fill is held for a request of its own line"
        exists i : pos_t do i < retry.n & trk[retry.q[i]].line = x endexists;

      if BANK = BANK_C then
        mshr[m].st := MS_FAILED;
      else
        -- A poisoned MAC fill merges nothing and installs the merged slots
        mshr[m].poisoned := true;
        mshr[m].st := MS_TRUSTED;
      endif;
    endif;
    if BANK = BANK_C then
      walk_released();
    endif;
  end;
endruleset;

ruleset b : wb_t do
  -- The write is posted: the entry is freed, and its list moves to the
  -- posted-write table until the B.
  rule "write-back sent"
    wb[b].st = WB_HELD
  ==>
  var x : line_t;
  begin
    x := wb[b].line;
    assert !posted[x].valid "two metadata writes of one line in flight";
    posted[x].valid := true;
    posted[x].copy := wb[b].copy;
    posted[x].list := wb[b].list;
    undefine wb[b];
    wb[b].st := WB_FREE;
  end;

  -- The entry stays for good, and integrity mode locks down.
  rule "eviction walk fails a second time"
    BANK = BANK_C & wb[b].st = WB_HELD & stuck < STUCK
  ==>
  begin
    stuck := stuck + 1;
    wb[b].st := WB_STUCK;
    if STUCK_RULE = 0 then
      for i : pos_t do
        if i < wb[b].list.n then
          answer(wb[b].list.q[i]);
        endif;
      endfor;
      list_clear(wb[b].list);
    endif;
  end;
endruleset;

ruleset x : line_t do
  rule "write-back response"
    posted[x].valid
  ==>
  begin
    cover "a write-back response hands its list back" posted[x].list.n > 0;
    for s : slot_t do
      if posted[x].copy.vld[s] then
        dram[x][s] := posted[x].copy.val[s];
      endif;
    endfor;
    replayed[x] := false;
    for i : pos_t do
      if i < posted[x].list.n then
        hand_back(posted[x].list.q[i]);
      endif;
    endfor;
    undefine posted[x];
    posted[x].valid := false;
  end;
endruleset;

------------------------------------------------------------------------
-- Region build or internal-key commit

-- Requested once every tracker entry has drained. No prefetch is issued
-- from then on.
rule "build requested"
  builds < BUILDS & !build_pending & forall e : trk_t do trk[e].st = T_FREE endforall
==>
begin
  builds := builds + 1;
  build_pending := true;
end;

function fetch_idle() : boolean;
begin
  return walks = 0 & forall m : mshr_t do mshr[m].st = MS_FREE endforall;
end;

-- The commit waits for every walk and MSHR, running eviction walks and
-- posted writes, then drops every line and starts the new tree.
rule "build commits"
  build_pending & pipe_empty() & !hop.valid & (fetch_idle() | PREFETCH_RULE = 1)
  & forall b : wb_t do wb[b].st = WB_FREE endforall
  & forall x : line_t do !posted[x].valid endforall
==>
begin
  undefine way;
  way.valid := false;
  for x : line_t do
    replayed[x] := false;
    for s : slot_t do
      dram[x][s] := 0;
      committed[x][s] := 0;
      for v : val_t do
        used[x][s][v] := false;
      endfor;
    endfor;
  endfor;
  epoch := !epoch;
  build_pending := false;
end;

------------------------------------------------------------------------
-- Properties

invariant "one on-chip copy of each metadata line"
  forall x : line_t do copies(x) <= 1 endforall;

invariant "no tracker entry on two lists"
  forall e : trk_t do lists_holding(e) <= 1 endforall;

invariant "every listed entry waits"
  forall e : trk_t do lists_holding(e) > 0 -> trk[e].st = T_LIST endforall;

invariant "every waiting entry is on a list"
  forall e : trk_t do trk[e].st = T_LIST -> lists_holding(e) = 1 endforall;

invariant "the retry list is sent again no more often than it is released"
  retry_due <= retry.n;

invariant "a line off chip is current in DRAM"
  forall x : line_t do
    (copies(x) = 0 & !posted[x].valid) -> forall s : slot_t do dram[x][s] = committed[x][s] endforall
  endforall;

invariant "a valid slot on chip holds the committed value"
  (way.valid -> forall s : slot_t do
     way.copy.vld[s] -> way.copy.val[s] = committed[way.line][s] endforall)
  & forall m : mshr_t do
      mshr[m].st = MS_TRUSTED -> forall s : slot_t do
        mshr[m].copy.vld[s] -> mshr[m].copy.val[s] = committed[mshr[m].line][s] endforall
    endforall
  & forall b : wb_t do
      wb[b].st != WB_FREE -> forall s : slot_t do
        wb[b].copy.vld[s] -> wb[b].copy.val[s] = committed[wb[b].line][s] endforall
    endforall
  & forall x : line_t do
      posted[x].valid -> forall s : slot_t do
        posted[x].copy.vld[s] -> posted[x].copy.val[s] = committed[x][s] endforall
    endforall;

liveness "every request is answered or handed back"
  CHECK_LIVENESS -> forall e : trk_t do trk[e].st = T_FREE endforall;

cover "a fill answers two requests in order"
  exists m : mshr_t do mshr[m].st = MS_TRUSTED & mshr[m].list.n >= 2 endexists;

cover "an install is held for a lookup between T and D"
  pipe_d.kind = S_INSTALL & mshr[pipe_d.mshr].list.n = 0
  & (lookup_of(pipe_t, pipe_d.line) | lookup_of(pipe_c, pipe_d.line));

cover "a lookup right behind an install sees the way"
  last.valid & last.way_write & lookup_of(pipe_t, last.way_line) & pipe_t.set_hit;

cover "the retry list is sent again"
  pipe_p.kind = S_LOOKUP & pipe_p.relook;

cover "a write-back entry has a list"
  exists b : wb_t do wb[b].st != WB_FREE & wb[b].list.n > 0 endexists;

cover "a prefetch starts a fetch"
  PREFETCHES = 0 | prefetch_seen[PF_FETCH];

cover "a prefetch is dropped"
  PREFETCHES = 0 | prefetch_seen[PF_DROP];

cover "a prefetch finds its line on chip"
  PREFETCHES = 0 | prefetch_seen[PF_FOUND];

cover "a prefetch pass is in the pipeline"
  PREFETCHES = 0 | pipe_d.kind = S_PREFETCH;

cover "a build is pending with a fetch in flight"
  BUILDS = 0 | (build_pending & !fetch_idle());

cover "a posted write has a list"
  exists x : line_t do posted[x].valid & posted[x].list.n > 0 endexists;

cover "an install is held for an append in flight"
  pipe_d.kind = S_INSTALL & mshr[pipe_d.mshr].list.n = 0 & hop.valid & hop.mshr = pipe_d.mshr;

cover "a lookup in C meets a write-validate install"
  BANK = BANK_C | (last.valid & last.write_validate & lookup_of(pipe_d, last.way_line));

cover "an eviction walk can fail with requests on its entry's list"
  BANK = BANK_M | STUCK = 0 | exists b : wb_t do
    wb[b].st = WB_HELD & wb[b].list.n > 0 & stuck < STUCK
  endexists;

cover "a victim with a lookup in C"
  last.valid & last.victim & lookup_of(pipe_d, last.victim_line);
