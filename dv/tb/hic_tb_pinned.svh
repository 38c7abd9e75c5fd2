// ============================================================================
// hic_tb_pinned.svh : tests of pinned sets and refused commits
// ============================================================================

  localparam int SetStride = 512;
  localparam int SetWays = 8;

  // --------------------------------------------------------------------------
  // Pinned sets
  // --------------------------------------------------------------------------
  // Pages of the set of page `base` above it, which the test keeps for
  // dirty entries (first nine) and clean misses (the rest).
  int pin_dirty[$];
  int pin_clean[$];
  int pin_next_clean;
  int pin_id;
  // host port of these reads, or -1 for the page's low bit
  int pin_port;

  task pin_pages(int base, int host_pages, int clean_count);
    pin_dirty.delete();
    pin_clean.delete();
    pin_next_clean = 0;
    pin_id = 0;
    pin_port = -1;
    for (int k = 1; k <= SetWays + 1; k++) pin_dirty.push_back(base + SetStride * k);
    for (int k = SetWays + 2; k < SetWays + 2 + clean_count; k++)
      pin_clean.push_back(base + SetStride * k);
    if (pin_clean[pin_clean.size()-1] >= host_pages) begin
      tb_fail($sformatf("set of page %0d holds too few pages below %0d", base, host_pages));
      end_test();
    end
  endtask

  function int pin_next_id();
    pin_id = (pin_id + 1) % 48;
    return 200 + pin_id;
  endfunction

  // One-line read of a page, waited for alone, because other host requests
  // may be held on purpose.
  task read_page_alone(int page, int limit);
    int port;
    int id;
    longint unsigned done;
    longint unsigned start;
    port = pin_port >= 0 ? pin_port : page % 2;
    id = pin_next_id();
    done = r_done_by_id[port][id];
    push_read(port, id, longint'(page) * 4096, 0);
    start = cycle;
    while (r_done_by_id[port][id] == done && cycle - start < limit) @(tick);
    if (r_done_by_id[port][id] == done) begin
      tb_fail($sformatf("read of page %0d not answered within %0d cycles", page, limit));
      end_test();
    end
    wait_cycles(8);
  endtask

  // The entry is loaded as a zero page with one flipped bit, so it is
  // installed corrected and dirty (Interface Specification, Section 7.2), and
  // every write-back of its table line fails.
  task load_failing_entry(int page, int flip);
    set_entry(page, ST_ZERO, 0, flip);
    add_inject(tt_line(page), tt_line(page), DIR_WRITE, -1, 100);
    read_page_alone(page, 20000);
  endtask

  // A miss to a clean page of the set. It may find every way pinned and
  // answer SLVERR with a PINNED record, because the pinning is decided by
  // write-back responses that the read may overtake.
  task clean_miss();
    int page;
    page = pin_clean[pin_next_clean];
    pin_next_clean = (pin_next_clean + 1) % pin_clean.size();
    ref_allow(page, cycle, cycle + 40000);
    read_page_alone(page, 20000);
  endtask

  // Eight dirty entries fill the set of `base`, and misses evict them until
  // the write-back of each has failed twice, so every way is pinned.
  task pin_whole_set(int base);
    for (int k = 0; k < SetWays; k++) load_failing_entry(pin_dirty[k], 9 + k);
    for (int i = 0; i < 4 * SetWays && ref_pinned_in_set(base) < SetWays; i++) begin
      clean_miss();
      wait_cycles(100);
    end
    if (ref_pinned_in_set(base) != SetWays) begin
      tb_fail($sformatf("only %0d ways of the set of page %0d pinned after %0d misses",
                        ref_pinned_in_set(base), base, 4 * SetWays));
      end_test();
    end
  endtask

  // The periodic write-back of the first dirty entry succeeds, which
  // unpins its way alone (HIC-MD-05).
  task unpin_one(int base);
    longint unsigned start;
    foreach (inject_rules[i]) begin
      if (inject_rules[i].lo == tt_line(pin_dirty[0])) begin
        inject_rules.delete(i);
        break;
      end
    end
    start = cycle;
    while (ref_pinned_in_set(base) == SetWays && cycle - start < 4000) @(tick);
    if (ref_pinned_in_set(base) != SetWays - 1) begin
      tb_fail($sformatf("%0d ways of the set of page %0d pinned 4,000 cycles after one retry could succeed",
                        ref_pinned_in_set(base), base));
      end_test();
    end
  endtask

  // Every retry succeeds and each way is unpinned again.
  task unpin_all(int base);
    longint unsigned start;
    inject_rules.delete();
    start = cycle;
    while (ref_pinned_in_set(base) != 0 && cycle - start < 4000) @(tick);
    if (ref_pinned_in_set(base) != 0) begin
      tb_fail($sformatf("%0d ways of the set of page %0d still pinned 4,000 cycles after the retries could succeed",
                        ref_pinned_in_set(base), base));
      end_test();
    end
  endtask

  // The dirty entries now hold the error state in DRAM, and INIT makes their
  // pages usable again.
  task init_pinned_pages();
    for (int k = 0; k <= SetWays; k++)
      run_init("INIT of a formerly pinned page", pin_dirty[k], 1, 1 << CPL_OK, 1, 1);
  endtask

  // The ninth dirty entry evicts the target's entry, which holds the only
  // way left unpinned, and a clean miss then fails the write-backs of the
  // ninth, so every way is pinned again with the target's entry outside.
  task evict_into_pinned_set(int base);
    load_failing_entry(pin_dirty[SetWays], 9 + SetWays);
    clean_miss();
  endtask

  // --------------------------------------------------------------------------
  // Promote frame log
  // --------------------------------------------------------------------------
  longint unsigned pin_frame_base;
  bit pin_copied[64];
  int pin_copied_count;
  int pin_log_next;

  task promote_log_start(int first_frame, int end_frame);
    mig_log_lo = frame_line(first_frame);
    mig_log_hi = frame_line(end_frame) - 1;
    mig_log_line.delete();
    mig_log_cycle.delete();
    mig_log_write.delete();
    mig_log_on = 1'b1;
    foreach (pin_copied[i]) pin_copied[i] = 1'b0;
    pin_copied_count = 0;
    pin_log_next = 0;
  endtask

  // The frame is the one of the first copy write answered.
  task wait_first_copy(int limit);
    longint unsigned start;
    bit found;
    start = cycle;
    found = 1'b0;
    while (!found && cycle - start < limit) begin
      @(tick);
      foreach (mig_log_line[i]) begin
        if (mig_log_write[i] && !found) begin
          found = 1'b1;
          pin_frame_base = mig_log_line[i] & ~longint'(63);
        end
      end
    end
    if (!found) begin
      tb_fail($sformatf("no copy write of the promote within %0d cycles", limit));
      end_test();
    end
  endtask

  // Takes the new copy write responses on the frame, returning a copied
  // line not seen before or -1.
  function int next_copied_line();
    int line;
    while (pin_log_next < mig_log_line.size()) begin
      line = int'(mig_log_line[pin_log_next] & 63);
      if (mig_log_write[pin_log_next] &&
          (mig_log_line[pin_log_next] & ~longint'(63)) == pin_frame_base && !pin_copied[line]) begin
        pin_copied[line] = 1'b1;
        pin_copied_count++;
        pin_log_next++;
        return line;
      end
      pin_log_next++;
    end
    return -1;
  endfunction

  // Waits until no copy write has been answered on the frame for `quiet`
  // cycles.
  task wait_copy_end(int quiet, int limit);
    longint unsigned start;
    longint unsigned last;
    int seen;
    start = cycle;
    last = cycle;
    seen = mig_log_line.size();
    while (cycle - last < quiet && cycle - start < limit) begin
      @(tick);
      if (mig_log_line.size() != seen) begin
        seen = mig_log_line.size();
        last = cycle;
      end
    end
    if (cycle - last < quiet) begin
      tb_fail($sformatf("copy writes of the promote still answered %0d cycles on", limit));
      end_test();
    end
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  // The write responses of the upper half of every frame are held, so the
  // copy cannot end and the commit waits until the set is pinned.
  localparam int HeldFirstLine = 32;

  task hold_upper_copy(int first_frame, int end_frame);
    dram_wr_hold_lo = frame_line(first_frame);
    dram_wr_hold_hi = frame_line(end_frame) - 1;
    dram_wr_hold_offset = HeldFirstLine;
    dram_wr_hold_on = 1'b1;
  endtask

  // Waits until every queued host request of the testbench has been
  // accepted, so that none is looked up after the eviction that follows.
  task wait_accepted();
    while (ar_q0.size() + ar_q1.size() + aw_q0.size() + aw_q1.size() + w_q0.size() + w_q1.size() +
           presented > 0)
      @(tick);
    wait_cycles(50);
  endtask

  // A promote whose entry is evicted during its copy into a set whose other
  // eight entries are pinned, after full-line writes were redirected to its
  // frame (Design Review DR-51). The commit finds no way for the entry.
  // While every way is pinned a read of the page answers as a miss in a
  // pinned set (HIC-MD-06), and once the write-backs succeed every line
  // reads its last write.
  task test_lock_pinned_redirect_write();
    int target;
    int written[$];
    longint unsigned start;
    target = CompFirst + 5;
    bringup_tiers();
    set_backpressure(100, 100, 20, 40);
    pin_pages(target, HOST_PAGES, 5);

    // every way pinned, then one unpinned for the target
    pin_whole_set(target);
    unpin_one(target);

    // promote, and full-line writes redirected to its frame
    set_backpressure(100, 100, 300, 300);
    promote_log_start(POOL_FRAMES, MGD_FRAMES);
    hold_upper_copy(POOL_FRAMES, MGD_FRAMES);
    push_read(0, 1, longint'(target) * 4096, 0);
    wait_first_copy(20000);
    for (int i = 0; i < 8; i++) written.push_back(3 + 4 * i);
    foreach (written[i])
      push_write(i % 2, 16 + i, longint'(target) * 4096 + 64 * written[i], 0, BURST_INCR, 6, 0, 0);
    start = cycle;
    while ((wr_out[0] + wr_out[1] + aw_q0.size() + aw_q1.size() > 0) && cycle - start < 20000)
      @(tick);
    if (wr_out[0] + wr_out[1] + aw_q0.size() + aw_q1.size() > 0) begin
      tb_fail("writes redirected to the frame not answered within 20,000 cycles");
      end_test();
    end
    wait_accepted();

    // the entry leaves the set, which is pinned whole again
    evict_into_pinned_set(target);
    while (next_copied_line() >= 0);
    $display("INFO set pinned with %0d of 64 frame lines copied at cycle %0d", pin_copied_count,
             cycle);
    if (ref_pinned_in_set(target) != SetWays) begin
      tb_fail($sformatf("%0d ways pinned after the target's entry was evicted",
                        ref_pinned_in_set(target)));
      end_test();
    end

    // the copy ends and the commit meets the pinned set
    dram_wr_hold_on = 1'b0;
    wait_copy_end(4000, 200000);
    mig_log_on = 1'b0;
    wait_cycles(2000);

    // a miss in a pinned set
    push_read(1, 2, longint'(target) * 4096 + 64 * written[0], 1);
    wait_idle();
    checkpoint("the write-back retries");

    // every line reads its last write
    unpin_all(target);
    push_read(0, 3, longint'(target) * 4096, 63);
    push_read(1, 4, longint'(target) * 4096 + 64 * written[3], 0);
    wait_idle();
    init_pinned_pages();
    finish_full();
  endtask

  // A commit refused with PINNED is followed by a release whose frame must
  // wait for a grace period (DR-48). Reads redirected to the frame are held
  // at DRAM past the release, and a write to a zero page waits for the only
  // free frame, so the frame must not be handed out until those reads have
  // completed (HIC-MIG-03).
  task test_lock_commit_pinned_release_pinned();
    int target;
    int zero_page;
    int line;
    int held;
    int zero_id;
    longint unsigned zero_b;
    longint unsigned hold_end;
    longint unsigned last;
    program_geometry_with(HOST_PAGES, 20480, 16384, FAR_FRAMES);
    for (int i = 0; i < 511; i++) void'(ref_load_page(i, ST_NEAR, CONTENT_PATTERN, 0, -1));
    target = 1000;
    zero_page = 1200;
    void'(ref_load_page(target, ST_COMP, CONTENT_CHUNKS, 3, -1));
    ref_load_bitmaps();
    layout_pages = HOST_PAGES;
    apb_write(`HIC_REG_CTRL, 32'h1);
    raise_alloc_timeout();
    set_backpressure(100, 100, 20, 40);
    pin_pages(target, HOST_PAGES, 8);

    // every way pinned, then one unpinned for the target
    pin_whole_set(target);
    unpin_one(target);

    // promote, then a write that waits for the frame
    set_backpressure(100, 100, 300, 300);
    promote_log_start(16384 / 8, 20480 / 8);
    hold_upper_copy(16384 / 8, 20480 / 8);
    dram_hold_lo = frame_line(16384 / 8);
    dram_hold_hi = frame_line(20480 / 8) - 1;
    dram_hold_on = 1'b1;
    push_read(0, 1, longint'(target) * 4096, 0);
    wait_first_copy(20000);
    zero_id = 2;
    zero_b = b_count_by_id[1][zero_id];
    push_write(1, zero_id, longint'(zero_page) * 4096, 0, BURST_INCR, 6, 0, 0);

    // Each line is read once its copy write has answered, so the read goes
    // to the frame, where the DRAM model holds it. The held reads use port 1
    // alone, because the order of responses with different IDs is free
    // (HIC-ORD-03) and the reads of port 0 must still be answered.
    held = 0;
    last = cycle;
    while (cycle - last < 3000) begin
      @(tick);
      line = next_copied_line();
      if (line > 0) begin
        push_read(1, 8 + held, longint'(target) * 4096 + 64 * line, 0);
        held++;
        last = cycle;
      end
    end
    $display("INFO %0d reads redirected to the frame and held", held);
    if (held == 0) begin
      tb_fail("no line of the promote copied, so no read was redirected to its frame");
      end_test();
    end
    wait_accepted();

    // the entry leaves the set, which is pinned whole again
    pin_port = 0;
    evict_into_pinned_set(target);
    while (next_copied_line() >= 0);
    $display("INFO set pinned with %0d of 64 frame lines copied at cycle %0d", pin_copied_count,
             cycle);
    if (ref_pinned_in_set(target) != SetWays) begin
      tb_fail($sformatf("%0d ways pinned after the target's entry was evicted",
                        ref_pinned_in_set(target)));
      end_test();
    end

    // Refused commit and release. The frame stays with the held reads.
    dram_wr_hold_on = 1'b0;
    wait_copy_end(4000, 200000);
    push_read(0, 3, longint'(target) * 4096 + 64 * 63, 0);
    hold_end = cycle + 16000;
    while (cycle < hold_end) begin
      @(tick);
      if (b_count_by_id[1][zero_id] != zero_b) begin
        tb_fail("the write to the zero page completed while reads redirected to the only free frame were held");
        break;
      end
    end
    mig_log_on = 1'b0;
    dram_hold_on = 1'b0;
    wait_idle();
    checkpoint("the write-back retries");

    // the page keeps its old data, and the zero page now owns the frame
    unpin_all(target);
    push_read(0, 4, longint'(target) * 4096, 63);
    push_read(1, 5, longint'(zero_page) * 4096, 63);
    wait_idle();
    expect_tiers(zero_page, 1, M_NEAR);
    init_pinned_pages();
    finish_full();
  endtask

  // --------------------------------------------------------------------------
  // Runner
  // --------------------------------------------------------------------------
  task run_pinned(string name);
    case (name)
      "lock_pinned_redirect_write":         test_lock_pinned_redirect_write();
      "lock_commit_pinned_release_pinned":  test_lock_commit_pinned_release_pinned();
      default:                              tb_fail($sformatf("unknown test %s", name));
    endcase
  endtask
