// ============================================================================
// hic_tb_reset_release.svh : port handshakes at each reset edge
// ============================================================================

  int release_faults;
  int release_low_edges;
  bit release_watched;

  function automatic void release_fail(string msg);
    release_faults++;
    tb_fail(msg);
  endfunction

  // --------------------------------------------------------------------------
  // Release watch
  // --------------------------------------------------------------------------
  // Follows one reset from the first edge that samples rst_n low, on the
  // port values that the testbench top takes at each falling edge. Every
  // valid and ready output must be low at each edge in reset and at the
  // first edge that samples rst_n high (HIC-RST-01). At the next edge the AR
  // and AW readies of both host ports must be high, and a burst offered
  // there is taken (HIC-RST-03).
  task automatic watch_release(int round);
    release_low_edges = 0;
    do @(fall); while (fall_rst_n);

    while (!fall_rst_n) begin
      release_low_edges++;
      if (fall_busy != "")
        release_fail($sformatf("round %0d: high at reset edge %0d:%s", round, release_low_edges,
                               fall_busy));
      @(fall);
    end

    if (fall_busy != "")
      release_fail($sformatf("round %0d: high at the first edge with rst_n high:%s", round,
                             fall_busy));
    @(fall);

    for (int i = 0; i < 2; i++) begin
      if (!fall_arready[i] || !fall_awready[i])
        release_fail($sformatf(
                     "round %0d: s%0d arready %b awready %b at the second edge with rst_n high",
                     round, i, fall_arready[i], fall_awready[i]));
    end
    $display("INFO round %0d: %0d reset edges, AR %b and AW %b offered at the release", round,
             release_low_edges, fall_arvalid, fall_awvalid);
    release_watched = 1'b1;
  endtask

  // The watch starts before the reset, so that it sees the first edge in
  // reset.
  task reset_watched(int round, int hold);
    release_watched = 1'b0;
    fork
      watch_release(round);
    join_none
    reset_block(hold, 1'b1);
    while (!release_watched) @(tick);
  endtask

  // --------------------------------------------------------------------------
  // Test
  // --------------------------------------------------------------------------
  // Resets of one to eight edges, from idle and in mid-traffic with both
  // host ports offering bursts at the release. The bursts offered at the
  // release are answered as HIC-RST-03 states, then traffic runs again.
  task test_reset_release();
    int holds[$];
    int count;
    bit overflow;
    int dropped;
    release_faults = 0;
    holds = '{0, 1, 7, 0, 2};
    foreach (holds[round]) begin
      bringup();
      if (round > 0) begin
        set_backpressure(80, 80, 10, 100);
        for (int i = 0; i < 120; i++)
        random_burst($urandom_range(1), $urandom_range(1), pick_near_page(), 63);
        wait_cycles(300 + $urandom_range(300));
        if (ref_outstanding() == 0) tb_fail("reset test found no request in flight");
      end
      reset_watched(round, holds[round]);
      wait_idle();
      check_elog(count, overflow, dropped);
    end
    if (release_faults == 0) $display("INFO every release met HIC-RST-01 and HIC-RST-03");
    bringup();
    set_backpressure(80, 80, 10, 100);
    for (int i = 0; i < 200; i++) begin
      wait_queue_room(8);
      random_burst($urandom_range(1), $urandom_range(1), pick_near_page(), 63);
    end
    finish_checks();
  endtask
