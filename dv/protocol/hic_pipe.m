-- ============================================================================
-- hic_pipe.m : bank pipeline with lock table, cycle by cycle
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes and test faults
-- ----------------------------------------------------------------------------

-- FAULT selects one deliberate test fault, 0 is the design as specified.
--   1  dispatch-stage writes are not forwarded to the operation behind
--   2  a fill is not matched against the operations behind it
--   3  a fill is matched against the operation one stage behind only
--   4  held requests are not replayed when the lock is released
--   5  entry writes are not forwarded, lock changes are
--   6  lock releases are not forwarded
--   7  lock installs and updates are not forwarded, releases are
--   8  entry writes are not forwarded to a heat update

const
  FAULT  : 0;
  LINES  : 2;

type
  line_t  : 0..LINES-1;
  bit_t   : 0..1;

  state_t : enum { ST_NEAR, ST_COMP };
  pool_t  : enum { PL_FRAME, PL_CHUNK };
  res_t   : enum { RS_FREE, RS_USED };
  kind_t  : enum { MK_PROMOTE, MK_DEMOTE };
  op_t    : enum { OP_NONE, OP_READ, OP_WRITE, OP_ACQUIRE, OP_COMMIT, OP_HEAT, OP_FILL };
  host_t  : enum { HS_IDLE, HS_PIPE, HS_HELD, HS_MISS, HS_WOKEN };
  tag_t   : enum { TG_HIT, TG_MISS, TG_CLASH };

  entry_t : record
    state : state_t;
  end;

  lock_t : record
    active     : boolean;
    kind       : kind_t;
    abort      : boolean;
    redirected : array[line_t] of boolean;
  end;

  view_t : record
    hit   : boolean;
    entry : entry_t;
    lock  : lock_t;
  end;

  stage_t : record
    op    : op_t;
    line  : line_t;
    value : bit_t;
    tag   : tag_t;
    view  : view_t;
  end;

-- ----------------------------------------------------------------------------
-- State
-- ----------------------------------------------------------------------------

var
  tag_stage      : stage_t;
  compare_stage  : stage_t;
  dispatch_stage : stage_t;
  cached         : boolean;
  cache_entry    : entry_t;
  dram_entry     : entry_t;
  fill_pending   : boolean;
  commit_parked  : boolean;
  commit_woken   : boolean;
  lock           : lock_t;
  resource       : array[pool_t] of res_t;
  memory         : array[pool_t] of array[line_t] of bit_t;
  golden         : array[line_t] of bit_t;
  host           : array[line_t] of host_t;
  host_write     : array[line_t] of boolean;
  host_value     : array[line_t] of bit_t;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function in_flight(o : op_t) : boolean;
begin
  return tag_stage.op = o | compare_stage.op = o | dispatch_stage.op = o;
end;

function pool_of(s : state_t) : pool_t;
begin
  if s = ST_NEAR then return PL_FRAME; endif;
  return PL_CHUNK;
end;

procedure clear_stage(var s : stage_t);
begin
  undefine s;
  s.op := OP_NONE;
end;

procedure new_lock(var k : lock_t; kind : kind_t);
begin
  k.active := true;
  k.kind := kind;
  k.abort := false;
  for l : line_t do k.redirected[l] := false; end;
end;

procedure no_lock(var k : lock_t);
begin
  undefine k;
  k.active := false;
end;

procedure demand_read(l : line_t; k : pool_t);
begin
  assert resource[k] = RS_USED "demand read of a free location";
  assert memory[k][l] = golden[l] "read returned stale data";
end;

procedure demand_write(l : line_t; k : pool_t; v : bit_t);
begin
  assert resource[k] = RS_USED "demand write to a free location";
  memory[k][l] := v;
end;

-- ----------------------------------------------------------------------------
-- Dispatch stage
-- ----------------------------------------------------------------------------

-- Everything that reads or changes the entry or the lock resolves here, from
-- the view formed one stage earlier.
procedure dispatch();
begin
  alias s : dispatch_stage; v : dispatch_stage.view do
  switch s.op
  case OP_NONE:

  case OP_FILL:
    assert !cached "second fill of a cached entry";
    cached := true;
    cache_entry := dram_entry;
    fill_pending := false;
    for l : line_t do
      if host[l] = HS_MISS then host[l] := HS_WOKEN; endif;
    end;
    if commit_parked then commit_woken := true; endif;

  case OP_READ, OP_WRITE:
    if !v.hit then
      host[s.line] := HS_MISS;
      fill_pending := true;
      return;
    endif;

    if v.lock.active then
      if v.lock.kind = MK_DEMOTE then
        -- served at the frame, a write aborts the demote
        if s.op = OP_READ then
          demand_read(s.line, PL_FRAME);
        else
          demand_write(s.line, PL_FRAME, s.value);
          assert lock.active "abort bit set on a released lock";
          lock.abort := true;
        endif;
        host[s.line] := HS_IDLE;
      elsif s.op = OP_WRITE then
        demand_write(s.line, PL_FRAME, s.value);
        assert lock.active "redirect to a released lock";
        lock.redirected[s.line] := true;
        host[s.line] := HS_IDLE;
      else
        host[s.line] := HS_HELD;
      endif;

    elsif v.entry.state = ST_NEAR then
      if s.op = OP_READ then
        demand_read(s.line, PL_FRAME);
      else
        demand_write(s.line, PL_FRAME, s.value);
      endif;
      host[s.line] := HS_IDLE;

    else
      -- a compressed page is promoted by the first request that finds it
      assert !lock.active "second lock on one page";
      assert resource[PL_FRAME] = RS_FREE "promote into a used frame";
      resource[PL_FRAME] := RS_USED;
      undefine memory[PL_FRAME];
      new_lock(lock, MK_PROMOTE);
      if s.op = OP_READ then
        demand_read(s.line, PL_CHUNK);
      else
        demand_write(s.line, PL_FRAME, s.value);
        lock.redirected[s.line] := true;
      endif;
      host[s.line] := HS_IDLE;
    endif;

  case OP_ACQUIRE:
    -- the demote candidate is a hint and is dropped when it no longer holds
    if v.hit & !v.lock.active & v.entry.state = ST_NEAR then
      assert !lock.active "second lock on one page";
      assert resource[PL_CHUNK] = RS_FREE "demote into a used chunk";
      resource[PL_CHUNK] := RS_USED;
      new_lock(lock, MK_DEMOTE);
    endif;

  case OP_COMMIT:
    if !v.hit then
      commit_parked := true;
      fill_pending := true;
      return;
    endif;
    assert v.lock.active "commit without a lock";
    assert lock.active "commit of a released lock";
    if v.lock.kind = MK_PROMOTE then
      for l : line_t do
        if !v.lock.redirected[l] then memory[PL_FRAME][l] := memory[PL_CHUNK][l]; endif;
      end;
      cache_entry.state := ST_NEAR;
      resource[PL_CHUNK] := RS_FREE;
      undefine memory[PL_CHUNK];
    elsif v.lock.abort then
      resource[PL_CHUNK] := RS_FREE;
      undefine memory[PL_CHUNK];
    else
      memory[PL_CHUNK] := memory[PL_FRAME];
      cache_entry.state := ST_COMP;
      resource[PL_FRAME] := RS_FREE;
      undefine memory[PL_FRAME];
    endif;
    no_lock(lock);

  case OP_HEAT:
    -- read-modify-write of the whole entry
    if v.hit then
      cache_entry := v.entry;
    endif;
  endswitch;
  end;
end;

-- ----------------------------------------------------------------------------
-- One clock cycle
-- ----------------------------------------------------------------------------

procedure clock(o : op_t; l : line_t; value : bit_t);
var view : view_t;
    tag : tag_t;
    fill : boolean;
    active : boolean;
    next_t : stage_t;
begin
  fill := dispatch_stage.op = OP_FILL;

  -- data and lock read of the compare stage, before the dispatch writes
  active := compare_stage.op != OP_NONE & compare_stage.op != OP_FILL;
  undefine view;
  if active then
    view.hit := compare_stage.tag = TG_HIT;
    if fill & FAULT != 2 then view.hit := true; endif;
    assert compare_stage.tag != TG_CLASH | (fill & FAULT != 2)
      "tag read in the cycle of a fill";
  else
    view.hit := false;
  endif;
  if view.hit then
    if fill then view.entry := dram_entry; else view.entry := cache_entry; endif;
  else
    undefine view.entry;
  endif;
  view.lock := lock;

  -- tag read of the tag stage, in the same cycle as any fill write
  if fill then
    if FAULT = 2 | FAULT = 3 then tag := TG_CLASH; else tag := TG_HIT; endif;
  elsif cached then
    tag := TG_HIT;
  else
    tag := TG_MISS;
  endif;

  dispatch();

  -- forward the entry and lock written by dispatch to the operation behind
  if FAULT != 1 & FAULT != 5 & !(FAULT = 8 & compare_stage.op = OP_HEAT) then
    if view.hit then view.entry := cache_entry; endif;
  endif;
  if FAULT = 1 then
  elsif FAULT = 6 then
    if lock.active then view.lock := lock; endif;
  elsif FAULT = 7 then
    if !lock.active then view.lock := lock; endif;
  else
    view.lock := lock;
  endif;
  if !active then undefine view; endif;

  dispatch_stage := compare_stage;
  dispatch_stage.view := view;
  compare_stage := tag_stage;
  if tag_stage.op != OP_NONE & tag_stage.op != OP_FILL then
    compare_stage.tag := tag;
  endif;
  undefine next_t;
  next_t.op := o;
  if o != OP_NONE then
    next_t.line := l;
    next_t.value := value;
  endif;
  if o != OP_READ & o != OP_WRITE then undefine next_t.value; endif;
  if o != OP_READ & o != OP_WRITE then undefine next_t.line; endif;
  tag_stage := next_t;
end;

-- ----------------------------------------------------------------------------
-- Operations entering the pipeline
-- ----------------------------------------------------------------------------

rule "cycle with no new operation"
  in_flight(OP_READ) | in_flight(OP_WRITE) | in_flight(OP_ACQUIRE) | in_flight(OP_COMMIT)
  | in_flight(OP_HEAT) | in_flight(OP_FILL)
==>
begin
  clock(OP_NONE, 0, 0);
end;

ruleset l : line_t do

  rule "host read enters"
    host[l] = HS_IDLE
  ==>
  begin
    host[l] := HS_PIPE;
    host_write[l] := false;
    undefine host_value[l];
    clock(OP_READ, l, 0);
  end;

  -- the reference copy is updated at acceptance, ahead of the pipeline
  rule "host write enters"
    host[l] = HS_IDLE
  ==>
  begin
    host[l] := HS_PIPE;
    host_write[l] := true;
    host_value[l] := 1 - golden[l];
    golden[l] := host_value[l];
    clock(OP_WRITE, l, host_value[l]);
  end;

  rule "held request replays"
    (host[l] = HS_HELD & !lock.active & FAULT != 4) | host[l] = HS_WOKEN
  ==>
  begin
    host[l] := HS_PIPE;
    if host_write[l] then
      clock(OP_WRITE, l, host_value[l]);
    else
      clock(OP_READ, l, 0);
    endif;
  end;

end;

rule "demote lock acquisition enters"
  !in_flight(OP_ACQUIRE)
==>
begin
  clock(OP_ACQUIRE, 0, 0);
end;

rule "commit enters"
  lock.active & !in_flight(OP_COMMIT) & !commit_parked
==>
begin
  clock(OP_COMMIT, 0, 0);
end;

rule "parked commit replays"
  commit_woken & !in_flight(OP_COMMIT)
==>
begin
  commit_parked := false;
  commit_woken := false;
  clock(OP_COMMIT, 0, 0);
end;

rule "heat update enters"
  !in_flight(OP_HEAT)
==>
begin
  clock(OP_HEAT, 0, 0);
end;

rule "fill enters"
  fill_pending & !in_flight(OP_FILL)
==>
begin
  clock(OP_FILL, 0, 0);
end;

-- The entry is written back and dropped while the pipeline is empty, so only
-- fills change tags under traffic.
rule "entry evicted"
  cached & !in_flight(OP_READ) & !in_flight(OP_WRITE) & !in_flight(OP_ACQUIRE)
  & !in_flight(OP_COMMIT) & !in_flight(OP_HEAT) & !in_flight(OP_FILL)
==>
begin
  dram_entry := cache_entry;
  undefine cache_entry;
  cached := false;
end;

-- ----------------------------------------------------------------------------
-- Start state
-- ----------------------------------------------------------------------------

startstate
begin
  clear_stage(tag_stage);
  clear_stage(compare_stage);
  clear_stage(dispatch_stage);
  cached := false;
  undefine cache_entry;
  dram_entry.state := ST_COMP;
  fill_pending := false;
  commit_parked := false;
  commit_woken := false;
  no_lock(lock);
  resource[PL_FRAME] := RS_FREE;
  resource[PL_CHUNK] := RS_USED;
  undefine memory[PL_FRAME];
  memory[PL_CHUNK][0] := 1;
  memory[PL_CHUNK][1] := 0;
  golden[0] := 1;
  golden[1] := 0;
  for l : line_t do
    host[l] := HS_IDLE;
    host_write[l] := false;
    undefine host_value[l];
  end;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

function current_state() : state_t;
begin
  if cached then return cache_entry.state; endif;
  return dram_entry.state;
end;

invariant "the entry names a location that is in use"
  resource[pool_of(current_state())] = RS_USED;

invariant "a location is used only by the entry or the lock"
  (resource[PL_FRAME] = RS_USED
     -> (current_state() = ST_NEAR | (lock.active & lock.kind = MK_PROMOTE)))
  & (resource[PL_CHUNK] = RS_USED
     -> (current_state() = ST_COMP | (lock.active & lock.kind = MK_DEMOTE)));

invariant "an unlocked page holds its last writes"
  (!lock.active & forall l : line_t do host[l] = HS_IDLE | !host_write[l] end)
  -> forall l : line_t do
       !isundefined(memory[pool_of(current_state())][l])
       & memory[pool_of(current_state())][l] = golden[l]
     end;

liveness "every request and migration ends"
  !lock.active & forall l : line_t do host[l] = HS_IDLE end;
