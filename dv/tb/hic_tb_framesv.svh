// ============================================================================
// hic_tb_framesv.svh : frame shortage tests
// ============================================================================

  // --------------------------------------------------------------------------
  // Long form of random_mig_sched
  // --------------------------------------------------------------------------
  task test_random_mig_sched_full();
    sched_pages = PrfHostPages;
    sched_compact_chunks = 4096;
    sched_resizes_after_reset = 1;
    test_random_mig_sched();
  endtask

  // --------------------------------------------------------------------------
  // Walker commands with the free frames near the watermark
  // --------------------------------------------------------------------------
  // The frame pool holds 1,024 frames above a pool limit of 12,288 chunks.
  // Near pages of pattern content, flagged incompressible, fill the 512
  // frames that a grow to 16,384 chunks takes and more, and a few cold
  // compressible near pages are all that frame recovery can demote besides
  // pages that the test promotes. ALLOC_TIMEOUT is raised, so a write held
  // for a frame waits for demotion to free one rather than answer SLVERR.
  localparam int ShortHostPages = 4096;
  localparam int ShortChunks = 20480;
  localparam int ShortLimit = 12288;
  localparam int ShortGrowLimit = 16384;
  localparam int ShortPattern = 760;
  localparam int ShortCold = 64;
  localparam int ShortOkFirst = 1000;
  localparam int ShortOkPages = 40;
  localparam int ShortOutFirst = 1100;
  localparam int ShortOutPages = 200;
  localparam int ShortDemandComp = 2000;
  localparam int ShortDemandZero = 3000;
  localparam int ShortDemandPages = 20;
  localparam int ShortReadFirst = 2100;
  localparam int ShortReadPages = 50;
  localparam int ShortEpoch = 2000;

  int short_pages[$];
  int short_generation;
  int short_write_pct;
  int short_no_space;

  task short_bringup();
    program_geometry_with(ShortHostPages, ShortChunks, ShortLimit, PrfFarFrames);
    for (int page = 0; page < ShortPattern; page++)
      void'(ref_load_page(page, ST_NEAR, CONTENT_PATTERN, 0, -1));
    for (int page = ShortPattern; page < ShortPattern + ShortCold; page++)
      void'(ref_load_page(page, ST_NEAR, CONTENT_CHUNKS, 2, -1));
    for (int i = 0; i < ShortOkPages; i++)
      void'(ref_load_page(ShortOkFirst + i, ST_COMP, CONTENT_CHUNKS, 1 + (i % 3), -1));
    for (int i = 0; i < ShortOutPages; i++)
      void'(ref_load_page(ShortOutFirst + i, ST_COMP, CONTENT_CHUNKS, 1 + (i % 3), -1));
    for (int i = 0; i < 3 * ShortDemandPages; i++)
      void'(ref_load_page(ShortDemandComp + i, ST_COMP, CONTENT_CHUNKS, 1 + (i % 3), -1));
    for (int i = 0; i < 2 * ShortReadPages; i++)
      void'(ref_load_page(ShortReadFirst + i, ST_COMP, CONTENT_CHUNKS, 1 + (i % 3), -1));
    ref_load_bitmaps();
    ref_mark_incompressible(0, ShortPattern);
    layout_pages = ShortHostPages;
    apb_write(`HIC_REG_CTRL, 32'h1);
  endtask

  // Bursts on both ports over the pages of short_pages
  task short_thread();
    int generation;
    int page;
    generation = short_generation;
    forever begin
      wait_queue_room(8);
      if (generation != short_generation) break;
      page = short_pages[$urandom_range(short_pages.size() - 1)];
      random_burst($urandom_range(1), $urandom_range(99) < short_write_pct, page, 31, 8);
    end
  endtask

  // One single-line read of each page of a compressed set every 1,000 cycles,
  // so that reads of compressed pages keep arriving while a walk is paused.
  // They do not wait for queue room, which the bursts always take.
  task short_read_thread(int first);
    int generation;
    int count;
    generation = short_generation;
    count = 0;
    for (int i = 0; i < ShortReadPages; i++) begin
      wait_cycles(1000);
      if (generation != short_generation) break;
      push_read(i % 2, 32 + (i % 32), longint'(first + i) * 4096 + 64 * (i % 64), 0);
      count++;
    end
    $display("INFO %0d single reads of compressed pages from page %0d", count, first);
  endtask

  // A compressed and a zero page set of ShortDemandPages each, and in the
  // short phases the reads of a further compressed set
  task short_start(int set, int write_pct);
    short_pages.delete();
    for (int i = 0; i < ShortDemandPages; i++) begin
      short_pages.push_back(ShortDemandComp + ShortDemandPages * set + i);
      short_pages.push_back(ShortDemandZero + ShortDemandPages * set + i);
    end
    short_write_pct = write_pct;
    short_generation++;
    fork
      short_thread();
    join_none
    if (set > 0)
      fork
        automatic int first = ShortReadFirst + ShortReadPages * (set - 1);
        short_read_thread(first);
      join_none
  endtask

  // A stall is described before the watchdog ends the test.
  task short_stop();
    longint unsigned start;
    bit [31:0] value;
    bit slverr;
    short_generation++;
    start = cycle;
    while (host_pending() > 0) begin
      @(tick);
      if (cycle - start == 15000) begin
        apb_read_raw(`HIC_REG_STATUS, value, slverr);
        $display("INFO %0d requests pending 15,000 cycles after the bursts stopped, STATUS %08x",
                 host_pending(), value);
        ref_dump_pending(cycle);
      end
    end
    wait_idle();
  endtask

  // An exact point for the model's space prediction. Demotion is stopped
  // over the FLUSH and the table check, because HIC-MEM-05 holds only after
  // a FLUSH on an idle block, and a demote that starts during the FLUSH
  // commits after it.
  task short_mark(int low_wm, int high_wm, int enables);
    if (enables[0]) policy_set(0, 0, 2, 32, low_wm, high_wm, ShortEpoch, enables & ~1);
    flush_tables();
    ref_space_mark(1, cycle);
    $display("INFO space mark at cycle %0d: %0d free frames", cycle, ref_space_free());
    if (enables[0]) policy_set(0, 0, 2, 32, low_wm, high_wm, ShortEpoch, enables);
  endtask

  // Runs a walker command under bursts. With expect_short clear the worst
  // case leaves frames even once the bursts have touched every page of their
  // set, so the model does not predict a shortage and the command must end
  // OK. With it set the worst case runs out at the push already, and the
  // model accepts NO_SPACE or OK.
  task short_command(string what, int op, int arg0, int arg1, bit expect_short, int set,
                     output int status, output int count);
    int margin;
    margin = ref_space_frames_margin(op, arg0, arg1);
    $display("INFO %s: worst case leaves %0d frames above the reserve and the held frames", what,
             margin);
    if (expect_short ? margin > 0 : margin - 2 * ShortDemandPages <= 0)
      tb_fail($sformatf("%s: a margin of %0d frames does not fit the case, shortage %0d", what,
                        margin, expect_short));
    short_start(set, 40);
    wait_cycles(300);
    run_cmd_status(what, op, arg0, arg1, 0, 1 << CPL_OK, status, count);
    $display("INFO %s: status %0d count %0d after %0d cycles, shortage predicted by the model %0d",
             what, status, count, cpl_cycles, ref_space_last());
    if (status == CPL_NO_SPACE) short_no_space++;
    wait_cycles(500);
    short_stop();
  endtask

  task test_frame_shortage();
    int status;
    int count;
    short_bringup();
    raise_alloc_timeout();
    set_backpressure(90, 88, 10, 90);
    host_wait_begin();

    // room for the worst case, with FRAME_LOW_WM at 8
    policy_set(0, 0, 2, 32, 8, 16, ShortEpoch, 2);
    short_mark(8, 16, 2);
    short_command("RANGE_DISABLE with room", `HIC_CMD_RANGE_DISABLE, ShortOkFirst, ShortOkPages,
                  1'b0, 0, status, count);
    if (status != CPL_OK || count != ShortOkPages)
      tb_fail($sformatf("RANGE_DISABLE with room: status %0d count %0d, expected OK and %0d",
                        status, count, ShortOkPages));
    run_cmd("RANGE_ENABLE", `HIC_CMD_RANGE_ENABLE, ShortOkFirst, ShortOkPages, 0, 1 << CPL_OK, 0,
            0);
    expect_tiers(ShortOkFirst, ShortOkPages, M_NEAR);

    // More than the frames and the reserve hold, with FRAME_LOW_WM at 48.
    // Background demotion of cold pages runs from the end of this mark on,
    // because once a command has ended NO_SPACE only demotion can give a
    // held write its frame. It and frame recovery may demote the pages of
    // the first range.
    short_mark(48, 96, 3);
    expect_tiers(ShortOkFirst, ShortOkPages, M_NEAR | M_COMP | M_ZERO);
    short_command("RANGE_DISABLE short of frames", `HIC_CMD_RANGE_DISABLE, ShortOutFirst,
                  ShortOutPages, 1'b1, 1, status, count);
    if (count > ShortOutPages)
      tb_fail($sformatf("RANGE_DISABLE short of frames: count %0d of %0d pages", count,
                        ShortOutPages));
    run_cmd("RANGE_ENABLE", `HIC_CMD_RANGE_ENABLE, ShortOutFirst, ShortOutPages, 0, 1 << CPL_OK,
            0, 0);
    short_mark(48, 96, 3);
    short_command("RESIZE grow short of frames", `HIC_CMD_RESIZE, ShortGrowLimit, 0, 1'b1, 2,
                  status, count);
    if (status == CPL_OK) check_pool_limit(ShortGrowLimit);
    else begin
      check_pool_limit(ShortLimit);
      run_cmd("RESIZE back to the old limit", `HIC_CMD_RESIZE, ShortLimit, 0, 0, 1 << CPL_OK);
      check_pool_limit(ShortLimit);
    end
    $display("INFO %0d walker commands ended NO_SPACE, %0d accepted on a predicted shortage",
             short_no_space, ref_space_predicted());
    $display("MEASURE frame_shortage_no_space=%0d", short_no_space);

    // Every page touched is read back with promotion off, so that the reads
    // wait for no frame. The waits of the whole run are then judged with F =
    // A of HIC-MIG-15, because the bursts touch fewer pages than the frames
    // free at each mark and no read loses its frame to others.
    ref_space_mark(0, cycle);
    policy_set(0, 0, 2, 32, 48, 96, ShortEpoch, 0);
    read_pages(ShortOkFirst, ShortOkPages, 63);
    read_pages(ShortOutFirst, ShortOutPages, 63);
    read_pages(ShortDemandComp, 3 * ShortDemandPages, 63);
    read_pages(ShortDemandZero, 3 * ShortDemandPages, 63);
    read_pages(ShortReadFirst, 2 * ShortReadPages, 63);
    read_pages(ShortPattern, ShortCold, 63);
    wait_idle();
    host_wait_end(wait_bound_walk(dram_lat_max));
    finish_full();
  endtask
