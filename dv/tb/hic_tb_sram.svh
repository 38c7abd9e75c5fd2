// ============================================================================
// hic_tb_sram.svh : tests of errors in the metadata SRAM copy
// ============================================================================

  // --------------------------------------------------------------------------
  // Injection
  // --------------------------------------------------------------------------
  // Inverts bits of the SRAM copy of a page's entry, which must be cached.
  // Two bits in one 64-bit word make a double error, bits in different words
  // single errors.
  task sram_flip(int page, int bit_a, int bit_b = -1);
    sram_flip_mask = '0;
    sram_flip_mask[bit_a] = 1'b1;
    if (bit_b >= 0) sram_flip_mask[bit_b] = 1'b1;
    sram_flip_page = page;
    sram_flip_request = 1'b1;
    while (sram_flip_request) @(tick);
    if (sram_flip_ways == 0)
      tb_fail($sformatf("page %0d has no cached entry to inject an error into", page));
  endtask

  task expect_counter(int index, int expected, string what);
    bit [31:0] value;
    read_counter(index, value);
    if (value != expected) tb_fail($sformatf("%s %0d, expected %0d", what, value, expected));
  endtask

  task expect_irq_error(bit expected, string why);
    bit [31:0] status;
    apb_read(`HIC_REG_IRQ_STATUS, status);
    if (status[1] != expected) tb_fail($sformatf("IRQ_STATUS.ERROR %0d %s", status[1], why));
  endtask

  task expect_error_entry(int page, string why);
    bit [255:0] clean;
    ref_entry_clean(page, clean);
    if (!entry_matches(page, clean))
      tb_fail($sformatf("page %0d entry in DRAM does not hold the ERROR state %s", page, why));
  endtask

  // Waits until the error log holds a record, read through ELOG_STATUS.
  task wait_elog_record(string what, int limit);
    bit [31:0] status;
    bit slverr;
    longint unsigned start;
    start = cycle;
    forever begin
      apb_read_raw(`HIC_REG_ELOG_STATUS, status, slverr);
      if (status[4:0] != 0) break;
      if (cycle - start > limit) begin
        tb_fail($sformatf("%s: no error log record within %0d cycles", what, limit));
        return;
      end
      wait_cycles(64);
    end
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  // Single errors at both ends of each word and on check bits, in clean and
  // dirty copies, found by host reads, host writes and FLUSH. Each is
  // corrected and counted once, and nothing reaches the host.
  task test_mc_sram_single();
    int pages[8];
    int flips[8] = '{0, 1, 63, 64, 100, 191, 200, 255};
    int fills;
    bringup();
    apb_write(`HIC_REG_IRQ_ENABLE, 32'h2);
    foreach (pages[i]) pages[i] = 1600 + 5 * i;
    for (int i = 4; i < 8; i++) ref_flip_entry(pages[i], 64 * (i - 4) + 17);
    foreach (pages[i]) push_read(i % 2, i + 1, longint'(pages[i]) * 4096 + 64 * i, 0);
    wait_idle();
    expect_counter(`HIC_CNT_ECC_CORR, 4, "ECC_CORR after the fills");

    foreach (pages[i]) sram_flip(pages[i], flips[i]);
    fills = ref_counter(REF_CNT_META_FILLS);
    push_read(0, 8'h11, longint'(pages[0]) * 4096, 0);
    push_write(1, 8'h12, longint'(pages[1]) * 4096 + 64, 0);
    push_read(1, 8'h13, longint'(pages[2]) * 4096 + 64 * 4, 3);
    push_write(0, 8'h14, longint'(pages[3]) * 4096, 1);
    push_read(0, 8'h15, longint'(pages[4]) * 4096 + 64 * 9, 0);
    push_write(0, 8'h16, longint'(pages[5]) * 4096 + 64 * 9, 0);
    wait_idle();
    run_cmd("FLUSH of two dirty copies with single errors", `HIC_CMD_FLUSH, 0, 0, 0, 1 << CPL_OK);
    wait_status_idle();
    expect_counter(`HIC_CNT_ECC_CORR, 12, "ECC_CORR after the FLUSH");
    push_read(1, 8'h17, longint'(pages[6]) * 4096, 7);
    push_read(0, 8'h18, longint'(pages[7]) * 4096, 0);
    wait_idle();
    if (ref_counter(REF_CNT_META_FILLS) != fills)
      tb_fail($sformatf("%0d metadata fills after single errors, expected none",
                        ref_counter(REF_CNT_META_FILLS) - fills));
    expect_counter(`HIC_CNT_ECC_CORR, 12, "ECC_CORR");
    expect_counter(`HIC_CNT_ECC_UNCORR, 0, "ECC_UNCORR");
    expect_irq_error(1'b0, "after corrected errors");
    flush_tables();
    foreach (pages[i]) begin
      bit [255:0] clean;
      ref_entry_clean(pages[i], clean);
      if (!entry_matches(pages[i], clean))
        tb_fail($sformatf("page %0d entry in DRAM not clean after the FLUSH", pages[i]));
    end
    finish_checks();
  endtask

  // Double errors in clean copies: each entry is dropped and fetched again,
  // and the access completes with its data.
  task test_mc_sram_double_clean();
    int pages[6];
    int fills;
    bringup();
    apb_write(`HIC_REG_IRQ_ENABLE, 32'h2);
    foreach (pages[i]) pages[i] = 1700 + 3 * i;
    foreach (pages[i]) push_read(i % 2, i + 1, longint'(pages[i]) * 4096 + 64 * i, 0);
    wait_idle();
    // A sampled access may have dirtied an entry, so FLUSH cleans them all.
    run_cmd("FLUSH before the injection", `HIC_CMD_FLUSH, 0, 0, 0, 1 << CPL_OK);
    wait_status_idle();

    foreach (pages[i]) sram_flip(pages[i], 64 * (i % 4) + 5 + i, 64 * (i % 4) + 33);
    fills = ref_counter(REF_CNT_META_FILLS);
    push_read(0, 8'h21, longint'(pages[0]) * 4096 + 64 * 2, 0);
    push_write(1, 8'h22, longint'(pages[1]) * 4096 + 64 * 3, 0);
    push_read(1, 8'h23, longint'(pages[2]) * 4096 + 64 * 8, 3);
    push_read(0, 8'h24, longint'(pages[3]) * 4096 + 64 * 60, 0);
    push_write(0, 8'h25, longint'(pages[4]) * 4096 + 64 * 12, 1);
    push_read(1, 8'h26, longint'(pages[4]) * 4096 + 64 * 12, 1);
    push_read(0, 8'h27, longint'(pages[5]) * 4096 + 64 * 5, 7, BURST_WRAP);
    wait_idle();
    if (ref_counter(REF_CNT_META_FILLS) - fills != 6)
      tb_fail($sformatf("%0d metadata fills after six lost clean copies, expected 6",
                        ref_counter(REF_CNT_META_FILLS) - fills));
    expect_counter(`HIC_CNT_ECC_UNCORR, 6, "ECC_UNCORR");
    expect_counter(`HIC_CNT_ECC_CORR, 0, "ECC_CORR");
    expect_irq_error(1'b0, "after refetched entries");
    foreach (pages[i]) push_read(i % 2, 8'h30 + i, longint'(pages[i]) * 4096, 15);
    finish_checks();
  endtask

  // Double errors in dirty copies found by host reads and writes. The line
  // that finds one answers SLVERR and logs META_UNC with its own ID, and
  // every later line of the page answers SLVERR for the error state.
  task test_mc_sram_double_dirty();
    int pages[4];
    bringup();
    apb_write(`HIC_REG_IRQ_ENABLE, 32'h2);
    foreach (pages[i]) pages[i] = 1800 + 5 * i;
    // A fetched entry with a corrected error is installed dirty.
    foreach (pages[i]) ref_flip_entry(pages[i], 64 * i + 7);
    foreach (pages[i]) push_read(i % 2, i + 1, longint'(pages[i]) * 4096, 0);
    wait_idle();
    expect_counter(`HIC_CNT_ECC_CORR, 4, "ECC_CORR after the fills");

    foreach (pages[i]) begin
      sram_flip(pages[i], 64 * i + 9, 64 * i + 20);
      ref_sram_double_dirty(pages[i], 1);
    end
    push_read(0, 8'h41, longint'(pages[0]) * 4096 + 64 * 3, 0);
    push_write(1, 8'h42, longint'(pages[1]) * 4096 + 64 * 5, 0);
    push_read(1, 8'h43, longint'(pages[2]) * 4096 + 64 * 8, 3);
    push_write(0, 8'h44, longint'(pages[3]) * 4096, 1);
    wait_idle();
    expect_counter(`HIC_CNT_ECC_UNCORR, 4, "ECC_UNCORR");
    expect_irq_error(1'b1, "after META_UNC records");

    push_read(0, 8'h51, longint'(pages[0]) * 4096, 0);
    push_write(1, 8'h52, longint'(pages[2]) * 4096 + 64, 0);
    push_read(1, 8'h53, longint'(pages[3]) * 4096, 3);
    wait_idle();
    wait_cycles(200);
    foreach (pages[i]) expect_error_entry(pages[i], "after its write-back");
    finish_checks();
  endtask

  // A double error in a dirty copy found by the ACQUIRE of a background
  // demote. The record names no host request, although port 0 read slot 0
  // last held a burst with a nonzero ID.
  task test_mc_sram_double_mig();
    int target;
    bringup_small(8, CONTENT_CHUNKS, 2, 0, 0, 1'b0);
    target = 5;
    ref_flip_entry(target, 64 * 2 + 9);
    apb_write(`HIC_REG_CTRL, 32'h1);
    apb_write(`HIC_REG_IRQ_ENABLE, 32'h2);
    push_read(1, 8'h3C, longint'(target) * 4096 + 64 * 6, 0);
    wait_idle();
    expect_counter(`HIC_CNT_ECC_CORR, 1, "ECC_CORR after the fill");

    sram_flip(target, 64 * 2 + 1, 64 * 2 + 30);
    ref_sram_double_dirty(target, 0);
    push_read(0, 8'h5A, 3 * 4096, 0);
    wait_idle();
    policy_set(0, 255, 0, 16, 4, 8, 3000, 1);
    wait_elog_record("demote of the page with the broken copy", 80000);
    policy_quiet();
    push_read(0, 8'h61, longint'(target) * 4096, 0);
    push_write(1, 8'h62, longint'(target) * 4096 + 64 * 7, 0);
    wait_idle();
    expect_counter(`HIC_CNT_ECC_UNCORR, 1, "ECC_UNCORR");
    expect_irq_error(1'b1, "after the META_UNC record");
    expect_error_entry(target, "after the demote found the double error");
    expect_tiers(0, 5, M_NEAR | M_COMP);
    expect_tiers(6, 2, M_NEAR | M_COMP);
    finish_full();
  endtask

  // Double errors in dirty copies found by FLUSH, which ends ERROR. The
  // records name no host request while host reads with nonzero IDs run.
  task test_mc_sram_double_flush();
    int pages[2];
    int status;
    int count;
    bringup();
    apb_write(`HIC_REG_IRQ_ENABLE, 32'h2);
    pages[0] = 1900;
    pages[1] = 1907;
    ref_flip_entry(pages[0], 10);
    ref_flip_entry(pages[1], 64 + 40);
    push_read(0, 8'h01, longint'(pages[0]) * 4096, 0);
    push_read(1, 8'h02, longint'(pages[1]) * 4096, 0);
    wait_idle();
    expect_counter(`HIC_CNT_ECC_CORR, 2, "ECC_CORR after the fills");

    sram_flip(pages[0], 3, 40);
    sram_flip(pages[1], 64 + 11, 64 + 50);
    ref_sram_double_dirty(pages[0], 0);
    ref_sram_double_dirty(pages[1], 0);
    cmd_push(`HIC_CMD_FLUSH, 8'h77, 0, 0, 0, 1 << CPL_ERROR);
    for (int k = 0; k < 24; k++) begin
      wait_queue_room(4);
      push_read(0, 8'h5A + k, longint'(2100 + k) * 4096, 15);
    end
    wait_cpl("FLUSH of two broken dirty copies", CmdLimit, status, count);
    wait_idle();
    expect_counter(`HIC_CNT_ECC_UNCORR, 2, "ECC_UNCORR");
    expect_irq_error(1'b1, "after the META_UNC records");

    push_read(0, 8'h71, longint'(pages[0]) * 4096, 0);
    push_write(1, 8'h72, longint'(pages[1]) * 4096 + 64 * 2, 0);
    wait_idle();
    wait_cycles(200);
    foreach (pages[i]) expect_error_entry(pages[i], "after the FLUSH");
    finish_checks();
  endtask

  // A RANGE_DISABLE whose walk reaches a page whose dirty copy has a double
  // error. The copy turns dirty after the command's write-back step, so the
  // walker's ACQUIRE is the first to read it, and the command ends ERROR.
  task test_mc_sram_double_walk();
    int target;
    int status;
    int count;
    bit hit;
    bringup_small(8, CONTENT_CHUNKS, 2, 40, 0, 1'b0);
    target = 1039;
    ref_flip_entry(target, 64 * 3 + 12);
    apb_write(`HIC_REG_CTRL, 32'h1);
    apb_write(`HIC_REG_IRQ_ENABLE, 32'h2);
    set_backpressure(100, 100, 40, 40);

    watch_lines(chunk_line(0), chunk_line(16384) - 1, 1'b0, 1'b0);
    cmd_push(`HIC_CMD_RANGE_DISABLE, 8'h5D, 1000, 40, 0, 1 << CPL_ERROR, 0, 39);
    wait_watch("first chunk read of the walk", 100000, hit);

    // a fill corrects the DRAM copy and installs it dirty
    push_read(1, 8'h3C, longint'(target) * 4096 + 64 * 6, 0);
    wait_idle();
    sram_flip(target, 64 + 2, 64 + 47);
    ref_sram_double_dirty(target, 0);

    wait_cpl("RANGE_DISABLE reaching the broken copy", CmdLimit, status, count);
    $display("INFO %0d pages promoted before the walk stopped", count);
    wait_status_idle();
    push_read(0, 8'h61, longint'(target) * 4096, 0);
    push_write(1, 8'h62, longint'(target) * 4096 + 64 * 7, 0);
    wait_idle();
    expect_counter(`HIC_CNT_ECC_UNCORR, 1, "ECC_UNCORR");
    expect_irq_error(1'b1, "after the META_UNC record");
    wait_cycles(200);
    expect_error_entry(target, "after the walk found the double error");
    run_cmd("RANGE_ENABLE", `HIC_CMD_RANGE_ENABLE, 1000, 40, 0, 1 << CPL_OK, 0, 0);
    finish_full();
  endtask
