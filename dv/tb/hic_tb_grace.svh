// ============================================================================
// hic_tb_grace.svh : promote load beside a range disable
// ============================================================================

  localparam int LoadPages = 400;
  localparam int LoadNear = 40;
  localparam int LoadComp = 240;
  localparam int LoadRangeFirst = 300;
  localparam int LoadRangeCount = 100;
  localparam int LoadLatency = 100;
  localparam int LoadWritePct = 40;

  // --------------------------------------------------------------------------
  // Layout
  // --------------------------------------------------------------------------
  // Exact tier counts, placed in a seeded order. Zero pages are the pages
  // left unloaded.
  task load_bringup();
    int states[$];
    program_geometry_with(LoadPages, MGD_CHUNKS, POOL_LIMIT, FAR_FRAMES);
    for (int i = 0; i < LoadPages; i++)
      states.push_back(i < LoadNear ? ST_NEAR : (i < LoadNear + LoadComp ? ST_COMP : ST_ZERO));
    states.shuffle();
    for (int page = 0; page < LoadPages; page++) begin
      case (states[page])
        ST_NEAR: void'(ref_load_page(page, ST_NEAR, CONTENT_PATTERN, 0, -1));
        ST_COMP: void'(ref_load_page(page, ST_COMP, CONTENT_CHUNKS, 1 + $urandom_range(2), -1));
        default: ;
      endcase
    end
    ref_load_bitmaps();
    layout_pages = LoadPages;
    apb_write(`HIC_REG_CTRL, 32'h1);
    raise_alloc_timeout();
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  // A RANGE_DISABLE of the last 100 pages, then one single-beat burst to
  // every compressed and zero page at once, on both ports. Each port and
  // direction gets its own IDs in turn, so no response waits behind another
  // of its ID. The DRAM model answers after a fixed latency (+dram_latency,
  // 100 unless given) with no backpressure, and the host keeps every READY
  // high. Reads are judged against HIC-MIG-15 and locks by hold_bounded.
  task test_promote_load_grace();
    int latency;
    int pages[$];
    int initial_state[LoadPages];
    int written[int];
    int allowed;
    int next_id[2][2];
    int comp_in_range;
    int state;
    int port;
    int status;
    int count;
    int bad;
    bit write;
    string parts;
    longint unsigned addr;

    latency = LoadLatency;
    void'($value$plusargs("dram_latency=%d", latency));
    load_bringup();
    set_backpressure(100, 100, latency, latency);
    expect_tiers(0, LoadPages, M_ZERO | M_NEAR | M_COMP);
    if (ref_pages_in_state(0, LoadPages, ST_COMP) != LoadComp ||
        ref_pages_in_state(0, LoadPages, ST_NEAR) != LoadNear)
      tb_fail($sformatf("layout holds %0d compressed and %0d near pages, expected %0d and %0d",
                        ref_pages_in_state(0, LoadPages, ST_COMP),
                        ref_pages_in_state(0, LoadPages, ST_NEAR), LoadComp, LoadNear));
    comp_in_range = ref_pages_in_state(LoadRangeFirst, LoadRangeCount, ST_COMP);
    for (int page = 0; page < LoadPages; page++) begin
      initial_state[page] = ref_table_state(page);
      if (initial_state[page] != ST_NEAR) pages.push_back(page);
    end
    pages.shuffle();
    $display("INFO DRAM latency %0d, %0d pages to access, %0d compressed pages in the range",
             latency, pages.size(), comp_in_range);

    // the walk count is at most the compressed pages of the range, fewer
    // where a demand promote moved a page first
    for (int kind = 0; kind < 16; kind++) max_lock_hold[kind] = 0;
    wait_worst_total = 0;
    host_wait_begin();
    cmd_push(`HIC_CMD_RANGE_DISABLE, $urandom_range(255), LoadRangeFirst, LoadRangeCount, 0,
             1 << CPL_OK, 0, comp_in_range);
    foreach (pages[i]) begin
      port  = $urandom_range(1);
      write = $urandom_range(99) < LoadWritePct;
      addr  = longint'(pages[i]) * 4096 + 64 * $urandom_range(63);
      if (write) begin
        push_write(port, next_id[port][1], addr, 0);
        written[pages[i]] = 1;
      end else begin
        push_read(port, next_id[port][0], addr, 0);
      end
      next_id[port][write] = (next_id[port][write] + 1) % 256;
    end
    $display("INFO %0d reads and %0d writes pushed at cycle %0d", pages.size() - written.size(),
             written.size(), cycle);

    wait_cpl("RANGE_DISABLE under the promote load", CmdLimit, status, count);
    wait_idle();
    parts = "";
    for (int c = 0; c < WAIT_CLASSES; c++)
      parts = $sformatf("%s %s %0d", parts, WaitClassName[c], wait_worst_part[c]);
    $display("INFO longest line inside the block, a %s of %0d cycles:%s",
             wait_worst_write ? "write" : "read", wait_worst_total, parts);
    $display("INFO longest lock hold by migration kind 0 to 7: %0d %0d %0d %0d %0d %0d %0d %0d",
             max_lock_hold[0], max_lock_hold[1], max_lock_hold[2], max_lock_hold[3],
             max_lock_hold[4], max_lock_hold[5], max_lock_hold[6], max_lock_hold[7]);
    host_wait_end(wait_bound_walk(latency));

    // tiers after the load: a written page is near, a read leaves a zero
    // page zero, and no compressed page is left in the range
    flush_tables();
    bad = 0;
    for (int page = 0; page < LoadPages; page++) begin
      state = ref_table_state(page);
      if (written.exists(page) || initial_state[page] == ST_NEAR) allowed = M_NEAR;
      else if (initial_state[page] == ST_ZERO) allowed = M_ZERO;
      else if (page >= LoadRangeFirst && page < LoadRangeFirst + LoadRangeCount) allowed = M_NEAR;
      else allowed = M_NEAR | M_COMP;
      if (state < 0 || ((1 << state) & allowed) == 0) begin
        bad++;
        if (bad <= 8)
          tb_fail($sformatf("page %0d in state %0d after the load, was %0d%s", page, state,
                            initial_state[page], written.exists(page) ? " and written" : ""));
      end
    end
    expect_tiers(LoadRangeFirst, LoadRangeCount, M_NEAR | M_ZERO);
    finish_full();
  endtask
