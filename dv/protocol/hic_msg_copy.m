-- ============================================================================
-- hic_msg_copy.m : copy migrations, commit, grace periods and drain
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes and test faults
-- ----------------------------------------------------------------------------

-- FAULT selects one deliberate test fault, 0 is the design as specified.
--   1  commit ignores the abort bit, dirty mask and source writes in flight
--   2  a source is freed at commit, with no grace period
--   3  a copy from a frame or far frame starts with no grace period
--   4  an entry whose write-back failed twice is dropped from the cache
--   5  FAR_DRAIN leaves the far-frame pool open
--   6  a line is copied while a source write to it is in flight

-- SCENARIO 1 runs demote and evacuate with metadata write-back errors,
-- SCENARIO 2 runs demote to far, promote from far and FAR_DRAIN.

const
  SCENARIO   : 1;
  FAULT      : 0;
  PAGES      : 2;
  LINES      : 2;
  SLOTS      : 2;
  VALUES     : 2;
  EVICTIONS  : 2;
  MAX_HOST   : 2;
  WB_ERRORS  : 2;
  FINAL_PASS : 2;

type
  page_t   : 0..PAGES-1;
  line_t   : 0..LINES-1;
  idx_t    : 0..SLOTS-1;
  value_t  : 0..VALUES-1;
  count_t  : 0..MAX_HOST;
  pass_t   : 0..FINAL_PASS;

  state_t  : enum { ST_ZERO, ST_NEAR, ST_COMP, ST_FAR };
  pool_t   : enum { PL_FRAME, PL_CHUNK, PL_FAR };
  res_t    : enum { RS_FREE, RS_USED, RS_ABSENT };
  kind_t   : enum { MK_DEMOTE, MK_DEMOTE_FAR, MK_PROMOTE_FAR, MK_EVACUATE };
  phase_t  : enum { LP_GRACE, LP_COPY, LP_PACK, LP_COMMIT };
  grace_t  : enum { GS_NEED, GS_IN };
  host_t   : enum { HS_IDLE, HS_HELD, HS_SENT, HS_DONE };
  wb_t     : enum { WB_IDLE, WB_SENT, WB_RETRY, WB_PINNED };
  drain_t  : enum { DR_IDLE, DR_WAIT, DR_WALK, DR_MOVE, DR_GRACE, DR_OFFLINE };

  line_data_t : array[line_t] of value_t;

  entry_t : record
    state  : state_t;
    index  : idx_t;
    incomp : boolean;
    failed : boolean;
  end;

  lock_t : record
    active : boolean;
    kind   : kind_t;
    phase  : phase_t;
    grace  : grace_t;
    dest   : idx_t;
    copied : array[line_t] of boolean;
    dirty  : array[line_t] of boolean;
    buffer : line_data_t;
    abort  : boolean;
    writes : count_t;
    pass   : pass_t;
    hold   : boolean;
  end;

  host_req_t : record
    status : host_t;
    write  : boolean;
    value  : value_t;
    pool   : pool_t;
    index  : idx_t;
    counted: boolean;
    old    : boolean;
    zero   : boolean;
  end;

  free_job_t : record
    active : boolean;
    pool   : pool_t;
    index  : idx_t;
    grace  : grace_t;
  end;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------

var
  memory     : array[pool_t] of array[idx_t] of line_data_t;
  resource   : array[pool_t] of array[idx_t] of res_t;
  cache      : array[page_t] of entry_t;
  cached     : array[page_t] of boolean;
  dirty_meta : array[page_t] of boolean;
  dram_entry : array[page_t] of entry_t;
  wb_state   : array[page_t] of wb_t;
  wb_copy    : array[page_t] of entry_t;
  wb_errors  : 0..WB_ERRORS;
  evictions  : 0..EVICTIONS;
  lock       : array[page_t] of lock_t;
  host       : array[page_t] of array[line_t] of host_req_t;
  golden     : array[page_t] of line_data_t;
  free_jobs  : array[0..1] of free_job_t;
  grace_open : boolean;
  started    : array[kind_t] of boolean;
  drain      : drain_t;
  drain_page : page_t;
  far_closed : boolean;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function pool_of(s : state_t) : pool_t;
begin
  switch s
  case ST_NEAR: return PL_FRAME;
  case ST_FAR:  return PL_FAR;
  else          return PL_CHUNK;
  endswitch;
end;

function holds(s : state_t) : boolean;
begin
  return s = ST_NEAR | s = ST_COMP | s = ST_FAR;
end;

function outstanding() : count_t;
var n : 0..PAGES*LINES;
begin
  n := 0;
  for p : page_t do
    for l : line_t do
      if host[p][l].status != HS_IDLE then n := n + 1; endif;
    end;
  end;
  if n > MAX_HOST then return MAX_HOST; endif;
  return n;
end;

-- a source write to the line counted by its lock and not yet complete
function line_written(p : page_t; l : line_t) : boolean;
begin
  if host[p][l].status = HS_IDLE then return false; endif;
  return host[p][l].counted;
end;

function fillable(p : page_t) : boolean;
begin
  return cached[p] | wb_state[p] = WB_IDLE;
end;

-- A miss waits for the page's own write-back, so a fill never reads a stale
-- DRAM entry.
procedure fill(p : page_t);
begin
  if !cached[p] then
    assert wb_state[p] = WB_IDLE "fill during write-back";
    cache[p] := dram_entry[p];
    cached[p] := true;
    dirty_meta[p] := false;
  endif;
end;

procedure set_entry(p : page_t; s : state_t; i : idx_t);
begin
  fill(p);
  cache[p].state := s;
  if s = ST_ZERO then undefine cache[p].index; else cache[p].index := i; endif;
  dirty_meta[p] := true;
end;

procedure release_resource(k : pool_t; i : idx_t);
begin
  assert resource[k][i] = RS_USED "free of a free location";
  resource[k][i] := RS_FREE;
  undefine memory[k][i];
end;

procedure free_after_grace(k : pool_t; i : idx_t);
var placed : boolean;
begin
  if FAULT = 2 then
    release_resource(k, i);
  else
    placed := false;
    for j : 0..1 do
      if !placed & !free_jobs[j].active then
        free_jobs[j].active := true;
        free_jobs[j].pool := k;
        free_jobs[j].index := i;
        free_jobs[j].grace := GS_NEED;
        placed := true;
      endif;
    end;
    assert placed "free job list full";
  endif;
end;

procedure unlock(p : page_t);
begin
  undefine lock[p];
  lock[p].active := false;
end;

procedure start_lock(p : page_t; k : kind_t; d : idx_t);
begin
  undefine lock[p];
  lock[p].active := true;
  lock[p].kind := k;
  lock[p].dest := d;
  lock[p].abort := false;
  lock[p].writes := 0;
  lock[p].pass := 0;
  lock[p].hold := false;
  for l : line_t do
    lock[p].copied[l] := false;
    lock[p].dirty[l] := false;
  end;
  if k = MK_EVACUATE | FAULT = 3 then
    lock[p].phase := LP_COPY;
  else
    lock[p].phase := LP_GRACE;
    lock[p].grace := GS_NEED;
  endif;
end;

function dest_pool(k : kind_t) : pool_t;
begin
  switch k
  case MK_DEMOTE, MK_EVACUATE: return PL_CHUNK;
  case MK_DEMOTE_FAR:          return PL_FAR;
  else                         return PL_FRAME;
  endswitch;
end;

function far_busy() : boolean;
begin
  return exists p : page_t do
    lock[p].active & (lock[p].kind = MK_DEMOTE_FAR | lock[p].kind = MK_PROMOTE_FAR)
  end;
end;

-- ----------------------------------------------------------------------------
-- Demand dispatch
-- ----------------------------------------------------------------------------

-- Dispatch is one bank pipeline operation, so it reads the entry and the lock
-- together.
procedure dispatch(p : page_t; l : line_t);
var e : entry_t;
begin
  fill(p);
  e := cache[p];
  alias h : host[p][l] do
  h.counted := false;
  h.old := false;
  h.zero := false;

  if e.failed then
    h.status := HS_DONE;
    h.zero := false;
    undefine h.pool;
    undefine h.index;
    return;
  endif;

  if lock[p].active then
    switch lock[p].kind
    case MK_EVACUATE:
      h.status := HS_HELD;
      return;
    case MK_DEMOTE:
      if h.write then lock[p].abort := true; endif;
    case MK_DEMOTE_FAR, MK_PROMOTE_FAR:
      if h.write then
        if lock[p].hold then
          h.status := HS_HELD;
          return;
        endif;
        lock[p].dirty[l] := true;
        lock[p].writes := lock[p].writes + 1;
        h.counted := true;
      endif;
    endswitch;
  endif;

  switch e.state
  case ST_ZERO:
    if h.write then error "write to a zero page in the copy model"; endif;
    h.status := HS_DONE;
    h.zero := true;
  case ST_COMP:
    if h.write then error "write to a compressed page in the copy model"; endif;
    h.status := HS_SENT;
    h.pool := PL_CHUNK;
    h.index := e.index;
  case ST_NEAR:
    h.status := HS_SENT;
    h.pool := PL_FRAME;
    h.index := e.index;
  case ST_FAR:
    assert drain != DR_OFFLINE "far access while the tier is offline";
    h.status := HS_SENT;
    h.pool := PL_FAR;
    h.index := e.index;
  endswitch;
  end;
end;

-- ----------------------------------------------------------------------------
-- Host requests
-- ----------------------------------------------------------------------------

ruleset p : page_t; l : line_t do

  rule "host read"
    host[p][l].status = HS_IDLE & outstanding() < MAX_HOST & fillable(p)
  ==>
  begin
    host[p][l].write := false;
    undefine host[p][l].value;
    dispatch(p, l);
  end;

  -- Writes to zero and compressed pages need a promote, which the promote
  -- model covers.
  rule "host write"
    host[p][l].status = HS_IDLE & outstanding() < MAX_HOST & fillable(p)
    & ((cached[p] & (cache[p].state = ST_NEAR | cache[p].state = ST_FAR))
       | (!cached[p] & (dram_entry[p].state = ST_NEAR | dram_entry[p].state = ST_FAR)))
  ==>
  begin
    host[p][l].write := true;
    host[p][l].value := (golden[p][l] + 1) % VALUES;
    golden[p][l] := host[p][l].value;
    dispatch(p, l);
    if host[p][l].status = HS_DONE & host[p][l].zero then
      error "write completed as a zero read";
    endif;
  end;

  rule "replay held request"
    host[p][l].status = HS_HELD & !lock[p].active & fillable(p)
  ==>
  begin
    dispatch(p, l);
  end;

  -- Two master ports and the DRAM controller reorder freely, so any sent
  -- access may be performed next.
  rule "perform demand access"
    host[p][l].status = HS_SENT
  ==>
  begin
    alias h : host[p][l] do
    assert resource[h.pool][h.index] = RS_USED "demand access to a free location";
    if h.write then
      memory[h.pool][h.index][l] := h.value;
    else
      assert !isundefined(memory[h.pool][h.index][l]) "read of unwritten data";
      assert memory[h.pool][h.index][l] = golden[p][l] "read returned stale data";
    endif;
    h.status := HS_DONE;
    end;
  end;

  rule "complete demand request"
    host[p][l].status = HS_DONE
  ==>
  begin
    alias h : host[p][l] do
    if h.zero then
      assert golden[p][l] = 0 "zero read of a written line";
    endif;
    if h.counted then
      assert lock[p].active "source write completes after the lock was released";
      lock[p].writes := lock[p].writes - 1;
    endif;
    undefine h;
    h.status := HS_IDLE;
    end;
  end;

end;

-- ----------------------------------------------------------------------------
-- Grace periods
-- ----------------------------------------------------------------------------

rule "grace begin"
  !grace_open
  & ((exists p : page_t do lock[p].active & lock[p].phase = LP_GRACE & lock[p].grace = GS_NEED end)
     | (exists j : 0..1 do free_jobs[j].active & free_jobs[j].grace = GS_NEED end)
     | drain = DR_GRACE)
==>
begin
  grace_open := true;
  for p : page_t do
    for l : line_t do
      if host[p][l].status = HS_SENT | host[p][l].status = HS_DONE then
        host[p][l].old := true;
      endif;
    end;
    if lock[p].active & lock[p].phase = LP_GRACE then lock[p].grace := GS_IN; endif;
  end;
  for j : 0..1 do
    if free_jobs[j].active then free_jobs[j].grace := GS_IN; endif;
  end;
end;

rule "grace end"
  grace_open
  & !(exists p : page_t do exists l : line_t do
        host[p][l].status != HS_IDLE & host[p][l].status != HS_HELD & host[p][l].old
      end end)
==>
begin
  grace_open := false;
  for p : page_t do
    for l : line_t do
      if host[p][l].status != HS_IDLE & host[p][l].status != HS_HELD then
        host[p][l].old := false;
      endif;
    end;
    if lock[p].active & lock[p].phase = LP_GRACE & lock[p].grace = GS_IN then
      lock[p].phase := LP_COPY;
      undefine lock[p].grace;
    endif;
  end;
  for j : 0..1 do
    if free_jobs[j].active & free_jobs[j].grace = GS_IN then
      release_resource(free_jobs[j].pool, free_jobs[j].index);
      undefine free_jobs[j];
      free_jobs[j].active := false;
    endif;
  end;
  if drain = DR_GRACE then
    drain := DR_OFFLINE;
  endif;
end;

-- ----------------------------------------------------------------------------
-- Lock acquisition
-- ----------------------------------------------------------------------------

ruleset p : page_t; d : idx_t do

  rule "start demote"
    SCENARIO = 1 & !started[MK_DEMOTE] & !lock[p].active & fillable(p) & resource[PL_CHUNK][d] = RS_FREE
    & ((cached[p] & cache[p].state = ST_NEAR & !cache[p].incomp & !cache[p].failed)
       | (!cached[p] & dram_entry[p].state = ST_NEAR & !dram_entry[p].incomp))
  ==>
  begin
    fill(p);
    started[MK_DEMOTE] := true;
    resource[PL_CHUNK][d] := RS_USED;
    start_lock(p, MK_DEMOTE, d);
  end;

  rule "start demote to far"
    SCENARIO = 2 & !started[MK_DEMOTE_FAR] & !lock[p].active & fillable(p) & resource[PL_FAR][d] = RS_FREE
    & (!far_closed | FAULT = 5) & drain != DR_OFFLINE
    & ((cached[p] & cache[p].state = ST_NEAR & !cache[p].failed)
       | (!cached[p] & dram_entry[p].state = ST_NEAR))
  ==>
  begin
    fill(p);
    started[MK_DEMOTE_FAR] := true;
    resource[PL_FAR][d] := RS_USED;
    start_lock(p, MK_DEMOTE_FAR, d);
  end;

  rule "start promote from far"
    SCENARIO = 2 & (!started[MK_PROMOTE_FAR] | (drain = DR_MOVE & drain_page = p))
    & !lock[p].active & fillable(p) & resource[PL_FRAME][d] = RS_FREE
    & ((cached[p] & cache[p].state = ST_FAR & !cache[p].failed)
       | (!cached[p] & dram_entry[p].state = ST_FAR))
  ==>
  begin
    fill(p);
    if !(drain = DR_MOVE & drain_page = p) then started[MK_PROMOTE_FAR] := true; endif;
    resource[PL_FRAME][d] := RS_USED;
    start_lock(p, MK_PROMOTE_FAR, d);
  end;

  rule "start evacuate"
    SCENARIO = 1 & !started[MK_EVACUATE] & !lock[p].active & fillable(p) & resource[PL_CHUNK][d] = RS_FREE
    & ((cached[p] & cache[p].state = ST_COMP & !cache[p].failed)
       | (!cached[p] & dram_entry[p].state = ST_COMP))
  ==>
  begin
    fill(p);
    started[MK_EVACUATE] := true;
    resource[PL_CHUNK][d] := RS_USED;
    start_lock(p, MK_EVACUATE, d);
  end;

end;

-- ----------------------------------------------------------------------------
-- Copy passes
-- ----------------------------------------------------------------------------

ruleset p : page_t; l : line_t do

  -- Every pass copies a line only once the source writes to it have
  -- completed, and the copy leaves the line clean.
  rule "copy line"
    lock[p].active & lock[p].phase = LP_COPY & !lock[p].copied[l] & fillable(p)
    & (!line_written(p, l) | FAULT = 6)
  ==>
  var src : entry_t;
  begin
    fill(p);
    src := cache[p];
    alias k : lock[p] do
    assert !isundefined(memory[pool_of(src.state)][src.index][l]) "copy of unwritten data";
    k.dirty[l] := false;
    switch k.kind
    case MK_DEMOTE, MK_EVACUATE:
      k.buffer[l] := memory[pool_of(src.state)][src.index][l];
    else
      memory[dest_pool(k.kind)][k.dest][l] := memory[pool_of(src.state)][src.index][l];
    endswitch;
    k.copied[l] := true;
    if forall m : line_t do k.copied[m] end then
      if k.kind = MK_DEMOTE | k.kind = MK_EVACUATE then
        k.phase := LP_PACK;
      else
        k.phase := LP_COMMIT;
      endif;
    endif;
    end;
  end;

end;

ruleset p : page_t do

  rule "write chunk"
    lock[p].active & lock[p].phase = LP_PACK
  ==>
  begin
    alias k : lock[p] do
    for l : line_t do
      memory[PL_CHUNK][k.dest][l] := k.buffer[l];
    end;
    k.phase := LP_COMMIT;
    end;
  end;

-- ----------------------------------------------------------------------------
-- Conditional commit
-- ----------------------------------------------------------------------------

  rule "commit"
    lock[p].active & lock[p].phase = LP_COMMIT & fillable(p)
  ==>
  var src : entry_t;
      again : boolean;
  begin
    fill(p);
    src := cache[p];
    alias k : lock[p] do
    switch k.kind

    case MK_DEMOTE:
      if k.abort & FAULT != 1 then
        release_resource(PL_CHUNK, k.dest);
      elsif forall l : line_t do k.buffer[l] = 0 end then
        release_resource(PL_CHUNK, k.dest);
        set_entry(p, ST_ZERO, 0);
        free_after_grace(PL_FRAME, src.index);
      else
        set_entry(p, ST_COMP, k.dest);
        free_after_grace(PL_FRAME, src.index);
      endif;
      unlock(p);

    case MK_EVACUATE:
      set_entry(p, ST_COMP, k.dest);
      free_after_grace(PL_CHUNK, src.index);
      unlock(p);

    else
      again := (exists l : line_t do k.dirty[l] end) | k.writes > 0;
      if again & FAULT != 1 then
        assert k.pass < FINAL_PASS "commit cancelled after the final pass";
        k.pass := k.pass + 1;
        if k.pass = FINAL_PASS then k.hold := true; endif;
        for l : line_t do k.copied[l] := !k.dirty[l]; end;
        k.phase := LP_COPY;
      elsif k.kind = MK_DEMOTE_FAR & drain != DR_IDLE & FAULT != 5 then
        release_resource(PL_FAR, k.dest);
        cache[p].incomp := true;
        dirty_meta[p] := true;
        unlock(p);
      elsif k.kind = MK_DEMOTE_FAR then
        set_entry(p, ST_FAR, k.dest);
        free_after_grace(PL_FRAME, src.index);
        unlock(p);
      else
        set_entry(p, ST_NEAR, k.dest);
        free_after_grace(PL_FAR, src.index);
        unlock(p);
      endif;
    endswitch;
    end;
  end;

  rule "compressor finds page incompressible"
    lock[p].active & lock[p].kind = MK_DEMOTE & lock[p].phase = LP_PACK & fillable(p)
  ==>
  begin
    release_resource(PL_CHUNK, lock[p].dest);
    fill(p);
    cache[p].incomp := true;
    dirty_meta[p] := true;
    unlock(p);
  end;

-- ----------------------------------------------------------------------------
-- Metadata write-back
-- ----------------------------------------------------------------------------

  rule "evict entry"
    cached[p] & dirty_meta[p] & wb_state[p] = WB_IDLE & !cache[p].failed & evictions > 0
    & SCENARIO = 1
  ==>
  begin
    evictions := evictions - 1;
    if dirty_meta[p] then
      wb_copy[p] := cache[p];
      wb_state[p] := WB_SENT;
    endif;
    undefine cache[p];
    cached[p] := false;
    dirty_meta[p] := false;
  end;

  rule "write-back completes"
    (wb_state[p] = WB_SENT | wb_state[p] = WB_RETRY | wb_state[p] = WB_PINNED)
  ==>
  begin
    if wb_state[p] = WB_PINNED then
      dram_entry[p] := cache[p];
      dirty_meta[p] := false;
    else
      dram_entry[p] := wb_copy[p];
    endif;
    undefine wb_copy[p];
    wb_state[p] := WB_IDLE;
  end;

  -- After the retry fails the entry returns to the cache in the error state,
  -- pinned, because DRAM still names locations that may have been reused.
  rule "write-back answers SLVERR"
    (wb_state[p] = WB_SENT | wb_state[p] = WB_RETRY) & wb_errors > 0
  ==>
  begin
    wb_errors := wb_errors - 1;
    if wb_state[p] = WB_SENT then
      wb_state[p] := WB_RETRY;
    elsif FAULT = 4 then
      undefine wb_copy[p];
      wb_state[p] := WB_IDLE;
    else
      assert !cached[p] "pinned entry already cached";
      cache[p] := wb_copy[p];
      cache[p].failed := true;
      cached[p] := true;
      dirty_meta[p] := true;
      undefine wb_copy[p];
      wb_state[p] := WB_PINNED;
    endif;
  end;

end;

-- ----------------------------------------------------------------------------
-- Far drain
-- ----------------------------------------------------------------------------

rule "drain start"
  SCENARIO = 2 & drain = DR_IDLE
==>
begin
  if FAULT != 5 then far_closed := true; endif;
  drain := DR_WAIT;
end;

rule "drain waits for far migrations"
  drain = DR_WAIT & !far_busy()
==>
begin
  drain := DR_WALK;
  drain_page := 0;
end;

-- The walker reads the entry only as a hint, the move re-reads it under
-- the lock.
rule "drain walk"
  drain = DR_WALK
==>
var e : entry_t;
begin
  if cached[drain_page] then e := cache[drain_page]; else e := dram_entry[drain_page]; endif;
  if wb_state[drain_page] != WB_IDLE & !cached[drain_page] then e := wb_copy[drain_page]; endif;
  if e.state = ST_FAR & !e.failed then
    drain := DR_MOVE;
  elsif drain_page = PAGES - 1 then
    drain := DR_GRACE;
  else
    drain_page := drain_page + 1;
  endif;
end;

rule "drain move done"
  drain = DR_MOVE & !lock[drain_page].active & fillable(drain_page)
  & ((cached[drain_page] & cache[drain_page].state != ST_FAR)
     | (!cached[drain_page] & dram_entry[drain_page].state != ST_FAR))
==>
begin
  if drain_page = PAGES - 1 then
    drain := DR_GRACE;
  else
    drain := DR_WALK;
    drain_page := drain_page + 1;
  endif;
end;

-- ----------------------------------------------------------------------------
-- Start state
-- ----------------------------------------------------------------------------

startstate
begin
  undefine memory;
  undefine cache;
  undefine dram_entry;
  undefine wb_copy;
  undefine lock;
  undefine host;
  undefine free_jobs;
  undefine drain_page;

  for k : pool_t do
    for i : idx_t do
      resource[k][i] := RS_FREE;
    end;
  end;
  resource[PL_FAR][1] := RS_ABSENT;

  -- page 0 near in frame 0, page 1 compressed in chunk 0
  dram_entry[0].state := ST_NEAR;
  dram_entry[0].index := 0;
  dram_entry[0].incomp := false;
  dram_entry[0].failed := false;
  resource[PL_FRAME][0] := RS_USED;
  memory[PL_FRAME][0][0] := 1;
  memory[PL_FRAME][0][1] := 0;
  golden[0][0] := 1;
  golden[0][1] := 0;

  dram_entry[1].state := ST_COMP;
  dram_entry[1].index := 0;
  dram_entry[1].incomp := false;
  dram_entry[1].failed := false;
  resource[PL_CHUNK][0] := RS_USED;
  memory[PL_CHUNK][0][0] := 1;
  memory[PL_CHUNK][0][1] := 1;
  golden[1][0] := 1;
  golden[1][1] := 1;

  for p : page_t do
    cached[p] := false;
    dirty_meta[p] := false;
    wb_state[p] := WB_IDLE;
    lock[p].active := false;
    for l : line_t do
      host[p][l].status := HS_IDLE;
    end;
  end;
  for j : 0..1 do
    free_jobs[j].active := false;
  end;
  for k : kind_t do
    started[k] := false;
  end;
  wb_errors := WB_ERRORS;
  evictions := EVICTIONS;
  grace_open := false;
  drain := DR_IDLE;
  far_closed := false;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

function current(p : page_t) : entry_t;
begin
  if cached[p] then return cache[p]; endif;
  if wb_state[p] != WB_IDLE then return wb_copy[p]; endif;
  return dram_entry[p];
end;

function ownership_ok() : boolean;
var n : array[pool_t] of array[idx_t] of 0..4;
    e : entry_t;
begin
  for k : pool_t do for i : idx_t do n[k][i] := 0; end; end;
  for p : page_t do
    e := current(p);
    if holds(e.state) then
      n[pool_of(e.state)][e.index] := n[pool_of(e.state)][e.index] + 1;
    endif;
    if lock[p].active then
      n[dest_pool(lock[p].kind)][lock[p].dest] := n[dest_pool(lock[p].kind)][lock[p].dest] + 1;
    endif;
  end;
  for j : 0..1 do
    if free_jobs[j].active then
      n[free_jobs[j].pool][free_jobs[j].index] := n[free_jobs[j].pool][free_jobs[j].index] + 1;
    endif;
  end;
  for k : pool_t do for i : idx_t do
    if resource[k][i] = RS_USED & n[k][i] != 1 then return false; endif;
    if resource[k][i] != RS_USED & n[k][i] != 0 then return false; endif;
  end; end;
  return true;
end;

invariant "every location has one owner or is free"
  ownership_ok();

function page_holds_writes(p : page_t) : boolean;
var e : entry_t;
begin
  e := current(p);
  if lock[p].active | e.failed then return true; endif;
  for l : line_t do
    if host[p][l].status != HS_IDLE & (host[p][l].status != HS_HELD | host[p][l].write) then
      return true;
    endif;
  end;
  for l : line_t do
    if e.state = ST_ZERO & golden[p][l] != 0 then return false; endif;
    if holds(e.state) then
      if isundefined(memory[pool_of(e.state)][e.index][l]) then return false; endif;
      if memory[pool_of(e.state)][e.index][l] != golden[p][l] then return false; endif;
    endif;
  end;
  return true;
end;

function far_pages() : boolean;
var e : entry_t;
begin
  for p : page_t do
    e := current(p);
    if e.state = ST_FAR & !e.failed then return true; endif;
  end;
  return false;
end;

invariant "a page that is not moving holds its last writes"
  forall p : page_t do page_holds_writes(p) end;

invariant "no far page once the tier is offline"
  drain = DR_OFFLINE -> !far_pages();

liveness "every migration and request ends"
  (forall p : page_t do !lock[p].active end)
  & (forall j : 0..1 do !free_jobs[j].active end)
  & (forall p : page_t do forall l : line_t do host[p][l].status = HS_IDLE end end)
  & (drain = DR_IDLE | drain = DR_OFFLINE);
