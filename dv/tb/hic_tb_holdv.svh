// ============================================================================
// hic_tb_holdv.svh : walker copies waiting for a hold place
// ============================================================================

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam int PlacePages      = 12;
  localparam int PlaceFirstFrame = 2048;
  localparam int PlaceGrowLimit  = 20480;
  localparam int PlaceLimit      = 4;
  localparam int PlaceGateCycles = 4000;
  localparam int PlaceHeldCycles = 1000;
  localparam int PlaceReachLimit = 100000;

  // W of HIC-MIG-14, the wait of a walker copy for a hold place
  localparam int PlaceWaitBoundN = 29206;
  localparam int PlaceWaitBoundF = 116506;

  // --------------------------------------------------------------------------
  // Port state of each page
  // --------------------------------------------------------------------------
  // Page k is written on lines k, k + 12, k + 24 and so on, from two lanes
  // that each keep one write in flight and take the lines in turn, so every
  // pass leaves dirty lines, a held page shows as writes left unanswered,
  // and the host ports never fill with held writes. The offset of a line
  // in its frame names its page.
  localparam int PlaceLanes = 2;

  bit              place_far;
  bit              place_writes_on;
  bit              place_monitor_on;
  longint unsigned place_pending      [PlacePages][PlaceLanes];
  bit              place_busy         [PlacePages][PlaceLanes];
  longint unsigned place_done         [PlacePages];
  longint unsigned place_longest      [PlacePages];
  longint unsigned place_answers      [PlacePages][$];
  int unsigned     place_held_now;
  int unsigned     place_held_max;
  int unsigned     place_held_last;

  task place_clear();
    foreach (place_done[page]) begin
      for (int lane = 0; lane < PlaceLanes; lane++) begin
        place_pending[page][lane] = 0;
        place_busy[page][lane] = 1'b0;
      end
      place_done[page] = 0;
      place_longest[page] = 0;
      place_answers[page].delete();
    end
    place_held_max = 0;
  endtask

  task place_writer(int page, int lane);
    int port;
    int id;
    int line;
    longint unsigned count;
    longint unsigned waited;
    port = page % 2;
    id   = 8 + page + 32 * lane;
    line = page + PlacePages * lane;
    wait_cycles(lane * 20);
    while (place_writes_on) begin
      count = b_count_by_id[port][id];
      push_write(port, id, longint'(page) * 4096 + 64 * line, 0, BURST_INCR, 6, 0, 0);
      line += PlacePages * PlaceLanes;
      if (line >= 64) line = page + PlacePages * lane;
      place_pending[page][lane] = cycle;
      place_busy[page][lane] = 1'b1;
      while (b_count_by_id[port][id] == count) @(tick);
      place_busy[page][lane] = 1'b0;
      waited = cycle - place_pending[page][lane];
      if (waited > place_longest[page]) place_longest[page] = waited;
      place_answers[page].push_back(cycle);
      place_done[page]++;
    end
  endtask

  // oldest write of the page still unanswered, or 0
  function longint unsigned place_oldest(int page);
    longint unsigned oldest;
    oldest = 0;
    for (int lane = 0; lane < PlaceLanes; lane++)
      if (place_busy[page][lane] && (oldest == 0 || place_pending[page][lane] < oldest))
        oldest = place_pending[page][lane];
    return oldest;
  endfunction

  // page of a written line, from its offset in the frame
  function int place_page_of(longint unsigned line);
    return int'(line & 63) % PlacePages;
  endfunction

  // source frame of a page in DRAM, none for a far page
  function longint unsigned place_source(int page);
    return place_far ? 0 : frame_line(PlaceFirstFrame + page);
  endfunction

  // The frame a page is copied to, as its first line, or 0. It is the only
  // frame in which one of the page's written lines is copied twice.
  function longint unsigned place_dest(int page);
    foreach (dram_gate_writes[line])
      if (place_page_of(line) == page && dram_gate_writes[line] >= 2) return line & ~longint'(63);
    return 0;
  endfunction

  // Cycle of the first copy write that is the given copy of its line in the
  // page's destination, or 0
  function longint unsigned place_copy_nth(int page, int times);
    longint unsigned dest;
    int copies[64];
    dest = place_dest(page);
    if (dest == 0) return 0;
    foreach (copies[i]) copies[i] = 0;
    foreach (dram_gate_log_line[i]) begin
      if ((dram_gate_log_line[i] & ~longint'(63)) == dest) begin
        copies[dram_gate_log_line[i] & 63]++;
        if (copies[dram_gate_log_line[i] & 63] == times) return dram_gate_log_cycle[i];
      end
    end
    return 0;
  endfunction

  // Cycle of the last answer to a copy write to the page's destination
  // before a cycle, or 0
  function longint unsigned place_copy_done(int page, longint unsigned limit_cycle);
    longint unsigned dest;
    longint unsigned last;
    dest = place_dest(page);
    last = 0;
    if (dest == 0) return 0;
    foreach (mig_log_line[i])
      if (mig_log_write[i] && (mig_log_line[i] & ~longint'(63)) == dest &&
          mig_log_cycle[i] < limit_cycle)
        last = mig_log_cycle[i];
    return last;
  endfunction

  // First copy write to the page's destination after a cycle, or 0
  function longint unsigned place_copy_after(int page, longint unsigned from);
    longint unsigned dest;
    dest = place_dest(page);
    if (dest == 0) return 0;
    foreach (dram_gate_log_line[i])
      if ((dram_gate_log_line[i] & ~longint'(63)) == dest && dram_gate_log_cycle[i] > from)
        return dram_gate_log_cycle[i];
    return 0;
  endfunction

  // Final passes started so far, each seen as the third copy of a line
  function int place_final_passes();
    int passes;
    bit seen[PlacePages];
    passes = 0;
    foreach (seen[page]) seen[page] = 1'b0;
    foreach (dram_gate_writes[line]) begin
      if (dram_gate_writes[line] >= 3 && !seen[place_page_of(line)])
      begin
        seen[place_page_of(line)] = 1'b1;
        passes++;
      end
    end
    return passes;
  endfunction

  // pages holding a write at the ports, counted in every cycle
  task place_monitor();
    while (place_monitor_on) begin
      @(tick);
      place_held_now = 0;
      for (int page = 0; page < PlacePages; page++)
        if (place_oldest(page) != 0 && cycle - place_oldest(page) > PlaceHeldCycles) place_held_now++;
      place_held_last = place_held_max;
      if (place_held_now > place_held_max) place_held_max = place_held_now;
      if (place_held_now > PlaceLimit && place_held_now > place_held_last)
        tb_fail($sformatf("%0d pages hold a host write for over %0d cycles, past the %0d places",
                          place_held_now, PlaceHeldCycles, PlaceLimit));
    end
  endtask

  // First demand write of the page that reached DRAM outside its source
  // frame after a cycle, which shows that the page has committed, or 0
  function longint unsigned place_commit_seen(int page, longint unsigned from);
    foreach (dem_log_line[i]) begin
      if (dem_log_cycle[i] > from && place_page_of(dem_log_line[i]) == page &&
          (dem_log_line[i] & ~longint'(63)) != place_source(page))
        return dem_log_cycle[i];
    end
    return 0;
  endfunction

  // Writes of the page served at its source in a window. A near source is
  // seen in DRAM, and a far page that has not committed can serve a write
  // nowhere else, so there every answered write counts.
  function int place_source_writes(int page, longint unsigned from, longint unsigned to);
    int writes;
    writes = 0;
    if (place_far) begin
      foreach (place_answers[page][i])
        if (place_answers[page][i] >= from && place_answers[page][i] <= to) writes++;
      return writes;
    end
    foreach (dem_log_line[i]) begin
      if (dem_log_cycle[i] >= from && dem_log_cycle[i] <= to &&
          place_page_of(dem_log_line[i]) == page &&
          (dem_log_line[i] & ~longint'(63)) == place_source(page))
        writes++;
    end
    return writes;
  endfunction

  task print_place_pages();
    for (int page = 0; page < PlacePages; page++)
      $display("INFO page %0d copied to frame line %09x, copies 2 and 3 at %0d and %0d, committed by %0d, %0d writes, longest %0d cycles",
               page, place_dest(page), place_copy_nth(page, 2), place_copy_nth(page, 3),
               place_commit_seen(page, 0), place_done[page], place_longest[page]);
  endtask

  // --------------------------------------------------------------------------
  // walker_hold_place
  // --------------------------------------------------------------------------
  // A pool grow frame compacts twelve pages (or a FAR_DRAIN promotes twelve
  // far pages) while five or six lines of each page are written without a
  // break, so the commits of every move are cancelled. A move copies a line
  // at most once a pass, and the DRAM model holds back the response to the
  // third and later copies of a line, which only a final pass makes. The
  // first four moves to start a final pass therefore keep their places and
  // their held host writes for 4,000 cycles. A move that has had a commit
  // cancelled must then go on serving writes at its source, and it may
  // neither commit nor start a final pass (HIC-MIG-11). Once the responses
  // are given, the waiting moves go on, each within W of HIC-MIG-14 of its
  // last copy.
  task place_run(bit far_drain);
    string what;
    int kind;
    longint unsigned wait_bound;
    longint unsigned hold_bound;
    longint unsigned full_cycle;
    longint unsigned open_cycle;
    longint unsigned start;
    longint unsigned wait_start[PlacePages];
    longint unsigned wait_end[PlacePages];
    longint unsigned moved;
    longint unsigned first_commit;
    longint unsigned wait_max;
    bit holder[PlacePages];
    bit waiter[PlacePages];
    int holders;
    int waiters;
    int status;
    int count;

    place_far = far_drain;
    if (far_drain) what = "far promote";
    else what = "frame compact";
    kind = far_drain ? `HIC_MK_PROMOTE_FAR : `HIC_MK_FRAME_COMPACT;
    wait_bound = is_f() ? PlaceWaitBoundF : PlaceWaitBoundN;
    hold_bound = is_f() ? 203806 : 116506;
    program_geometry_with(4096, MGD_CHUNKS, 16384, FAR_FRAMES);
    for (int page = 0; page < PlacePages; page++) begin
      if (far_drain) void'(ref_load_page(page, ST_FAR, CONTENT_CHUNKS, 2, -1));
      else void'(ref_load_page(page, ST_NEAR, CONTENT_CHUNKS, 2, PlaceFirstFrame + page));
    end
    ref_load_bitmaps();
    layout_pages = 4096;
    apb_write(`HIC_REG_CTRL, 32'h1);
    set_backpressure(100, 95, 20, 50);

    // logs, and the gate of final-pass copies
    mig_log_lo = frame_line(0);
    mig_log_hi = frame_line(MGD_FRAMES) - 1;
    mig_log_line.delete();
    mig_log_cycle.delete();
    mig_log_write.delete();
    dem_log_line.delete();
    dem_log_cycle.delete();
    mig_log_on = 1'b1;
    dram_gate_lo = frame_line(0);
    dram_gate_hi = frame_line(MGD_FRAMES) - 1;
    dram_gate_from = 3;
    dram_gate_writes.delete();
    dram_gate_log_line.delete();
    dram_gate_log_cycle.delete();
    dram_gate_armed = 1'b1;
    dram_gate_closed = 1'b1;

    // command and writes
    place_clear();
    if (far_drain) cmd_push(`HIC_CMD_FAR_DRAIN, 1, 0, 0, 0, 1 << CPL_OK, PlacePages, PlacePages);
    else cmd_push(`HIC_CMD_RESIZE, 1, PlaceGrowLimit, 0, 0, 1 << CPL_OK, PlacePages, PlacePages);
    copy_cpl_seen = 1'b0;
    fork
      begin
        wait_cpl(far_drain ? "FAR_DRAIN" : "RESIZE grow", CmdLimit, status, count);
        copy_cpl_cycle = cycle;
        copy_cpl_seen  = 1'b1;
      end
    join_none
    place_writes_on = 1'b1;
    place_monitor_on = 1'b1;
    fork
      place_monitor();
    join_none
    for (int k = 0; k < PlacePages * PlaceLanes; k++) begin
      automatic int page = k % PlacePages;
      automatic int lane = k / PlacePages;
      fork
        place_writer(page, lane);
      join_none
    end

    // four final passes held
    start = cycle;
    while (place_final_passes() < PlaceLimit && cycle - start < PlaceReachLimit && !copy_cpl_seen)
      @(tick);
    full_cycle = cycle;
    $display("INFO %0d final passes started by cycle %0d", place_final_passes(), full_cycle);
    if (place_final_passes() < PlaceLimit) begin
      tb_fail($sformatf("only %0d of the %0ss started a final pass", place_final_passes(), what));
      dram_gate_closed = 1'b0;
      while (!copy_cpl_seen) @(tick);
      place_writes_on = 1'b0;
      wait_idle();
      place_monitor_on = 1'b0;
      mig_log_on = 1'b0;
      dram_gate_armed = 1'b0;
      print_place_pages();
      finish_full();
      return;
    end
    wait_cycles(PlaceGateCycles);
    open_cycle = cycle;

    // Each page in a final pass holds a host write. Any other page that
    // has had a commit cancelled is still copying, or waits and serves
    // writes at its source. Committing would break HIC-MIG-11, and so
    // would a final pass, which the DRAM model would have held as a fifth.
    holders = 0;
    waiters = 0;
    for (int page = 0; page < PlacePages; page++) begin
      holder[page] = place_copy_nth(page, 3) != 0;
      waiter[page] = 1'b0;
      wait_start[page] = 0;
      wait_end[page] = 0;
      if (holder[page]) begin
        holders++;
        if (place_oldest(page) == 0 || open_cycle - place_oldest(page) < PlaceGateCycles - 200)
          tb_fail($sformatf("page %0d is in its final pass and holds no host write", page));
        else
          $display("INFO page %0d holds a place from cycle %0d, its write waits since cycle %0d",
                   page, place_copy_nth(page, 3), place_oldest(page));
        continue;
      end
      // A copy whose commit was cancelled copies a line at most once a
      // pass, so a line copied twice shows that its next commit needs a
      // place, whether its second pass has ended or not.
      if (place_dest(page) == 0) continue;
      moved = place_commit_seen(page, 0);
      if (moved > full_cycle + 100 && moved < open_cycle) begin
        tb_fail($sformatf("page %0d committed at cycle %0d after a cancelled commit while four final passes held the places",
                          page, moved));
        continue;
      end
      wait_start[page] = place_copy_done(page, open_cycle);
      moved = place_copy_after(page, wait_start[page]);
      if (moved != 0 && moved < open_cycle) continue;
      if (wait_start[page] + 500 > open_cycle) continue;
      waiter[page] = 1'b1;
      waiters++;
      start = wait_start[page] > full_cycle ? wait_start[page] : full_cycle;
      if (place_source_writes(page, start, open_cycle) < 4)
        tb_fail($sformatf("page %0d waits for a place and served %0d writes at its source in %0d cycles",
                          page, place_source_writes(page, start, open_cycle), open_cycle - start));
      $display("INFO page %0d waits for a place since cycle %0d, %0d writes served at its source since %0d",
               page, wait_start[page], place_source_writes(page, start, open_cycle), start);
    end
    if (holders != PlaceLimit)
      tb_fail($sformatf("%0d final passes while the places were held, not %0d", holders,
                        PlaceLimit));
    if (waiters == 0) tb_fail($sformatf("no %s waited for a hold place after its second pass", what));

    // places free
    dram_gate_closed = 1'b0;
    while (!copy_cpl_seen) @(tick);
    place_writes_on = 1'b0;
    wait_idle();
    place_monitor_on = 1'b0;
    mig_log_on = 1'b0;
    dram_gate_armed = 1'b0;
    print_place_pages();
    first_commit = 0;
    for (int page = 0; page < PlacePages; page++) begin
      if (holder[page] && place_commit_seen(page, open_cycle) != 0 &&
          (first_commit == 0 || place_commit_seen(page, open_cycle) < first_commit))
        first_commit = place_commit_seen(page, open_cycle);
    end
    if (first_commit == 0) tb_fail("no holder committed after its copies were answered");
    wait_max = 0;
    for (int page = 0; page < PlacePages; page++) begin
      if (!waiter[page]) continue;
      wait_end[page] = place_copy_after(page, wait_start[page]);
      if (place_commit_seen(page, wait_start[page]) != 0 &&
          (wait_end[page] == 0 || place_commit_seen(page, wait_start[page]) < wait_end[page]))
        wait_end[page] = place_commit_seen(page, wait_start[page]);
      if (wait_end[page] == 0) begin
        tb_fail($sformatf("page %0d neither started a final pass nor committed", page));
        continue;
      end
      if (wait_end[page] - wait_start[page] > wait_max) wait_max = wait_end[page] - wait_start[page];
      $display("INFO page %0d waited %0d cycles for a place, from %0d to %0d, first holder commit seen at %0d",
               page, wait_end[page] - wait_start[page], wait_start[page], wait_end[page],
               first_commit);
    end
    if (wait_max > wait_bound)
      tb_fail($sformatf("a %s waited %0d cycles for a place, past W of %0d", what, wait_max,
                        wait_bound));
    $display("INFO the migration checker counted %0d commits that waited for a place, the longest %0d cycles",
             mig_place_waits, mig_place_wait_max);
    $display("INFO longest %s lock %0d cycles, bound %0d", what, mig_hold_max[kind], hold_bound);
    $display("INFO at most %0d pages held a write for over %0d cycles at once", place_held_max,
             PlaceHeldCycles);
    $display("MEASURE hold_place_waiters=%0d", waiters);
    $display("MEASURE hold_place_port_wait_max=%0d", wait_max);
    $display("MEASURE hold_place_checker_waits=%0d", mig_place_waits);
    if (far_drain) $display("MEASURE far_promote_hold_max=%0d", mig_hold_max[kind]);
    else $display("MEASURE frame_compact_hold_max=%0d", mig_hold_max[kind]);
    if (mig_place_waits == 0) tb_fail("the migration checker saw no commit wait for a hold place");
    if (mig_hold_max[kind] > hold_bound)
      tb_fail($sformatf("a %s held its lock %0d cycles, past B + W of %0d", what, mig_hold_max[kind],
                        hold_bound));
    expect_tiers(0, PlacePages, M_NEAR);
    finish_full();
  endtask

  task test_walker_hold_place();
    place_run(1'b0);
  endtask

  // --------------------------------------------------------------------------
  // walker_hold_wait_far
  // --------------------------------------------------------------------------
  // The same with the promotes of a FAR_DRAIN of twelve far pages, whose
  // writes are served at the far source until the commit. Variant N has no
  // far tier, and there the command must complete BAD_COMMAND.
  task test_walker_hold_wait_far();
    if (!is_f()) begin
      bringup_small(12, CONTENT_CHUNKS, 2, 0);
      run_cmd("FAR_DRAIN in variant N", `HIC_CMD_FAR_DRAIN, 0, 0, 0, 1 << CPL_BAD_COMMAND, 0, 0);
      finish_full();
      return;
    end
    place_run(1'b1);
  endtask

  // --------------------------------------------------------------------------
  // walker_hold_wait
  // --------------------------------------------------------------------------
  // Three lanes on each of 20 pages keep 30 writes of each port in flight,
  // within the 32 that a port accepts.
  localparam int HoldWaitPages = 20;
  localparam int HoldWaitLanes = 3;

  bit              hold_wait_on;
  longint unsigned hold_wait_done [HoldWaitPages];

  // Lane l of a page writes its lines l, l + lanes and so on, one write in
  // flight, so no two writes of the page meet on a line.
  task hold_wait_writer(int page, int lane);
    int port;
    int id;
    int line;
    longint unsigned count;
    port = page % 2;
    id   = 8 + page / 2 + 64 * lane;
    line = lane;
    while (hold_wait_on) begin
      count = b_count_by_id[port][id];
      push_write(port, id, longint'(page) * 4096 + 64 * line, 0, BURST_INCR, 6, 0, 0);
      line += HoldWaitLanes;
      if (line >= 64) line = lane;
      while (b_count_by_id[port][id] == count) @(tick);
      hold_wait_done[page]++;
    end
  endtask

  // A pool grow frame compacts the pages while each is written by its own
  // lanes, one write in flight a lane, so every move in flight has its
  // commits cancelled and more than four want a hold place for their final
  // pass (HIC-MIG-11). A write held by a final pass delays only its own
  // lane, and the other moves go on receiving writes. Nothing is
  // stretched, so the migration checker counts a commit issued just after
  // a place left as a wait, and every lock is timed against B + W of
  // HIC-MIG-14.
  task test_walker_hold_wait();
    longint unsigned bound;
    int status;
    int count;
    bound = is_f() ? 203806 : 116506;
    program_geometry_with(4096, MGD_CHUNKS, 16384, FAR_FRAMES);
    for (int page = 0; page < HoldWaitPages; page++) begin
      void'(ref_load_page(page, ST_NEAR, CONTENT_CHUNKS, 2, PlaceFirstFrame + page));
      hold_wait_done[page] = 0;
    end
    ref_load_bitmaps();
    layout_pages = 4096;
    apb_write(`HIC_REG_CTRL, 32'h1);
    set_backpressure(100, 100, 30, 30);

    // command and writes
    cmd_push(`HIC_CMD_RESIZE, 1, PlaceGrowLimit, 0, 0, 1 << CPL_OK, HoldWaitPages, HoldWaitPages);
    copy_cpl_seen = 1'b0;
    fork
      begin
        wait_cpl("RESIZE with frame compacts", CmdLimit, status, count);
        copy_cpl_cycle = cycle;
        copy_cpl_seen  = 1'b1;
      end
    join_none
    hold_wait_on = 1'b1;
    for (int k = 0; k < HoldWaitPages * HoldWaitLanes; k++) begin
      automatic int page = k % HoldWaitPages;
      automatic int lane = k / HoldWaitPages;
      fork
        hold_wait_writer(page, lane);
      join_none
    end
    while (!copy_cpl_seen) @(tick);
    hold_wait_on = 1'b0;
    wait_idle();
    $display("INFO RESIZE completion seen at cycle %0d", copy_cpl_cycle);
    for (int page = 0; page < HoldWaitPages; page++)
      $display("INFO page %0d: %0d writes", page, hold_wait_done[page]);

    // checks
    $display("INFO %0d commits waited for a hold place, the longest %0d cycles at a lock age of %0d",
             mig_place_waits, mig_place_wait_max, mig_place_wait_age);
    $display("INFO longest frame compact lock %0d cycles, bound %0d",
             mig_hold_max[`HIC_MK_FRAME_COMPACT], bound);
    $display("MEASURE hold_place_waits=%0d", mig_place_waits);
    $display("MEASURE hold_place_wait_max=%0d", mig_place_wait_max);
    $display("MEASURE frame_compact_hold_max=%0d", mig_hold_max[`HIC_MK_FRAME_COMPACT]);
    if (mig_place_waits == 0) tb_fail("no frame compact commit waited for a hold place");
    if (mig_hold_max[`HIC_MK_FRAME_COMPACT] > bound)
      tb_fail($sformatf("a frame compact held its lock %0d cycles, past the bound of %0d",
                        mig_hold_max[`HIC_MK_FRAME_COMPACT], bound));
    expect_tiers(0, HoldWaitPages, M_NEAR);
    finish_full();
  endtask
