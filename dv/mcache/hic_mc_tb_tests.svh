// ============================================================================
// hic_mc_tb_tests.svh : directed and random metadata cache tests
// ============================================================================

// ----------------------------------------------------------------------------
// Page helpers
// ----------------------------------------------------------------------------
int tag_base = 0;

function automatic int make_page(int bank, int set, int way_index);
  return ((tag_base + way_index) * 4 * MC_SETS) | ((set & (MC_SETS - 1)) << 2) | (bank & 3);
endfunction

function automatic void quiet_knobs(int latency);
  lq_rate = 100;
  dp_ready_rate = 100;
  mr_ready_rate = 100;
  mw_ready_rate = 100;
  mw_hold = 1'b0;
  read_latency_min = latency;
  read_latency_max = latency;
  write_latency_min = latency;
  write_latency_max = latency;
  reorder = 1'b0;
  read_error_permille = 0;
  write_error_permille = 0;
  exokay_percent = 0;
endfunction

function automatic void busy_knobs();
  lq_rate = $urandom_range(50, 100);
  dp_ready_rate = $urandom_range(30, 95);
  mr_ready_rate = $urandom_range(20, 100);
  mw_ready_rate = $urandom_range(20, 100);
  mw_hold = 1'b0;
  read_latency_min = $urandom_range(1, 10);
  read_latency_max = $urandom_range(20, 200);
  write_latency_min = $urandom_range(1, 10);
  write_latency_max = $urandom_range(20, 200);
  reorder = 1'b1;
  exokay_percent = 0;
endfunction

function automatic void expect_kind(string what, bit [1:0] seen, bit [1:0] expected);
  if (seen != expected) fail($sformatf("%s: kind %0d, expected %0d", what, seen, expected));
endfunction

bit conflict_dirty[int];

// The cache keeps dirty entries while clean ways can be replaced, so the
// conflicting pages carry a single error too and are installed dirty
function automatic int dirty_conflict(int page, int way);
  int other;
  other = make_page(page & 3, (page >> 2) & 127, way);
  if (!conflict_dirty.exists(other)) begin
    conflict_dirty[other] = 1'b1;
    inject_error(other, 1);
  end
  return other;
endfunction

// Touches other pages of the set until the page has the given number of
// metadata writes, so the entry is evicted
task automatic evict_until_written(int page, int writes, int first_way, output int next_way);
  bit [1:0] kind;
  int reads;
  int latency;
  int way;
  way = first_way;
  while (writes_of_page(
      page
  ) < writes && way < first_way + 64 && !test_done) begin
    lookup_once(way % LANES, dirty_conflict(page, way), kind, reads, latency);
    wait_cycles(4);
    way++;
  end
  if (writes_of_page(page) < writes) begin
    lookup_once(0, page, kind, reads, latency);
    fail($sformatf(
         "page %07x: %0d metadata writes after %0d conflicting pages, expected %0d, page then %s",
         page,
         writes_of_page(
             page
         ),
         way - first_way,
         writes,
         reads == 0 ? "hits" : "misses"
         ));
  end
  next_way = way;
endtask

// ----------------------------------------------------------------------------
// hit_fill: fills, hits and the hit latency
// ----------------------------------------------------------------------------
task automatic test_hit_fill();
  bit [1:0] kind;
  int reads;
  int latency;
  int lowest;
  int highest;
  int pages[16];
  quiet_knobs(20);
  lowest  = 1000;
  highest = 0;
  for (int i = 0; i < 16; i++) begin
    pages[i] = make_page(i, $urandom_range(0, 127), i);
    lookup_once(i % LANES, pages[i], kind, reads, latency);
    expect_kind("first access", kind, KIND_OK);
    expect_equal($sformatf("metadata reads of the first access to page %07x", pages[i]), reads, 1);
    wait_cycles(3);
    for (int repeat_index = 0; repeat_index < 2; repeat_index++) begin
      lookup_once((i + 1 + repeat_index) % LANES, pages[i], kind, reads, latency);
      expect_kind("second access", kind, KIND_OK);
      expect_equal($sformatf("metadata reads of a repeated access to page %07x", pages[i]), reads,
                   0);
      if (latency < lowest) lowest = latency;
      if (latency > highest) highest = latency;
      wait_cycles(2);
    end
  end
  wait_idle();
  expect_equal("hit events", total_hit, 32);
  expect_equal("miss events", total_miss, 16);
  $display("MEASURE mcache hit latency %0d to %0d cycles from lq handshake to dp_valid", lowest,
           highest);
  if (highest > 2)
    fail($sformatf("hit latency %0d cycles, three stages from the handshake give 2", highest));

  // Four streams at once, every bank
  for (int round = 0; round < 32; round++)
    for (int s = 0; s < LANES; s++)
      void'(issue(s, host_line(pages[$urandom_range(0, 15)], $urandom_range(0, 63))));
  wait_idle();
  expect_equal("metadata reads after hits only", mr_handshakes, 16);
  final_checks();
endtask

// ----------------------------------------------------------------------------
// miss_merge: several requests to one missing page share one fill
// ----------------------------------------------------------------------------
task automatic test_miss_merge();
  int ids[$];
  quiet_knobs(150);
  for (int round = 0; round < 8; round++) begin
    int page;
    page = make_page(round, $urandom_range(0, 127), round);
    ids.delete();
    for (int i = 0; i < 8; i++) ids.push_back(issue(i % LANES, host_line(page, i * 7)));
    drain();
    expect_equal($sformatf("metadata reads of page %07x with 8 waiting lines", page), reads_of_page(
                 page), 1);
    foreach (ids[i]) expect_kind("merged line", result_kind[ids[i]], KIND_OK);
  end
  wait_idle();
  expect_equal("miss events of merged lines", total_miss, 64);
  expect_equal("hit events of merged lines", total_hit, 0);

  // Both entries of one table line, in two banks
  for (int round = 0; round < 4; round++) begin
    int page;
    page = make_page(0, $urandom_range(0, 127), 100 + round) & ~1;
    for (int i = 0; i < 4; i++) begin
      void'(issue(i, host_line(page, i)));
      void'(issue(3 - i, host_line(page + 1, i)));
    end
    drain();
    if (reads_of_page(page) < 1 || reads_of_page(page) > 2)
      fail($sformatf(
           "%0d metadata reads of the line holding pages %07x and %07x",
           reads_of_page(
               page
           ),
           page,
           page + 1
           ));
  end
  wait_idle();
  final_checks();
endtask

// ----------------------------------------------------------------------------
// mshr_full: more missing pages than miss handlers
// ----------------------------------------------------------------------------
task automatic test_mshr_full();
  quiet_knobs(500);
  read_latency_max = 700;
  reorder = 1'b1;
  for (int i = 0; i < 48; i++)
    void'(issue(i % LANES, host_line(make_page(i, i / 4, 0), $urandom_range(0, 63))));
  drain();
  wait_idle();
  expect_equal("metadata reads of 48 missing pages", mr_handshakes, 48);
  $display("MEASURE mcache largest number of metadata reads in flight %0d", max_reads_in_flight);
  if (max_reads_in_flight != MC_MSHRS)
    fail($sformatf(
         "at most %0d metadata reads in flight, expected %0d", max_reads_in_flight, MC_MSHRS));

  // Again with backpressure and waiting lines on every page
  busy_knobs();
  read_latency_min = 50;
  read_latency_max = 600;
  for (int i = 0; i < 48; i++)
    for (int j = 0; j < 3; j++)
      void'(issue($urandom_range(0, 3), host_line(make_page(i, i / 4, 1), $urandom_range(0, 63))));
  wait_idle(40000);
  final_checks();
endtask

// ----------------------------------------------------------------------------
// evict: more than eight pages in one set
// ----------------------------------------------------------------------------
localparam int ACCESSES = 300;
localparam int SET_PAGES = 12;
localparam int DIRTY_PAGES = 12;

task automatic test_evict();
  int bank;
  int set;
  int order_page[ACCESSES];
  bit order_hit[ACCESSES];
  int hits;
  bit [1:0] kind;
  int reads;
  int latency;
  quiet_knobs(8);
  read_latency_max = 30;
  bank = $urandom_range(0, 3);
  set = $urandom_range(0, 127);
  hits = 0;
  for (int i = 0; i < ACCESSES; i++) begin
    int way;
    way = (i < SET_PAGES) ? i : $urandom_range(0, SET_PAGES - 1);
    order_page[i] = make_page(bank, set, way);
    lookup_once($urandom_range(0, 3), order_page[i], kind, reads, latency);
    expect_kind("set access", kind, KIND_OK);
    order_hit[i] = (reads == 0);
    if (reads > 1) fail($sformatf("one access made %0d metadata reads", reads));
    hits += int'(order_hit[i]);
    wait_cycles($urandom_range(0, 3));
  end

  // No more than eight pages provably resident at once
  for (int t = 0; t < ACCESSES; t++) begin
    int resident;
    resident = 0;
    for (int way = 0; way < SET_PAGES; way++) begin
      int page;
      int fill_at;
      bit covered;
      page = make_page(bank, set, way);
      fill_at = -1;
      covered = 1'b0;
      for (int i = 0; i < ACCESSES; i++) begin
        if (order_page[i] != page) continue;
        if (!order_hit[i]) fill_at = i;
        else if (fill_at < 0) fail($sformatf("page %07x hit before its first fill", page));
        if (fill_at >= 0 && fill_at <= t && i >= t) covered = 1'b1;
      end
      resident += int'(covered);
    end
    if (resident > `HIC_MC_WAYS) begin
      fail($sformatf("%0d pages of one set resident at access %0d", resident, t));
      break;
    end
  end
  $display("MEASURE mcache evict %0d hits and %0d misses over %0d pages of one set", hits,
           ACCESSES - hits, SET_PAGES);
  if (hits == 0 || ACCESSES - hits < SET_PAGES) fail("set accesses show no hits or too few misses");

  // Two conflicting sets under backpressure and reordering
  busy_knobs();
  for (int i = 0; i < 800; i++) begin
    int way;
    way = $urandom_range(0, SET_PAGES - 1);
    while (pending_requests() > 16) @(negedge clk);
    if ($urandom_range(0, 1) == 0)
      void'(issue(
          $urandom_range(0, 3), host_line(make_page(bank, set, way), $urandom_range(0, 63))
      ));
    else
      void'(issue(
          $urandom_range(0, 3), host_line(make_page(bank + 1, set + 1, way), $urandom_range(0, 63))
      ));
  end
  wait_idle();
  final_checks();
endtask

// ----------------------------------------------------------------------------
// ecc_single: corrected fills and the write-back of the corrected entry
// ----------------------------------------------------------------------------
task automatic test_ecc_single();
  int pages[4];
  int way;
  bit [1:0] kind;
  int reads;
  int latency;
  quiet_knobs(20);
  way = 1;
  for (int i = 0; i < 4; i++) begin
    payload_t payload;
    pages[i] = make_page(i, $urandom_range(0, 127), 0);
    case (i)
      0: inject_error(pages[i], 1, 0, 0);
      1: inject_error(pages[i], 1, 1, 2);
      2: inject_error(pages[i], 1, 2, 37);
      default: inject_error(pages[i], 1);
    endcase
    if (entry_decode(
            dram_entry(pages[i]), payload
        ) != ENTRY_SINGLE || payload != ref_payload[pages[i]])
      fail("injected single error does not decode as one");
    lookup_once(i, pages[i], kind, reads, latency);
    expect_kind("corrected fill", kind, KIND_OK);
    expect_equal("metadata reads of a corrected fill", reads, 1);
    lookup_once((i + 1) % LANES, pages[i], kind, reads, latency);
    expect_equal("metadata reads after a corrected fill", reads, 0);
  end
  wait_cycles(10);
  expect_equal("ev_ecc_corr after four corrected fills", total_corr, 4);

  // Evict each corrected entry and check its write-back
  for (int i = 0; i < 4; i++) begin
    payload_t payload;
    evict_until_written(pages[i], 1, way, way);
    wait_cycles(write_latency_max + 4);
    if (entry_decode(
            dram_entry(pages[i]), payload
        ) != ENTRY_CLEAN || dram_entry(
            pages[i]
        ) != entry_encode(
            ref_payload[pages[i]]
        ))
      fail($sformatf("DRAM copy of page %07x not corrected after its write-back", pages[i]));
    lookup_once(i, pages[i], kind, reads, latency);
    expect_kind("access after write-back", kind, KIND_OK);
  end
  wait_idle();
  final_checks();
endtask

// ----------------------------------------------------------------------------
// ecc_double: uncorrectable fills are reported and fetched again
// ----------------------------------------------------------------------------
task automatic test_ecc_double();
  int pages[4];
  int ids[$];
  bit [1:0] kind;
  int reads;
  int latency;
  quiet_knobs(60);
  for (int i = 0; i < 4; i++) begin
    pages[i] = make_page(i, $urandom_range(0, 127), 0);
    inject_error(pages[i], 2, i);
    ids.delete();
    for (int s = 0; s < 3; s++) ids.push_back(issue(s, host_line(pages[i], s)));
    drain();
    foreach (ids[k])
    expect_kind("line waiting on an uncorrectable fill", result_kind[ids[k]], KIND_UNCORR);
    expect_equal("metadata reads of an uncorrectable page", reads_of_page(pages[i]), 1);
    lookup_once(3, pages[i], kind, reads, latency);
    expect_kind("second access to an uncorrectable page", kind, KIND_UNCORR);
    expect_equal("metadata reads of the second access", reads, 1);
    repair_entry(pages[i]);
    lookup_once(0, pages[i], kind, reads, latency);
    expect_kind("access after the DRAM copy is repaired", kind, KIND_OK);
    expect_equal("metadata reads after the repair", reads, 1);
  end
  wait_idle();
  expect_equal("ev_ecc_uncorr", total_uncorr, 8);
  expect_equal("HIC_EC_META_UNC records", records.exists(EC_META_UNC) ? records[EC_META_UNC] : 0,
               8);
  final_checks();
endtask

// ----------------------------------------------------------------------------
// fill_err: error response on a fill
// ----------------------------------------------------------------------------
task automatic test_fill_err();
  int pages[4];
  int ids[$];
  bit [1:0] kind;
  int reads;
  int latency;
  quiet_knobs(100);
  for (int i = 0; i < 4; i++) begin
    pages[i] = make_page(i, $urandom_range(0, 127), 0);
    ensure_page(pages[i]);
    fail_read_next[table_line(pages[i])] = 1;
    ids.delete();
    for (int s = 0; s < LANES; s++) ids.push_back(issue(s, host_line(pages[i], s)));
    drain();
    foreach (ids[k])
    expect_kind("line waiting on a failed fill", result_kind[ids[k]], KIND_FILL_ERR);
    expect_equal("metadata reads of a failed fill", reads_of_page(pages[i]), 1);
    lookup_once(i, pages[i], kind, reads, latency);
    expect_kind("access after a failed fill", kind, KIND_OK);
    expect_equal("metadata reads after a failed fill", reads, 1);
  end
  wait_idle();
  expect_equal("HIC_EC_META_FILL records", records.exists(EC_META_FILL) ? records[EC_META_FILL] : 0,
               4);
  final_checks();
endtask

// ----------------------------------------------------------------------------
// wb_retry: one failed write-back is retried
// ----------------------------------------------------------------------------
task automatic test_wb_retry();
  int page;
  int way;
  bit [1:0] kind;
  int reads;
  int latency;
  quiet_knobs(20);
  page = make_page($urandom_range(0, 3), $urandom_range(0, 127), 0);
  inject_error(page, 1);
  lookup_once(0, page, kind, reads, latency);
  fail_write_next[table_line(page)] = 1;
  evict_until_written(page, 2, 1, way);
  wait_cycles(100);
  expect_equal("write-backs of a page whose first write-back failed", writes_of_page(page), 2);
  if (error_state_now(page)) fail("page entered ERROR after one failed write-back");
  for (int i = 0; i < 4; i++) begin
    lookup_once(i, page, kind, reads, latency);
    expect_kind("access after a retried write-back", kind, KIND_OK);
  end
  wait_idle();
  expect_equal("HIC_EC_META_WB records", records.exists(EC_META_WB) ? records[EC_META_WB] : 0, 0);
  final_checks();
endtask

// ----------------------------------------------------------------------------
// wb_error: the retry fails too, the page answers ERROR until written
// ----------------------------------------------------------------------------
task automatic test_wb_error();
  int page;
  int way;
  int reads_before;
  int waited;
  bit [1:0] kind;
  int reads;
  int latency;
  quiet_knobs(20);
  page = make_page($urandom_range(0, 3), $urandom_range(0, 127), 0);
  inject_error(page, 1);
  lookup_once(0, page, kind, reads, latency);
  fail_write_always[table_line(page)] = 1'b1;
  evict_until_written(page, 2, 1, way);
  waited = 0;
  while (!error_state_now(
      page
  ) && waited < 1000) begin
    wait_cycles(1);
    waited++;
  end
  if (!error_state_now(page)) fail("second write-back failure not seen");
  wait_cycles(ERROR_SETTLE + 4);
  reads_before = reads_of_page(page);

  // Page answers ERROR, and the other ways keep working
  for (int i = 0; i < 12; i++) begin
    lookup_once(i % LANES, page, kind, reads, latency);
    expect_kind("access to a page whose write-back failed twice", kind, KIND_OK);
    if (result_payload[next_id-1][2:0] != STATE_ERROR)
      fail($sformatf(
           "page %07x dispatched state %0d after its write-back failed twice",
           page,
           result_payload[next_id-1][2:0]
           ));
    lookup_once(i % LANES, make_page(page & 3, (page >> 2) & 127, way + i), kind, reads, latency);
    expect_kind("access to another page of the set", kind, KIND_OK);
    wait_cycles(10);
  end
  expect_equal("metadata reads of a pinned page", reads_of_page(page), reads_before);

  // Retries about every 1,024 cycles
  waited = 0;
  while (writes_of_page(
      page
  ) < 5 && waited < 6000) begin
    wait_cycles(1);
    waited++;
  end
  expect_equal("write-back attempts within 6,000 cycles", writes_of_page(page) >= 5, 1);
  for (int i = 3; i < write_times[page].size(); i++) begin
    longint gap;
    gap = write_times[page][i] - write_times[page][i-1];
    $display("MEASURE mcache pinned write-back retry interval %0d cycles", gap);
    if (gap < 1000 || gap > 1024 + write_latency_max + 100)
      fail($sformatf("pinned write-back retried after %0d cycles, expected about 1,024", gap));
  end

  // Let the retry succeed, then the DRAM copy holds the ERROR entry
  fail_write_always[table_line(page)] = 1'b0;
  waited = 0;
  while (!(dram_error.exists(
      page
  ) && dram_error[page]) && waited < 3000) begin
    wait_cycles(1);
    waited++;
  end
  if (!(dram_error.exists(page) && dram_error[page]))
    fail("pinned write-back did not succeed once the DRAM accepted it");
  for (int i = 0; i < 12; i++) begin
    lookup_once(0, make_page(page & 3, (page >> 2) & 127, way + i), kind, reads, latency);
  end
  lookup_once(1, page, kind, reads, latency);
  expect_kind("access after the ERROR entry reached DRAM", kind, KIND_OK);
  if (result_payload[next_id-1][2:0] != STATE_ERROR)
    fail("page lost its ERROR state after the write-back succeeded");
  wait_idle();
  expect_equal("HIC_EC_META_WB records", records.exists(EC_META_WB) ? records[EC_META_WB] : 0, 1);
  final_checks();
endtask

// ----------------------------------------------------------------------------
// pinned: a miss in a set whose eight ways are pinned
// ----------------------------------------------------------------------------
task automatic test_pinned();
  int bank;
  int set;
  int key;
  int round;
  int waited;
  int fresh;
  bit [1:0] kind;
  int reads;
  int latency;
  int pinned_before;
  int freed_before;
  quiet_knobs(20);
  bank = $urandom_range(0, 3);
  set  = $urandom_range(0, 127);
  key  = set_key(make_page(bank, set, 0));
  for (int way = 0; way < DIRTY_PAGES; way++) begin
    inject_error(make_page(bank, set, way), 1);
    fail_write_always[table_line(make_page(bank, set, way))] = 1'b1;
  end
  round = 0;
  while (pinned_dispatches == 0 && round < 30 && !test_done) begin
    for (int way = 0; way < DIRTY_PAGES; way++) begin
      lookup_once(way % LANES, make_page(bank, set, way), kind, reads, latency);
      wait_cycles(30);
    end
    round++;
  end
  $display("MEASURE mcache pinned set: %0d pinned entries after %0d rounds, %0d PINNED lines",
           set_pinned.exists(key) ? set_pinned[key] : 0, round, pinned_dispatches);
  fresh = make_page(bank, set, 40);
  lookup_once(0, fresh, kind, reads, latency);
  expect_kind("miss in a set of eight pinned ways", kind, KIND_PINNED);
  expect_equal("metadata reads of a miss in a pinned set", reads, 0);

  // Write-backs succeed, the ways unpin and the set serves misses again.
  // Every unpinned way is reported on wf_valid of its bank.
  pinned_before = set_pinned.exists(key) ? set_pinned[key] : 0;
  freed_before  = wf_seen[bank];
  for (int way = 0; way < DIRTY_PAGES; way++)
    fail_write_always[table_line(make_page(bank, set, way))] = 1'b0;
  waited = 0;
  while (set_pinned.exists(
      key
  ) && set_pinned[key] > 0 && waited < 4000) begin
    wait_cycles(1);
    waited++;
  end
  expect_equal("pinned entries left 4,000 cycles after the DRAM accepts writes", set_pinned.exists(
               key) ? set_pinned[key] : 0, 0);
  wait_cycles(20);
  if (wf_seen[bank] - freed_before < pinned_before)
    fail($sformatf("%0d ways of bank %0d reported clean while %0d pinned ways unpinned",
                   wf_seen[bank] - freed_before, bank, pinned_before));
  lookup_once(1, fresh, kind, reads, latency);
  expect_kind("miss in the set once its ways are unpinned", kind, KIND_OK);
  wait_idle();
  final_checks();

  // Pin the set again, then reset empties the cache and the pins
  for (int way = DIRTY_PAGES; way < 2 * DIRTY_PAGES; way++) begin
    inject_error(make_page(bank, set, way), 1);
    fail_write_always[table_line(make_page(bank, set, way))] = 1'b1;
  end
  pinned_dispatches = 0;
  round = 0;
  while (pinned_dispatches == 0 && round < 30 && !test_done) begin
    for (int way = DIRTY_PAGES; way < 2 * DIRTY_PAGES; way++) begin
      lookup_once(way % LANES, make_page(bank, set, way), kind, reads, latency);
      wait_cycles(30);
    end
    round++;
  end
  if (pinned_dispatches == 0) fail("set not pinned a second time");
  start_reset(4, host_line(fresh, 3));
  for (int way = DIRTY_PAGES; way < 2 * DIRTY_PAGES; way++)
    fail_write_always[table_line(make_page(bank, set, way))] = 1'b0;
  drain();
  expect_kind("first lookup after reset in a set that was pinned", result_kind[release_id],
              KIND_OK);
  for (int way = DIRTY_PAGES; way < 2 * DIRTY_PAGES; way++) begin
    lookup_once(way % LANES, make_page(bank, set, way), kind, reads, latency);
    expect_kind("page whose pinned entry was lost in reset", kind, KIND_OK);
    expect_equal("metadata reads of a page after reset", reads, 1);
  end
  wait_idle();
  final_checks();
endtask

// ----------------------------------------------------------------------------
// wbuf: a miss while the entry's write-back is still on its way
// ----------------------------------------------------------------------------
task automatic test_wbuf();
  int page;
  int way;
  int id;
  int waited;
  bit served_early;
  bit [1:0] kind;
  int reads;
  int latency;
  quiet_knobs(20);

  // Write-back held by mw_ready
  page = make_page($urandom_range(0, 3), $urandom_range(0, 127), 0);
  inject_error(page, 1);
  lookup_once(0, page, kind, reads, latency);
  mw_hold = 1'b1;
  way = 1;
  while (!(mw_valid && mw_addr == table_line(
      page
  )) && way < 64 && !test_done) begin
    int other;
    other  = issue(way % LANES, host_line(dirty_conflict(page, way), 0));
    waited = 0;
    while (!(result_done.exists(
        other
    ) && result_done[other]) && waited < 200 && !(mw_valid && mw_addr == table_line(
        page
    ))) begin
      wait_cycles(1);
      waited++;
    end
    way++;
  end
  if (!(mw_valid && mw_addr == table_line(page)))
    fail("evicted dirty entry never offered a write-back");
  id = issue(1, host_line(page, 5));
  wait_cycles(300);
  served_early = result_done.exists(id) && result_done[id];
  $display("MEASURE mcache wbuf: page dispatched %s the held write-back",
           served_early ? "before" : "after");
  mw_hold = 1'b0;
  drain();
  expect_kind("access during a held write-back", result_kind[id], KIND_OK);
  wait_idle();
  expect_equal("corrected fills of a page with a held write-back", corrected_fills_of(page), 1);

  // Write accepted, slow write response
  write_latency_min = 400;
  write_latency_max = 400;
  page = make_page($urandom_range(0, 3), $urandom_range(0, 127), 100);
  inject_error(page, 1);
  lookup_once(2, page, kind, reads, latency);
  way = 101;
  while (writes_of_page(
      page
  ) == 0 && way < 164 && !test_done) begin
    int other;
    other  = issue(way % LANES, host_line(dirty_conflict(page, way), 0));
    waited = 0;
    while (!(result_done.exists(
        other
    ) && result_done[other]) && waited < 200 && writes_of_page(
        page
    ) == 0) begin
      wait_cycles(1);
      waited++;
    end
    way++;
  end
  if (writes_of_page(page) == 0) fail("evicted dirty entry never written back");
  id = issue(3, host_line(page, 9));
  drain();
  expect_kind("access during a slow write response", result_kind[id], KIND_OK);
  wait_idle();
  expect_equal("corrected fills of a page with a slow write-back", corrected_fills_of(page), 1);
  final_checks();
endtask

// ----------------------------------------------------------------------------
// random: every feature at once
// ----------------------------------------------------------------------------
int pool[$];

function automatic void build_pool(int sets, int ways, int single_pages, int double_pages);
  int chosen;
  int key_sets[$];
  pool.delete();
  for (int i = 0; i < sets; i++) key_sets.push_back($urandom_range(0, 127));
  for (int bank = 0; bank < LANES; bank++)
  foreach (key_sets[i])
  for (int way = 0; way < ways; way++) pool.push_back(make_page(bank, key_sets[i], way));
  pool.shuffle();

  // Error pages keep their partner entry out of the pool
  chosen = 0;
  while (chosen < single_pages + double_pages) begin
    int page;
    int partner_index[$];
    page = pool[chosen];
    partner_index = pool.find_first_index(x) with (x == (page ^ 1));
    if (partner_index.size() != 0 && partner_index[0] > chosen) begin
      pool.delete(partner_index[0]);
    end else if (partner_index.size() != 0) begin
      pool.delete(chosen);
      continue;
    end
    inject_error(page, (chosen < single_pages) ? 1 : 2);
    chosen++;
  end
endfunction

task automatic random_traffic(int count);
  for (int i = 0; i < count && !test_done; i++) begin
    int page;
    while (pending_requests() > 24 && !test_done) @(negedge clk);
    if ($urandom_range(0, 1) == 0) page = pool[$urandom_range(0, pool.size()-1)];
    else page = pool[$urandom_range(0, (pool.size()-1)/2)];
    void'(issue($urandom_range(0, 3), host_line(page, $urandom_range(0, 63))));
    if ($urandom_range(0, 7) == 0) wait_cycles($urandom_range(1, 20));
  end
endtask

task automatic test_random();
  busy_knobs();
  read_error_permille  = 10;
  write_error_permille = 300;
  build_pool(2, 20, 40, 4);
  random_traffic(4000);
  drain(40000);
  write_error_permille = 0;
  read_error_permille  = 0;
  wait_idle(20000);
  final_checks();
endtask

// ----------------------------------------------------------------------------
// reset: reset under traffic and a lookup in the first cycle after it
// ----------------------------------------------------------------------------
task automatic test_reset();
  busy_knobs();
  read_error_permille  = 5;
  write_error_permille = 150;
  build_pool(2, 20, 30, 2);
  for (int round = 0; round < 3; round++) begin
    random_traffic($urandom_range(200, 800));
    if (round == 2) mw_hold = 1'b1;
    wait_cycles($urandom_range(0, 30));
    start_reset($urandom_range(1, 8), host_line(pool[0], 1));
    mw_hold = 1'b0;
    if (release_id < 0) fail("no lookup presented in the first cycle after reset");
    random_traffic(300);
    drain(40000);
    if (release_id >= 0) begin
      if (!(result_done.exists(release_id) && result_done[release_id]))
        fail("lookup of the first cycle after reset never dispatched");
      $display("MEASURE mcache reset %0d: first-cycle lookup accepted %0d cycles after release",
               round, handshake_of.exists(release_id
               ) ? handshake_of[release_id] - release_cycle : -1);
      release_id = -1;
    end
  end
  write_error_permille = 0;
  read_error_permille  = 0;
  wait_idle(20000);
  final_checks();
endtask

// ----------------------------------------------------------------------------
// exokay: EXOKAY on a fill is a good response
// ----------------------------------------------------------------------------
task automatic test_exokay();
  bit [1:0] kind;
  int reads;
  int latency;
  quiet_knobs(20);
  exokay_percent = 100;
  for (int i = 0; i < 4; i++) begin
    lookup_once(i, make_page(i, $urandom_range(0, 127), 0), kind, reads, latency);
    expect_kind("fill answered EXOKAY", kind, KIND_OK);
  end
  wait_idle();
  final_checks();
endtask

// ----------------------------------------------------------------------------
// Operation helpers
// ----------------------------------------------------------------------------
task automatic wait_op(int id, int limit = 5000);
  int waited;
  waited = 0;
  while (!op_done(id) && waited < limit && !test_done) begin
    @(negedge clk);
    waited++;
  end
  if (!op_done(id)) fail($sformatf("operation %0d not finished after %0d cycles", id, limit));
endtask

function automatic payload_t new_entry(int page);
  payload_t entry;
  entry = random_payload();
  entry[2:0] = 3'($urandom_range(0, 3));
  return entry;
endfunction

// Compares the DRAM copy of every page with the reference
function automatic void check_dram(int pages[$], string what);
  foreach (pages[i]) begin
    if (dram_entry(pages[i]) != entry_encode(ref_payload[pages[i]]))
      fail($sformatf("%s: DRAM copy of page %07x is not its last entry", what, pages[i]));
  end
endfunction

function automatic int dirty_pages_now();
  int count;
  count = 0;
  foreach (dirty[page]) if (dirty[page] && !(pinned.exists(page) && pinned[page])) count++;
  return count;
endfunction

// Pins the entry of a page by failing both write-backs of its eviction
task automatic pin_page(int page, int first_way, output int next_way);
  bit [1:0] kind;
  int reads;
  int latency;
  int waited;
  inject_error(page, 1);
  lookup_once(0, page, kind, reads, latency);
  fail_page_always[page] = 1'b1;
  evict_until_written(page, 2, first_way, next_way);
  waited = 0;
  while (!error_state_now(page) && waited < 2000) begin
    wait_cycles(1);
    waited++;
  end
  if (!error_state_now(page)) fail($sformatf("page %07x was not pinned", page));
  wait_cycles(ERROR_SETTLE);
endtask

// ----------------------------------------------------------------------------
// mc_bank_forward: back-to-back operations on one page
// ----------------------------------------------------------------------------
task automatic test_mc_bank_forward();
  int touched[$];
  bit [1:0] kind;
  int reads;
  int latency;
  int rounds_done;
  quiet_knobs(20);
  hold_enable = 1'b1;
  rounds_done = 0;
  for (int round = 0; round < 24 && !test_done; round++) begin
    int page;
    int bank;
    int acquire;
    int commit;
    int release_id_local;
    int follow;
    int stream;
    payload_t entry;
    bank = round % LANES;
    page = make_page(bank, $urandom_range(0, 127), round);
    touched.push_back(page);
    lookup_once(bank, page, kind, reads, latency);

    // lookup behind a lock install, held and replayed after the release
    stream = $urandom_range(0, 3);
    follow = next_id;
    acquire = issue_op_then(OP_ACQUIRE, page, '0, stream, host_line(page, $urandom_range(0, 63)),
                            1'b0, 1'b0);
    wait_op(acquire);
    wait_cycles(4);
    expect_equal("acquire result", op_result[acquire], OR_OK);
    expect_equal("lookup behind the acquire entered one cycle later",
                 handshake_of.exists(follow) ? handshake_of[follow] - op_accept_cycle[acquire] : -1,
                 1);
    expect_equal("lookup behind the lock install is held", held.exists(page) ?
                 held[page].size() : 0, 1);
    release_id_local = issue_op(OP_RELEASE, page);
    wait_op(release_id_local);
    drain();
    expect_equal("held lookup completed after its replay", result_done.exists(follow), 1);

    // heat update behind a commit
    acquire = issue_op(OP_ACQUIRE, page, 5'(round), 4'd2);
    wait_op(acquire);
    entry = new_entry(page);
    commit = issue_op_then(OP_COMMIT, page, entry, -1, '0, 1'b0, 1'b1);
    wait_op(commit);
    wait_cycles(6);
    expect_equal("commit result", op_result[commit], OR_OK);
    if (ref_payload[page] != heat_bumped(entry))
      fail($sformatf("page %07x: heat update behind a commit did not build on the new entry",
                     page));

    // write behind a demote commit
    acquire = issue_op(OP_ACQUIRE, page, 5'(round), 4'd2);
    wait_op(acquire);
    entry = new_entry(page);
    follow = next_id;
    commit = issue_op_then(OP_COMMIT, page, entry, 2 * $urandom_range(0, 1) + 1,
                           host_line(page, $urandom_range(0, 63)), 1'b1, 1'b0);
    wait_op(commit);
    drain();
    expect_equal("write behind the commit entered one cycle later",
                 handshake_of.exists(follow) ? handshake_of[follow] - op_accept_cycle[commit] : -1,
                 1);
    if (!(result_done.exists(follow) && result_payload[follow] == entry))
      fail($sformatf("page %07x: write behind a commit did not see the committed entry", page));
    rounds_done++;
  end

  // Random operations and lookups on a few pages, at every distance
  for (int i = 0; i < 3000 && !test_done; i++) begin
    int page;
    int choice;
    page = touched[$urandom_range(0, 7)];
    choice = $urandom_range(0, 9);
    while (pending_requests() > 12 && !test_done) @(negedge clk);
    if (choice < 4) begin
      void'(issue($urandom_range(0, 3), host_line(page, $urandom_range(0, 63))));
    end else if (choice < 6) begin
      void'(issue_op(OP_HEAT, page));
    end else if (choice < 8) begin
      if (!lock_ctx.exists(page)) void'(issue_op(OP_ACQUIRE, page, 5'(i), 4'd0));
    end else if (choice == 8) begin
      void'(issue_op(OP_COMMIT, page, new_entry(page)));
    end else begin
      void'(issue_op(OP_RELEASE, page));
    end
    if ($urandom_range(0, 3) == 0) wait_cycles($urandom_range(1, 4));
  end
  foreach (touched[i]) void'(issue_op(OP_RELEASE, touched[i]));
  wait_cycles(50);
  drain();
  wait_idle();

  // every rewrite reaches DRAM through a FLUSH
  begin
    bit [1:0] status;
    int result;
    int cycles;
    run_command(1'b1, 0, 0, status, result, cycles);
    expect_equal("FLUSH status after forwarding rounds", status, 0);
    wait_idle();
    check_dram(touched, "after forwarding and FLUSH");
  end
  $display("MEASURE mcache forward %0d rounds, %0d operations dispatched, %0d replays",
           rounds_done, ops_dispatched, replays_accepted);
  final_checks();
endtask

// ----------------------------------------------------------------------------
// op_miss: operations on entries that are not cached
// ----------------------------------------------------------------------------
task automatic test_op_miss();
  int ids[$];
  int touched[$];
  quiet_knobs(40);
  for (int bank = 0; bank < LANES; bank++) begin
    int acquire;
    int commit;
    int heat;
    int release_op;
    int joined;
    int lookup;
    int page;
    payload_t entry;

    // ACQUIRE misses, joins nothing, and succeeds after the fill event
    page = make_page(bank, $urandom_range(0, 127), 1);
    acquire = issue_op(OP_ACQUIRE, page, 5'(bank), 4'd2);
    wait_op(acquire);
    expect_equal("acquire after a miss", op_result[acquire], OR_OK);
    expect_equal("dispatches of a missing acquire", op_dispatch_count[acquire], 2);
    expect_equal("fill events of the acquired page", fe_count.exists(page) ? fe_count[page] : 0,
                 1);
    expect_equal("metadata reads of the acquired page", reads_of_page(page), 1);
    release_op = issue_op(OP_RELEASE, page);
    wait_op(release_op);

    // COMMIT misses, fills first, then writes
    page = make_page(bank, $urandom_range(0, 127), 2);
    touched.push_back(page);
    entry = new_entry(page);
    commit = issue_op(OP_COMMIT, page, '0, '0, entry);
    wait_op(commit);
    expect_equal("commit after a miss", op_result[commit], OR_OK);
    expect_equal("dispatches of a missing commit", op_dispatch_count[commit], 2);
    wait_cycles(4);
    if (ref_payload[page] != entry) fail("commit after a miss did not write its entry");

    // HEAT that misses is dropped and fills nothing
    page = make_page(bank, $urandom_range(0, 127), 3);
    heat = issue_op(OP_HEAT, page);
    wait_op(heat);
    expect_equal("heat update of an uncached page", op_result[heat], OR_DROPPED);
    expect_equal("metadata reads of a dropped heat update", reads_of_page(page), 0);

    // RELEASE never needs the entry
    page = make_page(bank, $urandom_range(0, 127), 4);
    release_op = issue_op(OP_RELEASE, page);
    wait_op(release_op);
    expect_equal("release of an uncached page", op_result[release_op], OR_OK);
    expect_equal("metadata reads of a release", reads_of_page(page), 0);

    // an ACQUIRE behind a lookup joins its fill
    page = make_page(bank, $urandom_range(0, 127), 5);
    lookup = issue(bank, host_line(page, 0));
    wait_cycles(6);
    joined = issue_op(OP_ACQUIRE, page, 5'(bank + 4), 4'd0);
    wait_op(joined);
    drain();
    expect_equal("acquire that joined a fill", op_result[joined], OR_OK);
    expect_equal("metadata reads of a joined fill", reads_of_page(page), 1);
    release_op = issue_op(OP_RELEASE, page);
    wait_op(release_op);
  end

  // More missing operations than miss handlers, with slow fills
  read_latency_min = 200;
  read_latency_max = 400;
  reorder = 1'b1;
  for (int i = 0; i < 40; i++) begin
    int page;
    page = make_page(i, i / 4, 20);
    touched.push_back(page);
    ids.push_back(issue_op(OP_COMMIT, page, '0, '0, new_entry(page)));
  end
  foreach (ids[i]) wait_op(ids[i], 20000);
  foreach (ids[i]) expect_equal("commit with the miss handlers full", op_result[ids[i]], OR_OK);
  wait_idle();
  begin
    bit [1:0] status;
    int result;
    int cycles;
    run_command(1'b1, 0, 0, status, result, cycles);
    expect_equal("FLUSH status", status, 0);
    expect_equal("entries written back by FLUSH", result, touched.size());
  end
  wait_idle();
  check_dram(touched, "commits after misses");
  final_checks();
endtask

// ----------------------------------------------------------------------------
// init: INIT of a page range with an older dirty copy and a pinned entry
// ----------------------------------------------------------------------------
localparam int INIT_PAGES = 64;

task automatic test_init();
  int first;
  int older;
  int pinned_page;
  int way;
  int range[$];
  int id;
  bit [1:0] status;
  int result;
  int cycles;
  bit [1:0] kind;
  int reads;
  int latency;
  quiet_knobs(30);
  write_latency_min = 20;
  write_latency_max = 120;
  reorder = 1'b1;
  first = make_page(0, $urandom_range(0, 100), 0);
  for (int i = 0; i < INIT_PAGES; i++) range.push_back(first + i);

  // cached, rewritten and pinned pages in the range
  for (int i = 0; i < INIT_PAGES; i += 3) lookup_once(i % LANES, first + i, kind, reads, latency);
  for (int i = 1; i < INIT_PAGES; i += 7) begin
    id = issue_op(OP_COMMIT, first + i, '0, '0, new_entry(first + i));
    wait_op(id);
  end
  pinned_page = first + 13;
  pin_page(pinned_page, 1, way);

  // an older dirty copy still in the write-back buffer, its write slow
  older = first + 22;
  inject_error(older, 1);
  lookup_once(2, older, kind, reads, latency);
  write_latency_min = 600;
  write_latency_max = 600;
  evict_until_written(older, 1, way, way);
  write_latency_min = 20;
  write_latency_max = 120;
  drain();

  foreach (range[i]) begin
    if (range[i] == pinned_page) continue;
    versions[range[i]].push_back(ref_payload[range[i]]);
    ref_payload[range[i]] = '0;
    dirty[range[i]] = 1'b0;
  end
  run_command(1'b0, first, INIT_PAGES, status, result, cycles);
  if (cycles < 300) fail($sformatf("INIT finished in %0d cycles before the older write", cycles));
  $display("MEASURE mcache INIT of %0d pages: %0d cycles, status %0d, %0d entries written",
           INIT_PAGES, cycles, status, result);
  expect_equal("INIT status with a pinned entry in the range", status, 2);
  expect_equal("INIT entries written", result, INIT_PAGES - 1);
  foreach (range[i])
    if (range[i] != pinned_page && dram_entry(range[i]) != entry_encode('0))
      fail($sformatf("page %07x is not zero in DRAM after INIT", range[i]));
  // The neighbour of the pinned page shares its table line, whose DRAM copy
  // still holds the single error, so it is left out of the event count.
  foreach (range[i]) begin
    if (range[i] == pinned_page || range[i] == (pinned_page ^ 1)) continue;
    lookup_once(i % LANES, range[i], kind, reads, latency);
    expect_kind("lookup after INIT", kind, KIND_OK);
  end

  // INIT with nothing pinned finishes OK
  fail_page_always[pinned_page] = 1'b0;
  wait_idle(6000);
  range.delete();
  first = first + INIT_PAGES;
  for (int i = 0; i < 16; i++) begin
    range.push_back(first + i);
    lookup_once(i % LANES, first + i, kind, reads, latency);
    versions[first+i].push_back(ref_payload[first+i]);
    ref_payload[first+i] = '0;
    dirty[first+i] = 1'b0;
  end
  run_command(1'b0, first, 16, status, result, cycles);
  expect_equal("INIT status", status, 0);
  expect_equal("INIT entries written", result, 16);
  wait_idle();
  check_dram(range, "second INIT");
  final_checks();
endtask

// ----------------------------------------------------------------------------
// flush: FLUSH with dirty entries everywhere and one pinned entry
// ----------------------------------------------------------------------------
task automatic test_flush();
  int touched[$];
  int pinned_page;
  int way;
  int expected;
  bit [1:0] status;
  int result;
  int cycles;
  bit [1:0] kind;
  int reads;
  int latency;
  quiet_knobs(30);
  write_latency_min = 10;
  write_latency_max = 150;
  reorder = 1'b1;
  for (int i = 0; i < 96; i++) begin
    int page;
    page = make_page(i, $urandom_range(0, 127), 2 + i / 64);
    touched.push_back(page);
    if (i % 3 == 0) begin
      inject_error(page, 1);
      lookup_once(i % LANES, page, kind, reads, latency);
    end else begin
      int id;
      id = issue_op(OP_COMMIT, page, '0, '0, new_entry(page));
      wait_op(id);
    end
  end
  pinned_page = make_page(1, $urandom_range(0, 127), 40);
  pin_page(pinned_page, 41, way);
  drain();
  wait_cycles(300);
  expected = dirty_pages_now();
  run_command(1'b1, 0, 0, status, result, cycles);
  $display("MEASURE mcache FLUSH of %0d dirty entries: %0d cycles", expected, cycles);
  expect_equal("FLUSH status with a pinned entry", status, 2);
  expect_equal("entries written back by FLUSH", result, expected);
  drain();
  wait_cycles(20);
  check_dram(touched, "after FLUSH");
  expect_equal("dirty entries left after FLUSH", dirty_pages_now(), 0);

  fail_page_always[pinned_page] = 1'b0;
  wait_idle(6000);
  run_command(1'b1, 0, 0, status, result, cycles);
  expect_equal("FLUSH status once unpinned", status, 0);
  expect_equal("entries written back by a second FLUSH", result, 0);
  wait_idle();
  final_checks();
endtask

// ----------------------------------------------------------------------------
// replay: held requests replay ahead of new lookups
// ----------------------------------------------------------------------------
task automatic test_replay();
  int pages[LANES];
  int held_ids[$];
  int others[$];
  int acquire;
  int release_op;
  bit [1:0] kind;
  int reads;
  int latency;
  quiet_knobs(20);
  hold_enable = 1'b1;
  for (int round = 0; round < 8 && !test_done; round++) begin
    int bank;
    bank = round % LANES;
    pages[bank] = make_page(bank, $urandom_range(0, 127), 60 + round);
    lookup_once(bank, pages[bank], kind, reads, latency);
    for (int i = 0; i < 6; i++) others.push_back(make_page(bank, $urandom_range(0, 127), 70 + i));
    foreach (others[i]) lookup_once(0, others[i], kind, reads, latency);
    acquire = issue_op(OP_ACQUIRE, pages[bank], 5'(round), 4'd6);
    wait_op(acquire);
    held_ids.delete();
    for (int i = 0; i < 8; i++)
      held_ids.push_back(issue(i % LANES, host_line(pages[bank], $urandom_range(0, 63))));
    wait_cycles(20);
    expect_equal("requests held by the lock", held[pages[bank]].size(), 8);

    // new lookups to the bank while the held requests replay
    for (int i = 0; i < 64; i++)
      void'(issue(i % LANES, host_line(others[$urandom_range(0, others.size() - 1)],
                                      $urandom_range(0, 63))));
    wait_cycles(2);
    release_op = issue_op(OP_RELEASE, pages[bank]);
    drain();
    foreach (held_ids[i])
      expect_equal("held request completed", result_done.exists(held_ids[i]), 1);
    others.delete();
  end
  wait_idle();
  $display("MEASURE mcache replay %0d held requests replayed, %0d bypassed by new lookups",
           replays_accepted, replay_bypassed);
  final_checks();
endtask

// ----------------------------------------------------------------------------
// dirty_victim: miss latency when the victim way is dirty
// ----------------------------------------------------------------------------
task automatic test_dirty_victim();
  int bank;
  int set;
  int total;
  int count;
  bit [1:0] kind;
  int reads;
  int latency;
  quiet_knobs(40);
  bank = $urandom_range(0, 3);
  set = $urandom_range(0, 127);
  for (int way = 0; way < `HIC_MC_WAYS; way++) begin
    inject_error(make_page(bank, set, way), 1);
    lookup_once(way % LANES, make_page(bank, set, way), kind, reads, latency);
  end
  wait_cycles(50);
  total = 0;
  count = 0;
  for (int i = 0; i < 8; i++) begin
    int page;
    page = make_page(bank, set, `HIC_MC_WAYS + i);
    inject_error(page, 1);
    lookup_once(i % LANES, page, kind, reads, latency);
    expect_kind("miss with a dirty victim", kind, KIND_OK);
    total += latency;
    count++;
    wait_cycles(100);
  end
  $display("MEASURE mcache miss with a dirty victim: %0d cycles from lq handshake to dp_valid (mean of %0d, DRAM latency 40)",
           total / count, count);
  wait_idle();
  final_checks();
endtask

// ----------------------------------------------------------------------------
// wbuf_stuck: every write-back buffer entry pinned by failing write-backs
// ----------------------------------------------------------------------------
task automatic test_wbuf_stuck();
  int failing[$];
  int crowd[$];
  int checked[$];
  int id;
  int init_page;
  int victim_page;
  int waited;
  int expected;
  bit [1:0] status;
  int result;
  int cycles;
  bit [1:0] kind;
  int reads;
  int latency;
  quiet_knobs(20);

  // one dirty entry more than the buffer holds, each in a set of its own
  for (int i = 0; i <= MC_WBUF; i++) begin
    int page;
    page = make_page(i, i / 4, 1);
    failing.push_back(page);
    id = issue_op(OP_COMMIT, page, '0, '0, new_entry(page));
    wait_op(id);
    fail_page_always[page] = 1'b1;
  end
  checked.push_back(failing[MC_WBUF]);

  // FLUSH pins the first MC_WBUF entries and cannot place the last one
  run_command(1'b1, 0, 0, status, result, cycles, 20000);
  $display("MEASURE mcache FLUSH with %0d failing entries and %0d buffer entries: %0d cycles",
           MC_WBUF + 1, MC_WBUF, cycles);
  if (errors != 0) begin
    finish_test();
    return;
  end
  expect_equal("FLUSH status with every buffer entry pinned", status, 2);
  expect_equal("entries written back by FLUSH", result, 0);
  expect_equal("pinned entries after FLUSH", pinned_total, MC_WBUF);
  if (!(dirty.exists(failing[MC_WBUF]) && dirty[failing[MC_WBUF]]))
    fail("the entry FLUSH could not place is no longer dirty");

  // the next command completes as well
  init_page = make_page(0, 8, 2);
  ensure_page(init_page);
  run_command(1'b0, init_page, 1, status, result, cycles, 20000);
  if (errors != 0) begin
    finish_test();
    return;
  end
  expect_equal("INIT status with every buffer entry pinned", status, 2);
  expect_equal("entries written by INIT", result, 0);
  checked.push_back(init_page);

  // a miss whose victims are all dirty answers PINNED, lookup and COMMIT
  for (int way = 0; way < `HIC_MC_WAYS; way++) begin
    int page;
    page = make_page(1, 9, 10 + way);
    crowd.push_back(page);
    id = issue_op(OP_COMMIT, page, '0, '0, new_entry(page));
    wait_op(id);
    expect_equal("commit into a free way", op_result[id], OR_OK);
  end
  victim_page = make_page(1, 9, 30);
  lookup_once(2, victim_page, kind, reads, latency);
  expect_kind("miss with only dirty victims and a stuck buffer", kind, KIND_PINNED);
  expect_equal("metadata reads of that miss", reads, 0);
  id = issue_op(OP_COMMIT, make_page(1, 9, 31), '0, '0, new_entry(make_page(1, 9, 31)));
  wait_op(id);
  expect_equal("commit with only dirty victims and a stuck buffer", op_result[id], OR_PINNED);

  // DRAM accepts the writes again and everything drains
  foreach (failing[i]) fail_page_always[failing[i]] = 1'b0;
  waited = 0;
  while (pinned_total != 0 && waited < 4000) begin
    wait_cycles(1);
    waited++;
  end
  expect_equal("pinned entries 4,000 cycles after the DRAM accepts writes", pinned_total, 0);
  lookup_once(3, victim_page, kind, reads, latency);
  expect_kind("miss with dirty victims once the buffer drains", kind, KIND_OK);
  wait_idle();
  expected = dirty_pages_now();
  run_command(1'b1, 0, 0, status, result, cycles, 20000);
  expect_equal("FLUSH status once the buffer drains", status, 0);
  expect_equal("entries written back by the last FLUSH", result, expected);
  wait_idle();
  foreach (crowd[i]) checked.push_back(crowd[i]);
  check_dram(checked, "after the stuck buffer drained");
  final_checks();
endtask

// ----------------------------------------------------------------------------
// fill_protect: two waiters of one set never evict each other's fill
// ----------------------------------------------------------------------------
bit [1:0] held_status;
int       held_result;
int       held_cycles;

task automatic test_fill_protect();
  int bank;
  int set;
  int id;
  int touched[$];
  int waiters[2];
  int ids[2];
  bit [1:0] status;
  int result;
  int cycles;
  quiet_knobs(10);
  bank = $urandom_range(0, 3);
  set  = $urandom_range(0, 7);

  // A FLUSH of one dirty entry per buffer entry, whose writes are held,
  // fills the write-back buffer.
  for (int i = 0; i < MC_WBUF; i++) begin
    int page;
    page = make_page(i, 16 + i / 4, 30);
    touched.push_back(page);
    id = issue_op(OP_COMMIT, page, '0, '0, new_entry(page));
    wait_op(id);
  end
  mw_hold = 1'b1;
  held_status = 2'd3;
  fork
    run_command(1'b1, 0, 0, held_status, held_result, held_cycles, 20000, 1'b0);
  join_none
  wait_cycles(400);

  // seven dirty ways and one free way in the set
  for (int way = 0; way < `HIC_MC_WAYS - 1; way++) begin
    int page;
    page = make_page(bank, set, way);
    touched.push_back(page);
    id = issue_op(OP_COMMIT, page, '0, '0, new_entry(page));
    wait_op(id);
  end

  // two commits to uncached pages of the set, with no way free for the second
  for (int i = 0; i < 2; i++) begin
    waiters[i] = make_page(bank, set, `HIC_MC_WAYS + i);
    touched.push_back(waiters[i]);
    ids[i] = issue_op(OP_COMMIT, waiters[i], '0, '0, new_entry(waiters[i]));
  end
  // The fill of the first stays protected for at least 1,024 cycles while
  // the second waits in the retry slot.
  wait_cycles(900);
  $display("MEASURE mcache fill_protect: %0d and %0d fills of the two waiting pages in 900 cycles",
           reads_of_page(waiters[0]), reads_of_page(waiters[1]));
  mw_hold = 1'b0;
  foreach (ids[i]) begin
    wait_op(ids[i], 20000);
    expect_equal("commit of a waiting page", op_result[ids[i]], OR_OK);
    expect_equal("metadata reads of a waiting page", reads_of_page(waiters[i]), 1);
  end
  wait fork;
  expect_equal("FLUSH status behind the held writes", held_status, 0);
  expect_equal("entries written back by that FLUSH", held_result, MC_WBUF);
  wait_idle();
  run_command(1'b1, 0, 0, status, result, cycles, 20000);
  expect_equal("FLUSH status", status, 0);
  wait_idle();
  check_dram(touched, "after the waiting commits");
  final_checks();
endtask

// ----------------------------------------------------------------------------
// Test table
// ----------------------------------------------------------------------------
// ----------------------------------------------------------------------------
// sram_error: errors in the SRAM copy found by lookups, operations and FLUSH
// ----------------------------------------------------------------------------
task automatic sram_flip(int page, int bit_a, int bit_b = -1);
  @(posedge clk);
  sram_flip_mask = '0;
  sram_flip_mask[bit_a] = 1'b1;
  if (bit_b >= 0) sram_flip_mask[bit_b] = 1'b1;
  sram_flip_page = page;
  sram_flip_request = 1'b1;
  while (sram_flip_request) @(posedge clk);
  if (sram_flip_ways == 0) fail($sformatf("page %07x has no cached way to inject into", page));
endtask

// A double error in a dirty copy turns the entry into a pinned error entry
// and writes one META_UNC record.
function automatic void expect_broken(int page);
  sram_broken[page] = 1'b1;
  enter_error(page);
  expect_uncorr++;
  if (!expect_records.exists(EC_META_UNC)) expect_records[EC_META_UNC] = 0;
  expect_records[EC_META_UNC]++;
endfunction

// A record found by an operation or a FLUSH step names no host request.
function automatic void expect_record_without_host(string what, int page);
  if (last_record[`HIC_ERR_CODE] != EC_META_UNC || last_record_host ||
      last_record[`HIC_ERR_ID] != 0 || last_record[`HIC_ERR_PORT] ||
      last_record[`HIC_ERR_WRITE] || last_record[`HIC_ERR_RESP] != 0 ||
      last_record[`HIC_ERR_ADDR] != `HIC_ADDR_W'(page) << 12 || last_record[`HIC_ERR_INFO] != 1)
    fail($sformatf("%s: record %021x host %0d, expected META_UNC of page %07x without host fields",
                   what, last_record, last_record_host, page));
endfunction

task automatic test_sram_error();
  int pages[5];
  int id;
  bit [1:0] kind;
  int reads;
  int latency;
  bit [1:0] status;
  int result;
  int cycles;
  quiet_knobs(20);
  for (int i = 0; i < 5; i++) pages[i] = make_page(i % 4, 10 + i, 0);
  for (int i = 0; i < 4; i++) begin
    inject_error(pages[i], 1, i, 5);
    lookup_once(i, pages[i], kind, reads, latency);
  end
  lookup_once(0, pages[4], kind, reads, latency);
  wait_cycles(20);

  // clean copy: a double error refetches, a single error is corrected
  sram_flip(pages[4], 64 * 2 + 3, 64 * 2 + 40);
  expect_uncorr++;
  lookup_once(1, pages[4], kind, reads, latency);
  expect_kind("lookup of a lost clean copy", kind, KIND_OK);
  expect_equal("metadata reads of a lost clean copy", reads, 1);
  sram_flip(pages[4], 64 * 1 + 7);
  expect_corr++;
  lookup_once(2, pages[4], kind, reads, latency);
  expect_kind("lookup of a corrected copy", kind, KIND_OK);
  expect_equal("metadata reads of a corrected copy", reads, 0);
  lookup_once(3, pages[4], kind, reads, latency);
  expect_kind("lookup after the correction", kind, KIND_OK);
  wait_cycles(20);
  expect_equal("ev_ecc_corr after the SRAM single error", total_corr, expect_corr);

  // dirty copy found by a host lookup
  sram_flip(pages[0], 9, 20);
  expect_broken(pages[0]);
  lookup_once(0, pages[0], kind, reads, latency);
  expect_kind("lookup of a broken dirty copy", kind, KIND_UNCORR);
  wait_cycles(10);
  if (!last_record_host || last_record[`HIC_ERR_CODE] != EC_META_UNC ||
      last_record[`HIC_ERR_INFO] != 1)
    fail($sformatf("record %021x host %0d, expected META_UNC of a host line", last_record,
                   last_record_host));

  // dirty copy found by an ACQUIRE
  sram_flip(pages[1], 64 + 2, 64 + 61);
  expect_broken(pages[1]);
  id = issue_op(OP_ACQUIRE, pages[1], 5'd3, 4'd1);
  wait_op(id);
  if (op_result[id] != OR_UNCORR)
    fail($sformatf("ACQUIRE of a broken dirty copy ended %0d, expected UNCORR", op_result[id]));
  wait_cycles(10);
  expect_record_without_host("ACQUIRE", pages[1]);

  // dirty copy found by FLUSH, which ends ERROR
  sram_flip(pages[2], 128 + 0, 128 + 63);
  expect_broken(pages[2]);
  wait_idle();
  run_command(1'b1, 0, 0, status, result, cycles);
  expect_equal("FLUSH status after a broken dirty copy", status, 2);
  expect_record_without_host("FLUSH", pages[2]);
  wait_idle();
  for (int i = 0; i < 3; i++) begin
    lookup_once(i, pages[i], kind, reads, latency);
    expect_kind("lookup of a page in the error state", kind, KIND_OK);
  end
  wait_idle();
  final_checks();
endtask

task automatic run_test(string name);
  tag_base = $urandom_range(0, 1023);
  case (name)
    "hit_fill":   test_hit_fill();
    "miss_merge": test_miss_merge();
    "mshr_full":  test_mshr_full();
    "evict":      test_evict();
    "ecc_single": test_ecc_single();
    "ecc_double": test_ecc_double();
    "fill_err":   test_fill_err();
    "wb_retry":   test_wb_retry();
    "wb_error":   test_wb_error();
    "pinned":     test_pinned();
    "wbuf":       test_wbuf();
    "exokay":     test_exokay();
    "random":     test_random();
    "reset":      test_reset();
    "mc_bank_forward": test_mc_bank_forward();
    "op_miss":    test_op_miss();
    "init":       test_init();
    "flush":      test_flush();
    "replay":     test_replay();
    "dirty_victim": test_dirty_victim();
    "sram_error": test_sram_error();
    "wbuf_stuck": test_wbuf_stuck();
    "fill_protect": test_fill_protect();
    default:      fail($sformatf("unknown test %s", name));
  endcase
endtask
