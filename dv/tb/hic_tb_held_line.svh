// ============================================================================
// hic_tb_held_line.svh : host traffic beside a line held by a final pass
// ============================================================================

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam int HeldOtherFirst  = 100;
  localparam int HeldOtherFrame  = 4000;
  localparam int HeldOtherPages  = 8;
  localparam int HeldRounds      = 8;
  localparam int HeldRoundGap    = 400;
  localparam int HeldGateCycles  = 8000;
  localparam int HeldReachLimit  = 100000;
  localparam int HeldPairId      = 60;
  localparam int HeldOtherId     = 128;

  // Requests to pages that no migration holds meet none of the terms of
  // HIC-MIG-15, so the bound taken is the one of HIC-PRF-04.
  localparam int HeldOtherBound  = 4000;

  // --------------------------------------------------------------------------
  // Request timing
  // --------------------------------------------------------------------------
  longint unsigned held_other_max;
  string           held_other_max_what;
  int              held_other_open;
  int              held_other_late;
  longint unsigned held_pair_count [2];
  longint unsigned held_pair_done  [2];

  // One single-line request to a page that no migration holds, timed from
  // the cycle it is handed to the host driver to its response.
  task held_other(bit write, int port, int id, int page, int line);
    longint unsigned count;
    longint unsigned start;
    longint unsigned waited;
    string what;
    what  = $sformatf("%s of page %0d line %0d on port %0d (ID %0d)", write ? "write" : "read", page,
                      line, port, id);
    count = write ? b_count_by_id[port][id] : r_count_by_id[port][id];
    start = cycle;
    held_other_open++;
    if (write) push_write(port, id, longint'(page) * 4096 + 64 * line, 0);
    else push_read(port, id, longint'(page) * 4096 + 64 * line, 0);
    while ((write ? b_count_by_id[port][id] : r_count_by_id[port][id]) == count) @(tick);
    waited = cycle - start;
    held_other_open--;
    if (waited > held_other_max) begin
      held_other_max = waited;
      held_other_max_what = what;
    end
    if (waited > HeldOtherBound) begin
      held_other_late++;
      tb_fail($sformatf("%s answered after %0d cycles, past the bound of %0d", what, waited,
                        HeldOtherBound));
    end
  endtask

  task held_pair_watch(int index);
    while (b_count_by_id[1][HeldPairId + index] == held_pair_count[index]) @(tick);
    held_pair_done[index] = cycle;
  endtask

  // A page in its final pass, seen as a copy made a third time and a host
  // write left unanswered, or -1
  function int held_page_found(longint unsigned age);
    for (int page = 0; page < PlacePages; page++)
      if (place_copy_nth(page, 3) != 0 && place_oldest(page) != 0 && cycle - place_oldest(page) > age)
        return page;
    return -1;
  endfunction

  // --------------------------------------------------------------------------
  // held_line_writes
  // --------------------------------------------------------------------------
  // The writes and the grow of walker_hold_place, which cancel the commits
  // of every frame compact until a final pass holds host writes
  // (HIC-MIG-05). The DRAM model withholds the responses to third copies of
  // lines, so a final pass keeps its hold for HeldGateCycles. Once one holds
  // a write, two writes to one line of its page that its writers do not
  // write are sent on port 1, and single-line writes and reads of eight
  // near pages that no migration holds follow on both ports. Each of those
  // must be answered within HeldOtherBound, while the two writes to the
  // held line must wait for the commit.
  task test_held_line_writes();
    longint unsigned start;
    longint unsigned open_cycle;
    longint unsigned pair_cycle;
    longint unsigned hold_bound;
    int status;
    int count;
    int held_page;
    int held_line;

    hold_bound = is_f() ? 203806 : 116506;
    program_geometry_with(4096, MGD_CHUNKS, 16384, FAR_FRAMES);
    for (int page = 0; page < PlacePages; page++)
      void'(ref_load_page(page, ST_NEAR, CONTENT_CHUNKS, 2, PlaceFirstFrame + page));
    for (int k = 0; k < HeldOtherPages; k++)
      void'(ref_load_page(HeldOtherFirst + k, ST_NEAR, CONTENT_CHUNKS, 2, HeldOtherFrame + k));
    ref_load_bitmaps();
    layout_pages = 4096;
    apb_write(`HIC_REG_CTRL, 32'h1);
    set_backpressure(100, 95, 20, 50);

    // gate of final-pass copies
    dram_gate_lo = frame_line(0);
    dram_gate_hi = frame_line(MGD_FRAMES) - 1;
    dram_gate_from = 3;
    dram_gate_writes.delete();
    dram_gate_log_line.delete();
    dram_gate_log_cycle.delete();
    dram_gate_armed = 1'b1;
    dram_gate_closed = 1'b1;

    // command and lanes
    place_clear();
    cmd_push(`HIC_CMD_RESIZE, 1, PlaceGrowLimit, 0, 0, 1 << CPL_OK, PlacePages, PlacePages);
    copy_cpl_seen = 1'b0;
    fork
      begin
        wait_cpl("RESIZE grow", CmdLimit, status, count);
        copy_cpl_cycle = cycle;
        copy_cpl_seen  = 1'b1;
      end
    join_none
    place_writes_on = 1'b1;
    for (int k = 0; k < PlacePages * PlaceLanes; k++) begin
      automatic int page = k % PlacePages;
      automatic int lane = k / PlacePages;
      fork
        place_writer(page, lane);
      join_none
    end

    // final pass held
    start = cycle;
    while (held_page_found(200) < 0 && cycle - start < HeldReachLimit && !copy_cpl_seen) @(tick);
    held_page = held_page_found(200);
    if (held_page < 0) begin
      tb_fail("no frame compact held a host write in its final pass");
      dram_gate_closed = 1'b0;
      place_writes_on = 1'b0;
      while (!copy_cpl_seen) @(tick);
      wait_idle();
      dram_gate_armed = 1'b0;
      finish_full();
      return;
    end
    held_line = 48 + (held_page + PlacePages / 2) % PlacePages;
    $display("INFO page %0d in its final pass since cycle %0d holds a write since cycle %0d",
             held_page, place_copy_nth(held_page, 3), place_oldest(held_page));

    // two writes to one line of the held page
    pair_cycle = cycle;
    for (int i = 0; i < 2; i++) begin
      held_pair_count[i] = b_count_by_id[1][HeldPairId + i];
      held_pair_done[i] = 0;
      push_write(1, HeldPairId + i, longint'(held_page) * 4096 + 64 * held_line, 0);
    end
    for (int i = 0; i < 2; i++) begin
      automatic int k = i;
      fork
        held_pair_watch(k);
      join_none
    end
    wait_cycles(20);

    // traffic to other pages on both ports
    held_other_max = 0;
    held_other_max_what = "";
    held_other_open = 0;
    held_other_late = 0;
    for (int round = 0; round < HeldRounds; round++) begin
      for (int k = 0; k < HeldOtherPages; k++) begin
        automatic int r = round;
        automatic int p = k;
        automatic int id = HeldOtherId + HeldOtherPages * r + p;
        fork
          held_other(1'b1, 1, id, HeldOtherFirst + p, r);
          held_other(1'b0, 1, id, HeldOtherFirst + p, 32 + r);
          held_other(1'b1, 0, id, HeldOtherFirst + p, 16 + r);
          held_other(1'b0, 0, id, HeldOtherFirst + p, 48 + r);
        join_none
      end
      wait_cycles(HeldRoundGap);
    end

    // places free
    while (cycle - pair_cycle < HeldGateCycles) @(tick);
    open_cycle = cycle;
    for (int i = 0; i < 2; i++)
      if (held_pair_done[i] != 0)
        tb_fail($sformatf("write %0d to the held line answered at cycle %0d, before the final pass ended at %0d",
                          i, held_pair_done[i], open_cycle));
    dram_gate_closed = 1'b0;
    while (!copy_cpl_seen) @(tick);
    place_writes_on = 1'b0;
    wait_idle();
    dram_gate_armed = 1'b0;
    for (int i = 0; i < 2; i++) begin
      if (held_pair_done[i] == 0) tb_fail($sformatf("write %0d to the held line never answered", i));
      else if (held_pair_done[i] - pair_cycle > hold_bound)
        tb_fail($sformatf("write %0d to the held line waited %0d cycles, past B + W of %0d", i,
                          held_pair_done[i] - pair_cycle, hold_bound));
    end
    if (held_other_open != 0) tb_fail($sformatf("%0d requests to other pages never answered",
                                                 held_other_open));
    $display("INFO held line writes answered at %0d and %0d, gate opened at %0d",
             held_pair_done[0], held_pair_done[1], open_cycle);
    $display("INFO longest wait %0d cycles, %s, %0d requests past %0d", held_other_max,
             held_other_max_what, held_other_late, HeldOtherBound);
    $display("MEASURE held_line_other_wait_max=%0d", held_other_max);
    $display("MEASURE held_line_write_wait=%0d",
             (held_pair_done[1] > held_pair_done[0] ? held_pair_done[1] : held_pair_done[0]) - pair_cycle);
    expect_tiers(0, PlacePages, M_NEAR);
    expect_tiers(HeldOtherFirst, HeldOtherPages, M_NEAR);
    finish_full();
  endtask
