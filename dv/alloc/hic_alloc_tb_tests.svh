// ============================================================================
// hic_alloc_tb_tests.svh : directed and random allocator tests
// ============================================================================

// ----------------------------------------------------------------------------
// Traffic
// ----------------------------------------------------------------------------
bit traffic_on = 1'b0;

// random requests and frees until traffic_on falls
task automatic traffic(input int request_pct, input int far_pct, input int frame_pct);
  while (traffic_on) begin
    if ($urandom_range(99) < request_pct) begin
      int pick = $urandom_range(99);
      int pool = (pick < far_pct) ? Far : (pick < far_pct + frame_pct) ? Frame : Chunk;
      request(pool, $urandom_range(3) == 0);
    end else begin
      free_random($urandom_range(2));
    end
  end
endtask

task automatic request_many(input int pool, input int count);
  for (int index = 0; index < count; index++) request(pool);
  settle_answers();
endtask

function automatic bit ascending(input int pool, input int first, input int count);
  for (int index = 0; index < count; index++) begin
    if (last_index[pool][index] != first + index) return 1'b0;
  end
  return 1'b1;
endfunction

function automatic bit descending(input int pool, input int first, input int count);
  for (int index = 0; index < count; index++) begin
    if (last_index[pool][index] != first - index) return 1'b0;
  end
  return 1'b1;
endfunction

// ----------------------------------------------------------------------------
// Directed tests
// ----------------------------------------------------------------------------

// lowest chunk, highest frame and lowest far frame first from cold caches
task automatic test_cold_order();
  init_clear();
  bound(Far, 1);
  wait_idle();
  for (int pool = 0; pool < 3; pool++) last_index[pool].delete();
  request_many(Chunk, 40);
  request_many(Frame, 20);
  request_many(Far, 10);
  if (!ascending(Chunk, 0, 40)) fail($sformatf("chunks not lowest first: %p", last_index[Chunk]));
  if (!descending(Frame, MgdChunks / 8 - 1, 20)) begin
    fail($sformatf("frames not highest first: %p", last_index[Frame]));
  end
  if (!ascending(Far, 0, 10)) fail($sformatf("far frames not lowest first: %p", last_index[Far]));
  flush_and_check("after cold hand-out");
  free_all();
  flush_and_check("after freeing all");
endtask

// every index of a pool once, then a refusal
task automatic test_exhaust();
  int frames = MgdChunks / 8 - StartLimit / 8;
  init_clear();
  request_many(Chunk, StartLimit + 1);
  if (handed[Chunk] != StartLimit || refused[Chunk] != 1) begin
    fail($sformatf("chunk pool gave %0d and refused %0d", handed[Chunk], refused[Chunk]));
  end
  request_many(Frame, frames + 1);
  if (handed[Frame] != frames || refused[Frame] != 1) begin
    fail($sformatf("frame pool gave %0d and refused %0d", handed[Frame], refused[Frame]));
  end
  check_frame_count("frame pool empty");
  flush_and_check("both pools full");
  free_all();
  flush_and_check("all freed");
  check_frame_count("all freed");
endtask

// frees into the cache and past it, refills behind them
task automatic test_free_refill();
  init_clear();
  bound(Far, 1);
  wait_idle();
  for (int round = 0; round < 4; round++) begin
    traffic_on = 1'b1;
    fork
      traffic(55, 10, 30);
      begin
        tick(3000);
        traffic_on = 1'b0;
      end
    join
    flush_and_check($sformatf("round %0d", round));
  end
  free_all();
  flush_and_check("all freed");
  check_frame_count("all freed");
endtask

// shrink the chunk pool while chunks above the new limit are handed out
task automatic test_shrink();
  int new_limit = StartLimit - 4096;
  int above[$];
  init_clear();
  request_many(Chunk, new_limit + 1500);
  for (int index = 0; index < 400; index++) free_random(Chunk);
  traffic_on = 1'b1;
  fork
    traffic(70, 0, 10);
    begin
      tick($urandom_range(200, 600));
      bound(Chunk, new_limit);
      tick(300);
      traffic_on = 1'b0;
    end
  join
  settle_answers();
  wait_idle();

  // evacuate what is left above the new limit
  foreach (owned[Chunk][index]) if (index >= new_limit) above.push_back(index);
  foreach (above[entry]) free(Chunk, above[entry]);
  flush_and_check("after shrink");

  // the frame pool takes the space, as the last step of a resize does
  bound(Frame, new_limit);
  wait_idle();
  request_many(Frame, MgdChunks / 8 - new_limit / 8 + 1);
  if (refused[Frame] == 0) fail("frame pool never ran out after the grow");
  flush_and_check("after frame grow");
  free_all();
  flush_and_check("all freed");
endtask

// grow the chunk pool: fence frames first, compact, then move the chunk bound
task automatic test_grow();
  int new_limit = StartLimit + 4096;
  int below[$];
  init_clear();
  request_many(Frame, 700);
  traffic_on = 1'b1;
  fork
    traffic(60, 0, 60);
    begin
      tick($urandom_range(100, 400));
      bound(Frame, new_limit);
      tick(300);
      traffic_on = 1'b0;
    end
  join
  settle_answers();
  wait_idle();
  check_frame_count("after the frame fence");
  foreach (owned[Frame][index]) if (index < new_limit / 8) below.push_back(index);
  foreach (below[entry]) free(Frame, below[entry]);
  flush_and_check("after frame fence");
  bound(Chunk, new_limit);
  wait_idle();
  request_many(Chunk, new_limit - handed[Chunk] + 10);
  flush_and_check("after chunk grow");
  free_all();
  flush_and_check("all freed");
endtask

// far pool open, in use and closed
task automatic test_far();
  init_clear();
  request_many(Far, 3);
  if (refused[Far] != 3) fail("closed far pool handed out a frame");
  bound(Far, 1);
  wait_idle();
  request_many(Far, 100);
  for (int index = 0; index < 60; index++) free_random(Far);
  request_many(Far, 10);
  bound(Far, 0);
  wait_idle();
  request_many(Far, 5);
  flush_and_check("far closed");
  free_all();
  bound(Far, 1);
  wait_idle();
  request_many(Far, FarFrames + 1);
  if (refused[Far] != 3 + 5 + 1) fail($sformatf("far pool refused %0d", refused[Far]));
  free_all();
  flush_and_check("all freed");
endtask

// a chunk range closed to hand-out, then reopened
task automatic test_exclude();
  init_clear();
  request_many(Chunk, 50);
  @(negedge clk);
  ax_first   = 100;
  ax_count   = 300;
  ax_valid   = 1'b1;
  traffic_on = 1'b1;
  fork
    traffic(65, 0, 0);
    begin
      tick(4000);
      traffic_on = 1'b0;
    end
  join
  settle_answers();
  @(negedge clk);
  ax_valid = 1'b0;
  tick(2);
  flush_and_check("after exclusion");
  free_all();
  flush_and_check("all freed after exclusion");
  last_index[Chunk].delete();
  request_many(Chunk, 500);
  if (!ascending(Chunk, 0, 500)) fail("chunks after the range reopened are not lowest first");
  flush_and_check("after reopen");
  free_all();
  flush_and_check("all freed");
endtask

// free chunks in the model's pool, the exclusion applied
function automatic int chunks_free_model();
  int free_count = 0;
  for (int index = 0; index < chunk_bound; index++) begin
    if (inside_pool(Chunk, index, 1'b0) && !owned[Chunk].exists(index)) free_count++;
  end
  return free_count;
endfunction

// an exclusion that starts inside a bitmap line, with the pool emptied
// around it, reopens every chunk of the range when it falls
task automatic test_exclude_line();
  int first = 1000;
  int count = 2000;
  int outside;
  init_clear();
  @(negedge clk);
  ax_first = first;
  ax_count = count;
  ax_valid = 1'b1;
  tick(4);

  // every chunk outside the range, then a refusal
  outside = chunks_free_model();
  if (outside != StartLimit - count) fail($sformatf("model holds %0d chunks outside", outside));
  request_many(Chunk, outside + 1);
  if (handed[Chunk] != outside || refused[Chunk] != 1) begin
    fail($sformatf("excluded pool gave %0d of %0d and refused %0d", handed[Chunk], outside,
                   refused[Chunk]));
  end
  if (!ascending(Chunk, 0, first)) fail("chunks below the range are not lowest first");
  for (int index = first; index < outside; index++) begin
    if (last_index[Chunk][index] != count + index) begin
      fail("chunks above the range are not lowest first");
      break;
    end
  end

  // reopened range, lowest first, then a refusal
  @(negedge clk);
  ax_valid = 1'b0;
  tick(4);
  if (chunks_free_model() != count)
    fail($sformatf("model holds %0d free chunks after the reopen", chunks_free_model()));
  last_index[Chunk].delete();
  request_many(Chunk, count + 1);
  if (handed[Chunk] != outside + count || refused[Chunk] != 2) begin
    fail($sformatf("reopened range gave %0d of %0d and refused %0d", handed[Chunk] - outside,
                   count, refused[Chunk] - 1));
  end
  if (!ascending(Chunk, first, count)) fail("reopened chunks are not lowest first");
  flush_and_check("reopened range taken");
  free_all();
  flush_and_check("all freed");
endtask

// A chunk request with the whole pool excluded is refused while frees of
// excluded chunks keep arriving, each clearing a bit low in the bitmap.
task automatic test_exclude_free();
  int taken = 2048;
  int answered_at;
  longint started;
  bit stream_done;
  init_clear();
  request_many(Chunk, taken);
  if (handed[Chunk] != taken) fail($sformatf("pool gave %0d of %0d chunks", handed[Chunk], taken));
  @(negedge clk);
  ax_first = 0;
  ax_count = StartLimit;
  ax_valid = 1'b1;
  tick(4);

  stream_done = 1'b0;
  answered_at = -1;
  fork
    begin
      for (int index = 0; index < taken; index++) begin
        free(Chunk, index);
        tick(10);
      end
      stream_done = 1'b1;
    end
    begin
      tick(200);
      started = cycle;
      request(Chunk);
      while (request_pool_q.size() != 0 && !stream_done) @(posedge clk);
      if (request_pool_q.size() == 0) answered_at = int'(cycle - started);
    end
  join
  if (answered_at < 0) fail("chunk request not answered while excluded chunks were freed");
  else if (refused[Chunk] != 1) fail("chunk handed out with the whole pool excluded");
  $display("MEASURE alloc exclude_free answer_cycles=%0d", answered_at);

  @(negedge clk);
  ax_valid = 1'b0;
  tick(4);
  last_index[Chunk].delete();
  request_many(Chunk, 64);
  if (!ascending(Chunk, 0, 64)) fail("freed chunks are not lowest first after the reopen");
  flush_and_check("after the reopen");
  free_all();
  flush_and_check("all freed");
endtask

// walker frame requests stop at the reserve, demand ones do not
task automatic test_reserve();
  int frames = MgdChunks / 8 - StartLimit / 8;
  int reserve = frames - 24;
  int walker_given = 0;
  init_clear();
  al_reserve = reserve;
  for (int index = 0; index < 40; index++) begin
    int free_before = frames_free_model();
    int given = handed[Frame];
    request(Frame, 1'b1);
    settle_answers();
    if (handed[Frame] != given) begin
      walker_given++;
      if (free_before <= reserve) fail($sformatf("walker frame given with %0d free", free_before));
    end else if (free_before > reserve) begin
      fail($sformatf("walker frame refused with %0d free", free_before));
    end
    check_frame_count("reserve");
  end
  if (walker_given != 24) fail($sformatf("walker got %0d frames, expected 24", walker_given));
  request_many(Frame, 10);
  if (handed[Frame] != 34) fail("demand frame requests refused at the reserve");
  fd_pct = 50;
  tick(200);
  fd_pct = 0;
  tick(5);
  check_frame_count("after demand pops");
  al_reserve = 0;
  free_all();
  flush_and_check("all freed");
endtask

// demand head pops interleaved with allocator frame requests
task automatic test_demand();
  init_clear();
  fd_pct = 30;
  traffic_on = 1'b1;
  fork
    traffic(60, 0, 80);
    begin
      tick(6000);
      traffic_on = 1'b0;
    end
  join
  fd_pct = 0;
  settle_answers();
  flush_and_check("after demand traffic");
  free_all();
  flush_and_check("all freed");
  check_frame_count("all freed");
endtask

// flush and INIT clear in the middle of traffic
task automatic test_ops();
  init_clear();
  bound(Far, 1);
  wait_idle();
  for (int round = 0; round < 3; round++) begin
    traffic_on = 1'b1;
    fork
      traffic(60, 10, 30);
      begin
        tick(1500);
        @(negedge clk);
        al_op = 2'd1;
        @(negedge clk);
        al_op = 2'd0;
        tick(1500);
        traffic_on = 1'b0;
      end
    join
    settle_answers();
    wait_idle();
    flush_and_check($sformatf("flush round %0d", round));
  end
  init_clear();
  check_bitmaps("after INIT clear");
  check_frame_count("after INIT clear");
  last_index[Chunk].delete();
  request_many(Chunk, 5);
  if (!ascending(Chunk, 0, 5)) fail("chunks after INIT clear are not lowest first");
  free_all();
  flush_and_check("all freed");
endtask

// ----------------------------------------------------------------------------
// Random tests
// ----------------------------------------------------------------------------
task automatic test_random();
  init_clear();
  bound(Far, 1);
  wait_idle();
  for (int round = 0; round < 12; round++) begin
    int action = $urandom_range(5);
    traffic_on = 1'b1;
    fork
      traffic($urandom_range(30, 80), 10, $urandom_range(10, 50));
      begin
        tick($urandom_range(200, 800));
        case (action)
          0: bound(Chunk, $urandom_range(1, 3) * 4096);
          1: bound(Frame, $urandom_range(1, 3) * 4096);
          2: bound(Far, $urandom_range(1));
          3: begin
            @(negedge clk);
            ax_first = $urandom_range(StartLimit);
            ax_count = $urandom_range(1, 2000);
            ax_valid = 1'b1;
          end
          4: begin
            @(negedge clk);
            ax_valid = 1'b0;
          end
          default: fd_pct = $urandom_range(50);
        endcase
        tick($urandom_range(200, 1500));
        traffic_on = 1'b0;
      end
    join
    settle_answers();
    wait_idle();
    flush_and_check($sformatf("random round %0d", round));
  end
  @(negedge clk);
  ax_valid = 1'b0;
  fd_pct   = 0;
  free_all();
  flush_and_check("all freed");
endtask

task automatic test_errors();
  error_pct = 10;
  test_random();
endtask

// reset in mid-traffic, and a request in the first cycle after it
task automatic test_reset();
  init_clear();
  bound(Far, 1);
  wait_idle();
  for (int round = 0; round < 3; round++) begin
    traffic_on = 1'b1;
    fork
      traffic(60, 10, 30);
      begin
        tick($urandom_range(300, 1500));
        traffic_on = 1'b0;
      end
    join_any
    @(negedge clk);
    rst_n = 1'b0;
    disable fork;
    aq_valid = 1'b0;
    af_valid = 1'b0;
    ab_valid = 1'b0;
    al_op = 2'd0;
    traffic_on = 1'b0;
    tick(3);
    for (int pool = 0; pool < 3; pool++) owned[pool].delete();
    chunk_bound = StartLimit;
    frame_bound = StartLimit;
    far_open = 1'b0;
    chunk_bound_last = StartLimit;
    frame_bound_last = StartLimit;
    far_open_last = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    aq_valid = 1'b1;
    aq_pool = Chunk;
    aq_walker = 1'b0;
    @(posedge clk);
    if (!aq_ready) fail("request not accepted in the first cycle after reset");
    @(negedge clk);
    aq_valid = 1'b0;
    settle_answers();
    for (int pool = 0; pool < 3; pool++) owned[pool].delete();
    init_clear();
    bound(Far, 1);
    wait_idle();
    request_many(Chunk, 20);
    request_many(Frame, 20);
    flush_and_check($sformatf("after reset %0d", round));
  end
  free_all();
  flush_and_check("all freed");
endtask

// Bitmaps loaded directly in DRAM, then enable without an INIT clear. The
// frame count comes from a scan of the bitmap and must equal the zero bits of
// the frame pool counted here.
task automatic test_count_scan();
  int pool_first = (frame_bound + 7) / 8;
  int pool_end = MgdChunks / 8;
  int expected = 0;
  for (int line = 0; line < FrameLines; line++) begin
    logic [LineBits-1:0] value;
    for (int bit_index = 0; bit_index < LineBits; bit_index++) begin
      int index = line * LineBits + bit_index;
      value[bit_index] = (index < FrameBits) && ($urandom_range(99) < 70);
      if (value[bit_index] && index < pool_end) owned[Frame][index] = 1'b1;
      if (value[bit_index] && index >= pool_end) owned[Far][index-pool_end] = 1'b1;
    end
    memory[FbmpLine+line] = value;
  end
  for (int index = pool_first; index < pool_end; index++) begin
    if (!bitmap_bit(Frame, index)) expected++;
  end
  if (expected == 0 || expected == pool_end - pool_first) fail("degenerate bitmap");
  @(negedge clk);
  cfg_enable = 1'b1;
  request_many(Chunk, 20);
  request_many(Frame, 20);
  wait_idle();
  settle_answers();
  if (handed[Frame] != 20) fail($sformatf("frames handed %0d of 20", handed[Frame]));
  if (int'(al_frames) != expected - 20) begin
    fail($sformatf("after the scan: al_frames %0d, bitmap holds %0d free frames less 20 handed",
                   al_frames, expected));
  end
  check_frame_count("after the scan");
  traffic_on = 1'b1;
  fork
    traffic(55, 0, 40);
    begin
      tick(3000);
      traffic_on = 1'b0;
    end
  join
  flush_and_check("after traffic");
  check_frame_count("after traffic");
  free_all();
  flush_and_check("all freed");
  check_frame_count("all freed");
endtask

// Far bitmap lines loaded directly with far frame 0 free, then the far pool
// opened after the enable. The loaded bits stay as loaded, the lowest free far
// frames are handed first, and every cached far frame returns to the bitmap
// at the close and at the flush.
task automatic test_far_loaded();
  int pool_end = MgdChunks / 8;
  int free_far[$];
  for (int line = 0; line < FrameLines; line++) begin
    logic [LineBits-1:0] value;
    for (int bit_index = 0; bit_index < LineBits; bit_index++) begin
      int index = line * LineBits + bit_index;
      value[bit_index] = (index > pool_end) && (index < FrameBits) && ($urandom_range(99) < 30);
      if (value[bit_index]) owned[Far][index-pool_end] = 1'b1;
      if (!value[bit_index] && index >= pool_end && index < FrameBits) begin
        free_far.push_back(index - pool_end);
      end
    end
    memory[FbmpLine+line] = value;
  end
  @(negedge clk);
  cfg_enable = 1'b1;
  bound(Far, 1);
  wait_idle();
  last_index[Far].delete();
  request_many(Far, 10);
  for (int entry = 0; entry < 10; entry++) begin
    if (entry >= last_index[Far].size() || last_index[Far][entry] != free_far[entry]) begin
      fail($sformatf("far frames from the loaded lines %p, entry %0d should be %0d",
                     last_index[Far], entry, free_far[entry]));
      break;
    end
  end
  flush_and_check("after far hand-out");
  bound(Far, 0);
  wait_idle();
  flush_and_check("far pool closed");
  bound(Far, 1);
  wait_idle();
  request_many(Far, 5);
  free_all();
  flush_and_check("all freed");
endtask

task automatic run_test(input string name);
  case (name)
    "cold_order": test_cold_order();
    "exhaust": test_exhaust();
    "free_refill": test_free_refill();
    "shrink": test_shrink();
    "grow": test_grow();
    "far": test_far();
    "exclude": test_exclude();
    "exclude_line": test_exclude_line();
    "exclude_free": test_exclude_free();
    "reserve": test_reserve();
    "demand": test_demand();
    "ops": test_ops();
    "random": test_random();
    "errors": test_errors();
    "reset": test_reset();
    "count_scan": test_count_scan();
    "far_loaded": test_far_loaded();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
