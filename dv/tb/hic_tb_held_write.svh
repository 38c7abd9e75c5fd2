// ============================================================================
// hic_tb_held_write.svh : requests beside writes held for a frame
// ============================================================================

  // A managed region of 8,192 chunks with the pool limit at 4,096 leaves 512
  // frames, and 512 near pages take every one of them. Demotion keeps its
  // reset value (off), so no frame is freed during the test.
  localparam int HeldHostPages = 4096;
  localparam int HeldChunks = 8192;
  localparam int HeldLimit = 4096;
  localparam int HeldNearPages = 512;
  localparam int HeldCompFirst = 1024;
  localparam int HeldCompPages = 32;
  localparam int HeldZeroFirst = 3000;
  localparam int HeldZeroWrites = 4;
  localparam int HeldCompWrites = 4;
  localparam int HeldTimeout = 20000;
  localparam int HeldNearReads = 16;
  localparam int HeldNearWrites = 8;
  localparam int HeldCompReads = 8;

  // IDs of each group on its port
  localparam int HeldWriteId = 0;
  localparam int HeldNearWriteId = 16;
  localparam int HeldNearReadId = 32;
  localparam int HeldCompReadId = 64;
  localparam int HeldSameReadId = 80;

  typedef struct {
    int port;
    int id;
    bit write;
    longint unsigned offered;
    longint unsigned waited;
    bit done;
  } held_req_t;

  held_req_t held_reqs[$];

  function automatic void held_track(int port, int id, bit write);
    held_req_t r;
    r.port = port;
    r.id = id;
    r.write = write;
    r.offered = cycle;
    r.waited = 0;
    r.done = 1'b0;
    held_reqs.push_back(r);
  endfunction

  // Marks the requests that have been answered, at their last R beat or B
  function automatic int held_update();
    int left;
    longint unsigned answered;
    left = 0;
    foreach (held_reqs[i]) begin
      if (held_reqs[i].done) continue;
      answered = held_reqs[i].write ? b_done_by_id[held_reqs[i].port][held_reqs[i].id] :
          r_done_by_id[held_reqs[i].port][held_reqs[i].id];
      if (answered > held_reqs[i].offered) begin
        held_reqs[i].done = 1'b1;
        held_reqs[i].waited = answered - held_reqs[i].offered;
      end else left++;
    end
    return left;
  endfunction

  task held_bringup();
    int filled;
    program_geometry_with(HeldHostPages, HeldChunks, HeldLimit, PrfFarFrames);
    filled = 0;
    for (int page = 0; page < HeldNearPages && ref_free_frames() > 0; page++) begin
      if (ref_load_page(page, ST_NEAR, CONTENT_PATTERN, 0, -1) < 0) break;
      filled++;
    end
    for (int i = 0; i < HeldCompPages; i++)
      void'(ref_load_page(HeldCompFirst + i, ST_COMP, CONTENT_CHUNKS, 1 + (i % 3), -1));
    if (ref_free_frames() != 0) begin
      tb_fail($sformatf("%0d frames still free after %0d near pages", ref_free_frames(), filled));
      end_test();
    end
    $display("INFO %0d near pages fill every frame", filled);
    ref_load_bitmaps();
    layout_pages = HeldHostPages;
    apb_write(`HIC_REG_CTRL, 32'h1);
    apb_write(`HIC_REG_ALLOC_TIMEOUT, HeldTimeout);
    wait_status_idle();
  endtask

  // --------------------------------------------------------------------------
  // Reads and writes behind held writes
  // --------------------------------------------------------------------------
  // Writes to zero and compressed pages on port 0 find no frame and are held
  // until ALLOC_TIMEOUT (HIC-PG-05). Reads and writes of near pages on both
  // ports and reads of compressed pages follow. A near request needs neither
  // a frame nor a migration, so HIC-MIG-15 leaves it no term, and it is
  // judged against the 4,000 cycles of HIC-PRF-04 under that target's DRAM
  // model. A read of a compressed page is served by a decompress-only job
  // (HIC-PG-04) and is judged against HIC-MIG-15 with F = ALLOC_TIMEOUT + 16.
  // Waits count from the cycle a request is first offered, not from its
  // handshake, so that a port that stops taking requests is seen. The host
  // keeps RREADY and BREADY high.
  task test_read_behind_held_write();
    longint unsigned start;
    longint unsigned addr;
    longint unsigned near_read_max;
    longint unsigned near_write_max;
    longint unsigned comp_read_max;
    longint unsigned held_min;
    longint unsigned held_max;
    longint unsigned comp_bound;
    int page;
    int left;
    held_bringup();
    set_backpressure(100, 88, 30, 90);
    held_reqs.delete();

    // held writes, port 0
    for (int i = 0; i < HeldZeroWrites + HeldCompWrites; i++) begin
      page = i < HeldZeroWrites ? HeldZeroFirst + i : HeldCompFirst + i;
      addr = longint'(page) * 4096 + 64 * (i % 32);
      ref_allow(page, cycle, cycle + HeldTimeout + 16 + BoundCycles);
      ref_expect_elog(`HIC_EC_ALLOC_TO, addr, 1, 2, 1);
      push_write(0, HeldWriteId + i, addr, 0, BURST_INCR, 6, 0, 0);
      held_track(0, HeldWriteId + i, 1'b1);
    end
    wait_cycles(500);

    // A read of a line that a held write reaches waits for its SLVERR
    // (HIC-ORD-01), so it is judged as a held write.
    for (int port = 0; port < 2; port++) begin
      addr = longint'(HeldZeroFirst + port) * 4096 + 64 * port;
      push_read(port, HeldSameReadId, addr, 0);
      held_track(port, HeldSameReadId, 1'b0);
    end
    wait_cycles(100);

    // near reads and writes and compressed reads, both ports
    for (int i = 0; i < HeldNearReads; i++) begin
      for (int port = 0; port < 2; port++) begin
        page = (37 * (2 * i + port) + 5) % HeldNearPages;
        push_read(port, HeldNearReadId + i, longint'(page) * 4096 + 64 * (i % 32), 3);
        held_track(port, HeldNearReadId + i, 1'b0);
        if (i < HeldNearWrites) begin
          page = (53 * (2 * i + port) + 11) % HeldNearPages;
          push_write(port, HeldNearWriteId + i, longint'(page) * 4096 + 64 * (32 + i), 1,
                     BURST_INCR, 6, 0, 0);
          held_track(port, HeldNearWriteId + i, 1'b1);
        end
        if (i < HeldCompReads) begin
          page = HeldCompFirst + HeldCompWrites + HeldZeroWrites + 2 * i + port;
          push_read(port, HeldCompReadId + i, longint'(page) * 4096 + 64 * (i % 64), 0);
          held_track(port, HeldCompReadId + i, 1'b0);
        end
      end
    end

    // answers within the time-out and one bound more
    start = cycle;
    left = held_update();
    while (left > 0 && cycle - start < HeldTimeout + 16 + 2 * BoundCycles) begin
      @(tick);
      left = held_update();
    end
    if (left > 0) begin
      tb_fail($sformatf("%0d requests unanswered %0d cycles after the near requests", left,
                        cycle - start));
      ref_dump_pending(cycle);
    end

    near_read_max = 0;
    near_write_max = 0;
    comp_read_max = 0;
    held_min = ~64'd0;
    held_max = 0;
    foreach (held_reqs[i]) begin
      if (!held_reqs[i].done) continue;
      if (held_reqs[i].id == HeldSameReadId) begin
        if (held_reqs[i].waited > held_max) held_max = held_reqs[i].waited;
      end else if (held_reqs[i].id >= HeldCompReadId) begin
        if (held_reqs[i].waited > comp_read_max) comp_read_max = held_reqs[i].waited;
      end else if (held_reqs[i].id >= HeldNearReadId) begin
        if (held_reqs[i].waited > near_read_max) near_read_max = held_reqs[i].waited;
      end else if (held_reqs[i].id >= HeldNearWriteId) begin
        if (held_reqs[i].waited > near_write_max) near_write_max = held_reqs[i].waited;
      end else begin
        if (held_reqs[i].waited < held_min) held_min = held_reqs[i].waited;
        if (held_reqs[i].waited > held_max) held_max = held_reqs[i].waited;
      end
    end
    foreach (held_reqs[i])
      if (held_reqs[i].id >= HeldNearWriteId && held_reqs[i].id < HeldCompReadId &&
          (!held_reqs[i].done || held_reqs[i].waited > BoundCycles))
        $display("INFO near %s port %0d id %0d offered at cycle %0d, AR taken at %0d, %s",
                 held_reqs[i].write ? "write" : "read", held_reqs[i].port, held_reqs[i].id,
                 held_reqs[i].offered, held_reqs[i].write ? 0 :
                 ar_cycle_by_id[held_reqs[i].port][held_reqs[i].id], held_reqs[i].done ?
                 $sformatf("answered after %0d cycles", held_reqs[i].waited) : "not answered");
    comp_bound = wait_bound_frames(HeldTimeout, dram_lat_max);
    $display("INFO near reads %0d, near writes %0d, compressed reads %0d, held writes %0d to %0d cycles",
             near_read_max, near_write_max, comp_read_max, held_min, held_max);
    $display("MEASURE max_read_wait=%0d", near_read_max);
    $display("MEASURE max_near_write_wait=%0d", near_write_max);
    $display("MEASURE max_comp_read_wait=%0d", comp_read_max);
    $display("MEASURE max_held_write_wait=%0d", held_max);
    if (near_read_max > BoundCycles)
      tb_fail($sformatf("a near read waited %0d cycles beside held writes, bound %0d",
                        near_read_max, BoundCycles));
    if (near_write_max > BoundCycles)
      tb_fail($sformatf("a near write waited %0d cycles beside held writes, bound %0d",
                        near_write_max, BoundCycles));
    if (comp_read_max > comp_bound)
      tb_fail($sformatf("a compressed read waited %0d cycles, past the bound of %0d (HIC-MIG-15)",
                        comp_read_max, comp_bound));
    if (held_min < HeldTimeout)
      tb_fail($sformatf("a held write was answered after %0d cycles, before ALLOC_TIMEOUT %0d",
                        held_min, HeldTimeout));
    if (held_max > HeldTimeout + 16 + BoundCycles)
      tb_fail($sformatf("a held write was answered after %0d cycles, past %0d", held_max,
                        HeldTimeout + 16 + BoundCycles));

    // the held writes changed nothing
    wait_idle();
    expect_tiers(HeldZeroFirst, HeldZeroWrites, M_ZERO);
    expect_tiers(HeldCompFirst, HeldCompWrites + HeldZeroWrites, M_COMP);
    if (ref_free_frames() != 0)
      tb_fail($sformatf("%0d frames free at the end, expected none", ref_free_frames()));
    finish_full();
  endtask
