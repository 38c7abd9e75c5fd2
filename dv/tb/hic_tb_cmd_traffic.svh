// ============================================================================
// hic_tb_cmd_traffic.svh : every command kind under host traffic
// ============================================================================

  localparam int CmdTrafficPages = 2048;
  localparam int CmdTrafficHot = 256;
  localparam int CmdTrafficShrunk = 12288;
  localparam int CmdTrafficInitFirst = 1024;
  localparam int CmdTrafficInitCount = 64;
  localparam int CmdTrafficRangeA = 512;
  localparam int CmdTrafficRangeB = 1280;
  localparam int CmdTrafficRangeCount = 256;
  localparam int CmdTrafficCompactA = 0;
  localparam int CmdTrafficCompactB = 2048;
  localparam int CmdTrafficCompactCount = 2048;
  localparam int CmdTrafficStates = M_ZERO | M_NEAR | M_COMP | M_FAR;

  int cmd_traffic_generation;
  int cmd_traffic_skip_first;
  int cmd_traffic_skip_count;

  // --------------------------------------------------------------------------
  // Layout
  // --------------------------------------------------------------------------
  // Hot near pages first, then every tier in turn. Half of the cold near
  // pages hold content of one to three chunks, so that demotion can make
  // compressed pages again once it is enabled.
  task cmd_traffic_bringup();
    program_geometry_with(CmdTrafficPages, PrfChunks, PrfLimit, PrfFarFrames);
    for (int page = 0; page < CmdTrafficPages; page++) begin
      if (page < CmdTrafficHot) begin
        void'(ref_load_page(page, ST_NEAR, CONTENT_PATTERN, 0, -1));
        continue;
      end
      case (page % 8)
        1, 6: void'(ref_load_page(page, ST_NEAR, CONTENT_PATTERN, 0, -1));
        4: void'(ref_load_page(page, ST_NEAR, CONTENT_CHUNKS, 1 + $urandom_range(2), -1));
        2, 5: void'(ref_load_page(page, ST_COMP, CONTENT_CHUNKS, 1 + $urandom_range(2), -1));
        3:
        if (is_f()) void'(ref_load_page(page, ST_FAR, CONTENT_CHUNKS, 1 + $urandom_range(6), -1));
        else void'(ref_load_page(page, ST_COMP, CONTENT_CHUNKS, 3, -1));
        default: ;
      endcase
    end
    ref_load_bitmaps();
    layout_pages = CmdTrafficPages;
    apb_write(`HIC_REG_CTRL, 32'h1);
    raise_alloc_timeout();
    expect_tiers(0, CmdTrafficPages, CmdTrafficStates);
  endtask

  // --------------------------------------------------------------------------
  // Host traffic
  // --------------------------------------------------------------------------
  // Random bursts on both ports, most of them to the hot pages. Pages of a
  // running INIT are skipped, because host traffic must stay away from them
  // (HIC-CMD-03). A thread ends when the generation moves on.
  task cmd_traffic_thread();
    int generation;
    int page;
    generation = cmd_traffic_generation;
    forever begin
      wait_queue_room(8);
      if (generation != cmd_traffic_generation) break;
      do begin
        page = ($urandom_range(99) < 60) ? $urandom_range(CmdTrafficHot - 1) :
            $urandom_range(CmdTrafficPages - 1);
      end while (page >= cmd_traffic_skip_first &&
                 page < cmd_traffic_skip_first + cmd_traffic_skip_count);
      random_burst($urandom_range(1), $urandom_range(99) < 40, page, 31, 8);
    end
  endtask

  task cmd_traffic_start();
    cmd_traffic_generation++;
    fork
      cmd_traffic_thread();
    join_none
  endtask

  task cmd_traffic_stop();
    cmd_traffic_generation++;
  endtask

  // Traffic alone for a random time, so that each command meets the block
  // in a different state.
  task cmd_traffic_gap();
    wait_cycles(500 + $urandom_range(2500));
  endtask

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  task check_far_state(int expected);
    bit [31:0] value;
    bit slverr;
    if (!is_f()) return;
    apb_read_raw(`HIC_REG_STATUS, value, slverr);
    if (slverr || int'(value[5:4]) != expected)
      tb_fail($sformatf(
              "STATUS %08x after the far command, expected STATUS.FAR %0d", value, expected));
  endtask

  task check_no_gap();
    bit [31:0] value;
    bit slverr;
    apb_read_raw(`HIC_REG_STATUS, value, slverr);
    if (slverr || value[6]) tb_fail($sformatf("STATUS %08x after a resize completed OK", value));
  endtask

  // --------------------------------------------------------------------------
  // Phase A: promotion only
  // --------------------------------------------------------------------------
  // No background demotion runs, so the DRAM table read after a FLUSH gives
  // upper bounds of the pages each walk can move, and the ranges checked at
  // the quiet point stay as the commands left them.
  task cmd_traffic_phase_a();
    int limit;
    int far_pages;
    int status;
    int count;

    // moved thresholds, promotion only
    policy_set(8, 0, 2, 16, 16, 64, 3000, 2);
    cmd_traffic_gap();

    // INIT of a range the traffic leaves alone
    cmd_traffic_stop();
    flush_tables();
    ref_init_keep(CmdTrafficInitFirst, CmdTrafficInitCount);
    cmd_traffic_skip_first = CmdTrafficInitFirst;
    cmd_traffic_skip_count = CmdTrafficInitCount;
    cmd_traffic_start();
    wait_cycles(200);
    run_cmd("INIT under traffic", `HIC_CMD_INIT, CmdTrafficInitFirst, CmdTrafficInitCount, 0,
            1 << CPL_OK, CmdTrafficInitCount, CmdTrafficInitCount);
    cmd_traffic_skip_count = 0;
    cmd_traffic_gap();

    // shrink by a quarter
    limit = ref_pages_with_chunks(CmdTrafficShrunk, PrfLimit);
    run_cmd("RESIZE shrink", `HIC_CMD_RESIZE, CmdTrafficShrunk, 0, 0, 1 << CPL_OK, 0, limit);
    report_walk_rate("shrink");
    check_pool_limit(CmdTrafficShrunk);
    check_no_gap();
    cmd_traffic_gap();

    // FLUSH, which also makes the table exact for the next bound
    run_cmd("FLUSH under traffic", `HIC_CMD_FLUSH, 0, 0, 0, 1 << CPL_OK);
    count = ref_pages_with_chunks(CmdTrafficCompactA, CmdTrafficCompactA + CmdTrafficCompactCount);
    run_cmd("COMPACT", `HIC_CMD_COMPACT, CmdTrafficCompactA, CmdTrafficCompactCount, 0, 1 << CPL_OK,
            0, count);
    ref_expect_no_chunks(CmdTrafficCompactA, CmdTrafficCompactA + CmdTrafficCompactCount);
    cmd_traffic_gap();

    // a disable with the grow queued behind it, then the enable
    count = ref_pages_in_state(CmdTrafficRangeA, CmdTrafficRangeCount, ST_COMP);
    cmd_push(`HIC_CMD_RANGE_DISABLE, $urandom_range(255), CmdTrafficRangeA, CmdTrafficRangeCount, 0,
             1 << CPL_OK, 0, count);
    cmd_push(`HIC_CMD_RESIZE, $urandom_range(255), PrfLimit, 0, 0, 1 << CPL_OK, 0, CmdTrafficPages);
    wait_cpl("RANGE_DISABLE", CmdLimit, status, count);
    wait_cpl("RESIZE grow behind RANGE_DISABLE", CmdLimit, status, count);
    check_pool_limit(PrfLimit);
    check_no_gap();
    cmd_traffic_gap();
    run_cmd("RANGE_ENABLE", `HIC_CMD_RANGE_ENABLE, CmdTrafficRangeA, CmdTrafficRangeCount, 0,
            1 << CPL_OK, 0, 0);
    cmd_traffic_gap();

    // drain and online, which variant N answers with BAD_COMMAND
    far_pages = is_f() ? ref_pages_in_state(0, CmdTrafficPages, ST_FAR) : 0;
    run_cmd("FAR_DRAIN", `HIC_CMD_FAR_DRAIN, 0, 0, 0, 1 << CPL_OK, far_pages, far_pages);
    check_far_state(0);
    cmd_traffic_gap();
    run_cmd("FAR_ONLINE", `HIC_CMD_FAR_ONLINE, 0, 0, 0, 1 << CPL_OK, 0, 0);
    check_far_state(1);
    cmd_traffic_gap();

    // quiet point
    cmd_traffic_stop();
    expect_tiers(CmdTrafficInitFirst, CmdTrafficInitCount, M_ZERO | M_NEAR);
    expect_tiers(CmdTrafficRangeA, CmdTrafficRangeCount, M_ZERO | M_NEAR | M_FAR);
    if (is_f()) expect_tiers(0, CmdTrafficPages, M_ZERO | M_NEAR | M_COMP);
    quiescent_check();
    expect_tiers(CmdTrafficInitFirst, CmdTrafficInitCount, CmdTrafficStates);
    expect_tiers(CmdTrafficRangeA, CmdTrafficRangeCount, CmdTrafficStates);
    expect_tiers(0, CmdTrafficPages, CmdTrafficStates);
    ref_expect_no_chunks(0, 0);
  endtask

  // --------------------------------------------------------------------------
  // Phase B: demotion and promotion in the background
  // --------------------------------------------------------------------------
  task cmd_traffic_phase_b();
    int status;
    int count;

    // moved thresholds, demotion and, in F, far demotion and promotion on
    cmd_traffic_start();
    policy_set(4, 200, 2, 8, 16, 64, 3000, is_f() ? 15 : 3);
    cmd_traffic_gap();

    run_cmd("RESIZE shrink under demotion", `HIC_CMD_RESIZE, CmdTrafficShrunk, 0, 0, 1 << CPL_OK, 0,
            CmdTrafficPages);
    check_pool_limit(CmdTrafficShrunk);
    check_no_gap();
    cmd_traffic_gap();

    run_cmd("COMPACT under demotion", `HIC_CMD_COMPACT, CmdTrafficCompactB, CmdTrafficCompactCount,
            0, 1 << CPL_OK, 0, CmdTrafficPages);
    cmd_traffic_gap();

    cmd_push(`HIC_CMD_RANGE_DISABLE, $urandom_range(255), CmdTrafficRangeB, CmdTrafficRangeCount, 0,
             1 << CPL_OK, 0, CmdTrafficRangeCount);
    cmd_push(`HIC_CMD_RESIZE, $urandom_range(255), PrfLimit, 0, 0, 1 << CPL_OK, 0, CmdTrafficPages);
    cmd_push(`HIC_CMD_FLUSH, $urandom_range(255), 0, 0, 0, 1 << CPL_OK);
    wait_cpl("RANGE_DISABLE under demotion", CmdLimit, status, count);
    wait_cpl("RESIZE grow under demotion", CmdLimit, status, count);
    wait_cpl("FLUSH behind RESIZE", CmdLimit, status, count);
    check_pool_limit(PrfLimit);
    check_no_gap();
    cmd_traffic_gap();
    run_cmd("RANGE_ENABLE under demotion", `HIC_CMD_RANGE_ENABLE, CmdTrafficRangeB,
            CmdTrafficRangeCount, 0, 1 << CPL_OK, 0, 0);
    cmd_traffic_gap();

    run_cmd("FAR_DRAIN under demotion", `HIC_CMD_FAR_DRAIN, 0, 0, 0, 1 << CPL_OK, 0,
            CmdTrafficPages);
    check_far_state(0);
    cmd_traffic_gap();
    run_cmd("FAR_ONLINE under demotion", `HIC_CMD_FAR_ONLINE, 0, 0, 0, 1 << CPL_OK, 0, 0);
    check_far_state(1);
    cmd_traffic_gap();
    cmd_traffic_stop();
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  task test_cmd_under_traffic();
    cmd_traffic_bringup();
    random_backpressure();
    host_wait_begin();
    cmd_traffic_start();
    cmd_traffic_phase_a();
    cmd_traffic_phase_b();
    wait_idle();
    host_wait_end(wait_bound_walk(dram_lat_max));
    finish_full();
  endtask
