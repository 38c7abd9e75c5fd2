// ============================================================================
// hic_decomp_tb_tests.svh : decompressor unit tests
// ============================================================================

// --------------------------------------------------------------------------
// Pages compressed by liblz4
// --------------------------------------------------------------------------
task automatic test_pages(int count, int first_level, int last_level, int only_class);
  for (int i = 0; i < count; i++) begin
    int page_class;
    int level;
    page_class = (only_class >= 0) ? only_class : i % CLASSES;
    level = first_level + i % (last_level - first_level + 1);
    pending.push_back(page_job(page_class, level, seed * 1000 + i, $urandom_range(1)));
  end
  input_gap_pct = 10;
  run_until_idle(200000);
endtask

// --------------------------------------------------------------------------
// Every offset from 1 to 64 against several lead and match lengths
// --------------------------------------------------------------------------
task automatic test_offsets();
  int leads[6] = '{0, 3, 14, 15, 16, 17};
  int match_lengths[6] = '{4, 12, 16, 17, 29, 40};
  for (int offset = 1; offset <= 64; offset++) begin
    foreach (leads[l]) begin
      foreach (match_lengths[m]) begin
        pending.push_back(
            other_job(
            KIND_OFFSET, offset, leads[l], match_lengths[m], seed * 7 + offset, $urandom_range(1)));
      end
    end
  end
  run_until_idle(2000000);
endtask

// --------------------------------------------------------------------------
// Literal runs long enough for eight length bytes of 255 in one scan
// --------------------------------------------------------------------------
task automatic test_long_literals();
  // lead bytes, run length and block variant of each job
  int shapes[12][3] = '{
      '{0, 2310, 0},
      '{0, 2311, 0},
      '{8, 2564, 0},
      '{300, 2600, 0},
      '{1000, 3000, 0},
      '{20, 4000, 0},
      '{1786, 2310, 1},
      '{96, 4000, 1},
      '{1200, 2896, 1},
      '{0, 2500, 2},
      '{700, 3000, 2},
      '{1786, 2310, 2}
  };
  foreach (shapes[s]) begin
    pending.push_back(other_job(KIND_LONG_RUN, shapes[s][0], shapes[s][1], shapes[s][2],
                                seed * 53 + s, $urandom_range(1)));
  end
  input_gap_pct = 10;
  output_stall_pct = 20;
  run_until_idle(400000);
  if (jobs_done != 12) fail($sformatf("%0d of 12 jobs ended", jobs_done));
endtask

// --------------------------------------------------------------------------
// Jobs back to back on every engine
// --------------------------------------------------------------------------
task automatic test_back_to_back();
  longint start_cycle;
  longint out_bytes;
  for (int i = 0; i < 64; i++) begin
    pending.push_back(page_job(4, 0, seed * 1000 + i, i % 2));
  end
  start_cycle = cycle;
  run_until_idle(200000);
  out_bytes = longint'(jobs_done) * PAGE_BYTES;
  $display("MEASURE decomp_back_to_back_bytes_per_cycle=%0.2f",
           real'(out_bytes) / real'(cycle - start_cycle));
  if (jobs_done != 64) fail($sformatf("%0d of 64 jobs ended", jobs_done));
endtask

// --------------------------------------------------------------------------
// Output and input backpressure
// --------------------------------------------------------------------------
task automatic test_backpressure();
  for (int i = 0; i < 24; i++) begin
    pending.push_back(page_job(i % CLASSES, (i % 3 == 0) ? 9 : 0, seed * 1000 + i, $urandom_range(1)
                      ));
  end
  input_gap_pct = 30;
  output_stall_pct = 60;
  run_until_idle(400000);
endtask

// --------------------------------------------------------------------------
// Malformed blocks of every reason, among good jobs
// --------------------------------------------------------------------------
task automatic test_malformed();
  for (int reason = 1; reason <= 5; reason++) begin
    for (int variant = 0; variant < 2; variant++) begin
      pending.push_back(other_job(
                        KIND_MALFORMED, reason, variant, 0, seed * 31 + reason, variant == 1));
      pending.push_back(page_job(reason - 1, 0, seed * 1000 + reason * 2 + variant, 1'b0));
    end
  end
  pending.push_back(other_job(KIND_MALFORMED, 0, 0, 0, seed * 31, 1'b1));
  input_gap_pct = 20;
  output_stall_pct = 20;
  run_until_idle(200000);
  if (jobs_failed_ok != 10) fail($sformatf("%0d of 10 malformed jobs failed", jobs_failed_ok));
  if (jobs_done != 21) fail($sformatf("%0d of 21 jobs ended", jobs_done));
endtask

// --------------------------------------------------------------------------
// Demand jobs ahead of walker jobs
// --------------------------------------------------------------------------
task automatic test_demand_order();
  int walkers[ENGINES-1];
  int demand_id;
  int waiting;

  // Walker jobs whose lines are held keep all engines but one busy.
  hold_new = 1'b1;
  for (int w = 0; w < ENGINES - 1; w++) begin
    pending.push_back(page_job(w % CLASSES, 0, seed * 1000 + w, 1'b0));
  end
  while (active_count < ENGINES - 1) drive_cycle();
  hold_new = 1'b0;
  waiting  = 0;
  foreach (walkers[w]) begin
    for (int id = 0; id < JOBS; id++) begin
      if (active[id] && spec_of[id].seed == seed * 1000 + w) walkers[w] = id;
    end
  end

  // One more walker job is refused while one engine is free.
  pending.push_back(page_job(3, 0, seed * 1000 + ENGINES - 1, 1'b0));
  repeat (40) begin
    drive_cycle();
    if (xj_took) fail("walker job took the last free engine");
  end
  if (!xj_valid || xj_demand) fail("walker job not offered");

  // The walker offer is withdrawn and a demand job takes its place.
  pending.push_front(spec_of[offer_id]);
  pending.push_front(page_job(4, 0, seed * 1000 + 4, 1'b1));
  free_ids.push_back(offer_id);
  xj_valid = 1'b0;
  offer_id = -1;
  while (active_count < ENGINES && waiting < 100) begin
    drive_cycle();
    waiting++;
  end
  if (active_count != ENGINES) fail("demand job not taken by the last free engine");
  demand_id = -1;
  for (int id = 0; id < JOBS; id++) begin
    if (active[id] && spec_of[id].demand) demand_id = id;
  end
  if (demand_id < 0) begin
    fail("no demand job running");
    return;
  end

  while (active[demand_id] && waiting < 2000) begin
    drive_cycle();
    waiting++;
  end
  if (active[demand_id]) fail("demand job did not end while walker jobs waited");
  foreach (walkers[w]) begin
    if (!active[walkers[w]] || next_line[walkers[w]] != 0) fail("walker job ended early");
  end

  // Demand lines leave ahead of walker lines once both have queued lines. The
  // walker offer steps back again so that the new demand job is offered.
  output_hold = 1'b1;
  if (offer_id >= 0) begin
    pending.push_front(spec_of[offer_id]);
    free_ids.push_back(offer_id);
    xj_valid = 1'b0;
    offer_id = -1;
  end
  pending.push_front(page_job(1, 0, seed * 1000 + 5, 1'b1));
  waiting   = 0;
  demand_id = -1;
  while (demand_id < 0 && waiting < 100) begin
    drive_cycle();
    waiting++;
    for (int id = 0; id < JOBS; id++) begin
      if (active[id] && spec_of[id].demand) demand_id = id;
    end
  end
  if (demand_id < 0) begin
    fail("second demand job not taken");
    return;
  end
  while (lines_sent[demand_id] < block_lines[demand_id] && waiting < 1000) begin
    drive_cycle();
    waiting++;
  end
  foreach (walkers[w]) input_held[walkers[w]] = 1'b0;
  repeat (600) drive_cycle();
  xo_order.delete();
  xo_order_demand.delete();
  output_hold = 1'b0;
  repeat (8) drive_cycle();
  if (xo_order.size() < 4) begin
    fail($sformatf("only %0d lines left after the output stall", xo_order.size()));
  end else begin
    for (int i = 1; i < 4; i++) begin
      if (!xo_order_demand[i]) begin
        fail($sformatf("line %0d after the stall belongs to walker job %0d", i, xo_order[i]));
      end
    end
  end
  run_until_idle(200000);
endtask

// --------------------------------------------------------------------------
// Walker job raised to urgent while it runs
// --------------------------------------------------------------------------
task automatic test_raised_order();
  int walkers[ENGINES-1];
  int raised;
  int waiting;
  bit feeding;

  output_hold = 1'b1;
  for (int w = 0; w < ENGINES - 1; w++) begin
    pending.push_back(page_job(w % CLASSES, 0, seed * 1000 + w, 1'b0));
  end
  waiting = 0;
  while (active_count < ENGINES - 1 && waiting < 1000) begin
    drive_cycle();
    waiting++;
  end
  if (active_count != ENGINES - 1) begin
    fail("walker jobs not taken");
    return;
  end
  foreach (walkers[w]) begin
    for (int id = 0; id < JOBS; id++) begin
      if (active[id] && spec_of[id].seed == seed * 1000 + w) walkers[w] = id;
    end
  end

  // Every walker fills its output while the output is stalled.
  feeding = 1'b1;
  while (feeding && waiting < 5000) begin
    drive_cycle();
    waiting++;
    feeding = 1'b0;
    foreach (walkers[w]) if (lines_sent[walkers[w]] < block_lines[walkers[w]]) feeding = 1'b1;
  end
  repeat (600) drive_cycle();

  // The last walker takes over a host request and leaves first.
  raised = walkers[ENGINES-2];
  xj_urgent[raised] = 1'b1;
  repeat (2) drive_cycle();
  xo_order.delete();
  xo_order_demand.delete();
  output_hold = 1'b0;
  // An engine queues two lines while its output is stalled, and the line
  // in the output register leaves first.
  repeat (8) drive_cycle();
  if (xo_order.size() < 3) begin
    fail($sformatf("only %0d lines left after the output stall", xo_order.size()));
  end else begin
    for (int i = 1; i < 3; i++) begin
      if (xo_order[i] != raised) begin
        fail($sformatf("line %0d after the stall belongs to job %0d, not raised job %0d", i,
                       xo_order[i], raised));
      end
    end
  end
  run_until_idle(200000);
  xj_urgent = '0;
endtask

// --------------------------------------------------------------------------
// Random mix
// --------------------------------------------------------------------------
task automatic test_random();
  for (int i = 0; i < 48; i++) begin
    if ($urandom_range(9) == 0) begin
      pending.push_back(
          other_job(
          KIND_MALFORMED, 1 + $urandom_range(4), $urandom_range(1), 0, $urandom, $urandom_range(1)
          ));
    end else if ($urandom_range(5) == 0) begin
      pending.push_back(other_job(
                        KIND_OFFSET,
                        1 + $urandom_range(
                            63
                        ),
                        $urandom_range(
                            40
                        ),
                        4 + $urandom_range(
                            60
                        ),
                        $urandom,
                        $urandom_range(
                            1)
                        ));
    end else begin
      pending.push_back(page_job(
                        $urandom_range(
                            CLASSES - 1
                        ),
                        $urandom_range(
                            1
                        ) ? 0 : 1 + $urandom_range(
                            11
                        ),
                        $urandom,
                        $urandom_range(
                            1)
                        ));
    end
  end
  input_gap_pct = $urandom_range(40);
  output_stall_pct = $urandom_range(50);
  run_until_idle(400000);
endtask

// --------------------------------------------------------------------------
// Cycles per page for each class against the bound
// --------------------------------------------------------------------------
task automatic test_throughput();
  string class_names[CLASSES] = '{"text", "zero", "random", "binary", "short"};
  max_active = 1;
  measure = 1'b1;
  for (int page_class = 0; page_class < CLASSES; page_class++) begin
    for (int i = 0; i < 12; i++) begin
      pending.push_back(page_job(page_class, (i % 2 == 0) ? 0 : 9, seed * 1000 + i, 1'b1));
    end
  end
  run_until_idle(400000);
  for (int page_class = 0; page_class < CLASSES; page_class++) begin
    if (class_pages[page_class] == 0) begin
      fail($sformatf("no %s page measured", class_names[page_class]));
    end else begin
      $display(
          "MEASURE decomp_cycles_%s mean=%0.1f worst=%0d min_slack=%0d sequences=%0.1f pages=%0d",
          class_names[page_class], real'(class_cycles[page_class]) / real'(class_pages[page_class]),
          class_worst[page_class], class_slack[page_class],
          real'(class_sequences[page_class]) / real'(class_pages[page_class]),
          class_pages[page_class]);
    end
  end
endtask

// --------------------------------------------------------------------------
// Reset in mid-traffic, then a job start in the first cycle after it
// --------------------------------------------------------------------------
task automatic test_reset();
  int done_before;
  for (int i = 0; i < 40; i++) begin
    pending.push_back(page_job(i % CLASSES, (i % 2) ? 9 : 0, seed * 1000 + i, $urandom_range(1)));
  end
  input_gap_pct = 10;
  output_stall_pct = 20;
  for (int round = 0; round < 2; round++) begin
    repeat (300 + $urandom_range(400)) drive_cycle();
    if (active_count == 0) fail("no job running at the reset");
    done_before = jobs_done;
    start_reset(3 + $urandom_range(4));
    while (reset_left > 0) drive_cycle();
    if (!xj_valid) fail("no job offered in the first cycle after reset");
    drive_cycle();
    if (!xj_took) fail("job start not taken in the first cycle after reset");
  end
  run_until_idle(400000);
  if (jobs_lost == 0) fail("reset dropped no job");
  $display("MEASURE decomp_reset_jobs_lost=%0d", jobs_lost);
endtask

task automatic run_test(string name);
  case (name)
    "lz4_default": test_pages(40, 0, 0, -1);
    "lz4_hc": test_pages(40, 3, 12, -1);
    "text": test_pages(24, 0, 12, 0);
    "offsets": test_offsets();
    "long_literals": test_long_literals();
    "back_to_back": test_back_to_back();
    "backpressure": test_backpressure();
    "malformed": test_malformed();
    "demand_order": test_demand_order();
    "raised_order": test_raised_order();
    "random": test_random();
    "throughput": test_throughput();
    "reset": test_reset();
    default: fail($sformatf("unknown test %s", name));
  endcase
endtask
