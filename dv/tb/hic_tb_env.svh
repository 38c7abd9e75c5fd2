// ============================================================================
// hic_tb_env.svh : top-level tests and their common steps
// ============================================================================

class hic_tb_env;

  `include "hic_tb_tiers.svh"
  `include "hic_tb_sram.svh"
  `include "hic_tb_pinned.svh"
  `include "hic_tb_cmd_traffic.svh"
  `include "hic_tb_holdv.svh"
  `include "hic_tb_gracev.svh"
  `include "hic_tb_djv.svh"
  `include "hic_tb_framesv.svh"
  `include "hic_tb_reset_release.svh"
  `include "hic_tb_held_write.svh"
  `include "hic_tb_held_line.svh"

  task wait_cycles(int count);
    repeat (count) @(tick);
  endtask

  task wait_idle(int limit = 400000);
    longint unsigned start;
    start = cycle;
    while (host_pending() > 0) begin
      @(tick);
      if (cycle - start > limit) begin
        tb_fail($sformatf("requests still pending after %0d cycles", limit));
        end_test();
      end
    end
    wait_cycles(8);
  endtask

  // The traffic thread keeps each of the four queues at four requests, so
  // its share is not counted against the room.
  task wait_queue_room(int limit);
    int room;
    room = limit + (traffic_on ? 16 : 0);
    while (ar_q0.size() + ar_q1.size() + aw_q0.size() + aw_q1.size() > room) @(tick);
  endtask

  // --------------------------------------------------------------------------
  // Register access
  // --------------------------------------------------------------------------
  task apb_access(bit write, bit [11:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    apb_req_t r;
    r.write  = write;
    r.addr   = addr;
    r.data   = data;
    r.strb   = strb;
    apb_done = 1'b0;
    apb_q.push_back(r);
    @(tick);
    while (!apb_done || apb_q.size() > 0) @(tick);
  endtask

  task apb_write(bit [11:0] addr, bit [31:0] data);
    apb_access(1'b1, addr, data);
    void'(ref_apb_wr(int'(addr), data, int'(apb_slverr), cycle));
  endtask

  task apb_write_strb(bit [11:0] addr, bit [31:0] data, bit [3:0] strb);
    apb_access(1'b1, addr, data, strb);
    void'(ref_apb_wr_strb(int'(addr), data, int'(strb), int'(apb_slverr), cycle));
  endtask

  task apb_read(bit [11:0] addr, output bit [31:0] data);
    apb_access(1'b0, addr, '0);
    data = apb_rdata;
    void'(ref_apb_rd(int'(addr), apb_rdata, int'(apb_slverr), cycle));
  endtask

  task apb_read_raw(bit [11:0] addr, output bit [31:0] data, output bit slverr);
    apb_access(1'b0, addr, '0);
    data   = apb_rdata;
    slverr = apb_slverr;
  endtask

  task read_counter(int index, output bit [31:0] value);
    bit slverr;
    apb_read_raw(12'(`HIC_REG_CNT_BASE + 4 * index), value, slverr);
    if (slverr) tb_fail($sformatf("counter %0d read answered PSLVERR", index));
  endtask

  task check_counters();
    bit [31:0] value;
    for (int i = 0; i < `HIC_CNTS; i++) apb_read(12'(`HIC_REG_CNT_BASE + 4 * i), value);
  endtask

  // Codes whose records name a host burst or line (HIC-ERR-03)
  function bit host_code(bit [7:0] code);
    return code inside {`HIC_EC_DISABLED, `HIC_EC_UNSUP, `HIC_EC_DECODE, `HIC_EC_DEM_RD,
                        `HIC_EC_DEM_WR, `HIC_EC_PINNED, `HIC_EC_ALLOC_TO, `HIC_EC_NOT_IMPL};
  endfunction

  // Drains the error log through APB and hands every record to the model.
  task check_elog(output int count, output bit overflow, output int dropped);
    bit [31:0] status;
    bit [31:0] d0;
    bit [31:0] d1;
    bit [31:0] d2;
    bit [31:0] d3;
    bit slverr;
    apb_read_raw(`HIC_REG_ELOG_STATUS, status, slverr);
    count = int'(status[4:0]);
    overflow = status[8];
    dropped = int'(status[31:16]);
    if (count > 16) tb_fail($sformatf("error log holds %0d records", count));
    for (int i = 0; i < count; i++) begin
      apb_read_raw(`HIC_REG_ELOG_DATA0, d0, slverr);
      apb_read_raw(`HIC_REG_ELOG_DATA1, d1, slverr);
      apb_read_raw(`HIC_REG_ELOG_DATA2, d2, slverr);
      apb_read_raw(`HIC_REG_ELOG_DATA3, d3, slverr);
      // The stamp counts from 0 after reset, and a record of a host request
      // follows the first request. Migration and metadata records may come
      // from a command or the background with no host request before them.
      if (longint'(d3) > cycle - reset_release_cycle + 2)
        tb_fail($sformatf("error log cycle %0d is in the future", d3));
      if (host_code(d0[7:0]) && accept_seen &&
          longint'(d3) + reset_release_cycle + 2 < first_accept_cycle)
        tb_fail($sformatf("error log cycle %0d is before the first request since reset", d3));
      void'(ref_elog_record(d0, d1, d2, d3, cycle));
      apb_write(`HIC_REG_ELOG_POP, 32'h1);
    end
    apb_read_raw(`HIC_REG_ELOG_STATUS, status, slverr);
    if (status[4:0] != 0) tb_fail($sformatf("error log not empty after %0d pops", count));
    void'(ref_elog_done(count, int'(overflow), dropped));
    if (overflow) begin
      apb_write(`HIC_REG_ELOG_STATUS, 32'h100);
      apb_read_raw(`HIC_REG_ELOG_STATUS, status, slverr);
      if (status[8]) tb_fail("error log overflow did not clear");
    end
  endtask

  // The tables are flushed first, so the DRAM copy must be exact.
  task finish_checks();
    int count;
    bit overflow;
    int dropped;
    wait_idle();
    check_counters();
    check_elog(count, overflow, dropped);
    flush_tables();
    void'(ref_end_check());
  endtask

  // --------------------------------------------------------------------------
  // Reset and bring-up
  // --------------------------------------------------------------------------
  task clear_tb_state();
    ar_q0.delete();
    ar_q1.delete();
    aw_q0.delete();
    aw_q1.delete();
    w_q0.delete();
    w_q1.delete();
    apb_q.delete();
    dram_mem.delete();
    ar_cycle_by_page.delete();
    dram_rd_inflight.delete();
    dram_wr_inflight.delete();
    inject_rules.delete();
    forbidden_lines.delete();
    dram_hold_on = 1'b0;
    dram_wr_hold_on = 1'b0;
    dram_gate_armed = 1'b0;
    dram_gate_closed = 1'b0;
    dram_gate_writes.delete();
    dram_gate_log_line.delete();
    dram_gate_log_cycle.delete();
    for (int i = 0; i < 2; i++) begin
      rd_out[i] = 0;
      wr_out[i] = 0;
      aw_done[i] = 0;
      ar_done[i] = 0;
      rvalid_seen[i] = 1'b0;
      aw_beats[i] = 0;
      w_beats[i] = 0;
      w_ahead_cycles[i] = 0;
      w_with_aw_cycles[i] = 0;
    end
    meta_rd_inflight = 0;
    presented = 0;
    w_early[0] = 1'b0;
    w_early[1] = 1'b0;
    pattern_floor = longint'(MGD_BASE) << 6;
    ref_set_epoch_reset(EPOCH_CYCLES_RESET);
    ref_reset();
    ref_set_variant(variant_name == "hic_top_f");
  endtask

  // The testbench's own models are reset with the block, because the block
  // and its AXI neighbours leave reset together.
  task reset_block(int hold = 10, bit first_cycle_access = 1'b0);
    @(tick);
    tb_rst_n = 1'b0;
    @(tick);
    clear_tb_state();
    if (first_cycle_access) begin
      push_read(0, 8'h11, 64'h0000_0040, 0);
      push_write(0, 8'h12, 64'h0000_0080, 1);
      push_read(1, 8'h13, 64'h0000_1000, 3);
      push_write(1, 8'h14, 64'h0000_2000, 0);
    end
    wait_cycles(hold);
    tb_rst_n = 1'b1;
    last_progress = cycle;
    @(tick);
    ref_mark_release(reset_release_cycle);
  endtask

  task program_geometry();
    apb_write(`HIC_REG_HOST_PAGES, HOST_PAGES);
    apb_write(`HIC_REG_TT_BASE, TT_BASE);
    apb_write(`HIC_REG_CBMP_BASE, CBMP_BASE);
    apb_write(`HIC_REG_FBMP_BASE, FBMP_BASE);
    apb_write(`HIC_REG_MGD_BASE, MGD_BASE);
    apb_write(`HIC_REG_MGD_CHUNKS, MGD_CHUNKS);
    apb_write(`HIC_REG_POOL_LIMIT, POOL_LIMIT);
    if (variant_name == "hic_top_f") begin
      apb_write(`HIC_REG_FAR_BASE, FAR_BASE);
      apb_write(`HIC_REG_FAR_FRAMES, FAR_FRAMES);
    end
  endtask

  task preload_standard();
    for (int page = 0; page < NEAR_PAGES; page++) set_entry(page, ST_NEAR, int'(near_frame(page)));
    for (int i = 0; i < 4; i++) set_entry(PG_ZERO + i, ST_ZERO, 0);
    for (int i = 0; i < 4; i++) set_entry(PG_ERROR + i, ST_ERROR, int'(near_frame(PG_ERROR + i)));
    for (int i = 0; i < 3; i++)
      set_entry(PG_RESERVED + i, 5 + i, int'(near_frame(PG_RESERVED + i)));
    void'(ref_load_page(PG_COMP, ST_COMP, CONTENT_CHUNKS, 2, -1));
    void'(ref_load_page(PG_FAR, ST_FAR, CONTENT_RANDOM, 0, 3));
    ref_load_bitmaps();
  endtask

  task bringup();
    program_geometry();
    preload_standard();
    apb_write(`HIC_REG_CTRL, 32'h1);
  endtask

  // --------------------------------------------------------------------------
  // Traffic
  // --------------------------------------------------------------------------
  function int pick_near_page();
    int page;
    do page = $urandom_range(NEAR_PAGES - 1); while (page >= 96 && page < 256);
    return page;
  endfunction

  function int pick_len(int room, int max_len);
    int limit;
    limit = (room < max_len - 1) ? room : max_len - 1;
    if (limit < 0) limit = 0;
    return ($urandom_range(3) == 0) ? $urandom_range(limit) : $urandom_range(limit < 3 ? limit : 3);
  endfunction

  task random_burst(int port, bit write, int page, int id_max, int max_len = 16, int line_lo = 0,
                    int line_hi = 63, int gap_max = 2);
    int lip;
    int len;
    bit [1:0] burst;
    longint unsigned addr;
    lip = $urandom_range(line_hi, line_lo);
    if ($urandom_range(3) == 0 && line_hi - line_lo >= 15) begin
      burst = BURST_WRAP;
      len   = (2 << $urandom_range(3)) - 1;
    end else begin
      burst = BURST_INCR;
      len   = pick_len(line_hi - lip, max_len);
    end
    addr = longint'(page) * 4096 + longint'(lip) * 64;
    if (burst == BURST_INCR && $urandom_range(3) == 0) addr += longint'($urandom_range(63));
    if (write)
      push_write(port, $urandom_range(id_max), addr, len, burst, 6, $urandom_range(gap_max));
    else push_read(port, $urandom_range(id_max), addr, len, burst, 6, $urandom_range(gap_max));
  endtask

  task set_backpressure(int host_pct, int dram_pct, int lat_min, int lat_max);
    for (int i = 0; i < 2; i++) begin
      rready_pct[i] = host_pct;
      bready_pct[i] = host_pct;
      w_gap_pct[i]  = 100 - host_pct;
    end
    dram_ar_ready_pct = dram_pct;
    dram_aw_ready_pct = dram_pct;
    dram_w_ready_pct = dram_pct;
    dram_lat_min = lat_min;
    dram_lat_max = lat_max;
  endtask

  task add_inject(longint unsigned lo, longint unsigned hi, int dir, int count, int pct);
    inject_t rule;
    rule.lo = lo;
    rule.hi = hi;
    rule.dir = dir;
    rule.count = count;
    rule.pct = pct;
    inject_rules.push_back(rule);
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  task test_smoke();
    bringup();
    push_read(0, 1, 300 * 4096, 0);
    push_write(1, 2, 300 * 4096 + 64, 3);
    wait_idle();
    push_read(1, 3, 300 * 4096, 7);
    push_read(0, 4, PG_ZERO * 4096, 3);
    push_read(0, 5, (NEAR_PAGES + 5) * 4096, 0);
    finish_checks();
  endtask

  task test_bursts();
    int page;
    int start;
    int wrap;
    bringup();
    set_backpressure(70, 70, 10, 80);

    // INCR of every length
    for (int len = 1; len <= 64; len++) begin
      page  = pick_near_page();
      start = $urandom_range(64 - len);
      push_write(len % 2, $urandom_range(255), longint'(page) * 4096 + start * 64, len - 1);
      push_read((len + 1) % 2, $urandom_range(255), longint'(page) * 4096 + start * 64, len - 1);
      push_read(len % 2, $urandom_range(255), longint'(page) * 4096, 63);
      wait_queue_room(6);
    end

    // WRAP of every legal length and start
    for (int k = 1; k <= 4; k++) begin
      wrap = 1 << k;
      for (int first = 0; first < wrap; first++) begin
        page  = pick_near_page();
        start = $urandom_range(64 / wrap - 1) * wrap;
        push_write(first % 2, $urandom_range(255), longint'(page) * 4096 + (start + first) * 64,
                   wrap - 1, BURST_WRAP);
        push_read((first + 1) % 2, $urandom_range(255),
                  longint'(page) * 4096 + (start + first) * 64, wrap - 1, BURST_WRAP);
        push_read(first % 2, $urandom_range(255), longint'(page) * 4096 + start * 64, wrap - 1);
        wait_queue_room(6);
      end
    end

    // unaligned starts
    for (int offset = 1; offset < 64; offset += 3) begin
      page = pick_near_page();
      push_write(offset % 2, $urandom_range(255), longint'(page) * 4096 + 128 + offset,
                 $urandom_range(7));
      push_read((offset + 1) % 2, $urandom_range(255), longint'(page) * 4096 + 64 + offset,
                $urandom_range(7));
      wait_queue_room(6);
    end
    finish_checks();
  endtask

  task test_random();
    int hot[8];
    int page;
    int choice;
    bringup();
    set_backpressure(80, 80, 5, 120);
    for (int i = 0; i < 8; i++) hot[i] = pick_near_page();
    for (int i = 0; i < 2500; i++) begin
      wait_queue_room(8);
      choice = $urandom_range(99);
      if (choice < 65) page = hot[$urandom_range(7)];
      else if (choice < 90) page = pick_near_page();
      else if (choice < 94) page = PG_ZERO + $urandom_range(3);
      else if (choice < 97) page = NEAR_PAGES + $urandom_range(NEAR_PAGES - 1);
      else page = PG_ERROR + $urandom_range(3);
      random_burst($urandom_range(1),
                   (page < NEAR_PAGES && (page < PG_ZERO || page > PG_ZERO + 3)) ? $urandom_range(1
                   ) : 1'b0, page, 31);
    end
    finish_checks();
  endtask

  task test_hazard();
    int page;
    longint unsigned base;
    longint unsigned addr;
    bringup();
    set_backpressure(90, 85, 5, 40);
    page = pick_near_page();
    base = longint'(page) * 4096 + 64 * $urandom_range(60);
    for (int i = 0; i < 1500; i++) begin
      wait_queue_room(4);
      addr = base + 64 * $urandom_range(3);
      if ($urandom_range(1) == 0) begin
        push_write(0, $urandom_range(15), addr, 0);
        push_read(1, $urandom_range(15), addr, 0);
        push_write(1, $urandom_range(15), addr, 0);
        push_read(0, $urandom_range(15), addr, 0);
      end else begin
        random_burst($urandom_range(1), $urandom_range(1), page, 15, 4, int'(base[11:6]),
                     int'(base[11:6]) + 3, 0);
      end
    end
    finish_checks();
    $display("INFO same_cycle_ties=%0d", same_cycle_ties);
    if (same_cycle_ties == 0) tb_fail("no same-cycle acceptances on one line were produced");
  endtask

  task test_id_order();
    int ids[3];
    int id;
    bringup();
    set_backpressure(80, 90, 1, 300);
    for (int i = 0; i < 3; i++) ids[i] = $urandom_range(255);
    for (int i = 0; i < 1500; i++) begin
      wait_queue_room(12);
      id = ($urandom_range(1) == 0) ? ids[$urandom_range(2)] : $urandom_range(255);
      if ($urandom_range(3) == 0)
        push_write($urandom_range(1), id, longint'(pick_near_page()) * 4096 + 64 * $urandom_range(60
                   ), $urandom_range(3));
      else
        push_read($urandom_range(1), id, longint'(pick_near_page()) * 4096 + 64 * $urandom_range(56
                  ), $urandom_range(7));
    end
    finish_checks();
  endtask

  task test_outstanding();
    int page;
    bringup();
    set_backpressure(100, 100, 20, 60);
    for (int i = 0; i < 2; i++) rready_pct[i] = 0;
    for (int i = 0; i < 80; i++) begin
      page = pick_near_page();
      push_read(0, $urandom_range(255), longint'(page) * 4096 + 64 * (i % 64), 0);
      push_read(1, $urandom_range(255), longint'(page) * 4096 + 64 * ((i + 7) % 64), 0);
    end
    wait_cycles(3000);
    for (int i = 0; i < 2; i++) begin
      $display("INFO port %0d reads outstanding with RREADY low: %0d", i, rd_out[i]);
      if (rd_out[i] < 64) tb_fail($sformatf("port %0d took only %0d reads", i, rd_out[i]));
      rready_pct[i] = 100;
    end
    wait_idle();

    for (int i = 0; i < 2; i++) bready_pct[i] = 0;
    for (int i = 0; i < 48; i++) begin
      page = pick_near_page();
      push_write(0, $urandom_range(255), longint'(page) * 4096 + 64 * (i % 64), 0);
      push_write(1, $urandom_range(255), longint'(page) * 4096 + 64 * ((i + 9) % 64), 0);
    end
    wait_cycles(3000);
    for (int i = 0; i < 2; i++) begin
      $display("INFO port %0d writes outstanding with BREADY low: %0d", i, wr_out[i]);
      if (wr_out[i] < 32) tb_fail($sformatf("port %0d took only %0d writes", i, wr_out[i]));
      bready_pct[i] = 100;
    end
    finish_checks();
  endtask

  task test_page_states();
    bringup();
    set_backpressure(90, 90, 10, 50);
    push_read(0, 1, PG_ZERO * 4096, 63);
    push_read(1, 2, (PG_ZERO + 1) * 4096 + 64 * 5, 7, BURST_WRAP);
    push_read(0, 3, (NEAR_PAGES + 77) * 4096 + 64 * 3, 4);
    push_read(1, 4, longint'(HOST_PAGES - 1) * 4096, 0);
    push_write(0, 5, PG_ZERO * 4096, 0);
    push_read(1, 6, PG_ERROR * 4096, 3);
    push_write(0, 7, (PG_ERROR + 1) * 4096 + 64, 1);
    for (int i = 0; i < 3; i++) push_read(i % 2, 8 + i, (PG_RESERVED + i) * 4096, 1);
    push_read(0, 11, PG_COMP * 4096, 0);
    push_write(1, 12, PG_COMP * 4096 + 64, 0);
    push_read(1, 13, PG_FAR * 4096, 0);
    push_write(0, 14, PG_FAR * 4096 + 128, 0);
    wait_idle();
    push_read(0, 15, PG_ZERO * 4096, 0);
    finish_checks();
  endtask

  task test_unsupported();
    bringup();
    push_read(0, 1, 300 * 4096, 0, BURST_FIXED);
    push_write(1, 2, 300 * 4096, 3, BURST_FIXED);
    push_read(1, 3, 300 * 4096, 1, BURST_INCR, 5);
    push_write(0, 4, 300 * 4096, 0, BURST_INCR, 5);
    push_read(0, 5, 300 * 4096, 0, BURST_INCR, 0);
    push_read(1, 6, 300 * 4096, 2, BURST_WRAP);
    push_write(0, 7, 300 * 4096, 31, BURST_WRAP);
    push_read(0, 8, 300 * 4096, 0, BURST_WRAP);
    push_read(1, 9, longint'(HOST_PAGES) * 4096, 0);
    push_write(0, 10, longint'(HOST_PAGES) * 4096 + 64 * 9, 2);
    push_read(0, 11, 40'hFF_FFFF_FFC0, 0);
    push_read(1, 12, longint'(HOST_PAGES + 3) * 4096, 0, BURST_FIXED);
    push_write(1, 13, 300 * 4096, 0, 2'b11);
    finish_checks();
  endtask

  task test_disabled();
    program_geometry();
    preload_standard();
    push_read(0, 1, 300 * 4096, 3);
    push_write(1, 2, 301 * 4096, 1);
    push_read(1, 3, 300 * 4096, 0, BURST_FIXED);
    push_read(0, 4, longint'(HOST_PAGES) * 4096, 0);
    wait_idle();
    apb_write(`HIC_REG_CTRL, 32'h1);
    push_read(0, 5, 300 * 4096, 3);
    push_write(1, 6, 301 * 4096, 1);
    wait_idle();

    // bursts accepted before ENABLE clears still complete
    set_backpressure(100, 100, 300, 300);
    for (int i = 0; i < 6; i++) push_read(i % 2, 16 + i, longint'(400 + i) * 4096, 3);
    wait_cycles(40);
    apb_write(`HIC_REG_CTRL, 32'h0);
    wait_idle();
    push_read(0, 7, 300 * 4096, 0);
    push_write(1, 8, 302 * 4096, 0);
    wait_idle();
    apb_write(`HIC_REG_MGD_BASE, MGD_BASE + 1);
    apb_write(`HIC_REG_CTRL, 32'h1);
    set_backpressure(100, 100, 10, 30);
    push_read(1, 9, 300 * 4096, 1);
    finish_checks();
  endtask

  task test_first_cycle();
    reset_block(10, 1'b1);
    wait_idle();
    bringup();
    push_read(0, 1, 300 * 4096, 0);
    finish_checks();
  endtask

  task test_reset_mid();
    int count;
    bit overflow;
    int dropped;
    for (int round = 0; round < 2; round++) begin
      bringup();
      set_backpressure(80, 80, 10, 100);
      for (int i = 0; i < 200; i++)
      random_burst($urandom_range(1), $urandom_range(1), pick_near_page(), 63);
      wait_cycles(600 + $urandom_range(400));
      if (ref_outstanding() == 0) tb_fail("reset test found no request in flight");
      reset_block(5 + $urandom_range(10), 1'b1);
      wait_idle();
      check_elog(count, overflow, dropped);
    end
    bringup();
    set_backpressure(80, 80, 10, 100);
    for (int i = 0; i < 300; i++) begin
      wait_queue_room(8);
      random_burst($urandom_range(1), $urandom_range(1), pick_near_page(), 63);
    end
    finish_checks();
  endtask

  // Both ports offer a port-answered read in every cycle, so the error queue
  // that takes their records is the only limit.
  task test_answered_both_ports();
    int accepted[2];
    int total;
    bringup();
    set_backpressure(100, 100, 10, 30);
    for (int port = 0; port < 2; port++) ar_done[port] = 0;
    repeat (3000) begin
      for (int port = 0; port < 2; port++) begin
        while ((port == 0 ? ar_q0.size() : ar_q1.size()) < 2)
          push_read(port, $urandom_range(255),
                    longint'(HOST_PAGES + $urandom_range(255)) * 4096 + 64 * $urandom_range(63), 0);
      end
      @(tick);
    end
    for (int port = 0; port < 2; port++) accepted[port] = int'(ar_done[port]);
    total = accepted[0] + accepted[1];
    $display("MEASURE answered_port0=%0d answered_port1=%0d cycles=3000", accepted[0], accepted[1]);
    for (int port = 0; port < 2; port++) begin
      if (accepted[port] * 100 < total * 45)
        tb_fail($sformatf("port %0d had %0d of %0d port-answered reads accepted", port,
                          accepted[port], total));
    end
    finish_checks();
  endtask

  // Bursts of up to 64 lines on both ports, more lines than a reduced port
  // has slots, with reads and writes of one ID in turn.
  task test_long_bursts();
    int page;
    int len;
    int start;
    bringup();
    set_backpressure(90, 90, 10, 60);
    push_read(0, 1, 300 * 4096, 16);
    push_read(1, 2, 301 * 4096, 63);
    push_write(0, 3, 302 * 4096, 63);
    push_read(0, 4, PG_ZERO * 4096, 63);
    push_write(1, 5, 303 * 4096 + 64 * 7, 56);
    push_read(1, 5, 303 * 4096, 63);
    wait_idle();
    for (int i = 0; i < 300; i++) begin
      wait_queue_room(8);
      page = ($urandom_range(9) == 0) ? PG_ZERO + $urandom_range(3) : pick_near_page();
      len = ($urandom_range(1) == 0) ? 16 + $urandom_range(47) : $urandom_range(15);
      start = $urandom_range(63 - len);
      if ((page >= PG_ZERO && page <= PG_ZERO + 3) || $urandom_range(1) == 0)
        push_read($urandom_range(1), $urandom_range(7), longint'(page) * 4096 + 64 * start, len);
      else push_write($urandom_range(1), $urandom_range(7), longint'(page) * 4096 + 64 * start, len);
    end

    // The lines of a 64-line B reach the counter over 22 cycles, so the
    // counters are read once STATUS.IDLE is set.
    wait_idle();
    wait_status_idle();
    finish_checks();
  endtask

  function int conflict_page(int base, int k);
    return base + 512 * k;
  endfunction

  task test_set_conflict();
    int base;
    int page;
    bit [255:0] clean;
    bit [31:0] value;
    bringup();
    set_backpressure(90, 90, 10, 60);
    base = 300;
    for (int k = 0; k < 16; k += 4) begin
      page = conflict_page(base, k);
      set_entry(page, ST_NEAR, int'(near_frame(page)), 64 * (k % 4) + 5 + k);
    end
    for (int round = 0; round < 6; round++) begin
      for (int k = 0; k < 16; k++) begin
        wait_queue_room(6);
        random_burst($urandom_range(1), $urandom_range(1), conflict_page(base, k), 15);
      end
    end
    wait_idle();
    for (int round = 0; round < 4; round++) begin
      for (int k = 0; k < 16; k++) push_read(k % 2, k, longint'(conflict_page(base, k)) * 4096, 0);
      wait_idle();
    end
    for (int k = 0; k < 16; k += 4) begin
      page = conflict_page(base, k);
      ref_entry_clean(page, clean);
      if (!entry_matches(page, clean))
        tb_fail($sformatf("page %0d entry in DRAM not corrected after eviction", page));
    end
    read_counter(`HIC_CNT_ECC_CORR, value);
    if (value != 4) tb_fail($sformatf("ECC_CORR %0d, expected 4", value));
    read_counter(`HIC_CNT_META_WB, value);
    if (value < 4) tb_fail($sformatf("META_WB %0d, expected at least 4", value));
    finish_checks();
  endtask

  task test_ecc_single();
    int pages[20];
    int flips[20] = '{
        0,
        1,
        2,
        4,
        8,
        16,
        32,
        3,
        5,
        63,
        64,
        97,
        130,
        160,
        191,
        192,
        193,
        200,
        255,
        128
    };
    int page;
    bit [255:0] clean;
    bit [31:0] value;
    int stale;
    bringup();
    for (int i = 0; i < 20; i++) begin
      pages[i] = 256 + 4 * i;
      set_entry(pages[i], ST_NEAR, int'(near_frame(pages[i])), flips[i]);
    end
    for (int i = 0; i < 20; i++) begin
      push_read(i % 2, i, longint'(pages[i]) * 4096 + 64 * (i % 8), 7);
      push_write((i + 1) % 2, i, longint'(pages[i]) * 4096 + 64 * 40, 0);
    end
    wait_idle();
    read_counter(`HIC_CNT_ECC_CORR, value);
    if (value != 20) tb_fail($sformatf("ECC_CORR %0d, expected 20", value));

    // Every page of the conflict sets also carries a single error, so each
    // way is dirty and every replacement is a write-back, whatever the policy.
    for (int i = 0; i < 20; i++) begin
      for (int k = 1; k <= 15; k++) begin
        page = pages[i] + 512 * k;
        set_entry(page, ST_NEAR, int'(near_frame(page)), (7 * k + i) % 256);
      end
    end
    for (int round = 0; round < 4; round++) begin
      for (int i = 0; i < 20; i++) begin
        for (int k = 1; k <= 15; k++) push_read(k % 2, k, longint'(pages[i] + 512 * k) * 4096, 0);
        wait_queue_room(8);
      end
    end
    wait_idle();

    // A dirty entry that was dropped instead of written back is fetched and
    // corrected again, which shows in the counter.
    read_counter(`HIC_CNT_ECC_CORR, value);
    if (value != 20 * 16)
      tb_fail($sformatf("ECC_CORR %0d, expected %0d (one correction per page)", value, 20 * 16));
    stale = 0;
    for (int i = 0; i < 20; i++) begin
      ref_entry_clean(pages[i], clean);
      if (!entry_matches(pages[i], clean)) begin
        stale++;
        tb_fail($sformatf(
                "page %0d (flip %0d) entry in DRAM not corrected after 60 misses in its set",
                pages[i],
                flips[i]
                ));
      end
    end
    for (int i = 0; i < 20; i++) push_read(i % 2, i, longint'(pages[i]) * 4096 + 64 * 40, 0);
    finish_checks();
  endtask

  task test_ecc_double();
    int page;
    bit [31:0] value;
    bringup();
    for (int i = 0; i < 6; i++) begin
      page = 1024 + 8 * i;
      set_entry(page, ST_NEAR, int'(near_frame(page)), 64 * (i % 4) + 3 + i, 64 * (i % 4) + 40);
    end
    for (int i = 0; i < 6; i++) begin
      page = 1024 + 8 * i;
      push_read(i % 2, i, longint'(page) * 4096, 0);
      wait_idle();
      push_write((i + 1) % 2, i, longint'(page) * 4096 + 64, 0);
      wait_idle();
      push_read(i % 2, i, longint'(page + 1) * 4096, 1);
      wait_idle();
    end
    read_counter(`HIC_CNT_ECC_UNCORR, value);
    if (value != 12) tb_fail($sformatf("ECC_UNCORR %0d, expected 12", value));
    finish_checks();
  endtask

  task test_dram_err();
    int page_a;
    int page_b;
    int page_c;
    bringup();
    set_backpressure(90, 90, 10, 60);
    page_a = 500;
    page_b = 501;
    page_c = 502;
    add_inject(data_line(page_a, 0), data_line(page_a, 0) + 63, DIR_READ, -1, 100);
    add_inject(data_line(page_b, 0), data_line(page_b, 0) + 7, DIR_WRITE, -1, 100);
    add_inject(data_line(page_c, 0), data_line(page_c, 0) + 63, DIR_BOTH, 12, 30);
    push_read(0, 1, longint'(page_a) * 4096, 3);
    push_write(0, 2, longint'(page_a) * 4096 + 64 * 8, 1);
    push_write(1, 3, longint'(page_b) * 4096, 3);
    push_write(1, 4, longint'(page_b) * 4096 + 64 * 10, 3);
    for (int i = 0; i < 60; i++) begin
      wait_queue_room(6);
      random_burst($urandom_range(1), $urandom_range(1), page_c, 7, 4);
    end
    wait_idle();
    inject_rules.delete();
    push_read(1, 5, longint'(page_a) * 4096, 15);
    push_read(0, 6, longint'(page_b) * 4096, 15);
    push_read(1, 7, longint'(page_c) * 4096, 63);
    finish_checks();
  endtask

  task test_meta_fill_err();
    int page;
    bringup();
    set_backpressure(100, 100, 20, 40);
    page = 2000;
    add_inject(tt_line(page), tt_line(page), DIR_READ, 1, 100);
    push_read(0, 1, longint'(page) * 4096, 7);
    wait_idle();
    push_read(1, 2, longint'(page) * 4096, 7);
    wait_idle();
    page = 2010;
    add_inject(tt_line(page), tt_line(page), DIR_READ, 1, 100);
    push_write(0, 3, longint'(page) * 4096 + 64, 0);
    wait_idle();
    push_read(0, 4, longint'(page) * 4096 + 64, 0);
    wait_idle();
    page = 2020;
    add_inject(tt_line(page), tt_line(page), DIR_READ, 1, 100);
    push_read(0, 5, longint'(page) * 4096, 0);
    push_read(1, 6, longint'(page) * 4096 + 64, 3);
    wait_idle();
    push_read(1, 7, longint'(page) * 4096, 3);
    finish_checks();
  endtask

  task test_meta_wb_err();
    int page;
    bit [255:0] clean;
    bringup();
    set_backpressure(100, 100, 20, 40);
    page = 1200;
    set_entry(page, ST_NEAR, int'(near_frame(page)), 77);
    add_inject(tt_line(page), tt_line(page), DIR_WRITE, 2, 100);
    push_read(0, 1, longint'(page) * 4096, 0);
    wait_idle();
    for (int k = 1; k <= 9; k++) push_read(k % 2, k, longint'(page + 512 * k) * 4096, 0);
    wait_idle();
    wait_cycles(200);
    push_read(0, 2, longint'(page) * 4096, 0);
    push_write(1, 3, longint'(page) * 4096 + 64, 0);
    wait_idle();
    wait_cycles(2500);
    ref_entry_clean(page, clean);
    if (!entry_matches(page, clean))
      tb_fail("entry in DRAM does not hold the ERROR state after the periodic write-back");
    push_read(1, 4, longint'(page) * 4096, 0);
    finish_checks();
  endtask

  task test_pinned();
    int base;
    int page;
    bit [255:0] clean;
    bringup();
    set_backpressure(100, 100, 20, 40);
    base = 1300;
    for (int k = 0; k < 8; k++) begin
      page = base + 512 * k;
      set_entry(page, ST_NEAR, int'(near_frame(page)), 9 + k);
      add_inject(tt_line(page), tt_line(page), DIR_WRITE, -1, 100);
      push_read(k % 2, k, longint'(page) * 4096, 0);
    end
    wait_idle();
    // Until all eight ways are pinned a miss here may be answered either way.
    for (int k = 8; k < 15; k++) begin
      ref_allow(base + 512 * k, 0, cycle + 100000);
      push_read(k % 2, k, longint'(base + 512 * k) * 4096, 0);
      wait_idle();
      wait_cycles(100);
    end
    push_read(0, 20, longint'(base + 512 * 15) * 4096, 0);
    wait_idle();
    inject_rules.delete();
    wait_cycles(3000);
    for (int k = 0; k < 8; k++) begin
      page = base + 512 * k;
      ref_entry_clean(page, clean);
      if (!entry_matches(page, clean))
        tb_fail($sformatf("page %0d entry in DRAM does not hold the ERROR state", page));
    end
    push_read(1, 21, longint'(base + 512 * 15) * 4096, 0);
    push_read(0, 22, longint'(base) * 4096, 0);
    finish_checks();
  endtask

  task test_mshr();
    int page;
    bringup();
    set_backpressure(100, 100, 280, 320);
    for (int i = 0; i < 48; i++) begin
      page = 1024 + 2 * i;
      if (i % 3 == 2) push_write(i % 2, i, longint'(page) * 4096 + 64 * (i % 64), 0);
      else push_read(i % 2, i, longint'(page) * 4096 + 64 * (i % 64), 1);
    end
    wait_idle();
    $display("INFO metadata reads in flight at most %0d", meta_rd_inflight_max);
    if (meta_rd_inflight_max != 16)
      tb_fail($sformatf("%0d metadata fills in flight at most, expected 16", meta_rd_inflight_max));
    finish_checks();
  endtask

  // Picks a line of a page whose DRAM line goes to master port 0.
  function int port0_line(int page);
    int line;
    line = 2 * $urandom_range(31);
    return line | int'(near_frame(page) & 1);
  endfunction

  task test_starvation();
    int pages  [64];
    int cold;
    int waited;
    bringup();
    set_backpressure(100, 100, 40, 40);
    for (int i = 0; i < 64; i++) begin
      pages[i] = 2048 + 4 * i;
      push_read(i % 2, i, longint'(pages[i]) * 4096, 0);
    end
    wait_idle();
    cold = 6000;
    while ((((cold / 2) ^ ((cold / 2) >> 6)) & 1) != 0) cold += 2;
    for (int c = 0; c < 4000; c++) begin
      for (int port = 0; port < 2; port++) begin
        while ((port == 0 ? ar_q0.size() : ar_q1.size()) < 4) begin
          int page;
          page = pages[$urandom_range(63)];
          push_read(port, $urandom_range(63), longint'(page) * 4096 + 64 * port0_line(page), 0);
        end
      end
      if (c == 1500) begin
        host_req_t r;
        r.id = 8'hEE;
        r.addr = 40'(longint'(cold) * 4096);
        r.len = 0;
        r.size = 3'd6;
        r.burst = BURST_INCR;
        r.lock = 1'b0;
        r.gap = 0;
        ar_q0.push_front(r);
        ar_cycle_by_id[0][8'hEE] = 0;
        r_done_by_id[0][8'hEE]   = 0;
      end
      @(tick);
    end
    wait_idle();
    waited = int'(r_done_by_id[0][8'hEE] - ar_cycle_by_id[0][8'hEE]);
    $display("MEASURE starvation_read_cycles=%0d", waited);
    if (r_done_by_id[0][8'hEE] == 0 || waited > 1000)
      tb_fail($sformatf("metadata miss under port 0 load took %0d cycles, bound 1000", waited));
    finish_checks();
  endtask

  task test_latency();
    int page;
    int added;
    int worst;
    bringup();
    set_backpressure(100, 100, 40, 40);
    page = 3000;
    push_read(0, 1, longint'(page) * 4096, 0);
    wait_idle();
    worst = 0;
    for (int i = 0; i < 8; i++) begin
      push_read(i % 2, 2 + i, longint'(page) * 4096 + 64 * (i + 1), 0);
      wait_idle();
      added = int'(first_rvalid_cycle[i%2] - last_ar_cycle[i%2]) - 40;
      $display("INFO read %0d ar %0d rvalid %0d added %0d", i, last_ar_cycle[i%2],
               first_rvalid_cycle[i%2], added);
      if (added > worst) worst = added;
    end
    $display("MEASURE latency_added_cycles=%0d", worst);
    if (worst > 6) tb_fail($sformatf("added latency %0d cycles, target at most 6", worst));
    finish_checks();
  endtask

  task test_throughput();
    longint unsigned start;
    longint unsigned lines_start;
    longint unsigned lines_end;
    real rate;
    int page;
    localparam int Window = 20000;
    bringup();
    set_backpressure(100, 100, 40, 40);
    for (int i = 0; i < 2048; i++) begin
      push_read(i % 2, i % 256, longint'(256 + i) * 4096, 0);
      wait_queue_room(16);
    end
    wait_idle();
    start = 0;
    lines_start = 0;
    for (int c = 0; c < Window + 1500; c++) begin
      for (int port = 0; port < 2; port++) begin
        while ((port == 0 ? ar_q0.size() : ar_q1.size()) < 4) begin
          page = 256 + $urandom_range(2047);
          push_read(port, $urandom_range(255), longint'(page) * 4096 + 64 * $urandom_range(63), 0);
        end
        while ((port == 0 ? aw_q0.size() : aw_q1.size()) < 4) begin
          page = 256 + $urandom_range(2047);
          push_write(port, $urandom_range(255), longint'(page) * 4096 + 64 * $urandom_range(63), 0,
                     BURST_INCR, 6, 0, 0);
        end
      end
      if (c == 1000) begin
        start = cycle;
        lines_start = rd_lines_done + wr_lines_done;
      end
      if (c == 1000 + Window) lines_end = rd_lines_done + wr_lines_done;
      @(tick);
    end
    rate = real'(lines_end - lines_start) / real'(Window);
    $display("MEASURE lines_per_cycle=%0.2f", rate);
    if (rate < 1.8) tb_fail($sformatf("throughput %0.2f lines a cycle, target at least 1.8", rate));
    finish_checks();
  endtask

  task test_apb_regs();
    bit [31:0] value;
    bit slverr;
    int count;
    bit overflow;
    int dropped;
    bit [11:0] unmapped[18] = '{
        12'h038,
        12'h03C,
        12'h064,
        12'h07C,
        12'h0A4,
        12'h0FC,
        12'h118,
        12'h11C,
        12'h130,
        12'h13C,
        12'h148,
        12'h15C,
        12'h178,
        12'h1FC,
        12'h228,
        12'h2F8,
        12'h300,
        12'hFFC
    };
    apb_read(`HIC_REG_ID, value);
    apb_read(`HIC_REG_VERSION, value);
    apb_read(`HIC_REG_CTRL, value);
    for (int i = 0; i < 9; i++) begin
      apb_write(12'(`HIC_REG_HOST_PAGES + 4 * i), 32'h0123_4567 + 32'(i * 32'h1111));
      apb_read(12'(`HIC_REG_HOST_PAGES + 4 * i), value);
    end
    foreach (unmapped[i]) begin
      apb_write(unmapped[i], 32'hFFFF_FFFF);
      apb_read(unmapped[i], value);
    end
    bringup();
    apb_write(`HIC_REG_HOST_PAGES, 32'h10);
    apb_write(`HIC_REG_TT_BASE, 32'h10);
    apb_read(`HIC_REG_HOST_PAGES, value);
    apb_read(`HIC_REG_TT_BASE, value);

    // counters
    for (int i = 0; i < 10; i++) push_read(i % 2, i, longint'(300 + i) * 4096, 1);
    push_read(0, 30, PG_ZERO * 4096, 2);
    for (int i = 0; i < 5; i++) push_write(i % 2, i, longint'(310 + i) * 4096, 0);
    for (int i = 0; i < 3; i++) push_read(i % 2, 40 + i, longint'(HOST_PAGES + i) * 4096, 0);
    wait_idle();
    check_counters();
    apb_write(`HIC_REG_CNT_CTRL, 32'h1);
    for (int i = 0; i < `HIC_CNTS; i++) begin
      read_counter(i, value);
      if (value != 0) tb_fail($sformatf("counter %0d is %0d after clear", i, value));
    end
    check_counters();
    check_elog(count, overflow, dropped);
    if (count != 3) tb_fail($sformatf("error log held %0d records, expected 3", count));

    // overflow
    // One error at a time, so no record is dropped for arriving in the same
    // cycle as another and the log fills exactly.
    for (int i = 0; i < 20; i++) begin
      push_read(0, i, longint'(HOST_PAGES + i) * 4096, 0);
      wait_idle();
    end
    check_elog(count, overflow, dropped);
    if (count != 16 || !overflow || dropped != 4)
      tb_fail($sformatf(
              "error log count %0d overflow %0d dropped %0d, expected 16, 1, 4",
              count,
              overflow,
              dropped
              ));
    finish_checks();
  endtask

  // Constant outputs are checked in every cycle of this test, from reset on.
  task test_port_constants();
    check_constants = 1'b1;
    reset_block(10);
    bringup();
    set_backpressure(80, 80, 5, 60);
    for (int i = 0; i < 200; i++) begin
      wait_queue_room(8);
      random_burst($urandom_range(1), $urandom_range(1), pick_near_page(), 15);
    end
    finish_checks();
  endtask

  // --------------------------------------------------------------------------
  // 4 KiB crossings
  // --------------------------------------------------------------------------
  // Crossing bursts start in even pages from 5000 up. No legal burst touches
  // such a page or the one after it, so any downstream access to their
  // entries or frames can only come from a crossing burst.
  function int crossing_page(int k);
    return 5000 + 4 * k;
  endfunction

  task forbid_crossing_pages(int count);
    int page;
    for (int k = 0; k < count; k++) begin
      page = crossing_page(k);
      forbidden_lines[tt_line(page)] = 1'b1;
      for (int line = 0; line < 64; line++) begin
        forbidden_lines[data_line(page, line)]   = 1'b1;
        forbidden_lines[data_line(page+1, line)] = 1'b1;
      end
    end
  endtask

  task check_demand_lines();
    bit [31:0] hit;
    bit [31:0] miss;
    read_counter(`HIC_CNT_META_HIT, hit);
    read_counter(`HIC_CNT_META_MISS, miss);
    if (hit + miss != 32'(ref_counter(REF_CNT_DEMAND)))
      tb_fail($sformatf(
              "META_HIT %0d + META_MISS %0d, expected %0d demand lines",
              hit,
              miss,
              ref_counter(
                  REF_CNT_DEMAND
              )
              ));
  endtask

  task push_burst(int port, bit write, int id, longint unsigned addr, int len);
    if (write) push_write(port, id, addr, len, BURST_INCR, 6, $urandom_range(2));
    else push_read(port, id, addr, len, BURST_INCR, 6, $urandom_range(2));
  endtask

  task test_cross_4k();
    int crossing_start[10] = '{60, 63, 1, 0, 0, 32, 62, 57, 48, 0};
    int crossing_len[10] = '{7, 1, 63, 64, 255, 32, 2, 7, 16, 128};
    int legal_start[7] = '{56, 62, 63, 0, 32, 60, 1};
    int hot[6];
    int count;
    bit overflow;
    int dropped;
    int pick;
    int expected;
    longint unsigned reads_before;
    longint unsigned writes_before;
    longint unsigned addr;
    bringup();
    forbid_crossing_pages(10);

    // The allocator fills its free caches after the enable. The count starts
    // once DRAM has been quiet for 1,000 cycles.
    reads_before  = dram_reads;
    writes_before = dram_writes;
    for (int quiet = 0, waited = 0; quiet < 1000; quiet++, waited++) begin
      @(tick);
      if (waited > 50000) begin
        tb_fail("DRAM still busy 50,000 cycles after the enable");
        break;
      end
      if (dram_reads != reads_before || dram_writes != writes_before) begin
        quiet = 0;
        reads_before  = dram_reads;
        writes_before = dram_writes;
      end
    end

    // one crossing burst at a time
    reads_before  = dram_reads;
    writes_before = dram_writes;
    for (int k = 0; k < 10; k++) begin
      addr = longint'(crossing_page(k)) * 4096 + 64 * crossing_start[k];
      if (k % 3 == 1) addr += longint'($urandom_range(63));
      for (int port = 0; port < 2; port++) begin
        push_read(port, 2 * k + port, addr, crossing_len[k]);
        wait_idle();
        push_write(port, 2 * k + port, addr, crossing_len[k]);
        wait_idle();
      end
      check_elog(count, overflow, dropped);
      if (count != 4 || overflow)
        tb_fail($sformatf(
                "crossing at line %0d length %0d: %0d records, overflow %0d, expected 4, 0",
                crossing_start[k],
                crossing_len[k] + 1,
                count,
                overflow
                ));
    end

    // a crossing above HOST_PAGES is unsupported before it is a decode error
    push_read(0, 40, longint'(HOST_PAGES + 2) * 4096 + 64 * 60, 7);
    push_write(1, 41, longint'(HOST_PAGES + 2) * 4096 + 64 * 60, 7);
    wait_idle();
    check_elog(count, overflow, dropped);
    if (count != 2) tb_fail($sformatf("%0d records for two crossings above HOST_PAGES", count));
    if (dram_reads != reads_before || dram_writes != writes_before)
      tb_fail($sformatf(
              "crossing bursts alone made %0d DRAM reads and %0d writes",
              dram_reads - reads_before,
              dram_writes - writes_before
              ));
    check_counters();
    check_demand_lines();

    // mixed with legal bursts that end at line 63
    set_backpressure(80, 80, 5, 80);
    for (int i = 0; i < 6; i++) hot[i] = 300 + 37 * i;
    for (int round = 0; round < 8; round++) begin
      expected = 0;
      for (int i = 0; i < 40; i++) begin
        wait_queue_room(8);
        if ($urandom_range(3) == 0 && expected < 12) begin
          pick = $urandom_range(9);
          addr = longint'(crossing_page(pick)) * 4096 + 64 * crossing_start[pick];
          push_burst($urandom_range(1), $urandom_range(1), $urandom_range(15), addr,
                     crossing_len[pick]);
          expected++;
        end else begin
          pick = legal_start[$urandom_range(6)];
          addr = longint'(hot[$urandom_range(5)]) * 4096 + 64 * pick;
          push_burst($urandom_range(1), $urandom_range(1), $urandom_range(15), addr, 63 - pick);
        end
      end
      wait_idle();
      check_elog(count, overflow, dropped);
      $display("INFO round %0d: %0d crossings, %0d records, %0d dropped", round, expected, count,
               dropped);
      if (count + dropped != expected)
        tb_fail($sformatf(
                "%0d crossings gave %0d records plus %0d dropped", expected, count, dropped));
    end
    for (int i = 0; i < 6; i++) push_read(i % 2, i, longint'(hot[i]) * 4096, 63);
    wait_idle();
    check_demand_lines();
    finish_checks();
  endtask

  // --------------------------------------------------------------------------
  // Write data ahead of its address
  // --------------------------------------------------------------------------
  task test_w_early();
    int hot[6];
    int port;
    int page;
    int line;
    int len;
    int aw_before[2];
    longint unsigned addr;
    bringup();
    set_backpressure(85, 85, 5, 80);
    for (int i = 0; i < 2; i++) begin
      w_early[i]   = 1'b1;
      w_gap_pct[i] = 10;
    end
    for (int i = 0; i < 6; i++) hot[i] = 400 + 53 * i;

    // Gaps after each AW let the data of later bursts run ahead.
    for (int i = 0; i < 500; i++) begin
      wait_queue_room(6);
      port = $urandom_range(1);
      page = hot[$urandom_range(5)];
      if ($urandom_range(4) == 0) begin
        len  = $urandom_range(63, 24);
        line = $urandom_range(63 - len);
      end else begin
        line = $urandom_range(63);
        len  = pick_len(63 - line, 16);
      end
      addr = longint'(page) * 4096 + 64 * line;
      if ($urandom_range(3) == 0) push_read(port, $urandom_range(15), addr, len);
      else push_write(port, $urandom_range(15), addr, len, BURST_INCR, 6, $urandom_range(6));
      if ($urandom_range(9) == 0)
        random_burst($urandom_range(1), 1'b1, hot[$urandom_range(5)], 15, 16, 0, 63, 6);
    end
    wait_idle();

    // many AWs with their data held back
    for (int i = 0; i < 2; i++) begin
      w_gap_pct[i] = 100;
      aw_before[i] = int'(aw_done[i]);
    end
    for (int i = 0; i < 12; i++) begin
      push_write(0, i, longint'(hot[i%6]) * 4096 + 64 * i, 0);
      push_write(1, 16 + i, longint'(hot[(i+3)%6]) * 4096 + 64 * (i + 20), 0);
    end
    wait_cycles(500);
    for (int i = 0; i < 2; i++) begin
      $display("INFO port %0d took %0d AWs with no W data offered", i,
               int'(aw_done[i]) - aw_before[i]);
      if (int'(aw_done[i]) - aw_before[i] < 8)
        tb_fail($sformatf(
                "port %0d took %0d AWs with no W data, expected at least 8",
                i,
                int'(aw_done[i]) - aw_before[i]
                ));
      w_gap_pct[i] = 10;
    end
    wait_idle();

    for (int i = 0; i < 6; i++) push_read(i % 2, i, longint'(hot[i]) * 4096, 63);
    wait_idle();
    for (int i = 0; i < 2; i++) begin
      $display("INFO port %0d W offered ahead of its AW in %0d cycles, %0d with the AW", i,
               w_ahead_cycles[i], w_with_aw_cycles[i]);
      if (w_ahead_cycles[i] == 0 || w_with_aw_cycles[i] == 0)
        tb_fail($sformatf("port %0d never offered W ahead of or with its AW", i));
    end
    finish_checks();
  endtask

  // --------------------------------------------------------------------------
  // APB byte strobes
  // --------------------------------------------------------------------------
  task read_elog_status(output bit [31:0] status);
    bit slverr;
    apb_read_raw(`HIC_REG_ELOG_STATUS, status, slverr);
    if (slverr) tb_fail("ELOG_STATUS read answered PSLVERR");
  endtask

  // Hands the head record to the model, then pops it with the given strobes.
  task elog_pop_head(bit [3:0] strb);
    bit [31:0] word[4];
    bit slverr;
    for (int i = 0; i < 4; i++) apb_read_raw(12'(`HIC_REG_ELOG_DATA0 + 4 * i), word[i], slverr);
    void'(ref_elog_record(word[0], word[1], word[2], word[3], cycle));
    apb_write_strb(`HIC_REG_ELOG_POP, 32'h0, strb);
  endtask

  task test_apb_strobes();
    bit [11:0] addr;
    bit [31:0] value;
    bit [31:0] status;
    int count;
    bit overflow;
    int dropped;

    // geometry before ENABLE
    for (int i = 0; i < 9; i++) begin
      addr = 12'(`HIC_REG_HOST_PAGES + 4 * i);
      apb_write(addr, $urandom);
      for (int k = 0; k < 6; k++) begin
        apb_write_strb(addr, $urandom, 4'($urandom_range(14, 1)));
        apb_read(addr, value);
      end
      apb_write_strb(addr, ~value, 4'h0);
      apb_read(addr, value);
    end

    // ENABLE sits in lane 0
    apb_write_strb(`HIC_REG_CTRL, 32'hFFFF_FFFF, 4'b1110);
    apb_read(`HIC_REG_CTRL, value);
    apb_read(`HIC_REG_STATUS, value);
    apb_write_strb(`HIC_REG_CTRL, 32'hFFFF_FFFF, 4'h0);
    apb_read(`HIC_REG_CTRL, value);
    program_geometry();
    preload_standard();
    push_read(0, 1, 300 * 4096, 0);
    wait_idle();
    apb_write_strb(`HIC_REG_CTRL, 32'h1, 4'b0001);
    apb_read(`HIC_REG_CTRL, value);
    apb_read(`HIC_REG_STATUS, value);
    apb_write_strb(`HIC_REG_CTRL, 32'h0, 4'h0);
    apb_write_strb(`HIC_REG_CTRL, 32'h0, 4'b1110);
    apb_read(`HIC_REG_CTRL, value);
    apb_write_strb(`HIC_REG_HOST_PAGES, 32'h5, 4'b0001);
    apb_read(`HIC_REG_HOST_PAGES, value);
    push_read(1, 2, 300 * 4096, 3);
    push_write(0, 3, 301 * 4096, 1);
    wait_idle();

    // counter clear sits in lane 0
    check_counters();
    apb_write_strb(`HIC_REG_CNT_CTRL, 32'h1, 4'b1110);
    apb_write_strb(`HIC_REG_CNT_CTRL, 32'hFFFF_FFFF, 4'h0);
    read_counter(`HIC_CNT_RD_LINES, value);
    if (value == 0) tb_fail("CNT_CTRL write with lane 0 strobe low cleared the counters");
    check_counters();
    apb_write_strb(`HIC_REG_CNT_CTRL, 32'h1, 4'b0001);
    for (int i = 0; i < `HIC_CNTS; i++) begin
      read_counter(i, value);
      if (value != 0) tb_fail($sformatf("counter %0d is %0d after clear", i, value));
    end
    check_counters();

    // ELOG_POP acts on any strobe
    check_elog(count, overflow, dropped);
    for (int i = 0; i < 3; i++) begin
      push_read(0, i, longint'(HOST_PAGES + i) * 4096, 0);
      wait_idle();
    end
    apb_write_strb(`HIC_REG_ELOG_POP, 32'hFFFF_FFFF, 4'h0);
    read_elog_status(status);
    if (status[4:0] != 3)
      tb_fail($sformatf("ELOG_POP with no strobe left %0d records, expected 3", status[4:0]));
    elog_pop_head(4'b0100);
    read_elog_status(status);
    if (status[4:0] != 2)
      tb_fail($sformatf("ELOG_POP with lane 2 strobe left %0d records, expected 2", status[4:0]));
    check_elog(count, overflow, dropped);
    if (count != 2) tb_fail($sformatf("error log held %0d records, expected 2", count));

    // OVERFLOW sits in lane 1
    for (int i = 0; i < 20; i++) begin
      push_read(0, i, longint'(HOST_PAGES + i) * 4096, 0);
      wait_idle();
    end
    for (int i = 0; i < 16; i++) elog_pop_head(4'hF);
    read_elog_status(status);
    if (status[4:0] != 0 || !status[8] || status[31:16] != 4)
      tb_fail($sformatf(
              "ELOG_STATUS %08x after 20 errors and 16 pops, expected count 0, overflow, 4 dropped",
              status
              ));
    apb_write_strb(`HIC_REG_ELOG_STATUS, 32'hFFFF_FFFF, 4'b1101);
    apb_write_strb(`HIC_REG_ELOG_STATUS, 32'hFFFF_FFFF, 4'h0);
    read_elog_status(status);
    if (!status[8] || status[31:16] != 4)
      tb_fail($sformatf("ELOG_STATUS %08x after writes with lane 1 strobe low", status));
    apb_write_strb(`HIC_REG_ELOG_STATUS, 32'h0000_0100, 4'b0010);
    read_elog_status(status);
    if (status[8] || status[31:16] != 0)
      tb_fail($sformatf("ELOG_STATUS %08x after clearing OVERFLOW", status));
    void'(ref_elog_done(16, 1, 4));
    finish_checks();
  endtask

  // --------------------------------------------------------------------------
  // Runner
  // --------------------------------------------------------------------------
  task run();
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($urandom(seed));
    reset_block(10);
    case (test_name)
      "smoke":          test_smoke();
      "bursts":         test_bursts();
      "random":         test_random();
      "hazard":         test_hazard();
      "id_order":       test_id_order();
      "outstanding":    test_outstanding();
      "page_states":    test_page_states();
      "unsupported":    test_unsupported();
      "disabled":       test_disabled();
      "first_cycle":    test_first_cycle();
      "reset_mid":      test_reset_mid();
      "answered_both_ports": test_answered_both_ports();
      "long_bursts":    test_long_bursts();
      "set_conflict":   test_set_conflict();
      "ecc_single":     test_ecc_single();
      "ecc_double":     test_ecc_double();
      "dram_err":       test_dram_err();
      "meta_fill_err":  test_meta_fill_err();
      "meta_wb_err":    test_meta_wb_err();
      "pinned":         test_pinned();
      "mshr":           test_mshr();
      "starvation":     test_starvation();
      "latency":        test_latency();
      "throughput":     test_throughput();
      "apb_regs":       test_apb_regs();
      "port_constants": test_port_constants();
      "cross_4k":       test_cross_4k();
      "w_early":        test_w_early();
      "apb_strobes":    test_apb_strobes();
      "mc_sram_single": test_mc_sram_single();
      "mc_sram_double_clean": test_mc_sram_double_clean();
      "mc_sram_double_dirty": test_mc_sram_double_dirty();
      "mc_sram_double_mig": test_mc_sram_double_mig();
      "mc_sram_double_flush": test_mc_sram_double_flush();
      "mc_sram_double_walk": test_mc_sram_double_walk();
      default:          run_pending(test_name);
    endcase
    end_test();
  endtask

endclass
