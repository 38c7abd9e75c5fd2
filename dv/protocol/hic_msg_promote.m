-- ============================================================================
-- hic_msg_promote.m : promotes, redirects and pool resize
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes and test faults
-- ----------------------------------------------------------------------------

-- FAULT selects one deliberate test fault, 0 is the design as specified.
--   1  a partial-strobe write is redirected before its line is in the frame
--   2  a promote outside the frame bound aborts even after a redirected write
--   3  a failed chunk read aborts the promote even after a redirected write
--   4  an aborted promote frees its frame with no grace period
--   5  a resize walks without waiting for migrations that allocated before it
--   6  a resize frees moved sources and hands the space over at once
--   7  a resize walk passes over a page in the error state

-- SCENARIO 1 runs promotes with chunk read and frame write errors, SCENARIO 2
-- runs promotes under a pool shrink and SCENARIO 3 with errors under a grow.

const
  SCENARIO   : 1;
  FAULT      : 0;
  PAGES      : 2;
  LINES      : 2;
  HALVES     : 2;
  MAX_HOST   : 2;
  IO_ERRORS  : 2;

  -- location B is chunk 2 below the pool limit and frame 0 above it
  LOC_B      : 0;
  LOC_F1     : 1;
  LOC_C0     : 2;
  LOC_C1     : 3;

type
  page_t   : 0..PAGES-1;
  line_t   : 0..LINES-1;
  half_t   : 0..HALVES-1;
  loc_t    : 0..3;
  bit_t    : 0..1;
  line_data_t : array[half_t] of bit_t;

  state_t  : enum { ST_ZERO, ST_NEAR, ST_COMP };
  res_t    : enum { RS_FREE, RS_USED };
  kind_t   : enum { MK_PROMOTE, MK_RELOCATE };
  copy_t   : enum { LS_NONE, LS_SENT, LS_DONE, LS_DROPPED };
  grace_t  : enum { GS_NEED, GS_IN };
  host_t   : enum { HS_IDLE, HS_HELD, HS_FWD, HS_SENT, HS_DONE };
  dir_t    : enum { RZ_SHRINK, RZ_GROW, RZ_DONE };
  rphase_t : enum { RP_IDLE, RP_WAIT, RP_WALK, RP_MOVE, RP_GRACE };

  entry_t : record
    state  : state_t;
    loc    : loc_t;
    failed : boolean;
  end;

  lock_t : record
    active     : boolean;
    kind       : kind_t;
    zero       : boolean;
    dest       : loc_t;
    produced   : array[line_t] of boolean;
    copy       : array[line_t] of copy_t;
    buffer     : array[line_t] of line_data_t;
    redirected : boolean;
    retried    : boolean;
    early      : boolean;
    waiting    : boolean;
    grace      : grace_t;
  end;

  host_req_t : record
    status : host_t;
    write  : boolean;
    full   : boolean;
    value  : line_data_t;
    loc    : loc_t;
    old    : boolean;
    zero   : boolean;
    failed : boolean;
  end;

  free_job_t : record
    active : boolean;
    loc    : loc_t;
    grace  : grace_t;
  end;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------

var
  memory     : array[loc_t] of array[line_t] of line_data_t;
  resource   : array[loc_t] of res_t;
  entry      : array[page_t] of entry_t;
  lock       : array[page_t] of lock_t;
  host       : array[page_t] of array[line_t] of host_req_t;
  golden     : array[page_t] of array[line_t] of line_data_t;
  free_jobs  : array[0..1] of free_job_t;
  grace_open : boolean;
  io_errors  : 0..IO_ERRORS;
  frame_has_b: boolean;
  chunk_has_b: boolean;
  rz_dir     : dir_t;
  rz_phase   : rphase_t;
  rz_page    : page_t;
  rz_grace   : grace_t;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function outstanding() : 0..PAGES*LINES;
var n : 0..PAGES*LINES;
begin
  n := 0;
  for p : page_t do for l : line_t do
    if host[p][l].status != HS_IDLE then n := n + 1; endif;
  end; end;
  return n;
end;

function frame_ok(d : loc_t) : boolean;
begin
  return resource[d] = RS_FREE & (d = LOC_F1 | (d = LOC_B & frame_has_b));
end;

function chunk_ok(d : loc_t) : boolean;
begin
  return resource[d] = RS_FREE & (d = LOC_C0 | d = LOC_C1 | (d = LOC_B & chunk_has_b));
end;

function is_zero(v : line_data_t) : boolean;
begin
  return forall h : half_t do v[h] = 0 end;
end;

procedure release_resource(d : loc_t);
begin
  assert resource[d] = RS_USED "free of a free location";
  resource[d] := RS_FREE;
  undefine memory[d];
end;

procedure free_after_grace(d : loc_t);
var placed : boolean;
begin
  placed := false;
  for j : 0..1 do
    if !placed & !free_jobs[j].active then
      free_jobs[j].active := true;
      free_jobs[j].loc := d;
      free_jobs[j].grace := GS_NEED;
      placed := true;
    endif;
  end;
  assert placed "free job list full";
end;

procedure unlock(p : page_t);
begin
  undefine lock[p];
  lock[p].active := false;
end;

procedure start_promote(p : page_t; d : loc_t; from_zero : boolean);
begin
  resource[d] := RS_USED;
  undefine lock[p];
  lock[p].active := true;
  lock[p].kind := MK_PROMOTE;
  lock[p].zero := from_zero;
  lock[p].dest := d;
  lock[p].redirected := false;
  lock[p].retried := false;
  lock[p].early := false;
  lock[p].waiting := false;
  for l : line_t do
    lock[p].copy[l] := LS_NONE;
    lock[p].produced[l] := from_zero;
    if from_zero then
      for h : half_t do lock[p].buffer[l][h] := 0; end;
    endif;
  end;
end;

procedure send(p : page_t; l : line_t; d : loc_t);
begin
  host[p][l].status := HS_SENT;
  host[p][l].loc := d;
end;

-- ----------------------------------------------------------------------------
-- Demand dispatch
-- ----------------------------------------------------------------------------

-- Returns with the request sent, held, waiting on the decompressor or done.
-- A write updates the reference copy only once it is bound to a location.
procedure accept_write(p : page_t; l : line_t);
begin
  for h : half_t do
    if h = 0 | host[p][l].full then
      golden[p][l][h] := host[p][l].value[h];
    endif;
  end;
end;

procedure dispatch_locked(p : page_t; l : line_t);
begin
  alias h : host[p][l]; k : lock[p] do
  if k.kind = MK_RELOCATE then
    h.status := HS_HELD;
    return;
  endif;

  if h.write then
    switch k.copy[l]
    case LS_DONE, LS_DROPPED:
      k.redirected := true;
      send(p, l, k.dest);
    case LS_SENT:
      h.status := HS_HELD;
    case LS_NONE:
      -- A partial write needs the copied bytes under it in the frame first.
      if h.full | FAULT = 1 then
        k.copy[l] := LS_DROPPED;
        k.redirected := true;
        send(p, l, k.dest);
      else
        h.status := HS_HELD;
      endif;
    endswitch;
  else
    switch k.copy[l]
    case LS_DONE, LS_DROPPED:
      send(p, l, k.dest);
    else
      if k.zero then
        h.status := HS_DONE;
        h.zero := true;
      else
        h.status := HS_HELD;
      endif;
    endswitch;
  endif;
  end;
end;

-- With no free frame the write is answered SLVERR after the allocation
-- timeout and writes nothing.
procedure promote_for_write(p : page_t; l : line_t);
var d : loc_t;
    found : boolean;
begin
  found := false;
  for c : loc_t do
    if !found & frame_ok(c) then d := c; found := true; endif;
  end;
  if found then
    start_promote(p, d, entry[p].state = ST_ZERO);
    dispatch_locked(p, l);
  else
    host[p][l].status := HS_DONE;
    host[p][l].failed := true;
  endif;
end;

procedure dispatch(p : page_t; l : line_t);
begin
  alias h : host[p][l]; e : entry[p] do
  h.old := false;
  h.zero := false;
  h.failed := false;

  if e.failed then
    h.status := HS_DONE;
    h.failed := true;
    return;
  endif;

  if lock[p].active then
    dispatch_locked(p, l);
  else
    switch e.state
    case ST_NEAR:
      send(p, l, e.loc);
    case ST_ZERO, ST_COMP:
      if h.write then
        promote_for_write(p, l);
      elsif e.state = ST_ZERO then
        h.status := HS_DONE;
        h.zero := true;
      else
        send(p, l, e.loc);
      endif;
    endswitch;
  endif;

  if h.write & h.status != HS_HELD & !h.failed then accept_write(p, l); endif;
  end;
end;

-- ----------------------------------------------------------------------------
-- Host requests
-- ----------------------------------------------------------------------------

-- The resize scenarios drive full-line accesses to line 0 only.
function traffic(l : line_t) : boolean;
begin
  return SCENARIO = 1 | l = 0;
end;

function held_now(p : page_t; l : line_t) : boolean;
begin
  if !lock[p].active then return false; endif;
  alias h : host[p][l]; k : lock[p] do
  if k.kind = MK_RELOCATE then return true; endif;
  if h.write then
    return k.copy[l] = LS_SENT | (k.copy[l] = LS_NONE & !h.full & FAULT != 1);
  endif;
  return !k.zero & (k.copy[l] = LS_NONE | k.copy[l] = LS_SENT);
  end;
end;

ruleset p : page_t; l : line_t do

  -- A compressed page that is not promoted is read by a decompress-only job.
  rule "host read"
    host[p][l].status = HS_IDLE & outstanding() < MAX_HOST & traffic(l)
  ==>
  begin
    host[p][l].write := false;
    undefine host[p][l].value;
    undefine host[p][l].full;
    dispatch(p, l);
  end;

  ruleset full : boolean do
    rule "host write"
      host[p][l].status = HS_IDLE & outstanding() < MAX_HOST & traffic(l)
      & (full | SCENARIO = 1)
    ==>
    begin
      alias h : host[p][l] do
      h.write := true;
      h.full := full;
      for x : half_t do
        if x = 0 | full then
          h.value[x] := 1 - golden[p][l][x];
        else
          h.value[x] := golden[p][l][x];
        endif;
      end;
      dispatch(p, l);
      end;
    end;
  end;

  ruleset d : loc_t do
    rule "host read starts a promote"
      host[p][l].status = HS_IDLE & outstanding() < MAX_HOST & traffic(l)
      & !lock[p].active & !entry[p].failed & entry[p].state = ST_COMP & frame_ok(d)
    ==>
    begin
      host[p][l].write := false;
      undefine host[p][l].value;
      undefine host[p][l].full;
      host[p][l].old := false;
      host[p][l].zero := false;
      host[p][l].failed := false;
      start_promote(p, d, false);
      host[p][l].status := HS_FWD;
    end;
  end;

  rule "replay held request"
    host[p][l].status = HS_HELD & !held_now(p, l)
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
    assert resource[h.loc] = RS_USED "demand access to a free location";
    if h.write then
      for x : half_t do
        if x = 0 | h.full then memory[h.loc][l][x] := h.value[x]; endif;
      end;
    else
      for x : half_t do
        assert !isundefined(memory[h.loc][l][x]) "read of unwritten data";
        assert memory[h.loc][l][x] = golden[p][l][x] "read returned stale data";
      end;
    endif;
    h.status := HS_DONE;
    end;
  end;

  rule "complete demand request"
    host[p][l].status = HS_DONE
  ==>
  begin
    alias h : host[p][l] do
    if !h.failed & h.zero then
      assert is_zero(golden[p][l]) "zero read of a written line";
    endif;
    undefine h;
    h.status := HS_IDLE;
    end;
  end;

end;

-- ----------------------------------------------------------------------------
-- Promote
-- ----------------------------------------------------------------------------

procedure fail_promote(p : page_t);
var src : loc_t;
begin
  alias k : lock[p] do
  for l : line_t do
    if host[p][l].status = HS_FWD then
      host[p][l].status := HS_DONE;
      host[p][l].failed := true;
    endif;
  end;
  -- The page keeps no old data once a write has been redirected, so it is
  -- committed in the error state and keeps the frame until INIT.
  if k.redirected & FAULT != 3 then
    if entry[p].state = ST_COMP then free_after_grace(entry[p].loc); endif;
    entry[p].state := ST_NEAR;
    entry[p].loc := k.dest;
    entry[p].failed := true;
  elsif FAULT = 4 then
    release_resource(k.dest);
  else
    free_after_grace(k.dest);
  endif;
  unlock(p);
  end;
end;

ruleset p : page_t; l : line_t do

  rule "decompressor produces line"
    lock[p].active & lock[p].kind = MK_PROMOTE & !lock[p].zero & !lock[p].produced[l]
    & (l = 0 | lock[p].produced[0])
  ==>
  begin
    alias k : lock[p] do
    assert entry[p].state = ST_COMP "promote of a page that is not compressed";
    k.buffer[l] := memory[entry[p].loc][l];
    k.produced[l] := true;
    if host[p][l].status = HS_FWD then
      for x : half_t do
        assert k.buffer[l][x] = golden[p][l][x] "forwarded line is stale";
      end;
      host[p][l].status := HS_DONE;
    endif;
    end;
  end;

  rule "chunk read fails"
    lock[p].active & lock[p].kind = MK_PROMOTE & !lock[p].zero & !lock[p].produced[l]
    & (l = 0 | lock[p].produced[0]) & io_errors > 0
  ==>
  begin
    io_errors := io_errors - 1;
    if lock[p].retried then
      fail_promote(p);
    else
      lock[p].retried := true;
    endif;
  end;

  rule "copy write sent"
    lock[p].active & lock[p].kind = MK_PROMOTE & lock[p].produced[l]
    & lock[p].copy[l] = LS_NONE
  ==>
  begin
    lock[p].copy[l] := LS_SENT;
  end;

  rule "copy write performed"
    lock[p].active & lock[p].kind = MK_PROMOTE & lock[p].copy[l] = LS_SENT
  ==>
  begin
    memory[lock[p].dest][l] := lock[p].buffer[l];
    lock[p].copy[l] := LS_DONE;
  end;

  rule "copy write fails"
    lock[p].active & lock[p].kind = MK_PROMOTE & lock[p].copy[l] = LS_SENT & io_errors > 0
  ==>
  begin
    io_errors := io_errors - 1;
    if lock[p].retried then
      fail_promote(p);
    else
      lock[p].retried := true;
      lock[p].copy[l] := LS_NONE;
    endif;
  end;

end;

ruleset p : page_t do

  -- A promote outside the frame bound is aborted only while the page still
  -- holds its newest data in the chunks.
  rule "promote commit"
    lock[p].active & lock[p].kind = MK_PROMOTE
    & forall l : line_t do lock[p].copy[l] = LS_DONE | lock[p].copy[l] = LS_DROPPED end
  ==>
  begin
    alias k : lock[p] do
    if k.dest = LOC_B & !frame_has_b & (!k.redirected | FAULT = 2) then
      free_after_grace(k.dest);
    else
      if entry[p].state = ST_COMP then free_after_grace(entry[p].loc); endif;
      entry[p].state := ST_NEAR;
      entry[p].loc := k.dest;
    endif;
    unlock(p);
    end;
  end;

  rule "relocate copy"
    lock[p].active & lock[p].kind = MK_RELOCATE & !lock[p].waiting
  ==>
  begin
    memory[lock[p].dest] := memory[entry[p].loc];
    if FAULT = 6 then
      release_resource(entry[p].loc);
    else
      free_after_grace(entry[p].loc);
    endif;
    entry[p].loc := lock[p].dest;
    unlock(p);
  end;

end;

-- ----------------------------------------------------------------------------
-- Grace periods
-- ----------------------------------------------------------------------------

rule "grace begin"
  !grace_open
  & ((exists j : 0..1 do free_jobs[j].active & free_jobs[j].grace = GS_NEED end)
     | (rz_phase = RP_GRACE & rz_grace = GS_NEED)
     | (exists p : page_t do lock[p].active & lock[p].waiting end))
==>
begin
  grace_open := true;
  for p : page_t do for l : line_t do
    if host[p][l].status = HS_SENT | host[p][l].status = HS_DONE then
      host[p][l].old := true;
    endif;
  end; end;
  for j : 0..1 do
    if free_jobs[j].active then free_jobs[j].grace := GS_IN; endif;
  end;
  if rz_phase = RP_GRACE then rz_grace := GS_IN; endif;
  for p : page_t do
    if lock[p].active & lock[p].waiting then lock[p].grace := GS_IN; endif;
  end;
end;

rule "grace end"
  grace_open
  & !(exists p : page_t do exists l : line_t do
        (host[p][l].status = HS_SENT | host[p][l].status = HS_DONE) & host[p][l].old
      end end)
==>
begin
  grace_open := false;
  for p : page_t do
    if lock[p].active & lock[p].waiting & lock[p].grace = GS_IN then
      lock[p].waiting := false;
    endif;
  end;
  for j : 0..1 do
    if free_jobs[j].active & free_jobs[j].grace = GS_IN then
      release_resource(free_jobs[j].loc);
      undefine free_jobs[j];
      free_jobs[j].active := false;
    endif;
  end;
  if rz_phase = RP_GRACE & rz_grace = GS_IN then
    undefine rz_grace;
    rz_phase := RP_IDLE;
    if rz_dir = RZ_SHRINK then
      assert resource[LOC_B] = RS_FREE "shrink hands over a used location";
      frame_has_b := true;
      rz_dir := RZ_DONE;
    else
      assert resource[LOC_B] = RS_FREE "grow hands over a used location";
      chunk_has_b := true;
      rz_dir := RZ_DONE;
    endif;
  endif;
end;

-- ----------------------------------------------------------------------------
-- Resize
-- ----------------------------------------------------------------------------

rule "resize fences the shrinking side"
  SCENARIO != 1 & rz_dir != RZ_DONE & rz_phase = RP_IDLE
==>
begin
  if rz_dir = RZ_SHRINK then chunk_has_b := false; else frame_has_b := false; endif;
  for p : page_t do
    if lock[p].active then lock[p].early := true; endif;
  end;
  rz_phase := RP_WAIT;
end;

rule "resize waits for earlier migrations"
  rz_phase = RP_WAIT
  & (FAULT = 5 | forall p : page_t do !lock[p].active | !lock[p].early end)
==>
begin
  rz_phase := RP_WALK;
  rz_page := 0;
end;

function holds_b(p : page_t) : boolean;
begin
  if entry[p].state = ST_ZERO | entry[p].loc != LOC_B then return false; endif;
  if rz_dir = RZ_SHRINK then return entry[p].state = ST_COMP; endif;
  return entry[p].state = ST_NEAR;
end;

procedure walk_next();
begin
  if rz_page = PAGES - 1 then
    if FAULT = 6 then
      rz_phase := RP_IDLE;
      if rz_dir = RZ_SHRINK then
        frame_has_b := true;
        rz_dir := RZ_DONE;
      else
        chunk_has_b := true;
        rz_dir := RZ_DONE;
      endif;
    else
      rz_phase := RP_GRACE;
      rz_grace := GS_NEED;
    endif;
  else
    rz_page := rz_page + 1;
    rz_phase := RP_WALK;
  endif;
end;

-- Status NO_SPACE or ERROR ends the command with the limit unchanged.
procedure lift_fence();
begin
  if rz_dir = RZ_SHRINK then
    chunk_has_b := true;
    rz_dir := RZ_DONE;
  else
    frame_has_b := true;
    rz_dir := RZ_DONE;
  endif;
  rz_phase := RP_IDLE;
end;

-- The walker's read is a hint, the move re-reads the entry under the lock.
rule "resize walk"
  rz_phase = RP_WALK
==>
begin
  if holds_b(rz_page) then rz_phase := RP_MOVE; else walk_next(); endif;
end;

rule "resize move"
  rz_phase = RP_MOVE & !lock[rz_page].active
==>
var d : loc_t;
    found : boolean;
begin
  if !holds_b(rz_page) then
    walk_next();
  elsif entry[rz_page].failed then
    -- A page in the error state cannot be moved, so the command completes
    -- with status ERROR, the fence is lifted and the limit stays.
    if FAULT = 7 then walk_next(); else lift_fence(); endif;
  else
    found := false;
    for c : loc_t do
      if !found then
        if (rz_dir = RZ_SHRINK & chunk_ok(c)) | (rz_dir = RZ_GROW & frame_ok(c)) then
          d := c;
          found := true;
        endif;
      endif;
    end;
    if found then
      resource[d] := RS_USED;
      undefine lock[rz_page];
      lock[rz_page].active := true;
      lock[rz_page].kind := MK_RELOCATE;
      lock[rz_page].dest := d;
      lock[rz_page].early := false;
      -- a frame source waits out writes dispatched before the lock
      lock[rz_page].waiting := entry[rz_page].state = ST_NEAR & FAULT != 6;
      lock[rz_page].grace := GS_NEED;
    else
      lift_fence();
    endif;
  endif;
end;

-- ----------------------------------------------------------------------------
-- Start state
-- ----------------------------------------------------------------------------

startstate
var start : loc_t;
begin
  undefine memory;
  undefine lock;
  undefine host;
  undefine free_jobs;
  undefine golden;
  undefine rz_page;
  undefine rz_grace;

  for d : loc_t do resource[d] := RS_FREE; end;

  -- page 0 compressed, in location B for a shrink, page 1 zero
  if SCENARIO = 3 then start := LOC_C0; else start := LOC_B; endif;
  entry[0].state := ST_COMP;
  entry[0].loc := start;
  entry[0].failed := false;
  resource[start] := RS_USED;
  memory[start][0][0] := 1;
  memory[start][0][1] := 0;
  memory[start][1][0] := 0;
  memory[start][1][1] := 1;
  golden[0] := memory[start];

  entry[1].state := ST_ZERO;
  undefine entry[1].loc;
  entry[1].failed := false;
  for l : line_t do for x : half_t do golden[1][l][x] := 0; end; end;

  for p : page_t do
    lock[p].active := false;
    for l : line_t do host[p][l].status := HS_IDLE; end;
  end;
  for j : 0..1 do free_jobs[j].active := false; end;
  grace_open := false;
  if SCENARIO = 2 then io_errors := 0; else io_errors := IO_ERRORS; endif;
  chunk_has_b := SCENARIO != 3;
  frame_has_b := SCENARIO = 3;
  if SCENARIO = 3 then rz_dir := RZ_GROW; else rz_dir := RZ_SHRINK; endif;
  rz_phase := RP_IDLE;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

function ownership_ok() : boolean;
var n : array[loc_t] of 0..6;
begin
  for d : loc_t do n[d] := 0; end;
  for p : page_t do
    if entry[p].state != ST_ZERO then n[entry[p].loc] := n[entry[p].loc] + 1; endif;
    if lock[p].active then n[lock[p].dest] := n[lock[p].dest] + 1; endif;
  end;
  for j : 0..1 do
    if free_jobs[j].active then n[free_jobs[j].loc] := n[free_jobs[j].loc] + 1; endif;
  end;
  for d : loc_t do
    if resource[d] = RS_USED & n[d] != 1 then return false; endif;
    if resource[d] = RS_FREE & n[d] != 0 then return false; endif;
  end;
  return true;
end;

function page_holds_writes(p : page_t) : boolean;
begin
  if lock[p].active | entry[p].failed then return true; endif;
  for l : line_t do
    if host[p][l].status != HS_IDLE & (host[p][l].status != HS_HELD | host[p][l].write) then
      return true;
    endif;
  end;
  for l : line_t do
    if entry[p].state = ST_ZERO then
      if !is_zero(golden[p][l]) then return false; endif;
    else
      for x : half_t do
        if isundefined(memory[entry[p].loc][l][x]) then return false; endif;
        if memory[entry[p].loc][l][x] != golden[p][l][x] then return false; endif;
      end;
    endif;
  end;
  return true;
end;

invariant "every location has one owner or is free"
  ownership_ok();

invariant "location B is in one pool at a time"
  !(frame_has_b & chunk_has_b);

invariant "a page that is not moving holds its last writes"
  forall p : page_t do page_holds_writes(p) end;

liveness "every migration, resize and request ends"
  (forall p : page_t do !lock[p].active end)
  & (forall j : 0..1 do !free_jobs[j].active end)
  & (forall p : page_t do forall l : line_t do host[p][l].status = HS_IDLE end end)
  & (rz_phase = RP_IDLE);
