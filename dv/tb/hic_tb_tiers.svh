// ============================================================================
// hic_tb_tiers.svh : tests of migrations, commands, policy and interrupts
// ============================================================================

  localparam int CmdLimit = 400000;
  localparam int BoundCycles = 4000;
  localparam int PrfHostPages = 8192;
  localparam int PrfChunks = 65536;
  localparam int PrfLimit = 16384;
  localparam int PrfFarFrames = 2048;
  localparam int CompFirst = 9000;
  localparam int CompCount = 256;
  localparam int FarFirst = 9400;
  localparam int FarCount = 64;

  // State masks for tier expectations
  localparam int M_ZERO = 1 << ST_ZERO;
  localparam int M_NEAR = 1 << ST_NEAR;
  localparam int M_COMP = 1 << ST_COMP;
  localparam int M_FAR = 1 << ST_FAR;
  localparam int M_ERROR = 1 << ST_ERROR;

  // Traffic thread knobs
  bit traffic_on;
  bit traffic_started;
  int traffic_hot_lo;
  int traffic_hot_count;
  int traffic_all_pages;
  int traffic_write_pct = 50;
  int layout_pages = HOST_PAGES;
  int epoch_now = EPOCH_CYCLES_RESET;
  int policy_en_now = 2;

  // A test stops before its next long wait once it has failed, so that it
  // ends soon while its feature is missing.
  task checkpoint(string step);
    if (tb_errors + ref_errors() > 0) begin
      $display("INFO stopped before %s after the failures above", step);
      dump_elog();
      end_test();
    end
  endtask

  // Prints the records left in the error log, for a test that stops early.
  task dump_elog();
    bit [31:0] status;
    bit [31:0] word[4];
    bit slverr;
    apb_read_raw(`HIC_REG_ELOG_STATUS, status, slverr);
    $display("INFO error log: %0d records, overflow %0d, %0d dropped", status[4:0], status[8],
             status[31:16]);
    for (int i = 0; i < int'(status[4:0]); i++) begin
      for (int k = 0; k < 4; k++) apb_read_raw(12'(`HIC_REG_ELOG_DATA0 + 4 * k), word[k], slverr);
      $display("INFO record code %02x id %02x port %0d write %0d resp %0d addr %02x%08x %s %06x %s %0d",
               word[0][7:0], word[0][15:8], word[0][16], word[0][17], word[0][19:18], word[2][7:0],
               word[1], "info", word[2][31:8], "cycle", word[3]);
      apb_access(1'b1, `HIC_REG_ELOG_POP, 32'h1);
    end
  endtask

  // --------------------------------------------------------------------------
  // Commands
  // --------------------------------------------------------------------------
  task cmd_push(int op, int tag, int arg0 = 0, int arg1 = 0, int arg2 = 0, int status_mask = 1,
                int count_lo = 0, int count_hi = -1);
    checkpoint($sformatf("command %02x", op));
    apb_write(`HIC_REG_CMD_DATA0, {16'h0, 8'(tag), 8'(op)});
    apb_write(`HIC_REG_CMD_DATA1, arg0);
    apb_write(`HIC_REG_CMD_DATA2, arg1);
    apb_write(`HIC_REG_CMD_DATA3, arg2);
    ref_cmd_expect(status_mask, count_lo, count_hi);
    apb_write(`HIC_REG_CMD_PUSH, 32'h1);
  endtask

  longint unsigned cpl_cycles;
  int cpl_count;

  // Waits for the head completion and checks it against the model. A
  // command queue that is not in service ends the test at once.
  task wait_cpl(string what, int limit, output int status, output int count);
    bit [31:0] value;
    bit [31:0] d0;
    bit [31:0] d1;
    bit slverr;
    longint unsigned start;
    start  = cycle;
    status = -1;
    count  = 0;
    forever begin
      apb_read_raw(`HIC_REG_CPL_STATUS, value, slverr);
      if (slverr) begin
        tb_fail($sformatf("%s: CPL_STATUS answered PSLVERR, the completion queue is not in service",
                          what));
        end_test();
      end
      if (value[3:0] != 0) break;
      if (cycle - start > limit) begin
        apb_read_raw(`HIC_REG_CMD_STATUS, d0, slverr);
        tb_fail($sformatf("%s: no completion within %0d cycles (CPL_STATUS %08x, CMD_STATUS %08x)",
                          what, limit, value, d0));
        end_test();
      end
      wait_cycles(32);
    end
    apb_read(`HIC_REG_CPL_STATUS, value);
    apb_read_raw(`HIC_REG_CPL_DATA0, d0, slverr);
    apb_read_raw(`HIC_REG_CPL_DATA1, d1, slverr);
    $display("INFO %s: completion opcode %02x tag %02x status %0d count %0d at cycle %0d", what,
             d0[7:0], d0[15:8], d0[19:16], d1, cycle);
    if (ref_cpl_check(d0, d1, cycle) != 0) tb_fail($sformatf("%s: completion differs", what));
    apb_write(`HIC_REG_CPL_POP, 32'h1);
    status = int'(d0[19:16]);
    count  = int'(d1);
    cpl_cycles = cycle - start;
    cpl_count = count;
  endtask

  // Walk rate of the last command, in pages moved per 1,000 cycles from its
  // push to its completion record
  task report_walk_rate(string label);
    real rate;
    rate = cpl_cycles == 0 ? 0.0 : 1000.0 * real'(cpl_count) / real'(cpl_cycles);
    $display("INFO %s: %0d pages moved in %0d cycles", label, cpl_count, cpl_cycles);
    $display("MEASURE walk_rate_%s=%0.2f", label, rate);
  endtask

  task run_cmd(string what, int op, int arg0, int arg1, int arg2, int status_mask,
               int count_lo = 0, int count_hi = -1, int limit = CmdLimit);
    int status;
    int count;
    cmd_push(op, $urandom_range(255), arg0, arg1, arg2, status_mask, count_lo, count_hi);
    wait_cpl(what, limit, status, count);
  endtask

  task run_cmd_status(string what, int op, int arg0, int arg1, int arg2, int status_mask,
                      output int status, output int count);
    cmd_push(op, $urandom_range(255), arg0, arg1, arg2, status_mask);
    wait_cpl(what, CmdLimit, status, count);
  endtask

  // INIT leaves the locations of its pages used in the bitmaps (HIC-CMD-04),
  // so the model takes them from the table checked after a FLUSH just before.
  task run_init(string what, int first, int count, int status_mask, int count_lo = 0,
                int count_hi = -1);
    flush_tables();
    ref_init_keep(first, count);
    run_cmd(what, `HIC_CMD_INIT, first, count, 0, status_mask, count_lo, count_hi);
  endtask

  // --------------------------------------------------------------------------
  // Policy set
  // --------------------------------------------------------------------------
  // Writes the shadow set, commits it and waits until the copy is certain.
  // Without settle it returns at the copy, before the epoch that the copy
  // starts has run.
  task policy_set(int promote_th, int demote_th, int sample_rate, int budget, int low_wm,
                  int high_wm, int epoch, int enables, bit settle = 1'b1);
    bit [31:0] value;
    bit slverr;
    longint unsigned start;
    checkpoint("a policy commit");
    apb_write(`HIC_REG_PROMOTE_TH, promote_th);
    apb_write(`HIC_REG_DEMOTE_TH, demote_th);
    apb_write(`HIC_REG_SAMPLE_RATE, sample_rate);
    apb_write(`HIC_REG_DEMOTE_BUDGET, budget);
    apb_write(`HIC_REG_FRAME_LOW_WM, low_wm);
    apb_write(`HIC_REG_FRAME_HIGH_WM, high_wm);
    apb_write(`HIC_REG_EPOCH_CYCLES, epoch);
    apb_write(`HIC_REG_POLICY_EN, enables);
    apb_write(`HIC_REG_POLICY_COMMIT, 32'h1);
    start = cycle;
    forever begin
      apb_read_raw(`HIC_REG_POLICY_COMMIT, value, slverr);
      if (slverr) begin
        tb_fail("POLICY_COMMIT answered PSLVERR, the policy set is not in service");
        end_test();
      end
      if (!value[0]) break;
      if (cycle - start > longint'(epoch_now) + 1000) begin
        tb_fail($sformatf("policy commit still pending %0d cycles after it, epoch %0d cycles",
                          cycle - start, epoch_now));
        end_test();
      end
      wait_cycles(epoch_now > 20000 ? 1024 : 16);
    end
    if (settle) wait_cycles((epoch_now < 64 ? 64 : epoch_now) + 16);
    for (int i = 0; i < 8; i++) apb_read(12'(`HIC_REG_ACTIVE_BASE + 4 * i), value);
    epoch_now = epoch;
    policy_en_now = enables;
  endtask

  // Stops background demotion and promotion before a quiescent check.
  task policy_quiet();
    if (policy_en_now != 0) policy_set(0, 0, 6, 64, 64, 256, epoch_now < 4000 ? epoch_now : 4000,
                                       0);
  endtask

  // --------------------------------------------------------------------------
  // Quiescent checks
  // --------------------------------------------------------------------------
  task wait_status_idle(int limit = 200000);
    bit [31:0] value;
    bit slverr;
    longint unsigned start;
    checkpoint("waiting for STATUS.IDLE");
    start = cycle;
    forever begin
      apb_read_raw(`HIC_REG_STATUS, value, slverr);
      if (value[2]) break;
      if (cycle - start > limit) begin
        tb_fail($sformatf("STATUS %08x not idle %0d cycles after traffic stopped", value, limit));
        return;
      end
      wait_cycles(64);
    end
  endtask

  // FLUSH on an idle block, then the table, bitmaps and every page's data.
  task flush_tables();
    wait_idle();
    wait_status_idle();
    run_cmd("FLUSH", `HIC_CMD_FLUSH, 0, 0, 0, 1 << CPL_OK);
    wait_status_idle();
    void'(ref_check_tables());
  endtask

  task check_irq();
    bit [31:0] status;
    bit [31:0] enable;
    bit slverr;
    apb_read(`HIC_REG_IRQ_STATUS, status);
    apb_read(`HIC_REG_IRQ_ENABLE, enable);
    if (irq_pin !== |(status[3:0] & enable[3:0]))
      tb_fail($sformatf("irq %b with IRQ_STATUS %x and IRQ_ENABLE %x", irq_pin, status[3:0],
                        enable[3:0]));
  endtask

  task finish_full();
    int count;
    bit overflow;
    int dropped;
    traffic_on = 1'b0;
    wait_idle();
    policy_quiet();
    wait_idle();
    check_counters();
    check_elog(count, overflow, dropped);
    check_irq();
    flush_tables();
    void'(ref_end_check());
  endtask

  // --------------------------------------------------------------------------
  // Layouts
  // --------------------------------------------------------------------------
  task program_geometry_with(int host_pages, int chunks, int limit, int far_frames);
    apb_write(`HIC_REG_HOST_PAGES, host_pages);
    apb_write(`HIC_REG_TT_BASE, TT_BASE);
    apb_write(`HIC_REG_CBMP_BASE, CBMP_BASE);
    apb_write(`HIC_REG_FBMP_BASE, FBMP_BASE);
    apb_write(`HIC_REG_MGD_BASE, MGD_BASE);
    apb_write(`HIC_REG_MGD_CHUNKS, chunks);
    apb_write(`HIC_REG_POOL_LIMIT, limit);
    if (variant_name == "hic_top_f") begin
      apb_write(`HIC_REG_FAR_BASE, FAR_BASE);
      apb_write(`HIC_REG_FAR_FRAMES, far_frames);
    end
  endtask

  function bit is_f();
    return variant_name == "hic_top_f";
  endfunction

  // The standard map plus compressed pages and, in variant F, far pages.
  task bringup_tiers(int chunks_max = 3, bit enable = 1'b1);
    program_geometry();
    preload_standard();
    for (int i = 0; i < CompCount; i++)
      void'(ref_load_page(CompFirst + i, ST_COMP, CONTENT_CHUNKS, 1 + (i % chunks_max), -1));
    if (is_f())
      for (int i = 0; i < FarCount; i++)
        void'(ref_load_page(FarFirst + i, ST_FAR, CONTENT_CHUNKS, 1 + (i % 3), -1));
    ref_load_bitmaps();
    layout_pages = HOST_PAGES;
    if (enable) apb_write(`HIC_REG_CTRL, 32'h1);
  endtask

  // A few near pages of the given content, so that background demotion can
  // pick no other page.
  task bringup_small(int near_count, int near_kind, int near_param, int comp_count,
                     int far_count = 0, bit enable = 1'b1);
    program_geometry_with(4096, MGD_CHUNKS, 16384, FAR_FRAMES);
    for (int i = 0; i < near_count; i++)
      void'(ref_load_page(i, ST_NEAR, near_kind, near_param, -1));
    for (int i = 0; i < comp_count; i++)
      void'(ref_load_page(1000 + i, ST_COMP, CONTENT_CHUNKS, 1 + (i % 3), -1));
    if (is_f())
      for (int i = 0; i < far_count; i++)
        void'(ref_load_page(2000 + i, ST_FAR, CONTENT_CHUNKS, 2, -1));
    ref_load_bitmaps();
    layout_pages = 4096;
    if (enable) apb_write(`HIC_REG_CTRL, 32'h1);
  endtask

  // The configuration of the Interface Specification, HIC-PRF-04.
  // An error page may be placed first, holding a given frame. A test whose
  // walks need not cover the whole table may stop the layout early.
  task bringup_prf04(int error_page = -1, int error_frame = -1, int host_pages = PrfHostPages);
    int kind;
    program_geometry_with(host_pages, PrfChunks, PrfLimit, PrfFarFrames);
    if (error_page >= 0) void'(ref_load_page(error_page, ST_ERROR, 0, 0, error_frame));
    for (int page = 0; page < 2048; page++)
      void'(ref_load_page(page, ST_NEAR, CONTENT_PATTERN, 0, -1));
    for (int page = 2048; page < host_pages; page++) begin
      kind = is_f() ? page % 4 : page % 3;
      if (page == error_page) continue;
      case (kind)
        1: void'(ref_load_page(page, ST_NEAR, CONTENT_PATTERN, 0, -1));
        2: void'(ref_load_page(page, ST_COMP, CONTENT_CHUNKS, 1 + $urandom_range(2), -1));
        3: void'(ref_load_page(page, ST_FAR, CONTENT_CHUNKS, 1 + $urandom_range(6), -1));
        default: ;
      endcase
    end
    ref_load_bitmaps();
    layout_pages = host_pages;
    apb_write(`HIC_REG_CTRL, 32'h1);
  endtask

  // --------------------------------------------------------------------------
  // Traffic
  // --------------------------------------------------------------------------
  // Both ports keep AR and AW offered, single-beat accesses to the hot pages
  // and one in 128 to any page.
  task traffic_thread();
    int page;
    forever begin
      @(tick);
      if (!traffic_on) continue;
      for (int port = 0; port < 2; port++) begin
        while ((port == 0 ? ar_q0.size() : ar_q1.size()) < 4) begin
          page = ($urandom_range(127) == 0) ? $urandom_range(traffic_all_pages - 1) :
              traffic_hot_lo + $urandom_range(traffic_hot_count - 1);
          push_read(port, $urandom_range(255), longint'(page) * 4096 + 64 * $urandom_range(63), 0);
        end
        while ((port == 0 ? aw_q0.size() : aw_q1.size()) < 4) begin
          page = ($urandom_range(127) == 0) ? $urandom_range(traffic_all_pages - 1) :
              traffic_hot_lo + $urandom_range(traffic_hot_count - 1);
          push_write(port, $urandom_range(255), longint'(page) * 4096 + 64 * $urandom_range(63), 0,
                     BURST_INCR, 6, 0, 0);
        end
      end
    end
  endtask

  task traffic_start(int hot_lo, int hot_count, int all_pages);
    traffic_hot_lo = hot_lo;
    traffic_hot_count = hot_count;
    traffic_all_pages = all_pages;
    traffic_on = 1'b1;
    if (!traffic_started) begin
      traffic_started = 1'b1;
      fork
        traffic_thread();
      join_none
    end
  endtask

  task traffic_stop();
    traffic_on = 1'b0;
    wait_idle();
  endtask

  // Random bursts over a page range, any tier, reads and writes.
  task mixed_bursts(int count, int first, int pages, int write_pct = 50);
    int page;
    for (int i = 0; i < count; i++) begin
      wait_queue_room(8);
      page = first + $urandom_range(pages - 1);
      random_burst($urandom_range(1), $urandom_range(99) < write_pct, page, 31, 8);
    end
  endtask

  task read_pages(int first, int count, int len = 0);
    for (int i = 0; i < count; i++) begin
      wait_queue_room(8);
      push_read(i % 2, $urandom_range(255), longint'(first + i) * 4096 + 64 * $urandom_range(
                63 - len), len);
    end
  endtask

  task watch_lines(longint unsigned lo, longint unsigned hi, bit on_far_port, bit write);
    watch_lo = lo;
    watch_hi = hi;
    watch_far = on_far_port;
    watch_write = write;
    watch_hit = 1'b0;
  endtask

  task wait_watch(string what, int limit, output bit hit);
    longint unsigned start;
    checkpoint(what);
    start = cycle;
    while (!watch_hit && cycle - start < limit) @(tick);
    hit = watch_hit;
    if (!hit)
      tb_fail($sformatf("%s: no migration traffic on lines %09x to %09x within %0d cycles", what,
                        watch_lo, watch_hi, limit));
  endtask

  function longint unsigned frame_line(int frame);
    return (longint'(MGD_BASE) + longint'(frame)) << 6;
  endfunction

  function longint unsigned chunk_line(int chunk);
    return (longint'(MGD_BASE) << 6) + 8 * longint'(chunk);
  endfunction

  function longint unsigned far_frame_line(int frame);
    return (longint'(FAR_BASE) + longint'(frame)) << 6;
  endfunction

  task expect_tiers(int first, int count, int states);
    ref_expect_tiers(first, count, states);
  endtask

  // --------------------------------------------------------------------------
  // Promotes
  // --------------------------------------------------------------------------
  task test_promote_read();
    bringup_tiers();
    set_backpressure(90, 85, 10, 60);

    // single lines, then bursts and WRAPs, with PROMOTE set and a zero threshold
    for (int i = 0; i < 32; i++) push_read(i % 2, i, longint'(CompFirst + i) * 4096 + 64 * (i % 64), 0);
    wait_idle();
    for (int i = 32; i < 64; i++)
      push_read(i % 2, i, longint'(CompFirst + i) * 4096 + 64 * (i % 48), 1 + (i % 15));
    for (int i = 64; i < 80; i++)
      push_read(i % 2, i, longint'(CompFirst + i) * 4096 + 64 * (i % 64), 15, BURST_WRAP);
    wait_idle();
    expect_tiers(CompFirst, 80, M_NEAR);
    read_pages(CompFirst, 80, 63);
    wait_idle();

    // decompress-only reads leave the page compressed
    policy_set(0, 0, 6, 64, 64, 256, 2000, 0);
    for (int i = 80; i < 120; i++) push_read(i % 2, i, longint'(CompFirst + i) * 4096, 63);
    wait_idle();
    policy_set(255, 0, 6, 64, 64, 256, 2000, 2);
    for (int i = 120; i < 160; i++) push_read(i % 2, i, longint'(CompFirst + i) * 4096, 3);
    wait_idle();
    expect_tiers(CompFirst + 80, 80, M_COMP);
    finish_full();
  endtask

  task test_promote_write();
    int page;
    bringup_tiers();
    set_backpressure(90, 85, 10, 60);

    // full-line, partial and empty strobes to compressed and zero pages
    for (int i = 0; i < 60; i++) begin
      page = (i % 3 == 2) ? 12000 + i : CompFirst + i;
      push_write(i % 2, i, longint'(page) * 4096 + 64 * (i % 64), i % 4, BURST_INCR, 6, 0, i % 3);
      if (i % 5 == 0) push_read((i + 1) % 2, i, longint'(page) * 4096, 63);
    end
    wait_idle();

    // a read starts the promote, writes follow it at growing delays
    for (int i = 60; i < 100; i++) begin
      push_read(0, i, longint'(CompFirst + i) * 4096, 7);
      wait_cycles(i - 60);
      push_write(1, i, longint'(CompFirst + i) * 4096 + 64 * (i % 8), 0, BURST_INCR, 6, 0, i % 2);
      push_write(1, i, longint'(CompFirst + i) * 4096 + 64 * 40, 0, BURST_INCR, 6, 0, 1);
    end
    wait_idle();
    read_pages(CompFirst, 100, 63);
    wait_idle();
    expect_tiers(CompFirst, 100, M_NEAR);
    finish_full();
  endtask

  task test_promote_err();
    int page;
    int chunk;
    bringup_tiers();
    set_backpressure(100, 100, 20, 40);

    // Both reads of one chunk line fail with no host write, so the page stays
    // compressed. A migration access fails only when its retry fails too, so
    // the two injected errors go to one line.
    page  = CompFirst + 3;
    chunk = ref_table_slot(page, 0);
    add_inject(chunk_line(chunk), chunk_line(chunk), DIR_READ, 2, 100);
    ref_allow(page, cycle, cycle + 20000);
    ref_expect_elog(`HIC_EC_MIG_RD, longint'(page) * 4096, 0, 0, 1);
    push_read(0, 1, longint'(page) * 4096, 0);
    wait_idle();
    wait_status_idle();
    inject_rules.delete();
    expect_tiers(page, 1, M_COMP);

    // The same after a full-line write was redirected: the page enters ERROR.
    // The read follows the write's response, because a read beside a write
    // that waits for a frame is served by a decompress-only job (HIC-PG-04),
    // which would take the injected errors.
    page  = CompFirst + 4;
    chunk = ref_table_slot(page, 0);
    add_inject(chunk_line(chunk), chunk_line(chunk), DIR_READ, 2, 100);
    ref_allow_errors(page);
    ref_expect_elog(`HIC_EC_MIG_RD, longint'(page) * 4096, 0, 0, 1);
    push_write(0, 2, longint'(page) * 4096 + 64 * 5, 0, BURST_INCR, 6, 0, 0);
    wait_idle();
    push_read(1, 3, longint'(page) * 4096, 0);
    wait_idle();
    wait_status_idle();
    inject_rules.delete();
    push_read(1, 4, longint'(page) * 4096, 0);
    wait_idle();
    expect_tiers(page, 1, M_ERROR);

    // frame writes that fail on every attempt
    page = CompFirst + 5;
    add_inject(frame_line(POOL_FRAMES), frame_line(MGD_FRAMES) - 1, DIR_WRITE, -1, 100);
    ref_allow(page, cycle, cycle + 20000);
    ref_expect_elog(`HIC_EC_MIG_WR, longint'(page) * 4096, 0, 0, 1);
    push_read(0, 5, longint'(page) * 4096, 0);
    wait_idle();
    wait_status_idle();
    inject_rules.delete();
    expect_tiers(page, 1, M_COMP);

    // a malformed block: zero offset in the first sequence
    page  = CompFirst + 6;
    chunk = ref_table_slot(page, 0);
    begin
      bit [511:0] line;
      line = dram_peek(chunk_line(chunk));
      line[7:0]   = 8'h10;
      line[15:8]  = 8'h41;
      line[31:16] = 16'h0000;
      dram_mem[chunk_line(chunk)] = line;
    end
    ref_block_corrupt(page);
    ref_allow_errors(page);
    ref_expect_elog(`HIC_EC_MALFORMED, longint'(page) * 4096, 0, 0, 1);
    push_read(0, 6, longint'(page) * 4096, 0);
    wait_idle();
    expect_tiers(page, 1, M_COMP);
    check_irq();

    // each INIT is followed by the table check of the next command's FLUSH
    run_init("INIT of the malformed page", page, 1, 1 << CPL_OK, 1, 1);
    expect_tiers(page, 1, M_ZERO | M_NEAR);
    run_init("INIT of the error page", CompFirst + 4, 1, 1 << CPL_OK, 1, 1);
    expect_tiers(CompFirst + 4, 1, M_ZERO | M_NEAR);
    finish_full();
  endtask

  // --------------------------------------------------------------------------
  // Demotes
  // --------------------------------------------------------------------------
  task test_demote();
    int near_before;
    bringup_small(48, CONTENT_CHUNKS, 2, 16, 0, 1'b0);
    for (int i = 0; i < 16; i++) void'(ref_load_page(48 + i, ST_NEAR, CONTENT_ZERO, 0, -1));
    for (int i = 0; i < 16; i++) void'(ref_load_page(64 + i, ST_NEAR, CONTENT_RANDOM, 0, -1));
    ref_load_bitmaps();
    apb_write(`HIC_REG_CTRL, 32'h1);
    set_backpressure(95, 90, 10, 50);
    near_before = ref_pages_in_state(0, 80, ST_NEAR);
    policy_set(0, 255, 0, 16, 4, 8, 3000, 1);

    // Traffic keeps off the zero pages, which a write would make nonzero.
    // A last wait covers one sweep pass over the 4,096 pages.
    for (int round = 0; round < 12; round++) begin
      mixed_bursts(30, 0, 48, 30);
      mixed_bursts(10, 64, 16, 30);
      wait_cycles(1500);
    end
    wait_idle();
    wait_cycles(33000);
    policy_quiet();
    flush_tables();
    $display("INFO near pages before %0d, after %0d", near_before, ref_pages_in_state(0, 80, ST_NEAR));
    if (ref_pages_in_state(0, 48, ST_COMP) == 0)
      tb_fail("no compressible page was demoted to the compressed tier");
    if (ref_pages_in_state(48, 16, ST_ZERO) == 0) tb_fail("no all-zero page was demoted to zero");
    expect_tiers(0, 48, M_NEAR | M_COMP);
    expect_tiers(48, 16, M_NEAR | M_ZERO);
    expect_tiers(64, 16, is_f() ? M_NEAR | M_FAR : M_NEAR);
    finish_full();
  endtask

  // Pages whose block under the compressor's parse is exactly 3,584 or
  // 3,585 bytes. The first is stored in seven chunks, the second stays near
  // with its incompressible flag set (HIC-ENG-10, HIC-MIG-02).
  task test_demote_edge(int length);
    bringup_small(4, CONTENT_EXACT, length, 0);
    policy_set(0, 255, 0, 16, 4, 8, 3000, 1);
    wait_cycles(20000);
    policy_quiet();
    flush_tables();
    for (int page = 0; page < 4; page++)
      if (ref_check_parse(page) != 0)
        tb_fail($sformatf("page %0d with a %0d-byte block: wrong demote outcome", page, length));
    finish_full();
  endtask

  // Every migration read of a near frame is logged from before the commit,
  // because the first demotes start at the tick that copies DEMOTE. With a
  // budget of one demote an epoch each is seen alone, in whatever page order
  // the sweep takes, and a read of a page over 1,500 cycles after its last
  // one starts another demote of it. Each demote seen gets a write (and a
  // read) of its page, spacing times its count cycles after its first read.
  int demote_seen;
  bit demote_stop;

  task demote_writes(int pages, int spacing, bit mid_compress, bit read_too);
    int frame_page[int];
    longint unsigned last_seen[int];
    longint unsigned line;
    longint unsigned seen;
    int frame;
    int page;
    int k;
    for (int i = 0; i < pages; i++) frame_page[ref_table_slot(i, 0)] = i;
    while (!demote_stop) begin
      if (watch_log_line.size() == 0) begin
        @(tick);
        continue;
      end
      line  = watch_log_line.pop_front();
      seen  = watch_log_cycle.pop_front();
      frame = int'((line >> 6) - longint'(MGD_BASE));
      if (!frame_page.exists(frame)) begin
        tb_fail($sformatf("migration read of line %09x, a frame no near page holds", line));
        continue;
      end
      page = frame_page[frame];
      if (last_seen.exists(page) && seen < last_seen[page] + 1500) begin
        last_seen[page] = seen;
        continue;
      end
      last_seen[page] = seen;
      k = demote_seen;
      while (cycle < seen + spacing * (k % pages)) @(tick);
      $display("INFO demote of page %0d seen at cycle %0d, write at %0d", page, seen, cycle);
      if (mid_compress) begin
        push_write(0, k % 16, longint'(page) * 4096 + 64 * (5 * (k % 8)), 0, BURST_INCR, 6, 0, k % 2);
        push_read(1, k % 16, longint'(page) * 4096 + 64 * (5 * (k % 8)), 0);
      end else begin
        push_write(0, k % 16, longint'(page) * 4096 + 64 * (k % 64), 0, BURST_INCR, 6, 0, 0);
        if (read_too) push_read(1, k % 16, longint'(page) * 4096 + 64 * ((k + 1) % 64), 0);
      end
      demote_seen++;
    end
  endtask

  // Commits DEMOTE with a budget of one and handles demotes until as many
  // as there are pages have been seen, then stops demotion.
  task demote_sweep(string what, int pages, int spacing, bit mid_compress, bit read_too);
    longint unsigned start;
    watch_lines(frame_line(POOL_FRAMES), frame_line(MGD_FRAMES) - 1, 1'b0, 1'b0);
    watch_log_line.delete();
    watch_log_cycle.delete();
    watch_log_on = 1'b1;
    demote_seen = 0;
    demote_stop = 1'b0;
    fork
      demote_writes(pages, spacing, mid_compress, read_too);
    join_none
    policy_set(0, 255, 0, 1, 4, 8, 2000, 1, 1'b0);
    start = cycle;
    while (demote_seen < pages && cycle - start < 200000) @(tick);
    if (demote_seen < pages)
      tb_fail($sformatf("%s: %0d demotes seen in 200,000 cycles, expected %0d", what, demote_seen,
                        pages));
    wait_idle();
    policy_quiet();
    wait_cycles(3000);
    demote_stop = 1'b1;
    watch_log_on = 1'b0;
    wait_idle();
  endtask

  task test_write_mid_compress();
    bringup_small(8, CONTENT_CHUNKS, 2, 0);
    set_backpressure(100, 100, 30, 60);
    demote_sweep("write_mid_compress", 8, 4, 1'b1, 1'b0);
    expect_tiers(0, 8, M_NEAR);
    finish_full();
  endtask

  // --------------------------------------------------------------------------
  // Allocation time-out
  // --------------------------------------------------------------------------
  task test_alloc_timeout();
    longint unsigned start;
    int free_frames;
    bringup_tiers(3, 1'b0);
    free_frames = 0;
    for (int page = NEAR_PAGES; page < HOST_PAGES && ref_free_frames() > 0; page++) begin
      if (page >= CompFirst && page < CompFirst + CompCount) continue;
      if (page >= FarFirst && page < FarFirst + FarCount) continue;
      if (ref_load_page(page, ST_NEAR, page < NEAR_PAGES + 16 ? CONTENT_ZERO : CONTENT_PATTERN, 0,
                        -1) < 0)
        break;
      free_frames++;
    end
    ref_load_bitmaps();

    // Only the zero pages may be queued for demotion, so that one of them
    // frees a frame within a sweep pass.
    ref_mark_incompressible(0, HOST_PAGES);
    apb_write(`HIC_REG_CTRL, 32'h1);
    $display("INFO %0d more near pages fill every frame", free_frames);
    apb_write(`HIC_REG_ALLOC_TIMEOUT, 500);

    // no frame: held, then SLVERR
    ref_allow(CompFirst, cycle, cycle + 5000);
    ref_expect_elog(`HIC_EC_ALLOC_TO, longint'(CompFirst) * 4096 + 64, 1, 2, 1);
    start = cycle;
    push_write(0, 1, longint'(CompFirst) * 4096 + 64, 0, BURST_INCR, 6, 0, 0);
    wait_idle();
    if (cycle - start < 500)
      tb_fail($sformatf("write with no free frame answered after %0d cycles, ALLOC_TIMEOUT 500",
                        cycle - start));
    expect_tiers(CompFirst, 1, M_COMP);

    // served once a zero page's frame is freed by demotion in time
    apb_write(`HIC_REG_ALLOC_TIMEOUT, 200000);
    push_write(1, 2, longint'(CompFirst + 1) * 4096 + 64, 0, BURST_INCR, 6, 0, 0);
    policy_set(0, 255, 0, 64, 0, 0, 2000, 1);
    wait_idle();
    expect_tiers(CompFirst + 1, 1, M_NEAR);
    finish_full();
  endtask

  // --------------------------------------------------------------------------
  // Resize
  // --------------------------------------------------------------------------
  task check_pool_limit(int expected);
    bit [31:0] value;
    apb_read(`HIC_REG_POOL_LIMIT, value);
    if (value != expected) tb_fail($sformatf("POOL_LIMIT %0d, expected %0d", value, expected));
  endtask

  // The resize tests lay out half the table of HIC-PRF-04. Every walk reads
  // the whole table, and the first 4,096 pages already hold each page kind
  // around the hot pages.
  localparam int ResizeHostPages = 4096;

  task test_resize_shrink();
    bringup_prf04(-1, -1, ResizeHostPages);
    set_backpressure(90, 88, 30, 90);
    host_wait_begin();
    traffic_start(0, 2048, ResizeHostPages);
    mixed_bursts(100, 2048, 2048);
    run_cmd("RESIZE to 12288", `HIC_CMD_RESIZE, 12288, 0, 0, 1 << CPL_OK);
    report_walk_rate("resize_shrink");
    check_pool_limit(12288);
    read_pages(2048, 300);
    run_cmd("RESIZE to 8192", `HIC_CMD_RESIZE, 8192, 0, 0, 1 << CPL_OK);
    report_walk_rate("resize_shrink_second");
    check_pool_limit(8192);
    traffic_stop();
    wait_idle();
    host_wait_end(wait_bound_walk(dram_lat_max));
    ref_expect_no_chunks(8192, PrfChunks);
    finish_full();
  endtask

  // The compressed pages above the hot pages in the layout of HIC-PRF-04,
  // whose state follows P mod 3 in variant N and P mod 4 in variant F
  function int prf_comp_page(int index);
    int period;
    period = is_f() ? 4 : 3;
    return 2048 + (2 - 2048 % period + period) % period + period * index;
  endfunction

  // A random write to a zero or compressed page takes a frame by its promote,
  // and so does a random read of a compressed page. With the 8,192 pages of
  // HIC-PRF-04 the promotes can take more frames than the 5,120 left after
  // the second grow, which is the shortage of HIC-MIG-12 (NO_SPACE) and
  // HIC-PG-05 (writes answered SLVERR). With 4,096 pages every page fits in
  // a frame above the reserve after both grows.
  task test_resize_grow();
    bringup_prf04(-1, -1, ResizeHostPages);
    set_backpressure(90, 88, 30, 90);
    host_wait_begin();
    traffic_start(0, 2048, ResizeHostPages);
    for (int i = 0; i < 16; i++) begin
      push_read(i % 2, i, longint'(prf_comp_page(i)) * 4096, 7);
      push_write((i + 1) % 2, i, longint'(prf_comp_page(i)) * 4096 + 64 * 9, 0, BURST_INCR, 6, 0,
                 0);
    end
    run_cmd("RESIZE to 20480", `HIC_CMD_RESIZE, 20480, 0, 0, 1 << CPL_OK);
    report_walk_rate("resize_grow");
    check_pool_limit(20480);
    run_cmd("RESIZE to 24576", `HIC_CMD_RESIZE, 24576, 0, 0, 1 << CPL_OK);
    report_walk_rate("resize_grow_second");
    check_pool_limit(24576);
    traffic_stop();
    wait_idle();
    host_wait_end(wait_bound_walk(dram_lat_max));
    finish_full();
  endtask

  task test_resize_fail();
    int page;
    int chunk;
    bit [31:0] value;
    bringup_prf04();
    set_backpressure(100, 100, 20, 40);

    // an evacuate whose reads fail twice
    page = -1;
    for (int p = 2048; p < PrfHostPages && page < 0; p++)
      if (ref_table_state(p) == ST_COMP && ref_table_slot(p, 0) >= 12288) page = p;
    chunk = ref_table_slot(page, 0);
    add_inject(chunk_line(chunk), chunk_line(chunk) + 7, DIR_READ, -1, 100);
    ref_expect_elog(`HIC_EC_MIG_RD, longint'(page) * 4096, 0, 0, 1);
    run_cmd("RESIZE to 12288 with a failing evacuate", `HIC_CMD_RESIZE, 12288, 0, 0,
            1 << CPL_ERROR);
    check_pool_limit(PrfLimit);
    apb_read(`HIC_REG_STATUS, value);
    if (!value[6]) tb_fail("STATUS.GAP clear after a failed RESIZE");
    inject_rules.delete();
    run_cmd("RESIZE to 12288 again", `HIC_CMD_RESIZE, 12288, 0, 0, 1 << CPL_OK);
    check_pool_limit(12288);
    apb_read(`HIC_REG_STATUS, value);

    // No room below the new limit. The loaded pages take about 4,096 chunks,
    // so only a limit of 0 leaves no room on every seed.
    run_cmd("RESIZE to 0 with no room", `HIC_CMD_RESIZE, 0, 0, 0, 1 << CPL_NO_SPACE, 0, 0);
    check_pool_limit(12288);
    apb_read(`HIC_REG_STATUS, value);
    run_cmd("RESIZE back to 16384", `HIC_CMD_RESIZE, 16384, 0, 0, 1 << CPL_OK);
    check_pool_limit(16384);
    apb_read(`HIC_REG_STATUS, value);

    // invalid limits
    run_cmd("RESIZE to 5000", `HIC_CMD_RESIZE, 5000, 0, 0, 1 << CPL_BAD_COMMAND, 0, 0);
    run_cmd("RESIZE past MGD_CHUNKS", `HIC_CMD_RESIZE, PrfChunks + 4096, 0, 0,
            1 << CPL_BAD_COMMAND, 0, 0);
    finish_full();
  endtask

  task test_shrink_mid_alloc();
    bringup_small(400, CONTENT_CHUNKS, 1, 64);
    set_backpressure(95, 90, 10, 60);
    policy_set(0, 255, 0, 400, 4, 8, 2000, 1);
    mixed_bursts(100, 0, 400);
    run_cmd("RESIZE to 12288 during demotion", `HIC_CMD_RESIZE, 12288, 0, 0, 1 << CPL_OK);
    run_cmd("RESIZE to 8192 during demotion", `HIC_CMD_RESIZE, 8192, 0, 0, 1 << CPL_OK);
    ref_expect_no_chunks(8192, MGD_CHUNKS);
    finish_full();
  endtask

  // --------------------------------------------------------------------------
  // Range disable and compact
  // --------------------------------------------------------------------------
  task test_range_disable();
    int comp;
    int status;
    int count;
    bringup_tiers();
    set_backpressure(90, 88, 10, 60);
    comp = ref_pages_in_state(CompFirst, 64, ST_COMP);
    traffic_start(300, 512, HOST_PAGES);
    run_cmd("RANGE_DISABLE", `HIC_CMD_RANGE_DISABLE, CompFirst, 64, 0, 1 << CPL_OK, comp, comp);
    report_walk_rate("range_disable");
    traffic_stop();
    expect_tiers(CompFirst, 64, M_NEAR | M_ZERO);

    // a demote into the range aborts, reads there do not promote others
    policy_set(0, 255, 0, 64, 4, 8, 2000, 3);
    read_pages(CompFirst, 64, 7);
    wait_cycles(10000);

    // four ranges at most, ENABLE needs an exact match
    run_cmd("RANGE_DISABLE 2", `HIC_CMD_RANGE_DISABLE, 100, 4, 0, 1 << CPL_OK);
    run_cmd("RANGE_DISABLE 3", `HIC_CMD_RANGE_DISABLE, 200, 4, 0, 1 << CPL_OK);
    run_cmd("RANGE_DISABLE 4", `HIC_CMD_RANGE_DISABLE, 300, 4, 0, 1 << CPL_OK);
    run_cmd("RANGE_DISABLE 5", `HIC_CMD_RANGE_DISABLE, 400, 4, 0, 1 << CPL_BAD_COMMAND, 0, 0);
    run_cmd("RANGE_ENABLE no match", `HIC_CMD_RANGE_ENABLE, 100, 5, 0, 1 << CPL_BAD_COMMAND, 0, 0);
    run_cmd("RANGE_ENABLE", `HIC_CMD_RANGE_ENABLE, 100, 4, 0, 1 << CPL_OK, 0, 0);
    run_cmd("RANGE_ENABLE", `HIC_CMD_RANGE_ENABLE, 200, 4, 0, 1 << CPL_OK, 0, 0);
    run_cmd("RANGE_ENABLE", `HIC_CMD_RANGE_ENABLE, 300, 4, 0, 1 << CPL_OK, 0, 0);
    run_cmd("RANGE_DISABLE past HOST_PAGES", `HIC_CMD_RANGE_DISABLE, HOST_PAGES - 2, 4, 0,
            1 << CPL_BAD_COMMAND, 0, 0);
    run_cmd("RANGE_DISABLE of no page", `HIC_CMD_RANGE_DISABLE, 10, 0, 0, 1 << CPL_BAD_COMMAND, 0,
            0);

    // the frame reserve: no frame may be taken, so the walker gives up
    policy_set(0, 0, 6, 64, 1 << 27, 1 << 27, 500, 0);
    run_cmd_status("RANGE_DISABLE under the reserve", `HIC_CMD_RANGE_DISABLE, CompFirst + 64, 64, 0,
                   1 << CPL_NO_SPACE, status, count);
    run_cmd("RANGE_ENABLE", `HIC_CMD_RANGE_ENABLE, CompFirst + 64, 64, 0, 1 << CPL_OK, 0, 0);
    run_cmd("RANGE_ENABLE", `HIC_CMD_RANGE_ENABLE, CompFirst, 64, 0, 1 << CPL_OK, 0, 0);
    finish_full();
  endtask

  task test_compact();
    int moved;
    bringup_prf04();
    set_backpressure(90, 88, 10, 60);
    wait_status_idle();
    moved = ref_pages_with_chunks(0, 2048);
    traffic_start(0, 2048, PrfHostPages);
    // Traffic may promote some of these pages before the walk reaches them,
    // so the count is at most the pages found here.
    run_cmd("COMPACT of chunks 0 to 2047", `HIC_CMD_COMPACT, 0, 2048, 0, 1 << CPL_OK, 0, moved);
    report_walk_rate("compact");
    ref_expect_no_chunks(0, 2048);
    run_cmd("COMPACT of the whole pool", `HIC_CMD_COMPACT, 0, PrfLimit, 0, 1 << CPL_NO_SPACE);
    run_cmd("COMPACT past the limit", `HIC_CMD_COMPACT, PrfLimit - 8, 16, 0, 1 << CPL_BAD_COMMAND,
            0, 0);
    traffic_stop();
    finish_full();
  endtask

  // A chunk compact runs one pass, so HIC-MIG-14 bounds it by A + G + P + C
  // with P = (4 / S) * 4 * 64 * M + 2L, taken at the limits of HIC-PRF-04. A
  // compacted page that no read waits on is background work, with one grant
  // in four and at most 24 requesters (HIC-MIG-11).
  localparam int MigAcquire = 200;
  localparam int MigGrace = 4000;
  localparam int MigCommit = 250;
  localparam int MigShare = 1;
  localparam int MigRequesters = 24;
  localparam int MigLatency = 90;
  localparam int MigBound = MigAcquire + MigGrace + MigCommit +
      (4 / MigShare) * 4 * 64 * MigRequesters + 2 * MigLatency;
  localparam int StarveChunks = 512;
  localparam int StarvePages = 800;

  bit stream_on;
  int stream_pages[$];

  // Keeps eight single-line reads of compressed pages offered, each page
  // once, so that demand promotes ask for every migration slot. The DRAM
  // model has the latency and backpressure of HIC-PRF-04 on a smaller table.
  task comp_read_stream();
    int next;
    next = 0;
    while (stream_on) begin
      @(tick);
      for (int port = 0; port < 2; port++) begin
        while ((port == 0 ? ar_q0.size() : ar_q1.size()) < 4 && rd_out[port] < 8) begin
          push_read(port, $urandom_range(255), longint'(stream_pages[next]) * 4096 +
                    64 * $urandom_range(63), 0);
          next = (next + 1) % stream_pages.size();
        end
      end
    end
  endtask

  // The span of a compacted page runs from the first migration read of its
  // old chunks to the last migration write response on its new ones. The
  // commit and the lock acquisition are not seen at the ports, so the span
  // is a lower bound of the time the lock is held.
  task test_mig_share_starve();
    int moved[$];
    int old_slots[int];
    longint unsigned first_read[longint unsigned];
    longint unsigned last_write[longint unsigned];
    longint unsigned start;
    longint unsigned finish;
    longint unsigned span;
    longint unsigned worst;
    longint unsigned line;
    int slot;
    int measured;
    int worst_page;
    bit below;
    bringup_small(0, CONTENT_CHUNKS, 0, StarvePages);
    set_backpressure(100, 88, 30, 90);
    wait_status_idle();
    for (int page = 1000; page < 1000 + StarvePages; page++) begin
      if (ref_table_state(page) != ST_COMP) continue;
      below = 1'b0;
      for (int k = 0; k < 7; k++) begin
        slot = ref_table_slot(page, k);
        if (k > 0 && slot == 0) break;
        old_slots[page*8+k] = slot;
        if (slot < StarveChunks) below = 1'b1;
      end
      if (below) moved.push_back(page);
      else stream_pages.push_back(page);
    end
    stream_pages.shuffle();

    mig_log_line.delete();
    mig_log_cycle.delete();
    mig_log_write.delete();
    mig_log_lo = chunk_line(0);
    mig_log_hi = chunk_line(16384) - 1;
    mig_log_on = 1'b1;
    stream_on = 1'b1;
    fork
      comp_read_stream();
    join_none
    wait_cycles(3000);
    run_cmd("COMPACT beside compressed-page reads", `HIC_CMD_COMPACT, 0, StarveChunks, 0,
            1 << CPL_OK, 0, moved.size());
    stream_on = 1'b0;
    wait_idle();
    mig_log_on = 1'b0;
    ref_expect_no_chunks(0, StarveChunks);
    flush_tables();

    // first read and last write response of each chunk line
    foreach (mig_log_line[i]) begin
      line = mig_log_line[i];
      if (!mig_log_write[i] && !first_read.exists(line)) first_read[line] = mig_log_cycle[i];
      if (mig_log_write[i]) last_write[line] = mig_log_cycle[i];
    end
    worst = 0;
    worst_page = -1;
    measured = 0;
    foreach (moved[i]) begin
      start = 0;
      finish = 0;
      for (int k = 0; k < 7 && old_slots.exists(moved[i] * 8 + k); k++)
        for (int n = 0; n < 8; n++) begin
          line = chunk_line(old_slots[moved[i]*8+k]) + n;
          if (first_read.exists(line) && (start == 0 || first_read[line] < start))
            start = first_read[line];
        end
      if (ref_table_state(moved[i]) != ST_COMP || start == 0) continue;
      for (int k = 0; k < 7; k++) begin
        slot = ref_table_slot(moved[i], k);
        if (k > 0 && slot == 0) break;
        for (int n = 0; n < 8; n++) begin
          line = chunk_line(slot) + n;
          if (last_write.exists(line) && last_write[line] > finish) finish = last_write[line];
        end
      end
      if (finish < start) continue;
      span = finish - start;
      measured++;
      if (span > worst) begin
        worst = span;
        worst_page = moved[i];
      end
    end
    $display("INFO %0d of %0d compacted pages measured, longest span %0d cycles (page %0d)",
             measured, moved.size(), worst, worst_page);
    $display("MEASURE mig_span_max=%0d", worst);
    $display("MEASURE mig_span_bound=%0d", MigBound);
    if (measured == 0) tb_fail("no chunk compact was seen at the DRAM ports");
    if (worst > MigBound)
      tb_fail($sformatf("the compact of page %0d spanned %0d cycles, past the bound of %0d",
                        worst_page, worst, MigBound));
    finish_full();
  endtask

  // --------------------------------------------------------------------------
  // Decompress-only reads of several lines
  // --------------------------------------------------------------------------
  // Promotion is off, so each read is served by decompress-only jobs
  // (HIC-PG-04). Every line of one read joins one job, so each chunk line of
  // a good block is read once, and a malformed block is read twice and
  // writes one record (HIC-MIG-08, HIC-MIG-10). Nothing else reads the pool
  // while a read runs, so every migration read of the pool is the job's own.
  task dj_burst_case(string what, int page, int line, int len, bit [1:0] burst, bit malformed);
    int reads_of_line[longint unsigned];
    int most;
    int records;
    bit [31:0] log_before;
    bit [31:0] log_after;
    string label;
    read_elog_status(log_before);
    watch_log_line.delete();
    watch_log_cycle.delete();
    watch_log_on = 1'b1;
    push_read(0, 7, longint'(page) * 4096 + 64 * line, len, burst);
    wait_idle();
    watch_log_on = 1'b0;
    read_elog_status(log_after);
    most = 0;
    foreach (watch_log_line[i]) begin
      if (!reads_of_line.exists(watch_log_line[i])) reads_of_line[watch_log_line[i]] = 0;
      reads_of_line[watch_log_line[i]]++;
      if (reads_of_line[watch_log_line[i]] > most) most = reads_of_line[watch_log_line[i]];
    end
    records = int'(log_after[4:0]) + int'(log_after[31:16]) - int'(log_before[4:0]) -
        int'(log_before[31:16]);
    $display("INFO %s of page %0d: %0d chunk line reads of %0d lines, at most %0d of one line, %0d %s",
             what, page, watch_log_line.size(), reads_of_line.num(), most, records,
             "error log records");
    label = malformed ? "malformed" : (burst == BURST_WRAP ? "wrap" : "incr");
    $display("MEASURE dj_line_reads_%s=%0d", label, watch_log_line.size());
    if (reads_of_line.num() == 0) tb_fail($sformatf("%s: no chunk line of page %0d was read", what,
                                                    page));
    if (most > (malformed ? 2 : 1))
      tb_fail($sformatf("%s: a chunk line of page %0d was read %0d times, expected at most %0d",
                        what, page, most, malformed ? 2 : 1));
    if (malformed) begin
      $display("MEASURE dj_malformed_records=%0d", records);
      if (records != 1)
        tb_fail($sformatf("%s: %0d error log records for one malformed read, expected 1", what,
                          records));
    end else if (records != 0) begin
      tb_fail($sformatf("%s: %0d error log records for a good block", what, records));
    end
    expect_tiers(page, 1, M_COMP);
  endtask

  task test_dj_read_burst();
    bringup_tiers(5);
    set_backpressure(100, 100, 30, 60);
    policy_set(0, 0, 6, 64, 64, 256, 2000, 0);
    watch_lines(chunk_line(0), frame_line(POOL_FRAMES) - 1, 1'b0, 1'b0);
    dj_burst_case("INCR read of 64 lines", CompFirst + 4, 0, 63, BURST_INCR, 1'b0);
    dj_burst_case("WRAP read of 16 lines", CompFirst + 3, 21, 15, BURST_WRAP, 1'b0);
    corrupt_block(CompFirst + 9);
    dj_burst_case("INCR read of 64 lines of a malformed block", CompFirst + 9, 0, 63, BURST_INCR,
                  1'b1);
    finish_full();
  endtask

  // --------------------------------------------------------------------------
  // Walker promotes beside decompress-only jobs
  // --------------------------------------------------------------------------
  // A RANGE_DISABLE walks compressed pages while single-line reads of other
  // compressed pages keep more decompress-only jobs waiting than the four
  // engines run. No host request reaches the range, so its promotes stay in
  // the background group, and HIC-MIG-14 bounds each by A + G + E + P + C
  // with E = 4 (J + 16) and J = P of the background group.
  localparam int BgStarveRange = 64;
  localparam int BgStarveOutstanding = 24;
  localparam int BgStarveBound = MigAcquire + MigGrace + MigCommit + 5 * (MigBound - MigAcquire -
      MigGrace - MigCommit) + 4 * 16;

  task dj_read_stream();
    int next;
    next = 0;
    while (stream_on) begin
      @(tick);
      for (int port = 0; port < 2; port++) begin
        while ((port == 0 ? ar_q0.size() : ar_q1.size()) < 4 &&
               rd_out[port] < BgStarveOutstanding) begin
          push_read(port, $urandom_range(255), longint'(stream_pages[next]) * 4096 +
                    64 * $urandom_range(63), 0);
          next = (next + 1) % stream_pages.size();
        end
      end
    end
  endtask

  task test_mig_bg_decomp_starve();
    int comp;
    int status;
    int count;
    longint unsigned start;
    bit [31:0] value;
    bringup_tiers();
    set_backpressure(100, 88, 30, 90);
    policy_set(0, 0, 6, 64, 4, 8, 2000, 0);
    comp = ref_pages_in_state(CompFirst, BgStarveRange, ST_COMP);
    stream_pages.delete();
    for (int page = CompFirst + BgStarveRange; page < CompFirst + CompCount; page++)
      if (ref_table_state(page) == ST_COMP) stream_pages.push_back(page);
    stream_pages.shuffle();
    stream_on = 1'b1;
    fork
      dj_read_stream();
    join_none
    wait_cycles(3000);
    for (int kind = 0; kind < 16; kind++) max_lock_hold[kind] = 0;
    cmd_push(`HIC_CMD_RANGE_DISABLE, 5, CompFirst, BgStarveRange, 0, 1 << CPL_OK, comp, comp);
    start = cycle;
    forever begin
      wait_cycles(256);
      apb_read(`HIC_REG_CPL_STATUS, value);
      if (value[3:0] != 0) break;
      if (max_lock_hold[`HIC_MK_PROMOTE] > BgStarveBound) begin
        $display("MEASURE walker_promote_hold_max=%0d", max_lock_hold[`HIC_MK_PROMOTE]);
        tb_fail($sformatf("a walker promote held its lock %0d cycles, past the bound of %0d",
                          max_lock_hold[`HIC_MK_PROMOTE], BgStarveBound));
        end_test();
      end
    end
    wait_cpl("RANGE_DISABLE beside decompress-only jobs", CmdLimit, status, count);
    $display("INFO RANGE_DISABLE of %0d pages took %0d cycles", BgStarveRange, cycle - start);
    $display("MEASURE walker_promote_hold_max=%0d", max_lock_hold[`HIC_MK_PROMOTE]);
    $display("MEASURE walker_promote_hold_bound=%0d", BgStarveBound);
    if (max_lock_hold[`HIC_MK_PROMOTE] > BgStarveBound)
      tb_fail($sformatf("a walker promote held its lock %0d cycles, past the bound of %0d",
                        max_lock_hold[`HIC_MK_PROMOTE], BgStarveBound));
    stream_on = 1'b0;
    wait_idle();
    expect_tiers(CompFirst, BgStarveRange, M_NEAR | M_ZERO);
    finish_full();
  endtask

  // --------------------------------------------------------------------------
  // INIT, FLUSH and the queues
  // --------------------------------------------------------------------------
  task test_init_flush();
    bringup_tiers();
    set_backpressure(100, 100, 10, 40);
    mixed_bursts(200, 300, 16, 70);
    wait_idle();
    run_init("INIT of 16 near pages", 300, 16, 1 << CPL_OK, 16, 16);
    run_init("INIT of compressed pages", CompFirst, 8, 1 << CPL_OK, 8, 8);
    run_init("INIT of an error page", PG_ERROR, 1, 1 << CPL_OK, 1, 1);
    expect_tiers(300, 16, M_ZERO);
    expect_tiers(CompFirst, 8, M_ZERO);
    read_pages(300, 16, 63);
    read_pages(CompFirst, 8, 63);
    push_read(0, 1, longint'(PG_ERROR) * 4096, 0);
    wait_idle();
    run_cmd("INIT of no page", `HIC_CMD_INIT, 5, 0, 0, 1 << CPL_BAD_COMMAND, 0, 0);
    run_cmd("INIT past HOST_PAGES", `HIC_CMD_INIT, HOST_PAGES - 1, 2, 0, 1 << CPL_BAD_COMMAND, 0, 0);
    run_cmd("INIT clearing the bitmaps over part", `HIC_CMD_INIT, 0, 16, 1, 1 << CPL_BAD_COMMAND, 0,
            0);
    flush_tables();

    // everything zero, both bitmaps clear
    run_cmd("INIT of every page with the clear", `HIC_CMD_INIT, 0, HOST_PAGES, 1, 1 << CPL_OK,
            HOST_PAGES, HOST_PAGES);
    expect_tiers(0, HOST_PAGES, M_ZERO);
    read_pages(0, 64, 3);
    finish_full();
  endtask

  task push_flush(int tag);
    apb_write(`HIC_REG_CMD_DATA0, {16'h0, 8'(tag), 8'h08});
    ref_cmd_expect(1 << CPL_OK, 0, -1);
    apb_write(`HIC_REG_CMD_PUSH, 32'h1);
  endtask

  task wait_cpl_count(int expected);
    bit [31:0] value;
    longint unsigned start;
    start = cycle;
    forever begin
      apb_read(`HIC_REG_CPL_STATUS, value);
      if (value[3:0] >= expected) break;
      if (cycle - start > CmdLimit) begin
        tb_fail($sformatf("CPL_STATUS %08x %0d cycles after the pushes, expected %0d", value,
                          CmdLimit, expected));
        end_test();
      end
      wait_cycles(64);
    end
  endtask

  // Waits until the command queue holds no record, so the last push runs.
  task wait_cmd_started();
    bit [31:0] value;
    longint unsigned start;
    start = cycle;
    forever begin
      apb_read(`HIC_REG_CMD_STATUS, value);
      if (value[3:0] == 0) break;
      if (cycle - start > 4000) begin
        tb_fail($sformatf("CMD_STATUS %08x, the pushed command did not leave the queue", value));
        end_test();
      end
      wait_cycles(16);
    end
  endtask

  task test_commands();
    bit [31:0] value;
    int status;
    int count;
    bringup_tiers();

    // CMD_DATA keeps its values, a push with no strobe does nothing
    apb_write(`HIC_REG_CMD_DATA0, 32'h0000_5A08);
    apb_write(`HIC_REG_CMD_DATA1, 32'h1234_5678);
    apb_write_strb(`HIC_REG_CMD_PUSH, 32'h1, 4'h0);
    for (int i = 0; i < 4; i++) apb_read(12'(`HIC_REG_CMD_DATA0 + 4 * i), value);
    apb_read(`HIC_REG_CMD_STATUS, value);
    apb_read(`HIC_REG_CPL_STATUS, value);

    // invalid opcodes and arguments
    run_cmd("opcode 0", 8'h00, 0, 0, 0, 1 << CPL_BAD_COMMAND, 0, 0);
    run_cmd("opcode 9", 8'h09, 0, 0, 0, 1 << CPL_BAD_COMMAND, 0, 0);
    run_cmd("opcode FF", 8'hFF, 0, 0, 0, 1 << CPL_BAD_COMMAND, 0, 0);
    run_cmd("FAR_ONLINE", `HIC_CMD_FAR_ONLINE, 0, 0, 0, is_f() ? 1 << CPL_OK : 1 << CPL_BAD_COMMAND,
            0, 0);
    run_cmd("RANGE_ENABLE of no range", `HIC_CMD_RANGE_ENABLE, 7, 7, 0, 1 << CPL_BAD_COMMAND, 0, 0);

    // A full completion queue holds the next command back, then the command
    // queue fills and drops the push. Each step waits for the block, because
    // a FLUSH walks every set and takes longer than a few APB writes.
    for (int i = 0; i < 8; i++) push_flush(i);
    wait_cpl_count(8);
    push_flush(8);
    wait_cmd_started();
    for (int i = 9; i < 17; i++) push_flush(i);
    wait_cycles(2000);
    apb_read(`HIC_REG_CPL_STATUS, value);
    if (value[3:0] != 8)
      tb_fail($sformatf("CPL_STATUS %08x with 17 FLUSH pushed and none popped, expected 8", value));
    apb_read(`HIC_REG_CMD_STATUS, value);
    if (value[3:0] != 8)
      tb_fail($sformatf("CMD_STATUS %08x with one FLUSH held and 8 pushed after it, %s", value,
                        "expected 8 waiting"));
    for (int i = 17; i < 19; i++) begin
      push_flush(i);
      if (!apb_slverr) tb_fail($sformatf("push %0d into a full command queue answered OKAY", i));
    end
    check_irq();
    for (int i = 0; i < 17; i++) wait_cpl("queued FLUSH", 50000, status, count);
    apb_read(`HIC_REG_CPL_STATUS, value);
    apb_read(`HIC_REG_CPL_DATA0, value);
    apb_write(`HIC_REG_CPL_POP, 32'h1);
    apb_write(`HIC_REG_IRQ_STATUS, 32'h1);
    check_irq();
    finish_full();
  endtask

  task test_pinned_command();
    int base;
    int page;
    bringup_tiers();
    set_backpressure(100, 100, 20, 40);
    base = 1300;

    // eight corrected, so dirty, entries of one set whose write-backs fail
    for (int k = 0; k < 8; k++) begin
      page = base + 512 * k;
      set_entry(page, ST_NEAR, int'(near_frame(page)), 9 + k);
      add_inject(tt_line(page), tt_line(page), DIR_WRITE, -1, 100);
      push_read(k % 2, k, longint'(page) * 4096, 0);
    end
    wait_idle();

    // Misses in the set evict them, and every way is pinned once each
    // write-back has failed twice. Until then a miss may be answered either
    // way, and the last one must find the set pinned.
    for (int k = 8; k < 15; k++) begin
      ref_allow(base + 512 * k, 0, cycle + 100000);
      push_read(k % 2, k, longint'(base + 512 * k) * 4096, 0);
      wait_idle();
      wait_cycles(100);
    end
    push_read(0, 20, longint'(base + 512 * 15) * 4096, 0);
    wait_idle();

    run_cmd("INIT in a pinned set", `HIC_CMD_INIT, base + 512 * 9, 1, 0, 1 << CPL_ERROR, 0, 1);
    run_cmd("RANGE_DISABLE over a pinned set", `HIC_CMD_RANGE_DISABLE, base + 512 * 10, 1, 0,
            1 << CPL_ERROR);
    run_cmd("RANGE_ENABLE", `HIC_CMD_RANGE_ENABLE, base + 512 * 10, 1, 0, 1 << CPL_OK, 0, 0);
    run_cmd("FLUSH with pinned ways", `HIC_CMD_FLUSH, 0, 0, 0, 1 << CPL_ERROR);

    // the periodic retries succeed and unpin the ways
    inject_rules.delete();
    wait_cycles(3000);
    for (int k = 0; k < 8; k++)
      run_init("INIT of a pinned page", base + 512 * k, 1, 1 << CPL_OK, 1, 1);
    push_read(0, 1, longint'(base + 512 * 9) * 4096, 0);
    finish_full();
  endtask

  // --------------------------------------------------------------------------
  // Metadata evictions during migrations
  // --------------------------------------------------------------------------
  task test_meta_evict_mig();
    int page;
    int other;
    bringup_tiers();
    set_backpressure(100, 100, 30, 60);

    // promote while the set is flooded with misses
    for (int i = 0; i < 8; i++) begin
      page = CompFirst + i;
      push_read(0, i, longint'(page) * 4096, 3);
      for (int k = 1; k <= 12; k++)
        push_read(1, 16 + k, longint'((page + 512 * k) % NEAR_PAGES) * 4096, 0);
    end
    wait_idle();
    expect_tiers(CompFirst, 8, M_NEAR);

    // Two failed write-backs of a page just promoted, then its chunks
    // reused. Any replacement policy may keep its entry through the misses,
    // so a FLUSH writes it back once the promote has committed. The other
    // entry of its table line stays clean, so both failures fall on this one.
    page = CompFirst + 20;
    add_inject(tt_line(page), tt_line(page), DIR_WRITE, 2, 100);
    ref_allow_errors(page);
    push_write(0, 40, longint'(page) * 4096 + 64, 0, BURST_INCR, 6, 0, 0);
    wait_idle();
    for (int k = 1; k <= 10; k++)
      push_read(k % 2, k, longint'((page + 512 * k) % HOST_PAGES) * 4096, 0);
    wait_idle();
    wait_status_idle();
    run_cmd("FLUSH with a failing write-back", `HIC_CMD_FLUSH, 0, 0, 0,
            (1 << CPL_OK) | (1 << CPL_ERROR));
    wait_cycles(3000);
    push_read(0, 41, longint'(page) * 4096, 0);
    other = CompFirst + 22;
    push_write(1, 42, longint'(other) * 4096, 3, BURST_INCR, 6, 0, 0);
    wait_idle();
    read_pages(other, 1, 63);
    wait_idle();
    expect_tiers(page, 1, M_ERROR);
    run_init("INIT of the pinned page", page, 1, 1 << CPL_OK, 1, 1);
    expect_tiers(page, 1, M_ZERO);
    finish_full();
  endtask

  task test_meta_evict_mid_mig();
    bit hit;
    int page;
    int chunk;
    bringup_tiers();
    set_backpressure(100, 100, 60, 120);
    for (int i = 0; i < 8; i++) begin
      page  = CompFirst + 30 + i;
      chunk = ref_table_slot(page, 0);
      watch_lines(frame_line(POOL_FRAMES), frame_line(MGD_FRAMES) - 1, 1'b0, 1'b1);
      push_read(0, i, longint'(page) * 4096, 0);
      wait_watch("promote copy", 20000, hit);
      for (int k = 1; k <= 12; k++)
        push_read(k % 2, 16 + k, longint'((page + 512 * k) % HOST_PAGES) * 4096, 0);
      push_write(1, 60 + i, longint'(page) * 4096 + 64 * 33, 0, BURST_INCR, 6, 0, 1);
      wait_idle();
    end
    expect_tiers(CompFirst + 30, 8, M_NEAR);
    finish_full();
  endtask

  // --------------------------------------------------------------------------
  // Policy and interrupts
  // --------------------------------------------------------------------------
  // Compressible near pages 0 to 63, compressed pages from 1000 and, in
  // variant F, far pages from 2000. Standard near pages hold random bytes,
  // which never fit in seven chunks, so they could not show a demote.
  localparam int PolicyComp = 1000;
  localparam int PolicyFar = 2000;

  task test_policy();
    bit [31:0] value;
    bit [31:0] epoch_a;
    bringup_small(64, CONTENT_CHUNKS, 2, 48, 16);

    // shadow writes with no commit change nothing active
    apb_write(`HIC_REG_PROMOTE_TH, 32'hFFFF_FF12);
    apb_write(`HIC_REG_SAMPLE_RATE, 32'hFFFF_FFF3);
    apb_write(`HIC_REG_EPOCH_CYCLES, 10);
    for (int i = 0; i < 8; i++) apb_read(12'(`HIC_REG_PROMOTE_TH + 4 * i), value);
    for (int i = 0; i < 8; i++) apb_read(12'(`HIC_REG_ACTIVE_BASE + 4 * i), value);
    apb_read(`HIC_REG_EPOCH, epoch_a);

    // commit: the copy happens at the next tick, EPOCH_CYCLES below 64 acts as 64
    policy_set(0, 0, 0, 64, 64, 256, 10, 2);
    apb_read(`HIC_REG_EPOCH, epoch_a);
    wait_cycles(640);
    apb_read(`HIC_REG_EPOCH, value);
    if (value - epoch_a < 9 || value - epoch_a > 11)
      tb_fail($sformatf("EPOCH went from %0d to %0d in 640 cycles at 64 a tick", epoch_a, value));
    check_irq();

    // PROMOTE off, then a threshold no page reaches, then PROMOTE on
    policy_set(0, 0, 0, 64, 64, 256, 200, 0);
    read_pages(PolicyComp, 16, 7);
    wait_idle();
    expect_tiers(PolicyComp, 16, M_COMP);
    policy_set(255, 0, 0, 64, 64, 256, 200, 2);
    read_pages(PolicyComp + 16, 16, 7);
    wait_idle();
    expect_tiers(PolicyComp + 16, 16, M_COMP);
    policy_set(0, 0, 0, 64, 64, 256, 200, 2);
    read_pages(PolicyComp + 32, 16, 7);
    wait_idle();
    expect_tiers(PolicyComp + 32, 16, M_NEAR);
    policy_quiet();
    flush_tables();

    // DEMOTE: cold near pages leave the near tier, the promoted ones too. One
    // sweep pass over the 4,096 pages takes 32,768 cycles.
    expect_tiers(PolicyComp + 32, 16, M_NEAR | M_COMP);
    expect_tiers(0, 64, M_NEAR | M_COMP);
    policy_set(0, 255, 0, 64, 64, 256, 500, 1);
    wait_cycles(40000);
    policy_quiet();
    flush_tables();
    $display("INFO %0d of 64 compressible near pages left the near tier",
             64 - ref_pages_in_state(0, 64, ST_NEAR));
    if (ref_pages_in_state(0, 64, ST_NEAR) > 44)
      tb_fail("DEMOTE set with a threshold of 255 and fewer than 20 of 64 cold pages demoted");
    if (is_f()) begin
      policy_set(0, 0, 0, 64, 64, 256, 500, 8);
      wait_cycles(40000);
      policy_quiet();
      flush_tables();
      if (ref_pages_in_state(PolicyFar, 16, ST_FAR) == 16)
        tb_fail("FAR_PROMOTE set with a threshold of 0 and no far page was promoted");
    end
    finish_full();
  endtask

  task test_irq();
    bit [31:0] value;
    bringup_tiers();
    set_backpressure(100, 100, 20, 40);
    apb_write(`HIC_REG_IRQ_ENABLE, 32'hF);
    check_irq();

    // CMD_DONE
    run_cmd("FLUSH", `HIC_CMD_FLUSH, 0, 0, 0, 1 << CPL_OK);
    check_irq();
    apb_write(`HIC_REG_IRQ_STATUS, 32'h1);
    check_irq();

    // ERROR from a failed fill
    add_inject(tt_line(2000), tt_line(2000), DIR_READ, 1, 100);
    push_read(0, 1, longint'(2000) * 4096, 0);
    wait_idle();
    check_irq();
    apb_write(`HIC_REG_IRQ_ENABLE, 32'h0);
    check_irq();
    apb_write(`HIC_REG_IRQ_ENABLE, 32'h2);
    check_irq();
    apb_write(`HIC_REG_IRQ_STATUS, 32'h2);
    check_irq();

    // ELOG_OVF
    for (int i = 0; i < 20; i++) begin
      push_read(0, i, longint'(HOST_PAGES + i) * 4096, 0);
      wait_idle();
    end
    apb_write(`HIC_REG_IRQ_ENABLE, 32'h4);
    begin
      int count;
      bit overflow;
      int dropped;
      check_elog(count, overflow, dropped);
    end
    check_irq();
    apb_write(`HIC_REG_IRQ_STATUS, 32'h4);
    check_irq();

    // ERROR only from the events marked for it, and also when the record drops
    apb_write(`HIC_REG_IRQ_STATUS, 32'hF);
    push_read(1, 2, longint'(HOST_PAGES) * 4096, 0);
    wait_idle();
    apb_read(`HIC_REG_IRQ_STATUS, value);
    if (value[1]) tb_fail("IRQ_STATUS.ERROR set by a decode error");
    for (int i = 1; i < 16; i++) begin
      push_read(1, i, longint'(HOST_PAGES + i) * 4096, 0);
      wait_idle();
    end
    apb_read(`HIC_REG_IRQ_STATUS, value);
    if (value[1]) tb_fail("IRQ_STATUS.ERROR set by decode errors");
    add_inject(tt_line(2002), tt_line(2002), DIR_READ, 1, 100);
    push_read(0, 3, longint'(2002) * 4096, 0);
    wait_idle();
    apb_read(`HIC_REG_IRQ_STATUS, value);
    if (value[2:1] != 2'b11)
      tb_fail($sformatf("IRQ_STATUS %x after a failed fill with a full log, expected %s",
                        value[3:0], "ERROR and ELOG_OVF"));

    // one bit cleared leaves the others
    apb_write(`HIC_REG_IRQ_ENABLE, 32'h6);
    apb_write(`HIC_REG_IRQ_STATUS, 32'h2);
    apb_read(`HIC_REG_IRQ_STATUS, value);
    if (value[1] || !value[2])
      tb_fail($sformatf("IRQ_STATUS %x after clearing ERROR alone", value[3:0]));
    check_irq();
    begin
      int count;
      bit overflow;
      int dropped;
      check_elog(count, overflow, dropped);
    end
    apb_write(`HIC_REG_IRQ_STATUS, 32'h4);
    check_irq();

    // ERROR from an uncorrectable fetched entry and from a failed write-back
    set_entry(2010, ST_NEAR, int'(near_frame(2010)), 5, 44);
    push_read(0, 4, longint'(2010) * 4096, 0);
    wait_idle();
    apb_read(`HIC_REG_IRQ_STATUS, value);
    if (!value[1]) tb_fail("IRQ_STATUS.ERROR not set by an uncorrectable fetched entry");
    apb_write(`HIC_REG_IRQ_STATUS, 32'h2);
    set_entry(1250, ST_NEAR, int'(near_frame(1250)), 77);
    add_inject(tt_line(1250), tt_line(1250), DIR_WRITE, 2, 100);
    push_read(0, 5, longint'(1250) * 4096, 0);
    wait_idle();
    for (int k = 1; k <= 9; k++) push_read(k % 2, 8 + k, longint'(1250 + 512 * k) * 4096, 0);
    wait_idle();
    wait_cycles(2500);
    apb_read(`HIC_REG_IRQ_STATUS, value);
    if (!value[1]) tb_fail("IRQ_STATUS.ERROR not set by a failed write-back retry");
    apb_write(`HIC_REG_IRQ_STATUS, 32'hF);
    check_irq();

    // POLICY
    apb_write(`HIC_REG_IRQ_ENABLE, 32'h8);
    policy_set(0, 0, 6, 64, 64, 256, 1000, 2);
    check_irq();
    apb_write_strb(`HIC_REG_IRQ_STATUS, 32'h8, 4'h0);
    check_irq();
    apb_write(`HIC_REG_IRQ_STATUS, 32'hF);
    apb_read(`HIC_REG_IRQ_STATUS, value);
    check_irq();
    finish_full();
  endtask

  // --------------------------------------------------------------------------
  // ERROR interrupt with a full error log
  // --------------------------------------------------------------------------
  // One decode error at a time, so that no record drops before the log holds 16.
  task fill_elog();
    for (int i = 0; i < 16; i++) begin
      push_read(i % 2, i, longint'(HOST_PAGES + i) * 4096, 0);
      wait_idle();
    end
  endtask

  // The record of the event finds the log full, so it is dropped, and the
  // event must still set ERROR (Section 9.6 of the specification).
  task expect_dropped_error(string what, inout int dropped);
    bit [31:0] irq_status;
    bit [31:0] log_status;
    apb_read(`HIC_REG_IRQ_STATUS, irq_status);
    read_elog_status(log_status);
    $display("INFO %s: IRQ_STATUS %x, ELOG_STATUS %08x", what, irq_status[3:0], log_status);
    if (!irq_status[1] || !irq_status[2])
      tb_fail($sformatf("%s with a full log: IRQ_STATUS %x, expected ERROR and ELOG_OVF", what,
                        irq_status[3:0]));
    if (log_status[4:0] != 16 || !log_status[8] || int'(log_status[31:16]) != dropped + 1)
      tb_fail($sformatf("%s with a full log: ELOG_STATUS %08x, expected 16 records, %s %0d", what,
                        log_status, "overflow and dropped", dropped + 1));
    dropped = int'(log_status[31:16]);
    check_irq();
    apb_write(`HIC_REG_IRQ_STATUS, 32'hF);
    check_irq();
  endtask

  // A zero offset in the first sequence of the page's block.
  task corrupt_block(int page);
    bit [511:0] line;
    longint unsigned dline;
    dline = chunk_line(ref_table_slot(page, 0));
    line = dram_peek(dline);
    line[7:0] = 8'h10;
    line[15:8] = 8'h41;
    line[31:16] = 16'h0000;
    dram_mem[dline] = line;
    ref_block_corrupt(page);
    ref_allow_errors(page);
    ref_expect_elog(`HIC_EC_MALFORMED, longint'(page) * 4096, 0, 0, 1);
  endtask

  task test_irq_full_log();
    int page;
    int dropped;
    bringup_tiers();
    set_backpressure(100, 100, 20, 40);
    apb_write(`HIC_REG_IRQ_ENABLE, 32'h2);
    fill_elog();
    apb_write(`HIC_REG_IRQ_STATUS, 32'hF);
    check_irq();
    dropped = 0;

    // One far line fails on both reads of a drain promote. The drain runs
    // first, because its walk would end with ERROR at the uncorrectable
    // entry made below (HIC-CMD-15) before it reached the far page.
    if (is_f()) begin
      inject_t rule;
      page = FarFirst + 7;
      rule.lo = far_frame_line(ref_table_slot(page, 0)) + 5;
      rule.hi = rule.lo;
      rule.dir = DIR_READ;
      rule.count = -1;
      rule.pct = 100;
      far_inject_rules.push_back(rule);
      ref_expect_elog(`HIC_EC_FAR, longint'(page) * 4096, 0, 0, 1);
      run_cmd("FAR_DRAIN with a failing far line", `HIC_CMD_FAR_DRAIN, 0, 0, 0, 1 << CPL_ERROR);
      far_inject_rules.delete();
      expect_tiers(page, 1, M_FAR);
      expect_dropped_error("far error on a drain promote", dropped);
    end

    // failed fill
    add_inject(tt_line(2000), tt_line(2000), DIR_READ, 1, 100);
    push_read(0, 1, longint'(2000) * 4096, 0);
    wait_idle();
    inject_rules.delete();
    expect_dropped_error("failed fill", dropped);

    // uncorrectable fetched entry
    set_entry(2010, ST_NEAR, int'(near_frame(2010)), 5, 44);
    push_read(1, 2, longint'(2010) * 4096, 0);
    wait_idle();
    expect_dropped_error("uncorrectable fetched entry", dropped);

    // Both write-backs of a corrected entry fail, the periodic retry succeeds.
    set_entry(1250, ST_NEAR, int'(near_frame(1250)), 77);
    add_inject(tt_line(1250), tt_line(1250), DIR_WRITE, 2, 100);
    push_read(0, 3, longint'(1250) * 4096, 0);
    wait_idle();
    for (int k = 1; k <= 9; k++) push_read(k % 2, 8 + k, longint'(1250 + 512 * k) * 4096, 0);
    wait_idle();
    wait_cycles(2500);
    inject_rules.delete();
    expect_dropped_error("failed write-back retry", dropped);

    // malformed block on a promote, then on a decompress-only read
    page = CompFirst + 6;
    corrupt_block(page);
    push_read(0, 4, longint'(page) * 4096, 0);
    wait_idle();
    expect_tiers(page, 1, M_COMP);
    expect_dropped_error("malformed block on a promote", dropped);
    policy_set(0, 0, 6, 64, 64, 256, 2000, 0);
    page = CompFirst + 7;
    corrupt_block(page);
    push_read(1, 5, longint'(page) * 4096 + 64 * 9, 1);
    wait_idle();
    expect_tiers(page, 1, M_COMP);
    expect_dropped_error("malformed block on a decompress-only read", dropped);

    finish_full();
  endtask

  // --------------------------------------------------------------------------
  // Heat
  // --------------------------------------------------------------------------
  // Waits until EPOCH has moved on by the given number of ticks.
  task wait_epochs(int ticks, output bit [31:0] now);
    bit [31:0] first;
    longint unsigned start;
    apb_read(`HIC_REG_EPOCH, first);
    start = cycle;
    now = first;
    while (now - first < ticks) begin
      if (cycle - start > longint'(ticks + 1) * (epoch_now < 64 ? 64 : epoch_now) + 1000) begin
        tb_fail($sformatf("EPOCH moved from %0d to %0d in %0d cycles, epoch %0d cycles", first,
                          now, cycle - start, epoch_now));
        end_test();
      end
      wait_cycles(16);
      apb_read(`HIC_REG_EPOCH, now);
    end
  endtask

  // One single-line read at a time, so that every line is sampled and its
  // heat update lands before the next lookup.
  task read_line_times(int page, int times);
    for (int i = 0; i < times; i++) begin
      push_read(i % 2, $urandom_range(255), longint'(page) * 4096 + 64 * $urandom_range(63), 0);
      wait_idle();
    end
  endtask

  task expect_state(int page, int state, string why);
    int seen;
    seen = ref_table_state(page);
    if (seen != state)
      tb_fail($sformatf("page %0d is in state %0d, expected %0d: %s", page, seen, state, why));
  endtask

  // With SAMPLE_RATE 0 every line adds one to the heat, and a read promotes
  // once the heat it finds is at or above PROMOTE_TH. Seven reads leave a
  // heat of at most 7, and twelve reach 8 by the ninth.
  task test_heat_promote();
    bit [31:0] epoch_a;
    bit [31:0] epoch_b;
    bringup_small(16, CONTENT_CHUNKS, 2, 8);
    policy_set(8, 0, 0, 64, 4, 8, 40000, 2);
    wait_epochs(1, epoch_a);
    read_line_times(1000, 7);
    read_line_times(1001, 12);
    apb_read(`HIC_REG_EPOCH, epoch_b);
    if (epoch_b != epoch_a) tb_fail("an epoch ended during the reads, so their heat decayed");
    policy_quiet();
    flush_tables();
    expect_state(1000, ST_COMP, "seven reads stay below PROMOTE_TH 8");
    expect_state(1001, ST_NEAR, "twelve reads pass PROMOTE_TH 8");
    expect_state(1002, ST_COMP, "never read");
    finish_full();
  endtask

  // Heat halves once for every epoch since its stamp (HIC-POL-03). Page
  // 1000 skips three epochs (7 >> 3 = 0) and stays below 8 after seven more
  // reads, while page 1001 skips one (7 >> 1 = 3) and passes 8.
  task test_heat_decay();
    bit [31:0] epoch_a;
    bit [31:0] epoch_b;
    bringup_small(16, CONTENT_CHUNKS, 2, 8);
    policy_set(8, 0, 0, 64, 4, 8, 12000, 2);

    wait_epochs(1, epoch_a);
    read_line_times(1000, 7);
    apb_read(`HIC_REG_EPOCH, epoch_b);
    if (epoch_b != epoch_a) tb_fail("an epoch ended during the first reads of page 1000");
    wait_epochs(3, epoch_a);
    read_line_times(1000, 7);

    wait_epochs(1, epoch_a);
    read_line_times(1001, 7);
    apb_read(`HIC_REG_EPOCH, epoch_b);
    if (epoch_b != epoch_a) tb_fail("an epoch ended during the first reads of page 1001");
    wait_epochs(1, epoch_a);
    read_line_times(1001, 7);
    apb_read(`HIC_REG_EPOCH, epoch_b);
    if (epoch_b != epoch_a) tb_fail("an epoch ended during the second reads of page 1001");

    policy_quiet();
    flush_tables();
    expect_state(1000, ST_COMP, "heat 7 decayed over three epochs, then seven reads");
    expect_state(1001, ST_NEAR, "heat 7 decayed over one epoch, then seven reads");
    finish_full();
  endtask

  // Every page is made hot with DEMOTE off. Then pages 0 to 7 are kept hot
  // while pages 8 to 15 are left alone, and only those go cold and leave
  // the near tier. The sweep judges decayed heat, so an untouched page
  // reaches DEMOTE_TH 2 from 16 after three epochs.
  task test_heat_demote();
    bit [31:0] epoch_a;
    bit [31:0] epoch_b;
    bringup_small(16, CONTENT_CHUNKS, 2, 0);
    policy_set(0, 2, 0, 64, 4, 8, 8000, 0);
    wait_epochs(1, epoch_a);
    for (int round = 0; round < 16; round++) begin
      for (int page = 0; page < 16; page++)
        push_read(page % 2, $urandom_range(255), longint'(page) * 4096 + 64 * round, 0);
      wait_idle();
    end
    run_cmd("FLUSH", `HIC_CMD_FLUSH, 0, 0, 0, 1 << CPL_OK);

    policy_set(0, 2, 0, 64, 4, 8, 8000, 1);
    apb_read(`HIC_REG_EPOCH, epoch_a);
    epoch_b = epoch_a;
    while (epoch_b - epoch_a < 8) begin
      for (int round = 0; round < 4; round++) begin
        for (int page = 0; page < 8; page++)
          push_read(page % 2, $urandom_range(255), longint'(page) * 4096 + 64 * $urandom_range(63),
                    0);
        wait_idle();
      end
      wait_cycles(400);
      apb_read(`HIC_REG_EPOCH, epoch_b);
    end
    policy_quiet();
    flush_tables();
    for (int page = 0; page < 8; page++) expect_state(page, ST_NEAR, "kept hot");
    for (int page = 8; page < 16; page++) expect_state(page, ST_COMP, "left cold for eight epochs");
    finish_full();
  endtask

  // Cold near pages are candidates for demotion all through a long
  // RANGE_DISABLE, with host reads of the range beside the walk. Demotes
  // must start during the walk as at any other time (HIC-MIG-11), so some
  // near pages must have their compressed blocks written in the first half
  // of the walk, long before its last moves leave the walker with nothing to
  // present. A page counts when the first chunk it names in the table after
  // the test took a migration write response in that half. Only demotes
  // write into the chunk pool here, because the promotes of the walk fill
  // frames above POOL_LIMIT.
  localparam int WalkColdPages = 64;
  localparam int WalkCompPages = 128;
  localparam int WalkPoolLimit = 16384;

  bit walk_reads_on;

  task walk_read_thread();
    while (walk_reads_on) begin
      wait_queue_room(8);
      push_read($urandom_range(1), $urandom_range(255),
                longint'(1000 + $urandom_range(WalkCompPages - 1)) * 4096 + 64 * $urandom_range(60),
                $urandom_range(3));
      wait_cycles(64);
    end
  endtask

  task test_demote_during_walk();
    int status;
    int count;
    int chunk;
    int demoted;
    int in_walk;
    int in_half;
    int chunk_writes;
    longint unsigned start;
    longint unsigned done;
    longint unsigned half;
    longint unsigned first_cycle;
    longint unsigned first_write[longint unsigned];
    bringup_small(WalkColdPages, CONTENT_CHUNKS, 2, WalkCompPages);
    set_backpressure(100, 88, 30, 90);
    policy_set(0, 2, 0, 64, 4, 8, 2000, 0);
    wait_status_idle();

    // chunk pool writes of migrations
    mig_log_line.delete();
    mig_log_cycle.delete();
    mig_log_write.delete();
    mig_log_lo = chunk_line(0);
    mig_log_hi = chunk_line(WalkPoolLimit) - 1;
    mig_log_on = 1'b1;

    // walk, reads of the range, then DEMOTE on with a low threshold
    start = cycle;
    cmd_push(`HIC_CMD_RANGE_DISABLE, 1, 1000, WalkCompPages, 0, 1 << CPL_OK, 0, WalkCompPages);
    walk_reads_on = 1'b1;
    fork
      walk_read_thread();
    join_none
    policy_set(0, 2, 0, 64, 4, 8, 2000, 1, 1'b0);
    wait_cpl("RANGE_DISABLE beside demotion", CmdLimit, status, count);
    done = cycle;
    walk_reads_on = 1'b0;
    wait_idle();
    mig_log_on = 1'b0;
    report_walk_rate("demote_during_walk");

    chunk_writes = 0;
    first_cycle = 0;
    foreach (mig_log_line[i]) begin
      if (!mig_log_write[i] || mig_log_cycle[i] >= done) continue;
      if (chunk_writes == 0) first_cycle = mig_log_cycle[i];
      chunk_writes++;
      if (!first_write.exists(mig_log_line[i] >> 3))
        first_write[mig_log_line[i] >> 3] = mig_log_cycle[i];
    end
    policy_quiet();
    flush_tables();
    demoted = 0;
    in_walk = 0;
    in_half = 0;
    half = start + (done - start) / 2;
    for (int page = 0; page < WalkColdPages; page++) begin
      if (ref_table_state(page) != ST_COMP) continue;
      demoted++;
      chunk = ref_table_slot(page, 0);
      if (!first_write.exists(chunk_line(chunk) >> 3)) continue;
      in_walk++;
      if (first_write[chunk_line(chunk) >> 3] < half) in_half++;
    end
    $display("INFO walk of %0d cycles, %0d chunk pool lines written before its completion",
             done - start, chunk_writes);
    if (chunk_writes > 0)
      $display("INFO first chunk pool write %0d cycles after the command was pushed",
               first_cycle - start);
    $display("INFO %0d of %0d cold near pages compressed, %0d written during the walk, %0d in its first half",
             demoted, WalkColdPages, in_walk, in_half);
    $display("MEASURE walk_demotes=%0d", in_walk);
    $display("MEASURE walk_demotes_first_half=%0d", in_half);
    if (in_half == 0)
      tb_fail($sformatf("no near page was demoted in the first %0d cycles of the RANGE_DISABLE",
                        half - start));
    expect_tiers(1000, WalkCompPages, M_NEAR | M_ZERO);
    finish_full();
  endtask

  // In variant N a far entry is answered as an error page (HIC-MEM-10) and
  // POLICY_EN.FAR_PROMOTE does not exist, so reads leave the entry far.
  task far_heat_as_error(bit drain);
    bringup_tiers();
    policy_set(4, 0, 0, 64, 4, 8, 8000, 10);
    for (int i = 0; i < 12; i++) push_read(i % 2, i, longint'(PG_FAR) * 4096 + 64 * i, 0);
    wait_idle();
    if (drain)
      run_cmd("FAR_DRAIN in variant N", `HIC_CMD_FAR_DRAIN, 0, 0, 0, 1 << CPL_BAD_COMMAND, 0, 0);
    policy_quiet();
    flush_tables();
    expect_state(PG_FAR, ST_FAR, "a far entry of variant N is never promoted");
    finish_full();
  endtask

  // A far page is queued for promotion once its heat reaches PROMOTE_TH
  // (Section 9.5). Seven reads stay below 8 and twelve pass it.
  task test_heat_far_promote();
    bit [31:0] epoch_a;
    bit [31:0] epoch_b;
    if (!is_f()) begin
      far_heat_as_error(1'b0);
      return;
    end
    bringup_small(16, CONTENT_CHUNKS, 2, 0, 4);
    set_backpressure(100, 100, 20, 60);
    policy_set(8, 0, 0, 64, 4, 8, 8000, 8);
    wait_epochs(1, epoch_a);
    read_line_times(2000, 7);
    read_line_times(2001, 12);
    apb_read(`HIC_REG_EPOCH, epoch_b);
    if (epoch_b != epoch_a) tb_fail("an epoch ended during the reads, so their heat decayed");
    wait_epochs(2, epoch_b);
    policy_quiet();
    flush_tables();
    expect_state(2000, ST_FAR, "seven reads stay below PROMOTE_TH 8");
    expect_state(2001, ST_NEAR, "twelve reads pass PROMOTE_TH 8");
    expect_state(2002, ST_FAR, "never read");
    read_pages(2000, 4, 63);
    finish_full();
  endtask

  // The last far pages of the walk are heated while FAR_DRAIN runs, so their
  // heat promotes meet the walker's moves of the same pages (HIC-CMD-14).
  localparam int DrainFarPages = 16;

  task test_heat_far_promote_drain();
    int status;
    int count;
    if (!is_f()) begin
      far_heat_as_error(1'b1);
      return;
    end
    bringup_small(16, CONTENT_CHUNKS, 2, 0, DrainFarPages);
    set_backpressure(100, 100, 20, 60);
    far_lat_min = 100;
    far_lat_max = 300;
    policy_set(4, 0, 0, 64, 4, 8, 8000, 8);
    cmd_push(`HIC_CMD_FAR_DRAIN, 1, 0, 0, 0, 1 << CPL_OK, 0, DrainFarPages);
    for (int page = 2000 + DrainFarPages - 1; page >= 2000 + DrainFarPages / 2; page--)
      read_line_times(page, 5);
    wait_cpl("FAR_DRAIN beside heat promotes", CmdLimit, status, count);
    $display("INFO %0d of %0d far pages promoted by the drain, the rest by heat", count,
             DrainFarPages);
    if (count >= DrainFarPages)
      tb_fail("no far page was promoted by heat during the drain, so no walk met one");
    expect_tiers(2000, DrainFarPages, M_NEAR);
    read_pages(2000, DrainFarPages, 63);
    policy_quiet();
    finish_full();
  endtask

  // A threshold committed under traffic applies from the tick after the
  // commit. The tick is taken from the rise of irq with only POLICY
  // enabled. Reads accepted from that cycle on must promote, and reads
  // accepted TickAllowance cycles or more before it must not, which allows
  // for the lookup of a cached entry.
  localparam int TickAllowance = 100;

  task test_policy_tick();
    bit [31:0] epoch_a;
    int page;
    int early;
    int late;
    longint unsigned tick_cycle;
    bringup_tiers();
    policy_set(255, 0, 0, 64, 64, 256, 5000, 2);
    read_pages(CompFirst, 128, 0);
    wait_idle();
    apb_write(`HIC_REG_IRQ_STATUS, 32'hF);
    apb_write(`HIC_REG_IRQ_ENABLE, 32'h8);
    traffic_write_pct = 50;
    traffic_start(256, 768, 1);

    // commit just after a tick, then one read every 64 cycles until irq
    wait_epochs(1, epoch_a);
    apb_write(`HIC_REG_PROMOTE_TH, 0);
    apb_write(`HIC_REG_POLICY_COMMIT, 32'h1);
    page = CompFirst;
    tick_cycle = 0;
    while (tick_cycle == 0 && page < CompFirst + 120) begin
      push_read(page % 2, $urandom_range(255), longint'(page) * 4096, 0);
      page++;
      for (int i = 0; i < 64 && tick_cycle == 0; i++) begin
        @(tick);
        if (irq_pin === 1'b1) tick_cycle = cycle;
      end
    end
    if (tick_cycle == 0) begin
      tb_fail($sformatf("irq did not rise within %0d reads after the commit", page - CompFirst));
      end_test();
    end

    // after the tick, reads spaced so that frames and lock entries are free
    for (int i = 0; i < 6; i++) begin
      push_read(page % 2, $urandom_range(255), longint'(page) * 4096, 0);
      page++;
      wait_cycles(600);
    end
    traffic_stop();
    policy_set(0, 0, 6, 64, 64, 256, 5000, 0);
    flush_tables();

    early = 0;
    late = 0;
    for (int p = CompFirst; p < page; p++) begin
      if (!ar_cycle_by_page.exists(p)) begin
        tb_fail($sformatf("read of page %0d was never accepted", p));
      end else if (ar_cycle_by_page[p] >= tick_cycle) begin
        expect_state(p, ST_NEAR, $sformatf("read at cycle %0d, tick seen at %0d",
                                           ar_cycle_by_page[p], tick_cycle));
        late++;
      end else if (ar_cycle_by_page[p] + TickAllowance <= tick_cycle) begin
        expect_state(p, ST_COMP, $sformatf("read at cycle %0d, tick seen at %0d",
                                           ar_cycle_by_page[p], tick_cycle));
        early++;
      end
    end
    $display("INFO tick at cycle %0d, %0d reads checked before it and %0d after", tick_cycle,
             early, late);
    if (early < 20 || late < 6) tb_fail("too few reads on either side of the tick");
    finish_full();
  endtask

  // --------------------------------------------------------------------------
  // Far tier
  // --------------------------------------------------------------------------
  task test_far_access();
    int page;
    bringup_tiers();
    set_backpressure(90, 90, 10, 60);
    far_lat_min = 20;
    far_lat_max = 120;
    far_ready_pct = 80;
    if (!is_f()) begin
      // variant N answers a far entry as an error page (HIC-MEM-10)
      for (int i = 0; i < 4; i++) begin
        push_read(i % 2, i, longint'(PG_FAR) * 4096 + 64 * i, 1);
        push_write(i % 2, i, longint'(PG_FAR) * 4096 + 64 * i, 0);
      end
      finish_full();
      return;
    end
    for (int i = 0; i < 300; i++) begin
      wait_queue_room(8);
      page = FarFirst + $urandom_range(15);
      random_burst($urandom_range(1), $urandom_range(1), page, 31, 8);
    end
    wait_idle();

    // far error responses on demand reads and writes
    page = FarFirst + 20;
    far_inject_rules.delete();
    begin
      inject_t rule;
      rule.lo = far_frame_line(ref_table_slot(page, 0));
      rule.hi = rule.lo + 63;
      rule.dir = DIR_BOTH;
      rule.count = 6;
      rule.pct = 50;
      far_inject_rules.push_back(rule);
    end
    for (int i = 0; i < 30; i++) random_burst($urandom_range(1), $urandom_range(1), page, 31, 4);
    wait_idle();
    far_inject_rules.delete();
    read_pages(FarFirst, 32, 63);
    expect_tiers(FarFirst, 16, M_FAR);
    finish_full();
  endtask

  // Reads STATUS while far writes are in flight. A read during which one
  // far write stays outstanding throughout must find IDLE low.
  task expect_busy_far_writes(string what, int limit, output int checked);
    bit [31:0] value;
    longint unsigned start;
    longint unsigned outstanding;
    longint unsigned answered;
    checked = 0;
    start = cycle;
    while (far_writes == far_write_responses && cycle - start < limit) @(tick);
    while (far_writes != far_write_responses && cycle - start < limit) begin
      outstanding = far_writes - far_write_responses;
      answered = far_write_responses;
      apb_read(`HIC_REG_STATUS, value);
      if (far_write_responses - answered < outstanding) begin
        checked++;
        if (value[2]) begin
          tb_fail($sformatf("%s: STATUS %08x reads IDLE with %0d far writes outstanding", what,
                            value, outstanding));
          return;
        end
      end
    end
    $display("INFO %s: %0d STATUS reads with a far write outstanding", what, checked);
  endtask

  task test_far_drain();
    bit [31:0] value;
    int far_before;
    int checked;
    if (!is_f()) begin
      bringup_tiers();
      run_cmd("FAR_DRAIN in variant N", `HIC_CMD_FAR_DRAIN, 0, 0, 0, 1 << CPL_BAD_COMMAND, 0, 0);
      finish_full();
      return;
    end
    bringup_tiers(3, 1'b0);
    for (int i = 0; i < 8; i++) void'(ref_load_page(8000 + i, ST_NEAR, CONTENT_RANDOM, 0, -1));
    ref_load_bitmaps();
    apb_write(`HIC_REG_CTRL, 32'h1);
    set_backpressure(90, 90, 10, 60);
    apb_read(`HIC_REG_STATUS, value);

    // STATUS.IDLE stays low while far writes are in flight
    far_lat_min = 1500;
    far_lat_max = 2500;
    for (int i = 0; i < 8; i++)
      push_write(i % 2, i, longint'(FarFirst + i) * 4096 + 64 * (3 * i), 0, BURST_INCR, 6, 0, 0);
    expect_busy_far_writes("demand far writes", 20000, checked);
    if (checked == 0) tb_fail("no STATUS read overlapped a demand far write");
    wait_idle();
    far_lat_min = 40;
    far_lat_max = 40;

    // incompressible cold pages are being demoted to far as the drain starts
    policy_set(0, 255, 0, 64, 4, 8, 1000, 5);
    far_before = ref_pages_in_state(0, HOST_PAGES, ST_FAR);
    traffic_start(300, 256, HOST_PAGES);
    run_cmd("FAR_DRAIN", `HIC_CMD_FAR_DRAIN, 0, 0, 0, 1 << CPL_OK, far_before, HOST_PAGES);
    apb_read(`HIC_REG_STATUS, value);
    traffic_stop();
    expect_tiers(0, HOST_PAGES, M_ZERO | M_NEAR | M_COMP | M_ERROR);
    run_cmd("FAR_DRAIN of an offline tier", `HIC_CMD_FAR_DRAIN, 0, 0, 0, 1 << CPL_OK, 0, 0);
    read_pages(FarFirst, 16, 63);
    wait_idle();
    policy_quiet();
    flush_tables();
    run_cmd("FAR_ONLINE", `HIC_CMD_FAR_ONLINE, 0, 0, 0, 1 << CPL_OK, 0, 0);
    apb_read(`HIC_REG_STATUS, value);
    run_cmd("FAR_ONLINE when online", `HIC_CMD_FAR_ONLINE, 0, 0, 0, 1 << CPL_OK, 0, 0);
    finish_full();
  endtask

  task test_far_err_drain();
    bit [31:0] value;
    int page;
    if (!is_f()) begin
      bringup_tiers();
      run_cmd("FAR_DRAIN in variant N", `HIC_CMD_FAR_DRAIN, 0, 0, 0, 1 << CPL_BAD_COMMAND, 0, 0);
      finish_full();
      return;
    end
    bringup_tiers();
    set_backpressure(90, 90, 10, 60);
    page = FarFirst + 7;
    begin
      inject_t rule;
      rule.lo = far_frame_line(ref_table_slot(page, 0));
      rule.hi = rule.lo + 63;
      rule.dir = DIR_READ;
      rule.count = -1;
      rule.pct = 100;
      far_inject_rules.push_back(rule);
    end
    // Every line of the frame fails, and each line that fails its retry
    // writes a record (HIC-ERR-01), so one to 64 records are expected.
    ref_expect_elog(`HIC_EC_FAR, longint'(page) * 4096, 0, 0, 1);
    for (int i = 1; i < 64; i++) ref_expect_elog(`HIC_EC_FAR, longint'(page) * 4096, 0, 0, 0);
    apb_write(`HIC_REG_IRQ_ENABLE, 32'h2);
    run_cmd("FAR_DRAIN with a failing far page", `HIC_CMD_FAR_DRAIN, 0, 0, 0, 1 << CPL_ERROR);
    apb_read(`HIC_REG_STATUS, value);
    if (value[5:4] != 1) tb_fail($sformatf("STATUS.FAR %0d after a failed drain, expected online",
                                           value[5:4]));
    check_irq();
    far_inject_rules.delete();

    // The page must still be far now, and near once a later drain succeeds.
    expect_tiers(page, 1, M_FAR);
    flush_tables();
    read_pages(page, 1, 63);
    wait_idle();
    run_cmd("FAR_DRAIN again", `HIC_CMD_FAR_DRAIN, 0, 0, 0, 1 << CPL_OK);
    expect_tiers(page, 1, M_NEAR);
    finish_full();
  endtask

  // Far write responses behind saturating near writes (HIC-PRF-06). A short
  // DRAM latency keeps the DRAM write responses of each port as dense as the
  // write slots allow. Port 0 mixes single-line far writes into its near
  // writes, each on an ID of its own range that has no older burst pending,
  // and each far line is written once, so its far response is known by line.
  task test_far_write_starve();
    localparam int FarBound = 3;
    localparam int Window = 12000;
    localparam int FarIds = 16;
    localparam int FarIdBase = 240;
    int page;
    int id;
    int far_line_index;
    int measured;
    int unmatched;
    longint unsigned worst;
    longint unsigned waited;
    longint unsigned far_line;
    longint unsigned demand_writes_start;
    longint unsigned line_of_id[FarIds];
    longint unsigned expect_count[FarIds];
    bit pending[FarIds];
    bringup_tiers();
    set_backpressure(100, 100, 8, 8);
    far_lat_min = 20;
    far_lat_max = 80;
    far_ready_pct = 100;
    if (!is_f()) begin
      // variant N answers a far entry as an error page (HIC-MEM-10)
      for (int i = 0; i < 8; i++) push_write(i % 2, i, longint'(PG_FAR) * 4096 + 64 * i, 0);
      finish_full();
      return;
    end
    for (int i = 0; i < FarIds; i++) begin
      pending[i] = 1'b0;
      expect_count[i] = b_count_by_id[0][FarIdBase+i];
    end
    far_line_index = 0;
    demand_writes_start = dram_demand_writes;
    measured = 0;
    unmatched = 0;
    worst = 0;
    for (int c = 0; c < Window; c++) begin
      // near writes keep both write queues full
      for (int port = 0; port < 2; port++) begin
        while ((port == 0 ? aw_q0.size() : aw_q1.size()) < 4) begin
          page = 256 + $urandom_range(2047);
          push_write(port, $urandom_range(FarIdBase - 1), longint'(page) * 4096 +
                     64 * $urandom_range(63), 0, BURST_INCR, 6, 0, 0);
        end
      end

      // one far write every 16 cycles on a free far ID
      id = (c / 16) % FarIds;
      if (c % 16 == 0 && !pending[id] && far_line_index < FarIds * 64) begin
        page = FarFirst + far_line_index / 64;
        far_line = far_frame_line(ref_table_slot(page, 0)) + longint'(far_line_index % 64);
        push_write(0, FarIdBase + id, longint'(page) * 4096 + 64 * (far_line_index % 64), 0,
                   BURST_INCR, 6, 0, 0);
        line_of_id[id] = far_line;
        pending[id] = 1'b1;
        expect_count[id]++;
        far_line_index++;
      end

      // responses of far writes
      for (int i = 0; i < FarIds; i++) begin
        if (pending[i] && b_count_by_id[0][FarIdBase+i] == expect_count[i]) begin
          pending[i] = 1'b0;
          if (!far_b_cycle_by_line.exists(line_of_id[i])) begin
            unmatched++;
          end else begin
            waited = b_done_by_id[0][FarIdBase+i] - far_b_cycle_by_line[line_of_id[i]];
            measured++;
            if (waited > worst) worst = waited;
          end
        end
      end
      @(tick);
    end
    $display("INFO %0.2f DRAM demand write responses a cycle over both ports",
             real'(dram_demand_writes - demand_writes_start) / real'(Window));
    wait_idle();
    $display("INFO %0d far writes measured, %0d without a far response", measured, unmatched);
    $display("MEASURE far_write_b_wait_max=%0d", worst);
    if (measured < 200) tb_fail($sformatf("only %0d far writes measured", measured));
    if (unmatched != 0) tb_fail($sformatf("%0d far writes had no far response", unmatched));
    if (worst > FarBound)
      tb_fail($sformatf("far write B waited %0d cycles after its far response, bound %0d", worst,
                        FarBound));
    expect_tiers(FarFirst, FarIds, M_FAR);
    finish_full();
  endtask

  // A FAR_DRAIN starts while heat promotes of far pages copy. The walker
  // meets pages whose heat promote holds the lock, and both moves of a page
  // end close together, so each must keep its own end event. The drain ends
  // OK and every page is near with its data.
  // Far pages are made hot one after another, and FAR_DRAIN is pushed when
  // the first heat promote writes its frame, so the drain waits for it and
  // later heat promotes start while the walk runs (HIC-CMD-11, HIC-CMD-14).
  // The copy is seen as a DRAM write into the managed region, which nothing
  // else writes here.
  localparam int HotFarPages = 8;
  bit heating;

  task test_lock_heat_far_drain();
    bit hit;
    int status;
    int count;
    if (!is_f()) begin
      bringup_tiers();
      run_cmd("FAR_DRAIN in variant N", `HIC_CMD_FAR_DRAIN, 0, 0, 0, 1 << CPL_BAD_COMMAND, 0, 0);
      finish_full();
      return;
    end
    bringup_small(16, CONTENT_CHUNKS, 2, 0, HotFarPages);
    far_lat_min = 100;
    far_lat_max = 400;
    policy_set(4, 0, 0, 64, 4, 8, 40000, 4'b1010);
    watch_lines(frame_line(0), frame_line(MGD_FRAMES) - 1, 1'b0, 1'b1);
    heating = 1'b1;
    fork
      begin
        for (int page = 2000; page < 2000 + HotFarPages; page++) read_line_times(page, 6);
        heating = 1'b0;
      end
    join_none
    wait_watch("heat promote copy of far page 2000", 60000, hit);
    if (!hit) end_test();
    cmd_push(`HIC_CMD_FAR_DRAIN, 1, 0, 0, 0, 1 << CPL_OK, 0, HotFarPages - 1);
    wait_cpl("FAR_DRAIN beside heat promotes", CmdLimit, status, count);
    wait (!heating);
    $display("INFO %0d of %0d far pages promoted by the drain, the rest by heat", count,
             HotFarPages);
    policy_quiet();
    flush_tables();
    expect_tiers(2000, HotFarPages, M_NEAR);
    read_pages(2000, HotFarPages, 63);
    finish_full();
  endtask

  // Reads of compressed pages while the far tier drains are served by
  // decompress-only jobs and leave the pages compressed, writes to compressed
  // pages still promote them, and once the drain has ended reads promote
  // again (HIC-PG-04, HIC-CMD-11). The far model answers slowly, so the drain
  // is still walking when the reads have completed, which the test checks.
  localparam int ReadJobPages = 32;
  localparam int ReadJobWrites = 8;
  localparam int ReadJobAfter = 8;
  localparam int ReadJobFarPages = 24;

  task test_far_drain_read_job();
    bit [31:0] value;
    bit slverr;
    longint unsigned start;
    int status;
    int count;
    int write_first;
    int after_first;
    if (!is_f()) begin
      bringup_tiers();
      run_cmd("FAR_DRAIN in variant N", `HIC_CMD_FAR_DRAIN, 0, 0, 0, 1 << CPL_BAD_COMMAND, 0, 0);
      finish_full();
      return;
    end
    write_first = 1000 + ReadJobPages;
    after_first = write_first + ReadJobWrites;
    bringup_small(16, CONTENT_CHUNKS, 2, ReadJobPages + ReadJobWrites + ReadJobAfter,
                  ReadJobFarPages);
    set_backpressure(90, 85, 10, 60);
    far_lat_min = 800;
    far_lat_max = 1200;

    // The tier comes online after the enable, and only then is the drain
    // taken from the command queue.
    cmd_push(`HIC_CMD_FAR_DRAIN, 1, 0, 0, 0, 1 << CPL_OK, ReadJobFarPages, ReadJobFarPages);
    start = cycle;
    do begin
      apb_read_raw(`HIC_REG_STATUS, value, slverr);
      if (cycle - start > 2000) begin
        tb_fail($sformatf("STATUS.FAR is %0d 2,000 cycles after the FAR_DRAIN push", value[5:4]));
        end_test();
      end
    end while (value[5:4] != 2'd2);

    // reads and writes while the drain walks
    host_wait_begin();
    for (int i = 0; i < ReadJobPages; i++) begin
      wait_queue_room(8);
      push_read(i % 2, i, longint'(1000 + i) * 4096 + 64 * (i % 48), i % 16);
    end
    for (int i = 0; i < ReadJobWrites; i++) begin
      wait_queue_room(8);
      push_write(i % 2, i, longint'(write_first + i) * 4096 + 64 * (i % 64), 0, BURST_INCR, 6, 0,
                 0);
    end
    wait_idle();
    host_wait_end(wait_bound_walk(dram_lat_max));
    apb_read_raw(`HIC_REG_STATUS, value, slverr);
    if (value[5:4] != 2'd2)
      tb_fail($sformatf("the drain ended before the reads completed (STATUS.FAR %0d)", value[5:4]));
    wait_cpl("FAR_DRAIN beside reads of compressed pages", CmdLimit, status, count);

    // reads promote again once the tier is offline
    for (int i = 0; i < ReadJobAfter; i++)
      push_read(i % 2, i, longint'(after_first + i) * 4096 + 64 * i, 0);
    wait_idle();
    read_pages(2000, ReadJobFarPages, 63);
    wait_idle();
    expect_tiers(1000, ReadJobPages, M_COMP);
    expect_tiers(write_first, ReadJobWrites, M_NEAR);
    expect_tiers(after_first, ReadJobAfter, M_NEAR);
    expect_tiers(2000, ReadJobFarPages, M_NEAR);
    finish_full();
  endtask

  // A walk whose frame moves have started meets a free frame count that host
  // writes to zero pages drive down to FRAME_LOW_WM (HIC-MIG-12, HIC-CMD-11).
  // Variant F drains the far tier, variant N disables a range of compressed
  // pages. Reads of the pages being moved keep demand accesses in flight, so
  // each move waits a while between its start and its frame request, and the
  // writes come in that window. DEMOTE is off, so only the frame recovery of
  // the paused walk can return frames, and the command must still end OK with
  // every page moved, some near pages having been demoted to make room.
  localparam int ReserveNear = 96;
  localparam int ReserveMoves = 48;
  localparam int ReserveWrites = 40;
  localparam int ReserveMargin = 12;
  localparam int ReserveFirst = 3000;

  bit reserve_reads_on;

  task reserve_reads(int first);
    int i;
    i = 0;
    while (reserve_reads_on) begin
      wait_queue_room(4);
      push_read(i % 2, $urandom_range(255), longint'(first + (i % ReserveMoves)) * 4096 +
                64 * $urandom_range(63), 0);
      i++;
      wait_cycles(40);
    end
  endtask

  task test_far_drain_frame_reserve();
    bit [31:0] value;
    bit slverr;
    longint unsigned start;
    int free_frames;
    int first;
    int status;
    int count;
    int demoted;
    first = is_f() ? 2000 : 1000;
    bringup_small(ReserveNear, CONTENT_CHUNKS, 2, is_f() ? 0 : ReserveMoves,
                  is_f() ? ReserveMoves : 0);
    set_backpressure(90, 85, 10, 60);
    far_lat_min = 800;
    far_lat_max = 1200;
    wait_status_idle();

    // The frame pool runs from the pool limit to the top of the region, and
    // only the near pages hold frames.
    free_frames = (MGD_CHUNKS - 16384) / 8 - ReserveNear;
    policy_set(0, 0, 6, 64, free_frames - ReserveMargin, free_frames - 4, 20000, 2);

    reserve_reads_on = 1'b1;
    fork
      reserve_reads(first);
    join_none
    if (is_f()) begin
      cmd_push(`HIC_CMD_FAR_DRAIN, 1, 0, 0, 0, 1 << CPL_OK, ReserveMoves, ReserveMoves);
      start = cycle;
      do begin
        apb_read_raw(`HIC_REG_STATUS, value, slverr);
        if (cycle - start > 2000) begin
          tb_fail($sformatf("STATUS.FAR is %0d 2,000 cycles after the FAR_DRAIN push",
                            value[5:4]));
          end_test();
        end
      end while (value[5:4] != 2'd2);
    end else begin
      cmd_push(`HIC_CMD_RANGE_DISABLE, 1, first, ReserveMoves, 0, 1 << CPL_OK, ReserveMoves,
               ReserveMoves);
    end

    // one written zero page every 100 cycles while the moves run
    for (int i = 0; i < ReserveWrites; i++) begin
      wait_queue_room(8);
      push_write(i % 2, i, longint'(ReserveFirst + i) * 4096 + 64 * (i % 64), 0, BURST_INCR, 6,
                 0, 0);
      wait_cycles(100);
    end
    wait_cpl(is_f() ? "FAR_DRAIN at the frame reserve" : "RANGE_DISABLE at the frame reserve",
             CmdLimit, status, count);
    reserve_reads_on = 1'b0;
    wait_idle();
    if (!is_f()) run_cmd("RANGE_ENABLE", `HIC_CMD_RANGE_ENABLE, first, ReserveMoves, 0,
                         1 << CPL_OK, 0, 0);
    flush_tables();
    expect_tiers(first, ReserveMoves, M_NEAR | M_COMP);
    expect_tiers(ReserveFirst, ReserveWrites, M_NEAR | M_COMP);

    // the frames for the writes beyond the margin came from recovery
    demoted = ref_pages_in_state(0, ReserveNear, ST_COMP) +
        ref_pages_in_state(ReserveFirst, ReserveWrites, ST_COMP) +
        ref_pages_in_state(first, ReserveMoves, ST_COMP);
    $display("INFO %0d pages demoted by frame recovery with DEMOTE off", demoted);
    $display("MEASURE reserve_recovery_demotes=%0d", demoted);
    if (demoted == 0) tb_fail("no page was demoted while the walk was paused at the reserve");
    read_pages(first, ReserveMoves, 63);
    read_pages(ReserveFirst, ReserveWrites, 63);
    read_pages(0, ReserveNear, 63);
    finish_full();
  endtask

  // --------------------------------------------------------------------------
  // Host wait bounds outside HIC-PRF-04 (HIC-MIG-15)
  // --------------------------------------------------------------------------
  // Terms of the bound, with L the DRAM model's largest latency: A of
  // HIC-MIG-14, one background pass B = 29,026 + 2L, the start wait D of an
  // urgent decompressor job, one urgent pass P = 12,288 + 2L and a
  // decompressor job of 1,025 sequences (HIC-ENG-02).
  localparam int WaitAllocCycles = 200;
  localparam int WaitJobCycles = 256 + 1025 + 16;

  function automatic longint unsigned urgent_pass(int latency);
    return 64'd12288 + 2 * latency;
  endfunction

  // D = (64 / 3)(J + 16), J = 24,576 + 2L, rounded up
  function automatic longint unsigned urgent_start(int latency);
    return (64 * (64'd24576 + 2 * latency + 16) + 2) / 3;
  endfunction

  // A read under walker and background migrations with frames handed out
  // as they are asked for: F = A, H = B, then its own job.
  function automatic longint unsigned wait_bound_walk(int latency);
    return WaitAllocCycles + 64'd29026 + 2 * latency + urgent_start(latency) +
        urgent_pass(latency) + WaitJobCycles;
  endfunction

  // A read of a compressed page that may lose frames to other requests
  // until its deadline, with no other migration: F = ALLOC_TIMEOUT + 16.
  function automatic longint unsigned wait_bound_frames(int timeout, int latency);
    return timeout + 64'd16 + urgent_start(latency) + urgent_pass(latency) + WaitJobCycles;
  endfunction

  task host_wait_begin();
    max_burst_read_wait = 0;
    max_write_wait = 0;
    max_read_wait_net = 0;
    max_write_wait_net = 0;
    measure_cutoff = 0;
    wait_measure = 1'b1;
  endtask

  // Reads are judged, and writes reported only, because a held write is
  // bounded by ALLOC_TIMEOUT (HIC-PG-05), which these tests raise.
  task host_wait_end(longint unsigned bound);
    wait_measure = 1'b0;
    $display("INFO host waits without host stalls: read %0d, write %0d cycles (with them %0d and %0d), read bound %0d",
             max_read_wait_net, max_write_wait_net, max_burst_read_wait, max_write_wait, bound);
    $display("MEASURE max_read_wait=%0d", max_read_wait_net);
    $display("MEASURE max_write_wait=%0d", max_write_wait_net);
    if (max_read_wait_net > bound)
      tb_fail($sformatf("a read waited %0d cycles, past the bound of %0d (HIC-MIG-15)",
                        max_read_wait_net, bound));
  endtask

  // --------------------------------------------------------------------------
  // Reconfiguration bound (HIC-PRF-04)
  // --------------------------------------------------------------------------
  // Each operation is judged on its own, after all have run.
  task bound_run(string what, string label, int op, int arg0, int arg1, inout string over,
                 inout longint unsigned overall);
    longint unsigned worst;
    string parts;
    max_burst_read_wait = 0;
    max_write_wait = 0;
    wait_worst_total = 0;
    for (int kind = 0; kind < 16; kind++) max_lock_hold[kind] = 0;
    measure_cutoff = 0;
    wait_measure = 1'b1;
    run_cmd(what, op, arg0, arg1, 0, 1 << CPL_OK);
    $display("INFO %s: largest read wait %0d, write wait %0d cycles up to the completion", what,
             max_burst_read_wait, max_write_wait);

    // Requests held by the last page moves can complete after the completion
    // is read. Those accepted until then are measured for one bound more, and
    // any still pending count with the wait they have so far.
    measure_cutoff = cycle;
    wait_cycles(BoundCycles);
    pending_scan = 1'b1;
    while (pending_scan) @(tick);
    wait_measure = 1'b0;
    measure_cutoff = 0;
    worst = max_burst_read_wait > max_write_wait ? max_burst_read_wait : max_write_wait;
    if (oldest_pending_wait > worst) worst = oldest_pending_wait;
    $display("INFO %s: largest read wait %0d, write wait %0d, pending wait %0d cycles", what,
             max_burst_read_wait, max_write_wait, oldest_pending_wait);
    parts = "";
    for (int c = 0; c < WAIT_CLASSES; c++)
      parts = $sformatf("%s %s %0d", parts, WaitClassName[c], wait_worst_part[c]);
    $display("INFO %s: longest line inside the block, a %s of %0d cycles:%s", what,
             wait_worst_write ? "write" : "read", wait_worst_total, parts);
    $display("INFO %s: longest lock hold by migration kind 0 to 7: %0d %0d %0d %0d %0d %0d %0d %0d",
             what, max_lock_hold[0], max_lock_hold[1], max_lock_hold[2], max_lock_hold[3],
             max_lock_hold[4], max_lock_hold[5], max_lock_hold[6], max_lock_hold[7]);
    $display("MEASURE max_wait_%s=%0d", label, worst);
    if (worst > overall) overall = worst;
    if (worst > BoundCycles) over = $sformatf("%s %s waited %0d;", over, what, worst);
  endtask

  // The specification makes three runs. reconfig_bound makes them one after
  // the other on one bring-up, and each reconfig_bound_<operation> test makes
  // one from its own bring-up, which keeps each within the run time of a
  // top-level test.
  localparam int BoundResize = 0;
  localparam int BoundDisable = 1;
  localparam int BoundDrain = 2;

  task bound_test(int first, int last);
    string over;
    longint unsigned worst;
    over  = "";
    worst = 0;
    bringup_prf04();
    set_backpressure(100, 88, 30, 90);
    traffic_start(0, 2048, PrfHostPages);
    wait_cycles(2000);
    for (int operation = first; operation <= last; operation++) begin
      case (operation)
        BoundResize:
        bound_run("RESIZE 16384 to 12288", "resize", `HIC_CMD_RESIZE, 12288, 0, over, worst);
        BoundDisable:
        bound_run("RANGE_DISABLE 2048 to 3071", "range_disable", `HIC_CMD_RANGE_DISABLE, 2048,
                  1024, over, worst);
        default:
        if (is_f()) begin
          bound_run("FAR_DRAIN", "far_drain", `HIC_CMD_FAR_DRAIN, 0, 0, over, worst);
          report_walk_rate("far_drain");
        end
      endcase
    end
    $display("MEASURE max_wait=%0d", worst);
    if (over != "")
      tb_fail($sformatf("host requests waited past the bound of %0d cycles:%s", BoundCycles,
                        over));
    traffic_stop();
    finish_full();
  endtask

  task test_reconfig_bound();
    bound_test(BoundResize, BoundDrain);
  endtask

  task test_reconfig_bound_resize();
    bound_test(BoundResize, BoundResize);
  endtask

  task test_reconfig_bound_disable();
    bound_test(BoundDisable, BoundDisable);
  endtask

  task test_reconfig_bound_drain();
    if (!is_f()) begin
      bringup_tiers();
      run_cmd("FAR_DRAIN in variant N", `HIC_CMD_FAR_DRAIN, 0, 0, 0, 1 << CPL_BAD_COMMAND, 0, 0);
      finish_full();
      return;
    end
    bound_test(BoundDrain, BoundDrain);
  endtask

  // --------------------------------------------------------------------------
  // Random mixes and resets
  // --------------------------------------------------------------------------
  // Random bursts send writes to far more compressed and zero pages than the
  // lock table has entries, so a write may be held past the reset
  // ALLOC_TIMEOUT and answer SLVERR (HIC-PG-05). Tests that are not about
  // the time-out raise it, so every such write must complete.
  task raise_alloc_timeout();
    apb_write(`HIC_REG_ALLOC_TIMEOUT, 32'd1000000);
  endtask

  // Demand errors fall on frame lines only, above the largest pool limit the
  // random commands set, so that no chunk read of a decompressor or any
  // migration transfer meets one (HIC-PG-01, HIC-PG-06).
  task inject_demand_errors(int count);
    inject_t rule;
    inject_rules.delete();
    far_inject_rules.delete();
    rule.lo = chunk_line(PrfLimit);
    rule.hi = chunk_line(PrfChunks) - 1;
    rule.dir = DIR_BOTH;
    rule.count = count;
    rule.pct = 1;
    rule.demand_only = 1'b1;
    inject_rules.push_back(rule);
    if (is_f()) begin
      rule.lo = far_frame_line(0);
      rule.hi = far_frame_line(PrfFarFrames) - 1;
      far_inject_rules.push_back(rule);
    end
  endtask

  task report_injected();
    int dram_left;
    int far_left;
    dram_left = inject_rules.size() > 0 ? inject_rules[0].count : 0;
    far_left = far_inject_rules.size() > 0 ? far_inject_rules[0].count : 0;
    $display("INFO demand errors left to inject: %0d DRAM, %0d far", dram_left, far_left);
  endtask

  // Host, DRAM and far backpressure of the random mixes
  task random_backpressure();
    set_backpressure(85, 85, 5, 120);
    far_ready_pct = 85;
  endtask

  // A quiescent point inside a test: requests and migrations done, then the
  // counters, error log, interrupt and tables checked.
  task quiescent_check();
    int count;
    bit overflow;
    int dropped;
    wait_idle();
    policy_quiet();
    wait_idle();
    report_injected();
    check_counters();
    check_elog(count, overflow, dropped);
    $display("INFO quiescent check at cycle %0d: %0d error log records", cycle, count);
    check_irq();
    flush_tables();
  endtask

  // --------------------------------------------------------------------------
  // Random mix with a fixed schedule of command kinds
  // --------------------------------------------------------------------------
  // Each kind of command once a phase, in an order drawn from the seed, with
  // RESIZE twice in a phase that grows the pool back after its shrink. The
  // run in make test lays out half the table of HIC-PRF-04, as the resize
  // tests do, COMPACT takes a quarter of the first pool quarter and the
  // phase after the reset has no RESIZE, so that the run stays within the
  // time of a top-level test. random_mig_sched_full runs the whole table,
  // the first pool quarter and RESIZE in both phases.
  localparam int SchedDisablePages = 64;

  int sched_pages = 4096;
  int sched_compact_chunks = 1024;
  int sched_resizes_after_reset = 0;
  int sched_kinds[$];
  int sched_no_space;

  task shuffle_kinds(int resizes);
    int pick;
    int swap;
    sched_kinds.delete();
    for (int i = 0; i < resizes; i++) sched_kinds.push_back(0);
    for (int kind = 1; kind < 4; kind++) sched_kinds.push_back(kind);
    for (int i = sched_kinds.size() - 1; i > 0; i--) begin
      pick = $urandom_range(i);
      swap = sched_kinds[i];
      sched_kinds[i] = sched_kinds[pick];
      sched_kinds[pick] = swap;
    end
  endtask

  int sched_limit;

  // RESIZE and RANGE_DISABLE must end OK, and the reference model accepts
  // NO_SPACE only where the worst case of HIC-MIG-12 runs out of space.
  task sched_space_report(string what, int status, int count);
    $display("INFO %s: status %0d count %0d, shortage predicted by the model %0d", what, status,
             count, ref_space_last());
    if (status == CPL_NO_SPACE) sched_no_space++;
  endtask

  task sched_command(int kind, int round);
    int status;
    int count;
    string what;
    case (kind)
      0: begin
        if (sched_limit > PrfLimit) return;
        sched_limit = (sched_limit == PrfLimit) ? PrfLimit - 4096 : PrfLimit;
        what = $sformatf("RESIZE to %0d", sched_limit);
        run_cmd_status(what, `HIC_CMD_RESIZE, sched_limit, 0, 0, 1 << CPL_OK, status, count);
        sched_space_report(what, status, count);
        if (status != CPL_OK) sched_limit = PrfLimit + 1;
      end
      1: begin
        what = "random RANGE_DISABLE";
        run_cmd_status(what, `HIC_CMD_RANGE_DISABLE, 2048 + SchedDisablePages * round,
                       SchedDisablePages, 0, 1 << CPL_OK, status, count);
        sched_space_report(what, status, count);
        run_cmd("random RANGE_ENABLE", `HIC_CMD_RANGE_ENABLE, 2048 + SchedDisablePages * round,
                SchedDisablePages, 0, 1 << CPL_OK, 0, 0);
      end
      2: run_cmd("random COMPACT", `HIC_CMD_COMPACT, 0, sched_compact_chunks, 0,
                 (1 << CPL_OK) | (1 << CPL_NO_SPACE));
      default: run_cmd("random FLUSH", `HIC_CMD_FLUSH, 0, 0, 0, 1 << CPL_OK);
    endcase
  endtask

  // Commands are pushed while the bursts of burst_thread run, so every
  // command meets demand traffic.
  task sched_commands(int resizes);
    sched_limit = PrfLimit;
    shuffle_kinds(resizes);
    bursts_start(sched_pages, 40);
    foreach (sched_kinds[round]) begin
      wait_cycles(500 + $urandom_range(2500));
      sched_command(sched_kinds[round], round);
    end
    bursts_stop();
  endtask

  task sched_bringup();
    bringup_prf04(-1, -1, sched_pages);
    raise_alloc_timeout();
    inject_demand_errors(6);
    policy_set(0, 200, 2, 32, 16, 64, 3000, is_f() ? 15 : 3);
    ref_space_mark(1, cycle);
  endtask

  // The reset falls in a background migration after the first phase.
  task test_random_mig_sched();
    bit hit;
    sched_bringup();
    random_backpressure();
    host_wait_begin();
    sched_commands(2);
    quiescent_check();
    ref_space_mark(1, cycle);
    policy_set(0, 200, 2, 32, 16, 64, 3000, is_f() ? 15 : 3);

    // reset while a migration is copying, an access in the first cycle after
    watch_lines(longint'(MGD_BASE) << 6, (longint'(MGD_BASE) << 6) + 8 * PrfChunks, 1'b0, 1'b0);
    mixed_bursts(100, 2048, 2048, 50);
    wait_watch("background migration", 200000, hit);
    reset_block(5 + $urandom_range(10), 1'b1);
    wait_idle();
    epoch_now = EPOCH_CYCLES_RESET;
    policy_en_now = 2;
    sched_bringup();
    sched_commands(sched_resizes_after_reset);
    report_injected();
    wait_idle();
    host_wait_end(wait_bound_walk(dram_lat_max));
    $display("INFO %0d RESIZE and RANGE_DISABLE ended NO_SPACE, %0d on a predicted shortage",
             sched_no_space, ref_space_predicted());
    $display("MEASURE sched_no_space=%0d", sched_no_space);
    finish_full();
  endtask

  task test_reset_mid_mig();
    bit hit;
    bringup_tiers();
    set_backpressure(90, 90, 20, 80);
    for (int round = 0; round < 2; round++) begin
      watch_lines(frame_line(POOL_FRAMES), frame_line(MGD_FRAMES) - 1, 1'b0, 1'b1);
      read_pages(CompFirst + 40 * round, 40, 15);
      wait_watch("promote copy", 50000, hit);
      reset_block(5 + $urandom_range(10), 1'b1);
      wait_idle();
      bringup_tiers();
    end
    read_pages(CompFirst, 80, 63);
    finish_full();
  endtask

  // 256 pages, two in five zero, two in five compressed and the rest near
  task bringup_mix256();
    program_geometry_with(4096, MGD_CHUNKS, 16384, FAR_FRAMES);
    for (int page = 0; page < 256; page++) begin
      case (page % 5)
        0, 1: void'(ref_load_page(page, ST_ZERO, CONTENT_ZERO, 0, -1));
        2, 3: void'(ref_load_page(page, ST_COMP, CONTENT_CHUNKS, 1 + (page % 3), -1));
        default: void'(ref_load_page(page, ST_NEAR, CONTENT_PATTERN, 0, -1));
      endcase
    end
    ref_load_bitmaps();
    layout_pages = 4096;
    apb_write(`HIC_REG_CTRL, 32'h1);
  endtask

  // A reset of exactly one clock edge while the lock unit holds requests,
  // with every checker on, then the same traffic after it.
  task test_reset_one_cycle();
    longint unsigned start;
    for (int round = 0; round < 3; round++) begin
      bringup_mix256();
      set_backpressure(90, 90, 20, 80);
      bursts_start(256, 80);
      wait_cycles(200 + $urandom_range(200));
      start = cycle;
      while (lock_held_count == 0 && cycle - start < 20000) @(tick);
      bursts_stop();
      if (lock_held_count == 0) begin
        tb_fail("no request held in the lock unit before the reset");
        end_test();
      end
      $display("INFO round %0d: one-cycle reset at cycle %0d with %0d requests held", round, cycle,
               lock_held_count);
      reset_block(0);
      epoch_now = EPOCH_CYCLES_RESET;
      policy_en_now = 2;
    end
    bringup_mix256();
    set_backpressure(90, 90, 20, 80);
    mixed_bursts(300, 0, 256, 80);
    finish_full();
  endtask

  task test_reset_mid_drain();
    bit hit;
    bringup_prf04();
    set_backpressure(90, 90, 20, 80);
    traffic_start(0, 2048, PrfHostPages);
    if (is_f()) begin
      watch_lines(far_frame_line(0), far_frame_line(PrfFarFrames) - 1, 1'b1, 1'b0);
      cmd_push(`HIC_CMD_FAR_DRAIN, 1, 0, 0, 0, 1 << CPL_OK);
    end else begin
      watch_lines(longint'(MGD_BASE) << 6, (longint'(MGD_BASE) << 6) + 8 * PrfChunks, 1'b0, 1'b0);
      cmd_push(`HIC_CMD_RANGE_DISABLE, 1, 2048, 2048, 0, 1 << CPL_OK);
    end
    wait_watch("drain or walk", 100000, hit);
    wait_cycles(200);
    traffic_on = 1'b0;
    reset_block(5 + $urandom_range(10), 1'b1);
    wait_idle();
    epoch_now = EPOCH_CYCLES_RESET;
    policy_en_now = 2;
    bringup_prf04();
    mixed_bursts(300, 0, PrfHostPages, 40);
    finish_full();
  endtask

  // --------------------------------------------------------------------------
  // Bursts from their own thread
  // --------------------------------------------------------------------------
  int burst_generation;
  int burst_pages;
  int burst_write_pct;

  // Random bursts from a thread of their own, so that commands, heat
  // migrations and the reset all meet demand traffic. A thread ends when the
  // generation moves on, which also stops one left waiting for queue room.
  task burst_thread();
    int generation;
    int page;
    generation = burst_generation;
    forever begin
      wait_queue_room(8);
      if (generation != burst_generation) break;
      page = $urandom_range(burst_pages - 1);
      random_burst($urandom_range(1), $urandom_range(99) < burst_write_pct, page, 31, 8);
    end
  endtask

  task bursts_start(int pages, int write_pct);
    burst_pages = pages;
    burst_write_pct = write_pct;
    burst_generation++;
    fork
      burst_thread();
    join_none
  endtask

  task bursts_stop();
    burst_generation++;
  endtask

  // --------------------------------------------------------------------------
  // Random migration mixes
  // --------------------------------------------------------------------------
  // A table of 1,024 pages, so that a walk moves tens of pages and every
  // command kind fits one run. Hot pages hold pattern content, which
  // does not compress, and a quarter of the other pages are near pages with
  // content of one to three chunks, which background demotion compresses.
  localparam int MixHostPages = 1024;
  localparam int MixHot = 128;
  localparam int MixShrunk = 12288;
  localparam int MixInitCount = 32;
  localparam int MixRangeCount = 128;
  localparam int MixCompactCount = 2048;
  localparam int MixCensusCycles = 40000;
  localparam int MixStates = M_ZERO | M_NEAR | M_COMP | M_FAR;

  // Policy of the mixes
  localparam int MixPromoteTh = 2;
  localparam int MixDemoteTh = 200;
  localparam int MixSampleRate = 2;
  localparam int MixBudget = 32;
  localparam int MixLowWm = 16;
  localparam int MixHighWm = 64;
  localparam int MixEpoch = 2000;

  typedef enum int {
    MIX_INIT,
    MIX_SHRINK,
    MIX_GROW,
    MIX_DISABLE,
    MIX_ENABLE,
    MIX_COMPACT,
    MIX_FLUSH,
    MIX_DRAIN,
    MIX_ONLINE
  } mix_kind_e;

  mix_kind_e mix_schedule[$];
  mix_kind_e mix_queued[$];
  int mix_generation;
  int mix_skip_first;
  int mix_skip_count;
  int mix_limit;
  int mix_range_first;
  int mix_census[MixHostPages];
  longint unsigned mix_census_cycle;
  longint unsigned mix_policy_cycle;
  longint unsigned mix_policy_active;
  int mix_policy_epoch;
  int mix_policy_enables;
  bit mix_policy_pending;

  // --------------------------------------------------------------------------
  // Layout and traffic
  // --------------------------------------------------------------------------
  task mix_bringup();
    program_geometry_with(MixHostPages, PrfChunks, PrfLimit, PrfFarFrames);
    for (int page = 0; page < MixHostPages; page++) begin
      if (page < MixHot) begin
        void'(ref_load_page(page, ST_NEAR, CONTENT_PATTERN, 0, -1));
        continue;
      end
      case (page % 8)
        1, 6: void'(ref_load_page(page, ST_NEAR, CONTENT_PATTERN, 0, -1));
        4, 7: void'(ref_load_page(page, ST_NEAR, CONTENT_CHUNKS, 1 + $urandom_range(2), -1));
        2, 5: void'(ref_load_page(page, ST_COMP, CONTENT_CHUNKS, 1 + $urandom_range(2), -1));
        3:
        if (is_f()) void'(ref_load_page(page, ST_FAR, CONTENT_CHUNKS, 1 + $urandom_range(6), -1));
        else void'(ref_load_page(page, ST_COMP, CONTENT_CHUNKS, 3, -1));
        default: ;
      endcase
    end
    ref_load_bitmaps();
    layout_pages = MixHostPages;
    apb_write(`HIC_REG_CTRL, 32'h1);
    raise_alloc_timeout();
    expect_tiers(0, MixHostPages, MixStates);
    mix_limit = PrfLimit;
    mix_skip_count = 0;
    mix_queued.delete();
    for (int page = 0; page < MixHostPages; page++) mix_census[page] = ref_table_state(page);
    mix_census_cycle = cycle;

    // migration transfers into the managed region, tallied at every step
    mig_log_line.delete();
    mig_log_cycle.delete();
    mig_log_write.delete();
    dem_log_line.delete();
    dem_log_cycle.delete();
    mig_log_lo = chunk_line(0);
    mig_log_hi = chunk_line(PrfChunks) - 1;
    mig_log_on = 1'b1;
  endtask

  // Random bursts on both ports, half of them to the hot pages. The pages of
  // a running INIT are skipped (HIC-CMD-03). A thread ends when the
  // generation moves on.
  task mix_traffic_thread();
    int generation;
    int page;
    generation = mix_generation;
    forever begin
      wait_queue_room(8);
      if (generation != mix_generation) break;
      do begin
        page = ($urandom_range(99) < 50) ? $urandom_range(MixHot - 1) :
            $urandom_range(MixHostPages - 1);
      end while (page >= mix_skip_first && page < mix_skip_first + mix_skip_count);
      random_burst($urandom_range(1), $urandom_range(99) < 40, page, 31, 8);
    end
  endtask

  task mix_traffic_start();
    mix_generation++;
    fork
      mix_traffic_thread();
    join_none
  endtask

  task mix_traffic_stop();
    mix_generation++;
  endtask

  // Traffic alone for a random time, so that each command meets the block
  // in a different state.
  task mix_gap();
    wait_cycles(500 + $urandom_range(2500));
  endtask

  // --------------------------------------------------------------------------
  // Policy
  // --------------------------------------------------------------------------
  // Demotion and promotion in the background, and in F far demotion and
  // promotion. The commit is not waited for, so that traffic and commands
  // go on while it waits for its tick.
  task mix_policy_on();
    mix_policy_wait();
    apb_write(`HIC_REG_PROMOTE_TH, MixPromoteTh);
    apb_write(`HIC_REG_DEMOTE_TH, MixDemoteTh);
    apb_write(`HIC_REG_SAMPLE_RATE, MixSampleRate);
    apb_write(`HIC_REG_DEMOTE_BUDGET, MixBudget);
    apb_write(`HIC_REG_FRAME_LOW_WM, MixLowWm);
    apb_write(`HIC_REG_FRAME_HIGH_WM, MixHighWm);
    apb_write(`HIC_REG_EPOCH_CYCLES, MixEpoch);
    apb_write(`HIC_REG_POLICY_EN, is_f() ? 15 : 3);
    apb_write(`HIC_REG_POLICY_COMMIT, 32'h1);
    mix_policy_cycle = cycle;
    mix_policy_active = cycle + longint'(epoch_now);
    mix_policy_epoch = MixEpoch;
    mix_policy_enables = is_f() ? 15 : 3;
    mix_policy_pending = 1'b1;
  endtask

  // Waits until the last commit of mix_policy_on is certain, one whole
  // epoch of the set it replaces after the commit, so that the model and the
  // block agree on the set before the next commit.
  task mix_policy_wait();
    bit [31:0] value;
    bit slverr;
    if (!mix_policy_pending) return;
    forever begin
      apb_read_raw(`HIC_REG_POLICY_COMMIT, value, slverr);
      if (!slverr && !value[0] && cycle > mix_policy_cycle + longint'(epoch_now) + 32) break;
      if (cycle > mix_policy_cycle + 2 * longint'(epoch_now) + 1000) begin
        tb_fail($sformatf("policy commit of cycle %0d pending at cycle %0d (POLICY_COMMIT %08x)",
                          mix_policy_cycle, cycle, value));
        end_test();
      end
      wait_cycles(64);
    end
    epoch_now = mix_policy_epoch;
    policy_en_now = mix_policy_enables;
    mix_policy_pending = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  // Lines written by migrations since the last step, split at the pool
  // limit into chunk lines (demotes and chunk moves) and frame lines
  // (promotes and frame moves).
  task mix_tally(string what);
    longint unsigned line;
    bit write;
    int chunk_lines;
    int frame_lines;
    chunk_lines = 0;
    frame_lines = 0;
    while (mig_log_line.size() > 0) begin
      line  = mig_log_line.pop_front();
      write = mig_log_write.pop_front();
      void'(mig_log_cycle.pop_front());
      if (!write) continue;
      if (line < chunk_line(mix_limit)) chunk_lines++;
      else frame_lines++;
    end
    dem_log_line.delete();
    dem_log_cycle.delete();
    $display("INFO %s at cycle %0d: %0d chunk lines and %0d frame lines written by migrations",
             what, cycle, chunk_lines, frame_lines);
  endtask

  // Tier moves since the last quiet point, read from the table after its
  // FLUSH. A phase in which the policy ran long enough must have demoted
  // near pages to compressed and promoted compressed pages. The time is
  // counted from the tick that made the policy active, because few demotes
  // start while the demand promotes of the first epochs after a bring-up
  // run.
  task mix_census_check(string where);
    longint unsigned from;
    int state;
    int to_comp;
    int to_zero;
    int to_far;
    int from_comp;
    int from_other;
    to_comp = 0;
    to_zero = 0;
    to_far = 0;
    from_comp = 0;
    from_other = 0;
    for (int page = 0; page < MixHostPages; page++) begin
      state = ref_table_state(page);
      if (mix_census[page] == ST_NEAR && state == ST_COMP) to_comp++;
      else if (mix_census[page] == ST_NEAR && state == ST_ZERO) to_zero++;
      else if (mix_census[page] == ST_NEAR && state == ST_FAR) to_far++;
      else if (mix_census[page] == ST_COMP && state == ST_NEAR) from_comp++;
      else if (mix_census[page] != ST_NEAR && state == ST_NEAR) from_other++;
      mix_census[page] = state;
    end
    $display("INFO %s: since cycle %0d, near to compressed %0d, to zero %0d, to far %0d", where,
             mix_census_cycle, to_comp, to_zero, to_far);
    $display("INFO %s: since cycle %0d, compressed to near %0d, zero or far to near %0d", where,
             mix_census_cycle, from_comp, from_other);
    from = mix_census_cycle > mix_policy_active ? mix_census_cycle : mix_policy_active;
    if (cycle > from + MixCensusCycles && (to_comp == 0 || from_comp == 0))
      tb_fail($sformatf("%s: %0d cycles of the policy, %0d demotes and %0d promotes in the table",
                        where, cycle - from, to_comp, from_comp));
    mix_census_cycle = cycle;
  endtask

  // A quiet point: traffic and the policy stopped, then the counters, error
  // log, interrupt and tables checked, and the tier moves counted.
  task mix_quiet(string where);
    mix_traffic_stop();
    mix_tally(where);
    mix_policy_wait();
    quiescent_check();
    mix_census_check(where);
  endtask

  task mix_resume();
    mix_policy_on();
    mix_traffic_start();
  endtask

  // --------------------------------------------------------------------------
  // Command schedule
  // --------------------------------------------------------------------------
  // Swaps the second command of a pair behind its first.
  function void mix_order_pair(mix_kind_e first, mix_kind_e second);
    int first_at;
    int second_at;
    first_at  = -1;
    second_at = -1;
    foreach (mix_schedule[i]) begin
      if (mix_schedule[i] == first) first_at = i;
      if (mix_schedule[i] == second) second_at = i;
    end
    if (first_at >= 0 && second_at >= 0 && second_at < first_at) begin
      mix_schedule[first_at]  = second;
      mix_schedule[second_at] = first;
    end
  endfunction

  // Every kind once, in an order drawn from the seed. Variant N pushes the
  // far commands too, and they complete with BAD_COMMAND.
  task mix_shuffle();
    int pick;
    mix_kind_e swap;
    string order;
    mix_schedule.delete();
    for (int kind = MIX_INIT; kind <= MIX_ONLINE; kind++) mix_schedule.push_back(mix_kind_e'(kind));
    for (int i = mix_schedule.size() - 1; i > 0; i--) begin
      pick = $urandom_range(i);
      swap = mix_schedule[i];
      mix_schedule[i] = mix_schedule[pick];
      mix_schedule[pick] = swap;
    end
    mix_order_pair(MIX_SHRINK, MIX_GROW);
    mix_order_pair(MIX_DISABLE, MIX_ENABLE);
    mix_order_pair(MIX_DRAIN, MIX_ONLINE);
    order = "";
    foreach (mix_schedule[i]) order = {order, " ", mix_schedule[i].name()};
    $display("INFO command order:%s", order);
  endtask

  task mix_push(mix_kind_e kind);
    int tag;
    int first;
    tag = $urandom_range(255);
    case (kind)
      MIX_SHRINK:
      cmd_push(`HIC_CMD_RESIZE, tag, MixShrunk, 0, 0, 1 << CPL_OK, 0, MixHostPages);
      MIX_GROW: cmd_push(`HIC_CMD_RESIZE, tag, PrfLimit, 0, 0, 1 << CPL_OK, 0, MixHostPages);
      MIX_DISABLE: begin
        mix_range_first = MixHot + MixRangeCount * $urandom_range(
            (MixHostPages - MixHot) / MixRangeCount - 1);
        $display("INFO RANGE_DISABLE of pages %0d to %0d pushed at cycle %0d", mix_range_first,
                 mix_range_first + MixRangeCount - 1, cycle);
        cmd_push(`HIC_CMD_RANGE_DISABLE, tag, mix_range_first, MixRangeCount, 0, 1 << CPL_OK, 0,
                 MixRangeCount);
      end
      MIX_ENABLE:
      cmd_push(`HIC_CMD_RANGE_ENABLE, tag, mix_range_first, MixRangeCount, 0, 1 << CPL_OK, 0, 0);
      MIX_COMPACT: begin
        first = MixCompactCount * $urandom_range(MixShrunk / MixCompactCount - 1);
        $display("INFO COMPACT of chunks %0d to %0d pushed at cycle %0d", first,
                 first + MixCompactCount - 1, cycle);
        cmd_push(`HIC_CMD_COMPACT, tag, first, MixCompactCount, 0, 1 << CPL_OK, 0, MixHostPages);
      end
      MIX_FLUSH: cmd_push(`HIC_CMD_FLUSH, tag, 0, 0, 0, 1 << CPL_OK);
      MIX_DRAIN: cmd_push(`HIC_CMD_FAR_DRAIN, tag, 0, 0, 0, 1 << CPL_OK, 0, MixHostPages);
      MIX_ONLINE: cmd_push(`HIC_CMD_FAR_ONLINE, tag, 0, 0, 0, 1 << CPL_OK, 0, 0);
      default: tb_fail($sformatf("no push for command kind %s", kind.name()));
    endcase
    mix_queued.push_back(kind);
  endtask

  // What each completed kind leaves for later checks
  task mix_done(mix_kind_e kind, int status);
    if (status != CPL_OK) return;
    case (kind)
      MIX_SHRINK: begin
        check_pool_limit(MixShrunk);
        check_no_gap();
        mix_limit = MixShrunk;
      end
      MIX_GROW: begin
        check_pool_limit(PrfLimit);
        check_no_gap();
        mix_limit = PrfLimit;
      end
      MIX_DISABLE: expect_tiers(mix_range_first, MixRangeCount, M_ZERO | M_NEAR | M_FAR);
      MIX_ENABLE: expect_tiers(mix_range_first, MixRangeCount, MixStates);
      MIX_DRAIN: begin
        check_far_state(0);
        expect_tiers(0, MixHostPages, M_ZERO | M_NEAR | M_COMP);
      end
      MIX_ONLINE: begin
        check_far_state(1);
        expect_tiers(0, MixHostPages, MixStates);
      end
      default: ;
    endcase
  endtask

  task mix_wait();
    int status;
    int count;
    mix_kind_e kind;
    while (mix_queued.size() > 0) begin
      kind = mix_queued.pop_front();
      wait_cpl(kind.name(), CmdLimit, status, count);
      mix_done(kind, status);
    end
  endtask

  // INIT needs the table exact, so it follows a quiet point with the policy
  // off, and the policy stays off until INIT completes, because a demote of
  // one of its pages in between would free a location INIT must keep.
  task mix_init();
    int first;
    first = MixHot + MixInitCount * $urandom_range((MixHostPages - MixHot) / MixInitCount - 1);
    mix_quiet($sformatf("quiet point before INIT of pages %0d to %0d", first,
                        first + MixInitCount - 1));
    ref_init_keep(first, MixInitCount);
    mix_skip_first = first;
    mix_skip_count = MixInitCount;
    mix_traffic_start();
    wait_cycles(200);
    cmd_push(`HIC_CMD_INIT, $urandom_range(255), first, MixInitCount, 0, 1 << CPL_OK, MixInitCount,
             MixInitCount);
    mix_queued.push_back(MIX_INIT);
    mix_wait();
    for (int page = first; page < first + MixInitCount; page++) mix_census[page] = ST_ZERO;
    mix_skip_count = 0;
    mix_policy_on();
  endtask

  // Runs the schedule from step first to step last. After a random gap each
  // command is pushed, and one time in three the next one is pushed while
  // it still runs.
  task mix_steps(int first, int last);
    for (int step = first; step < last; step++) begin
      mix_gap();
      mix_tally($sformatf("step %0d %s", step, mix_schedule[step].name()));
      if (mix_schedule[step] == MIX_INIT) begin
        mix_wait();
        mix_init();
        continue;
      end
      mix_push(mix_schedule[step]);
      if (step + 1 < last && mix_schedule[step + 1] != MIX_INIT && $urandom_range(2) == 0)
        continue;
      mix_wait();
    end
    mix_wait();
  endtask

  task mix_finish();
    mix_traffic_stop();
    mix_tally("end");
    mix_policy_wait();
    report_injected();
    finish_full();
    mix_census_check("end");
  endtask

  // --------------------------------------------------------------------------
  // Reset in mid-migration
  // --------------------------------------------------------------------------
  // The reset falls on a walker command, at a random step in the middle
  // third of the schedule where one is found there.
  function int mix_reset_step();
    int steps[$];
    int lo;
    int hi;
    lo = mix_schedule.size() / 3;
    hi = 2 * mix_schedule.size() / 3;
    for (int pass = 0; pass < 2 && steps.size() == 0; pass++) begin
      foreach (mix_schedule[i]) begin
        if (pass == 0 && (i < lo || i > hi)) continue;
        if (i == 0) continue;
        if (mix_schedule[i] inside {MIX_SHRINK, MIX_GROW, MIX_DISABLE, MIX_COMPACT} ||
            (mix_schedule[i] == MIX_DRAIN && is_f()))
          steps.push_back(i);
      end
    end
    return steps[$urandom_range(steps.size() - 1)];
  endfunction

  // The command is pushed, and once it has left the queue the reset falls
  // on the first cycle with a migration transfer after a random delay of up
  // to 3,000 cycles from the next migration read.
  task mix_reset_in_migration(mix_kind_e kind);
    bit hit;
    bit [31:0] value;
    longint unsigned transfers;
    longint unsigned start;
    mix_gap();
    mix_push(kind);
    wait_cmd_started();
    watch_lines(chunk_line(0), chunk_line(PrfChunks) - 1, 1'b0, 1'b0);
    wait_watch($sformatf("migration of %s before the reset", kind.name()), 200000, hit);
    if (!hit) end_test();
    wait_cycles($urandom_range(3000));
    transfers = mig_reads + mig_writes;
    start = cycle;
    while (mig_reads + mig_writes == transfers) begin
      @(tick);
      if (cycle - start > 100000) begin
        tb_fail("no migration transfer within 100000 cycles before the reset");
        end_test();
      end
    end
    apb_read(`HIC_REG_CMD_STATUS, value);
    $display("INFO reset in %s at cycle %0d (CMD_STATUS %08x), %0d migration reads, %0d writes",
             kind.name(), cycle, value, mig_reads, mig_writes);
    mix_traffic_stop();
    reset_block(5 + $urandom_range(10), 1'b1);
    wait_idle();
    epoch_now = EPOCH_CYCLES_RESET;
    policy_en_now = 2;
    mix_policy_pending = 1'b0;
    mix_queued.delete();
  endtask

  // The steps from the interrupted one on run again on the new layout. The
  // second command of a pair whose first ran before the reset gets its
  // first back, because the reset undid it.
  task mix_after_reset(int reset_step);
    mix_kind_e rest[$];
    mix_kind_e firsts[3];
    mix_kind_e seconds[3];
    bit found;
    string order;
    firsts  = '{MIX_SHRINK, MIX_DISABLE, MIX_DRAIN};
    seconds = '{MIX_GROW, MIX_ENABLE, MIX_ONLINE};
    for (int i = reset_step; i < mix_schedule.size(); i++) rest.push_back(mix_schedule[i]);
    for (int pair = 0; pair < 3; pair++) begin
      found = 1'b0;
      foreach (rest[i]) if (rest[i] == firsts[pair]) found = 1'b1;
      if (found) continue;
      for (int i = 0; i < rest.size(); i++) begin
        if (rest[i] == seconds[pair]) begin
          rest.insert(i, firsts[pair]);
          break;
        end
      end
    end
    mix_schedule = rest;
    order = "";
    foreach (mix_schedule[i]) order = {order, " ", mix_schedule[i].name()};
    $display("INFO command order after the reset:%s", order);
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  task mix_start();
    mix_bringup();
    random_backpressure();
    inject_demand_errors(6);
    mix_resume();
  endtask

  // After the schedule and its quiet point the reset falls while background
  // migrations copy, with no command running, and a short run of traffic on
  // the new layout follows.
  task test_random_mig();
    int half;
    bit hit;
    mix_start();
    mix_shuffle();
    half = mix_schedule.size() / 2;
    mix_steps(0, half);
    mix_quiet("quiet point after the first half");
    mix_resume();
    mix_steps(half, mix_schedule.size());
    mix_quiet("quiet point before the reset");

    // reset while a migration copies, an access in the first cycle after
    mix_resume();
    mix_policy_wait();
    watch_lines(chunk_line(0), chunk_line(PrfChunks) - 1, 1'b0, 1'b0);
    wait_watch("background migration before the reset", 100000, hit);
    if (!hit) end_test();
    wait_cycles($urandom_range(2000));
    $display("INFO reset at cycle %0d, %0d migration reads and %0d writes so far", cycle, mig_reads,
             mig_writes);
    mix_traffic_stop();
    reset_block(5 + $urandom_range(10), 1'b1);
    wait_idle();
    epoch_now = EPOCH_CYCLES_RESET;
    policy_en_now = 2;
    mix_policy_pending = 1'b0;

    mix_start();
    wait_cycles(10000);
    mix_finish();
  endtask

  task test_random_reset_mig();
    int reset_step;
    mix_start();
    mix_shuffle();
    reset_step = mix_reset_step();
    mix_steps(0, reset_step);
    mix_quiet("quiet point before the reset");
    mix_resume();
    mix_reset_in_migration(mix_schedule[reset_step]);

    mix_start();
    mix_after_reset(reset_step);
    mix_steps(0, mix_schedule.size());
    mix_finish();
  endtask

  // --------------------------------------------------------------------------
  // Protocol model counterexamples (Hualpen-IMC Protocol Models, Section 10)
  // --------------------------------------------------------------------------
  // Every near frame but one per frame bitmap line is filled, so that each
  // refill of the frame pool hands out a single frame.
  task fill_frames_but_one_per_line(int first_page);
    bit used[];
    bit kept[];
    int page;
    used = new[MGD_FRAMES];
    kept = new[MGD_FRAMES / 512];
    for (int p = 0; p < NEAR_PAGES; p++) used[near_frame(p)] = 1'b1;
    page = first_page;
    for (int frame = POOL_FRAMES; frame < MGD_FRAMES; frame++) begin
      if (used[frame]) continue;
      if (!kept[frame / 512]) begin
        kept[frame / 512] = 1'b1;
        continue;
      end
      while ((page >= CompFirst && page < CompFirst + CompCount) ||
             (page >= FarFirst && page < FarFirst + FarCount))
        page++;
      void'(ref_load_page(page, ST_NEAR, CONTENT_PATTERN, 0, frame));
      page++;
    end
  endtask

  // 64 promotes start at once against a frame pool that refills one frame at
  // a time. Each compressed page is read by two two-line bursts, one on each
  // port, and every read must end its wait for a frame on time (HIC-PG-04).
  task test_lock_burst_comp_promote();
    localparam int Pages = 64;
    localparam int Timeout = 1000;
    localparam int FrameSlack = 16;
    longint unsigned frame_wait;
    int near_after;
    bringup_tiers(3, 1'b0);
    fill_frames_but_one_per_line(NEAR_PAGES);
    ref_load_bitmaps();
    apb_write(`HIC_REG_CTRL, 32'h1);
    apb_write(`HIC_REG_ALLOC_TIMEOUT, Timeout);
    set_backpressure(100, 100, 20, 40);
    host_wait_begin();
    for (int i = 0; i < Pages; i++) begin
      push_read(i % 2, i, longint'(CompFirst + i) * 4096 + 64 * (i % 60), 1);
      push_read((i + 1) % 2, 64 + i, longint'(CompFirst + i) * 4096 + 64 * 62, 1);
    end
    wait_idle();
    host_wait_end(wait_bound_frames(Timeout, dram_lat_max));
    frame_wait = max_frame_wait;
    flush_tables();
    near_after = ref_pages_in_state(CompFirst, Pages, ST_NEAR);
    $display("INFO %0d of %0d pages promoted, the others served by decompress-only jobs",
             near_after, Pages);
    $display("MEASURE max_frame_wait=%0d", frame_wait);
    if (frame_wait > Timeout + FrameSlack)
      tb_fail($sformatf("a request waited %0d cycles for a frame, bound %0d", frame_wait,
                        Timeout + FrameSlack));
    if (near_after == 0) tb_fail("no page was promoted");
    expect_tiers(CompFirst, Pages, M_NEAR | M_COMP);
    finish_full();
  endtask

  task test_lock_write_behind_commit();
    bringup_tiers();
    set_backpressure(100, 100, 40, 40);
    for (int d = 0; d < 48; d++) begin
      push_read(0, d, longint'(CompFirst + d) * 4096, 0);
      wait_cycles(20 + 4 * d);
      push_write(1, d, longint'(CompFirst + d) * 4096 + 64 * (d % 64), 0, BURST_INCR, 6, 0, d % 2);
    end
    wait_idle();
    read_pages(CompFirst, 48, 63);
    expect_tiers(CompFirst, 48, M_NEAR);
    finish_full();
  endtask

  // Writes land at growing delays after the first migration read of a
  // demote (demote_sweep above).
  task test_lock_write_behind_demote();
    bringup_small(16, CONTENT_CHUNKS, 1, 0);
    set_backpressure(100, 100, 30, 30);
    demote_sweep("demote", 16, 6, 1'b0, 1'b0);
    finish_full();
  endtask

  task test_lock_heat_behind_commit();
    bringup_tiers();
    set_backpressure(100, 100, 30, 30);
    policy_set(0, 0, 0, 64, 64, 256, 1000, 2);
    for (int d = 0; d < 32; d++) begin
      push_read(0, d, longint'(CompFirst + d) * 4096, 0);
      wait_cycles(30 + 3 * d);
      push_read(1, d, longint'(CompFirst + d) * 4096 + 64, 0);
    end
    wait_idle();
    expect_tiers(CompFirst, 32, M_NEAR);
    finish_full();
  endtask

  task test_lock_fill_match();
    bringup_tiers();
    set_backpressure(100, 100, 40, 40);
    for (int d = 0; d < 64; d++) begin
      push_read(0, d, longint'(400 + 2 * d) * 4096, 0);
      wait_cycles(30 + d / 2);
      if (d % 2) push_write(1, d, longint'(400 + 2 * d) * 4096 + 64, 0);
      else push_read(1, d, longint'(400 + 2 * d + 1) * 4096, 0);
      wait_idle();
    end
    finish_full();
  endtask

  task test_lock_fill_waiter_evicted();
    int page;
    bringup_tiers();
    set_backpressure(100, 100, 60, 60);
    for (int i = 0; i < 16; i++) begin
      page = 700 + i;
      push_read(0, i, longint'(page) * 4096, 3);
      push_write(0, 32 + i, longint'(page) * 4096 + 64 * 8, 0);
      for (int k = 1; k <= 14; k++) push_read(1, k, longint'(page + 512 * k) * 4096, 0);
      push_read(0, 48 + i, longint'(page) * 4096 + 64 * 8, 0);
      wait_idle();
    end
    finish_full();
  endtask

  task test_lock_write_before_demote();
    bringup_small(20, CONTENT_CHUNKS, 1, 0);
    set_backpressure(100, 100, 30, 30);
    demote_sweep("demote", 20, 1, 1'b0, 1'b1);
    finish_full();
  endtask

  longint unsigned copy_writes_end;
  longint unsigned copy_cpl_cycle;
  bit copy_cpl_seen;

  // Near pages in the frames a pool grow hands over are frame compacted,
  // the copy migration of variant N. Writes hit them while they are copied.
  // The completion is polled beside the writes, so the cycle it is seen
  // shows whether the command waited for the writes to stop.
  task compact_copy_writes(int pages, int spacing, int rounds);
    program_geometry_with(4096, MGD_CHUNKS, 16384, FAR_FRAMES);
    for (int i = 0; i < pages; i++) void'(ref_load_page(i, ST_NEAR, CONTENT_CHUNKS, 2, 2048 + i));
    ref_load_bitmaps();
    apb_write(`HIC_REG_CTRL, 32'h1);
    set_backpressure(100, 100, 30, 30);
    cmd_push(`HIC_CMD_RESIZE, 1, 20480, 0, 0, 1 << CPL_OK);
    copy_cpl_seen = 1'b0;
    fork
      begin
        int status;
        int count;
        wait_cpl("RESIZE with frame compacts", CmdLimit, status, count);
        copy_cpl_cycle = cycle;
        copy_cpl_seen  = 1'b1;
      end
    join_none
    for (int i = 0; i < rounds; i++) begin
      wait_queue_room(2);
      push_write(i % 2, i % 16, longint'(i % pages) * 4096 + 64 * (i % 64), 0, BURST_INCR, 6, 0,
                 i % 2);
      wait_cycles(spacing);
    end
    copy_writes_end = cycle;
    while (!copy_cpl_seen) @(tick);
    $display("INFO RESIZE completion seen at cycle %0d, writes until %0d", copy_cpl_cycle,
             copy_writes_end);
    expect_tiers(0, pages, M_NEAR);
  endtask

  task test_lock_write_before_copy();
    bit hit;
    if (!is_f()) begin
      compact_copy_writes(8, 1, 3000);
      finish_full();
      return;
    end
    bringup_small(10, CONTENT_RANDOM, 0, 0, 10);
    set_backpressure(100, 100, 30, 30);
    far_lat_min = 30;
    far_lat_max = 30;
    policy_set(0, 255, 0, 10, 4, 8, 2000, 5);
    for (int i = 0; i < 10; i++) begin
      watch_lines(far_frame_line(0), far_frame_line(FAR_FRAMES) - 1, 1'b1, 1'b1);
      wait_watch("demote to far", 200000, hit);
      if (!hit) break;
      wait_cycles(i);
      for (int p = 0; p < 10; p++) push_write(p % 2, p, longint'(p) * 4096 + 64 * i, 0);
    end
    wait_idle();
    policy_set(0, 0, 0, 64, 4, 8, 2000, 8);
    for (int i = 0; i < 10; i++) begin
      watch_lines(far_frame_line(0), far_frame_line(FAR_FRAMES) - 1, 1'b1, 1'b0);
      wait_watch("promote from far", 200000, hit);
      if (!hit) break;
      wait_cycles(i);
      for (int p = 0; p < 10; p++) push_write(p % 2, p, longint'(2000 + p) * 4096 + 64 * i, 0);
    end
    wait_idle();
    finish_full();
  endtask

  task test_lock_write_before_lock();
    bringup_small(16, CONTENT_CHUNKS, 1, 0);
    set_backpressure(100, 100, 200, 300);
    policy_set(0, 255, 0, 16, 4, 8, 1000, 1);
    for (int i = 0; i < 400; i++) begin
      wait_queue_room(4);
      push_write(i % 2, i % 16, longint'(i % 16) * 4096 + 64 * (i % 64), 0);
      wait_cycles(5);
    end
    wait_idle();
    policy_quiet();
    finish_full();
  endtask

  task test_lock_read_before_free();
    bringup_small(16, CONTENT_CHUNKS, 1, 0);
    set_backpressure(100, 100, 150, 350);
    policy_set(0, 255, 0, 16, 4, 8, 1000, 1);
    for (int i = 0; i < 400; i++) begin
      wait_queue_room(6);
      push_read(i % 2, i % 32, longint'(i % 16) * 4096 + 64 * (i % 64), 0);
      if (i % 7 == 0) push_write((i + 1) % 2, i % 32, longint'(16 + i % 8) * 4096, 0);
      wait_cycles(3);
    end
    wait_idle();
    policy_quiet();
    finish_full();
  endtask

  // HIC-MIG-14 gives 87,300 cycles for a copy migration, at most three
  // passes, under the limits of HIC-PRF-04.
  localparam int CopyMigBound = 87300;

  bit recopy_writes_on;
  int recopy_line;
  int recopy_gap;

  // Full-line writes to one line of a page (recopy_line) while enabled, with
  // recopy_gap idle cycles after each
  task recopy_writer(int page);
    int i;
    i = 0;
    while (recopy_writes_on) begin
      wait_queue_room(2);
      push_write(i % 2, i % 8, longint'(page) * 4096 + 64 * recopy_line, 0, BURST_INCR, 6, 0, 0);
      i++;
      @(tick);
      for (int k = 0; k < recopy_gap; k++) @(tick);
    end
  endtask

  // Waits for the first copy write of a line of the first destination frame
  task wait_copy_write(int line, int limit, output bit hit);
    longint unsigned start;
    longint unsigned dest;
    bit have_dest;
    int next;
    start = cycle;
    have_dest = 1'b0;
    next = 0;
    hit = 1'b0;
    while (!hit && cycle - start < limit) begin
      while (next < mig_log_line.size() && !hit) begin
        if (mig_log_write[next]) begin
          if (!have_dest) begin
            have_dest = 1'b1;
            dest = mig_log_line[next] & ~longint'(63);
          end
          if (mig_log_line[next] == dest + line) hit = 1'b1;
        end
        next++;
      end
      if (!hit) @(tick);
    end
    if (!hit) tb_fail($sformatf("no copy write of line %0d within %0d cycles", line, limit));
  endtask

  // A copy migration runs from its first copy read to its commit, after
  // which the page's writes reach the destination frame as demand writes.
  // The span between them is a lower bound of the time the lock is held.
  // Each pass copies a dirty line once, so no line of the destination may be
  // copied more than three times, and a line copied twice shows that a
  // commit was cancelled and the dirty lines copied again (HIC-MIG-05).
  task check_copy_span(string what, longint unsigned copy_start, longint unsigned writes_end,
                       bit check_source);
    longint unsigned dest;
    longint unsigned commit;
    int copies[64];
    int most;
    int source_writes;
    bit found;
    found = 1'b0;
    foreach (mig_log_line[i]) begin
      if (mig_log_write[i] && !found) begin
        found = 1'b1;
        dest  = mig_log_line[i] & ~longint'(63);
      end
    end
    if (!found) begin
      tb_fail($sformatf("%s: no copy write seen", what));
      return;
    end
    found = 1'b0;
    foreach (dem_log_line[i]) begin
      if ((dem_log_line[i] & ~longint'(63)) == dest && !found) begin
        found  = 1'b1;
        commit = dem_log_cycle[i];
      end
    end
    if (!found) begin
      tb_fail($sformatf("%s: no host write reached the destination frame", what));
      return;
    end
    foreach (copies[i]) copies[i] = 0;
    foreach (mig_log_line[i])
      if (mig_log_write[i] && (mig_log_line[i] & ~longint'(63)) == dest)
        copies[mig_log_line[i] & 63]++;
    most = 0;
    foreach (copies[i]) if (copies[i] > most) most = copies[i];
    source_writes = 0;
    foreach (dem_log_line[i])
      if ((dem_log_line[i] & ~longint'(63)) != dest && dem_log_cycle[i] >= copy_start &&
          dem_log_cycle[i] <= commit)
        source_writes++;
    $display("INFO %s: %0d demand writes outside the destination during the copy", what,
             source_writes);
    if (check_source && source_writes == 0)
      tb_fail($sformatf("%s: no host write served at the source during the copy", what));
    $display("INFO %s: copy from cycle %0d, commit seen at %0d, writes until %0d, a line copied up to %0d times",
             what, copy_start, commit, writes_end, most);
    $display("MEASURE recopy_span=%0d", commit - copy_start);
    $display("MEASURE recopy_copies=%0d", most);
    if (commit - copy_start > CopyMigBound)
      tb_fail($sformatf("%s: commit seen %0d cycles after the first copy read, past the bound of %0d",
                        what, commit - copy_start, CopyMigBound));
    if (most > 3)
      tb_fail($sformatf("%s: a line copied %0d times, more than three passes", what, most));
    if (most < 2)
      tb_fail($sformatf("%s: no line copied twice, so no commit was cancelled by the writes", what));
    if (commit > writes_end)
      tb_fail($sformatf("%s: the writes stopped before the commit", what));
  endtask

  task test_lock_recopy_bound();
    bit hit;
    int far_frame;
    longint unsigned copy_start;
    longint unsigned writes_end;
    mig_log_lo = frame_line(16384 / 8);
    mig_log_hi = frame_line(MGD_FRAMES) - 1;
    mig_log_line.delete();
    mig_log_cycle.delete();
    mig_log_write.delete();
    dem_log_line.delete();
    dem_log_cycle.delete();
    if (!is_f()) begin
      mig_log_on = 1'b1;
      compact_copy_writes(1, 0, 20000);
      mig_log_on = 1'b0;
      writes_end = copy_writes_end;
      copy_start = 0;
      foreach (mig_log_line[i]) begin
        if (!mig_log_write[i] && copy_start == 0) copy_start = mig_log_cycle[i];
      end
      check_copy_span("frame compact", copy_start, writes_end, 1'b1);
      $display("MEASURE recopy_resize_cycle=%0d", copy_cpl_cycle);
      finish_full();
      return;
    end

    // Writes to line 60 heat the page from before promotion is enabled. One
    // in 64 cycles, slower than a far write, keeps them from filling the host
    // port's write slots behind each other. Once line 17 has been copied the
    // writes go to it in every cycle, so that line must be copied again
    // before the commit (HIC-MIG-05).
    bringup_small(0, CONTENT_CHUNKS, 0, 0, 1);
    set_backpressure(100, 100, 10, 10);
    far_frame = ref_table_slot(2000, 0);
    watch_lines(far_frame_line(far_frame), far_frame_line(far_frame) + 63, 1'b1, 1'b0);
    mig_log_on = 1'b1;
    recopy_line = 60;
    recopy_gap = 64;
    recopy_writes_on = 1'b1;
    fork
      recopy_writer(2000);
    join_none
    policy_set(0, 0, 0, 64, 4, 8, 1000, 8, 1'b0);
    wait_watch("promote from far", 200000, hit);
    if (!hit) begin
      recopy_writes_on = 1'b0;
      end_test();
    end
    copy_start = watch_cycle;
    wait_copy_write(17, CopyMigBound, hit);
    if (!hit) begin
      recopy_writes_on = 1'b0;
      end_test();
    end
    recopy_line = 17;
    recopy_gap  = 0;
    $display("INFO promote from far: line 17 copied at cycle %0d, writes to it from there",
             cycle);
    while (dem_log_line.size() == 0 && cycle - copy_start < CopyMigBound + 4000) @(tick);
    recopy_writes_on = 1'b0;
    writes_end = cycle;
    wait_idle();
    mig_log_on = 1'b0;
    check_copy_span("promote from far", copy_start, writes_end, 1'b0);
    policy_quiet();
    flush_tables();
    expect_tiers(2000, 1, M_NEAR);
    finish_full();
  endtask

  task test_lock_promote_partial_write();
    bringup_tiers();
    set_backpressure(100, 100, 60, 60);
    for (int i = 0; i < 32; i++) begin
      push_read(0, i, longint'(CompFirst + i) * 4096, 0);
      wait_cycles(i);
      begin
        host_req_t r;
        host_beat_t b;
        r.id = 8'(64 + i);
        r.addr = 40'(longint'(CompFirst + i) * 4096 + 64 * (40 + i % 20));
        r.len = 0;
        r.size = 3'd6;
        r.burst = BURST_INCR;
        r.lock = 1'b0;
        r.gap = 0;
        aw_q1.push_back(r);
        b.data = random_line();
        b.strb = (i % 2) ? 64'h0000_0000_FFFF_FFFF : 64'hFFFF_FFFF_0000_0000;
        b.last = 1'b1;
        w_q1.push_back(b);
      end
    end
    wait_idle();
    read_pages(CompFirst, 32, 63);
    expect_tiers(CompFirst, 32, M_NEAR);
    finish_full();
  endtask

  task test_lock_promote_err_after_write();
    int page;
    int chunk;
    bringup_tiers();
    set_backpressure(100, 100, 40, 40);
    // The read follows the write's response, because a read beside a write
    // that waits for a frame is served by a decompress-only job (HIC-PG-04),
    // which would take the injected errors before the promote starts.
    for (int i = 0; i < 4; i++) begin
      page  = CompFirst + 50 + i;
      chunk = ref_table_slot(page, 0);
      add_inject(chunk_line(chunk), chunk_line(chunk), DIR_READ, 2, 100);
      ref_allow_errors(page);
      ref_expect_elog(`HIC_EC_MIG_RD, longint'(page) * 4096, 0, 0, 1);
      push_write(0, i, longint'(page) * 4096 + 64 * 3, 0, BURST_INCR, 6, 0, 0);
      wait_idle();
      push_read(1, i, longint'(page) * 4096, 0);
      wait_idle();
      wait_status_idle();
      inject_rules.delete();
      push_read(0, 8 + i, longint'(page) * 4096 + 64 * 3, 0);
      wait_idle();
    end
    expect_tiers(CompFirst + 50, 4, M_ERROR);
    finish_full();
  endtask

  task test_lock_promote_err_no_write();
    int page;
    int chunk;
    bringup_tiers();
    set_backpressure(100, 100, 40, 40);
    for (int i = 0; i < 4; i++) begin
      page  = CompFirst + 60 + i;
      chunk = ref_table_slot(page, 0);
      add_inject(chunk_line(chunk), chunk_line(chunk), DIR_READ, 2, 100);
      ref_allow(page, cycle, cycle + 20000);
      ref_expect_elog(`HIC_EC_MIG_RD, longint'(page) * 4096, 0, 0, 1);
      push_read(0, i, longint'(page) * 4096, 15);
      push_read(1, i, longint'(page) * 4096 + 64 * 40, 3);
      wait_idle();
      wait_status_idle();
      inject_rules.delete();
      push_read(0, 16 + i, longint'(page + 10) * 4096, 63);
      wait_idle();
    end
    expect_tiers(CompFirst + 60, 4, M_COMP);
    expect_tiers(CompFirst + 70, 4, M_NEAR);
    finish_full();
  endtask

  // A promote whose commit finds a broken dirty copy of its entry falls
  // back to a release while host reads redirected to its frame are still at
  // DRAM. The only free frame is the promote's, and a write to a zero page
  // waits for it, so the frame is written again as soon as it is freed.
  task test_lock_commit_pinned_release();
    int target;
    int zero_page;
    int copied;
    int next;
    longint unsigned frame_base;
    longint unsigned start;
    bit found;
    bit seen[64];
    program_geometry_with(4096, 20480, 16384, FAR_FRAMES);
    for (int i = 0; i < 511; i++) void'(ref_load_page(i, ST_NEAR, CONTENT_PATTERN, 0, -1));
    target = 1000;
    zero_page = 1200;
    void'(ref_load_page(target, ST_COMP, CONTENT_CHUNKS, 3, -1));
    ref_load_bitmaps();
    layout_pages = 4096;
    ref_flip_entry(target, 64 + 5);
    apb_write(`HIC_REG_CTRL, 32'h1);
    apb_write(`HIC_REG_IRQ_ENABLE, 32'h2);
    raise_alloc_timeout();
    set_backpressure(100, 100, 300, 300);

    // promote start, then a write that waits for the frame
    mig_log_lo = frame_line(16384 / 8);
    mig_log_hi = frame_line(20480 / 8) - 1;
    mig_log_line.delete();
    mig_log_cycle.delete();
    mig_log_write.delete();
    mig_log_on = 1'b1;
    push_read(0, 1, longint'(target) * 4096, 0);
    start = cycle;
    found = 1'b0;
    while (!found && cycle - start < 20000) begin
      @(tick);
      foreach (mig_log_line[i]) begin
        if (mig_log_write[i] && !found) begin
          found = 1'b1;
          frame_base = mig_log_line[i] & ~longint'(63);
        end
      end
    end
    if (!found) begin
      tb_fail("no copy write of the promote within 20,000 cycles");
      end_test();
    end
    push_write(1, 2, longint'(zero_page) * 4096, 0, BURST_INCR, 6, 0, 0);

    // Each line is read as soon as its copy write has answered, so the read
    // is redirected to the frame without a hold.
    foreach (seen[i]) seen[i] = 1'b0;
    copied = 0;
    next = 0;
    while (copied < 52 && cycle - start < 40000) begin
      @(tick);
      while (next < mig_log_line.size()) begin
        if (mig_log_write[next] && (mig_log_line[next] & ~longint'(63)) == frame_base &&
            !seen[mig_log_line[next] & 63]) begin
          seen[mig_log_line[next] & 63] = 1'b1;
          copied++;
          if (copied <= 44)
            push_read(copied % 2, 8 + copied, longint'(target) * 4096 + 64 * (mig_log_line[next] & 63),
                      0);
        end
        next++;
      end
    end
    mig_log_on = 1'b0;
    if (copied < 52) begin
      tb_fail($sformatf("only %0d lines of the promote copied within 40,000 cycles", copied));
      end_test();
    end

    // the commit is the first to read the broken copy
    sram_flip(target, 64 * 2 + 3, 64 * 2 + 40);
    ref_sram_double_dirty(target, 0);
    wait_idle();
    wait_status_idle();
    set_backpressure(100, 100, 20, 40);
    push_read(0, 60, longint'(zero_page) * 4096, 63);
    push_read(1, 61, longint'(target) * 4096, 0);
    wait_idle();
    expect_counter(`HIC_CNT_ECC_UNCORR, 1, "ECC_UNCORR");
    expect_tiers(zero_page, 1, M_NEAR);
    wait_cycles(200);
    expect_error_entry(target, "after the commit found the double error");
    finish_full();
  endtask

  // Writes to every page of a demote batch once four compressor jobs read
  // their frames, so a demote whose job waits for an engine is among them.
  // Each write aborts its demote or meets none, and no write may wait for a
  // compressor job, which takes at least 512 cycles to read a page.
  task test_lock_write_offered_demote();
    int frame_page[int];
    bit running[int];
    int page;
    int frame;
    int written;
    longint unsigned start;
    bringup_small(24, CONTENT_CHUNKS, 2, 0);
    set_backpressure(100, 100, 30, 30);
    for (int i = 0; i < 24; i++) frame_page[ref_table_slot(i, 0)] = i;
    watch_lines(frame_line(POOL_FRAMES), frame_line(MGD_FRAMES) - 1, 1'b0, 1'b0);
    watch_log_line.delete();
    watch_log_cycle.delete();
    watch_log_on = 1'b1;
    policy_set(0, 255, 0, 24, 4, 8, 2000, 1, 1'b0);

    // four engines busy
    start = cycle;
    while (running.size() < 4 && cycle - start < 100000) begin
      @(tick);
      while (watch_log_line.size() > 0) begin
        frame = int'((watch_log_line.pop_front() >> 6) - longint'(MGD_BASE));
        void'(watch_log_cycle.pop_front());
        if (frame_page.exists(frame)) running[frame_page[frame]] = 1'b1;
      end
    end
    watch_log_on = 1'b0;
    if (running.size() < 4) begin
      tb_fail($sformatf("%0d demotes read their frames within 100,000 cycles, expected 4",
                        running.size()));
      end_test();
    end
    wait_cycles(50);

    max_write_wait = 0;
    wait_measure = 1'b1;
    written = 0;
    for (page = 0; page < 24; page++) begin
      if (running.exists(page)) continue;
      push_write(page % 2, 8'h40 + page, longint'(page) * 4096 + 64 * (page % 64), 0, BURST_INCR, 6,
                 0, 0);
      written++;
    end
    wait_idle();
    wait_measure = 1'b0;
    $display("INFO %0d writes beside %0d running demotes, longest write wait %0d cycles", written,
             running.size(), max_write_wait);
    $display("MEASURE offered_demote_write_wait=%0d", max_write_wait);
    if (max_write_wait >= 512)
      tb_fail($sformatf("a write waited %0d cycles, as long as a compressor job", max_write_wait));
    policy_quiet();
    wait_idle();
    wait_cycles(3000);
    finish_full();
  endtask

  task test_lock_grow_redirected();
    bringup_prf04();
    set_backpressure(100, 100, 60, 60);
    for (int i = 0; i < 24; i++) begin
      push_read(i % 2, i, longint'(prf_comp_page(i)) * 4096, 0);
      push_write((i + 1) % 2, i, longint'(prf_comp_page(i)) * 4096 + 64 * 30, 0, BURST_INCR, 6, 0,
                 0);
    end
    run_cmd("RESIZE grow under promotes", `HIC_CMD_RESIZE, PrfLimit + 4096, 0, 0, 1 << CPL_OK);
    read_pages(prf_comp_page(0), 1, 63);
    finish_full();
  endtask

  task test_lock_grow_early_promote();
    bringup_prf04();
    set_backpressure(100, 100, 150, 250);
    for (int i = 0; i < 24; i++) push_read(i % 2, i, longint'(prf_comp_page(i)) * 4096, 63);
    wait_cycles(50);
    run_cmd("RESIZE grow while promotes copy", `HIC_CMD_RESIZE, PrfLimit + 4096, 0, 0, 1 << CPL_OK);
    finish_full();
  endtask

  // A grow fences the frames of the frame pool below its new limit
  // (HIC-CMD-06 step 1). The limit is taken just above the frame that the
  // first demand promote is seen copying into, so that promote and any other
  // below it are fenced in flight. Host writes reach each page before the
  // fence, while its promote copies and after the copy ends, so a promote
  // released at its commit must not drop one (HIC-CMD-07). The grow may end
  // NO_SPACE only where the reference model, from the table at bring-up,
  // predicts a shortage of frames.
  localparam int FencedPages = 24;

  task test_lock_fenced_promote_write();
    int page;
    int frame;
    int limit;
    int status;
    int count;
    longint unsigned start;
    bringup_small(0, CONTENT_CHUNKS, 0, FencedPages);
    ref_space_mark(1, cycle);
    raise_alloc_timeout();
    set_backpressure(100, 100, 150, 250);

    // before the fence
    mig_log_line.delete();
    mig_log_cycle.delete();
    mig_log_write.delete();
    mig_log_lo = frame_line(16384 / 8);
    mig_log_hi = frame_line(MGD_FRAMES) - 1;
    mig_log_on = 1'b1;
    for (int i = 0; i < FencedPages; i++) begin
      page = 1000 + i;
      push_read(i % 2, i, longint'(page) * 4096 + 64 * (i % 64), 0);
      push_write((i + 1) % 2, i, longint'(page) * 4096 + 64 * ((i + 7) % 64), 0);
    end
    start = cycle;
    while (mig_log_line.size() == 0 && cycle - start < 20000) @(tick);
    mig_log_on = 1'b0;
    if (mig_log_line.size() == 0) begin
      tb_fail("no promote copy into the frame pool within 20000 cycles");
      end_test();
    end
    frame = int'((mig_log_line[0] >> 6) - longint'(MGD_BASE));
    limit = (8 * frame / 4096 + 1) * 4096;
    $display("INFO first promote copy into frame %0d at cycle %0d, grow to %0d chunks", frame,
             mig_log_cycle[0], limit);
    cmd_push(`HIC_CMD_RESIZE, 1, limit, 0, 0, 1 << CPL_OK);

    // during and after the copies
    for (int round = 0; round < 600; round++) begin
      wait_queue_room(4);
      page = 1000 + $urandom_range(FencedPages - 1);
      push_write(round % 2, 32 + round % 32, longint'(page) * 4096 + 64 * $urandom_range(63), 0);
      wait_cycles(5 + $urandom_range(30));
    end
    wait_cpl("RESIZE grow over promotes in flight", CmdLimit, status, count);
    $display("INFO RESIZE grow over promotes in flight: status %0d, shortage predicted by the model %0d",
             status, ref_space_last());
    check_pool_limit(status == CPL_OK ? limit : 16384);
    wait_idle();
    read_pages(1000, FencedPages, 63);
    finish_full();
  endtask

  // 256 compressed pages with chunks spread over the pool, so that about a
  // hundred are evacuated.
  task test_lock_shrink_decomp_read();
    int page;
    bringup_small(0, CONTENT_CHUNKS, 0, 256);
    set_backpressure(100, 100, 250, 350);
    policy_set(0, 0, 6, 64, 64, 256, 2000, 0);
    page = -1;
    for (int p = 1000; p < 1256 && page < 0; p++)
      if (ref_table_state(p) == ST_COMP && ref_table_slot(p, 0) >= 12288) page = p;
    if (page < 0) begin
      tb_fail("no compressed page holds a first chunk at or above 12288");
      end_test();
    end
    for (int i = 0; i < 8; i++) push_read(i % 2, i, longint'(page) * 4096 + 64 * 8 * i, 7);
    wait_cycles(20);
    run_cmd("RESIZE shrink under a decompress-only read", `HIC_CMD_RESIZE, 12288, 0, 0,
            1 << CPL_OK);
    read_pages(page, 1, 63);
    finish_full();
  endtask

  task test_lock_resize_error_page();
    bit [31:0] value;
    bringup_prf04(2049, PrfLimit / 8 + 2);
    run_cmd("RESIZE grow over an error page's frame", `HIC_CMD_RESIZE, PrfLimit + 4096, 0, 0,
            1 << CPL_ERROR);
    apb_read(`HIC_REG_STATUS, value);
    if (!value[6]) tb_fail("STATUS.GAP clear after a grow that failed on an error page");
    check_pool_limit(PrfLimit);
    finish_full();
  endtask

  task test_lock_meta_wb_reuse();
    int page;
    bringup_prf04();
    raise_alloc_timeout();
    set_backpressure(100, 100, 20, 40);
    page = -1;
    for (int p = 2048; p < PrfHostPages && page < 0; p++)
      if (ref_table_state(p) == ST_COMP && ref_table_slot(p, 0) >= 12288) page = p;
    add_inject(tt_line(page), tt_line(page), DIR_WRITE, 2, 100);
    ref_allow_errors(page);
    run_cmd("RESIZE evacuating the page", `HIC_CMD_RESIZE, 12288, 0, 0,
            (1 << CPL_OK) | (1 << CPL_ERROR));
    for (int k = 1; k <= 10; k++)
      push_read(k % 2, k, longint'((page + 512 * k) % PrfHostPages) * 4096, 0);
    wait_idle();
    wait_cycles(3000);
    push_read(0, 20, longint'(page) * 4096, 0);
    mixed_bursts(200, 2048, 2048, 60);
    wait_idle();
    expect_tiers(page, 1, M_ERROR);
    finish_full();
  endtask

  task test_lock_drain_demote_far();
    if (!is_f()) begin
      bringup_tiers();
      run_cmd("FAR_DRAIN in variant N", `HIC_CMD_FAR_DRAIN, 0, 0, 0, 1 << CPL_BAD_COMMAND, 0, 0);
      finish_full();
      return;
    end
    bringup_small(12, CONTENT_RANDOM, 0, 0, 4);
    policy_set(0, 255, 0, 12, 4, 8, 500, 5);
    wait_cycles(600);
    run_cmd("FAR_DRAIN during demotes to far", `HIC_CMD_FAR_DRAIN, 0, 0, 0, 1 << CPL_OK);
    expect_tiers(0, 4096, M_ZERO | M_NEAR | M_COMP | M_ERROR);
    finish_full();
  endtask

  task test_lock_drain_error_page();
    int page;
    bit [255:0] clean;
    if (!is_f()) begin
      bringup_tiers();
      run_cmd("FAR_DRAIN in variant N", `HIC_CMD_FAR_DRAIN, 0, 0, 0, 1 << CPL_BAD_COMMAND, 0, 0);
      finish_full();
      return;
    end
    bringup_tiers();
    set_backpressure(100, 100, 20, 40);
    page = FarFirst + 3;
    // A flipped bit makes the cached copy dirty once corrected, so its
    // eviction writes it back, and every write-back of its table
    // line fails until the drain has ended, so the entry stays pinned.
    set_entry(page, ST_FAR, ref_table_slot(page, 0), 77);
    add_inject(tt_line(page), tt_line(page), DIR_WRITE, -1, 100);
    ref_allow_errors(page);
    push_write(0, 1, longint'(page) * 4096, 0);
    wait_idle();
    for (int k = 1; k <= 10; k++) push_read(k % 2, k, longint'((page + 512 * k) % HOST_PAGES) * 4096, 0);
    wait_idle();
    wait_cycles(2000);
    run_cmd("FAR_DRAIN with a pinned far page", `HIC_CMD_FAR_DRAIN, 0, 0, 0,
            (1 << CPL_OK) | (1 << CPL_ERROR));
    expect_tiers(page, 1, M_ERROR);
    inject_rules.delete();
    wait_cycles(3000);
    ref_entry_clean(page, clean);
    if (!entry_matches(page, clean))
      tb_fail("entry in DRAM does not hold the ERROR state after the periodic write-back");
    finish_full();
  endtask

  int late_done;

  // A grow fences the frames of eight promotes in flight. Each page gets a
  // full-line write 22 to 43 cycles after its forwarded last line (around the
  // end of its copy task and its commit) and one long after, and the last two
  // pages one during their copy as well. The twelve frames above the new limit are first taken by promotes
  // whose chunk reads fail, so the eight get fenced frames, and the spare
  // frames come back for the moves of the grow.
  task test_lock_fenced_promote_late();
    localparam int FenceChunks = 24576;
    localparam int FenceFirst = 1000;
    localparam int FenceSpare = 12;
    int low_frame;
    int high_frame;
    int page;
    int chunk;
    program_geometry_with(4096, FenceChunks, 16384, FAR_FRAMES);
    low_frame  = 16384 / 8;
    high_frame = FenceChunks / 8;
    for (int i = 0; i < high_frame - low_frame - 512 - FenceSpare; i++)
      void'(ref_load_page(i, ST_NEAR, CONTENT_PATTERN, 0, low_frame + 512 + FenceSpare + i));
    for (int i = 0; i < FenceSpare + 8; i++)
      void'(ref_load_page(FenceFirst + i, ST_COMP, CONTENT_CHUNKS, 1 + (i % 3), -1));
    ref_load_bitmaps();
    layout_pages = 4096;
    apb_write(`HIC_REG_CTRL, 32'h1);
    set_backpressure(100, 100, 30, 30);

    // entries cached by decompress-only reads, so every start is a hit
    policy_set(0, 0, 6, 64, 0, 256, 2000, 0);
    for (int i = 0; i < FenceSpare + 8; i++)
      push_read(i % 2, i, longint'(FenceFirst + i) * 4096, 0);
    wait_idle();
    policy_set(0, 0, 6, 64, 0, 256, 2000, 2);

    // promotes that take the spare frames and abort
    for (int i = 0; i < FenceSpare; i++) begin
      page  = FenceFirst + i;
      chunk = ref_table_slot(page, 0);
      add_inject(chunk_line(chunk), chunk_line(chunk), DIR_READ, 2, 100);
      ref_allow(page, cycle, cycle + 20000);
      ref_expect_elog(`HIC_EC_MIG_RD, longint'(page) * 4096, 0, 0, 1);
      push_read(1, 16 + i, longint'(page) * 4096, 0);
    end
    wait_cycles(40);

    // promotes into fenced frames, triggered by a read of their last line
    watch_lines(frame_line(low_frame), frame_line(low_frame + 512) - 1, 1'b0, 1'b1);
    for (int i = 0; i < 8; i++) begin
      r_done_by_id[0][8'(32 + i)] = 0;
      push_read(0, 32 + i, longint'(FenceFirst + FenceSpare + i) * 4096 + 64 * 63, 0);
    end
    late_done = 0;
    fork
      run_cmd("RESIZE grow over promotes in flight", `HIC_CMD_RESIZE, 20480, 0, 0, 1 << CPL_OK);
      for (int i = 0; i < 8; i++) begin
        automatic int k = i;
        fork
          begin
            automatic int target = FenceFirst + FenceSpare + k;
            if (k >= 6) begin
              wait_cycles(40 + 5 * k);
              push_write(1, k, longint'(target) * 4096 + 64 * 20, 0, BURST_INCR, 6, 0, 0);
            end
            while (r_done_by_id[0][8'(32 + k)] == 0) @(tick);
            wait_cycles(22 + 3 * k);
            push_write(1, 8 + k, longint'(target) * 4096 + 64 * 10, 0, BURST_INCR, 6, 0, 0);
            wait_cycles(400);
            push_write(1, 16 + k, longint'(target) * 4096 + 64 * 11, 0, BURST_INCR, 6, 0, 0);
            late_done++;
          end
        join_none
      end
    join
    while (late_done < 8) @(tick);
    wait_idle();
    inject_rules.delete();
    check_pool_limit(20480);
    if (!watch_hit) tb_fail("no promote copied a line into a fenced frame");
    read_pages(FenceFirst + FenceSpare, 8, 63);
    wait_idle();
    expect_tiers(FenceFirst + FenceSpare, 8, M_NEAR | M_COMP);
    finish_full();
  endtask

  // --------------------------------------------------------------------------
  // Runner
  // --------------------------------------------------------------------------
  task run_pending(string name);
    if (max_cycles == 2000000) max_cycles = 8000000;
    case (name)
      "promote_read":                 test_promote_read();
      "promote_write":                test_promote_write();
      "promote_err":                  test_promote_err();
      "demote":                       test_demote();
      "demote_3584":                  test_demote_edge(3584);
      "demote_3585":                  test_demote_edge(3585);
      "alloc_timeout":                test_alloc_timeout();
      "resize_shrink":                test_resize_shrink();
      "resize_grow":                  test_resize_grow();
      "resize_fail":                  test_resize_fail();
      "range_disable":                test_range_disable();
      "compact":                      test_compact();
      "init_flush":                   test_init_flush();
      "commands":                     test_commands();
      "meta_evict_mig":               test_meta_evict_mig();
      "pinned_command":               test_pinned_command();
      "policy":                       test_policy();
      "irq":                          test_irq();
      "irq_full_log":                 test_irq_full_log();
      "reset_one_cycle":              test_reset_one_cycle();
      "reset_release":                test_reset_release();
      "far_access":                   test_far_access();
      "far_drain":                    test_far_drain();
      "far_drain_frame_reserve":      test_far_drain_frame_reserve();
      "reconfig_bound":               test_reconfig_bound();
      "reconfig_bound_resize":        test_reconfig_bound_resize();
      "reconfig_bound_disable":       test_reconfig_bound_disable();
      "reconfig_bound_drain":         test_reconfig_bound_drain();
      "heat_promote":                 test_heat_promote();
      "heat_decay":                   test_heat_decay();
      "heat_demote":                  test_heat_demote();
      "demote_during_walk":           test_demote_during_walk();
      "policy_tick":                  test_policy_tick();
      "write_mid_compress":           test_write_mid_compress();
      "shrink_mid_alloc":             test_shrink_mid_alloc();
      "meta_evict_mid_mig":           test_meta_evict_mid_mig();
      "far_err_drain":                test_far_err_drain();
      "far_write_starve":             test_far_write_starve();
      "lock_heat_far_drain":          test_lock_heat_far_drain();
      "far_drain_read_job":           test_far_drain_read_job();
      "random_mig":                   test_random_mig();
      "random_mig_sched":             test_random_mig_sched();
      "random_mig_sched_full":        test_random_mig_sched_full();
      "frame_shortage":               test_frame_shortage();
      "read_behind_held_write":       test_read_behind_held_write();
      "reset_mid_mig":                test_reset_mid_mig();
      "reset_mid_drain":              test_reset_mid_drain();
      "random_reset_mig":             test_random_reset_mig();
      "lock_burst_comp_promote":      test_lock_burst_comp_promote();
      "lock_write_behind_commit":     test_lock_write_behind_commit();
      "lock_write_behind_demote":     test_lock_write_behind_demote();
      "lock_heat_behind_commit":      test_lock_heat_behind_commit();
      "lock_fill_match":              test_lock_fill_match();
      "lock_fill_waiter_evicted":     test_lock_fill_waiter_evicted();
      "lock_write_before_demote":     test_lock_write_before_demote();
      "lock_write_before_copy":       test_lock_write_before_copy();
      "lock_write_before_lock":       test_lock_write_before_lock();
      "lock_read_before_free":        test_lock_read_before_free();
      "lock_recopy_bound":            test_lock_recopy_bound();
      "walker_hold_wait":             test_walker_hold_wait();
      "walker_hold_place":            test_walker_hold_place();
      "walker_hold_wait_far":         test_walker_hold_wait_far();
      "held_line_writes":             test_held_line_writes();
      "lock_promote_partial_write":   test_lock_promote_partial_write();
      "lock_promote_err_after_write": test_lock_promote_err_after_write();
      "lock_promote_err_no_write":    test_lock_promote_err_no_write();
      "lock_grow_redirected":         test_lock_grow_redirected();
      "lock_grow_early_promote":      test_lock_grow_early_promote();
      "lock_shrink_decomp_read":      test_lock_shrink_decomp_read();
      "lock_resize_error_page":       test_lock_resize_error_page();
      "lock_meta_wb_reuse":           test_lock_meta_wb_reuse();
      "lock_drain_demote_far":        test_lock_drain_demote_far();
      "lock_drain_error_page":        test_lock_drain_error_page();
      "lock_fenced_promote_late":     test_lock_fenced_promote_late();
      "lock_fenced_promote_write":    test_lock_fenced_promote_write();
      "lock_commit_pinned_release":   test_lock_commit_pinned_release();
      "lock_write_offered_demote":    test_lock_write_offered_demote();
      "heat_far_promote":             test_heat_far_promote();
      "heat_far_promote_drain":       test_heat_far_promote_drain();
      "mig_share_starve":             test_mig_share_starve();
      "mig_bg_decomp_starve":         test_mig_bg_decomp_starve();
      "dj_read_burst":                test_dj_read_burst();
      "dj_read_order":                test_dj_read_order();
      "cmd_under_traffic":            test_cmd_under_traffic();
      "promote_load_grace":           test_promote_load_grace();
      default:                        run_pinned(name);
    endcase
  endtask
