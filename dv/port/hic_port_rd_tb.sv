// ============================================================================
// hic_port_rd_tb.sv : host read channel unit testbench
// ============================================================================

`include "hic_defs.vh"

module hic_port_rd_tb #(
    parameter int SLOTS = `HIC_RD_SLOTS
);

  localparam int Port = 1;
  localparam int HostPages = 64;
  localparam int Ids = 4;
  localparam int MaxDelay = 40;
  localparam int Lanes = 4;
  localparam int DataW = `HIC_DATA_W;
  localparam int LineW = `HIC_LINE_W;
  localparam int TagW = `HIC_TAG_W;
  localparam int WatchdogCycles = 1_000_000;
  localparam int StallCycles = 20_000;

  // hazard: bursts of ID 0 wait for held writes to pages 0 to HeldPages-1,
  // and bursts of the other IDs must pass them
  localparam int HeldPages = 4;
  localparam int FollowPages = 2;
  localparam int ReleaseFirst = 6000;
  localparam int ReleaseStep = 500;
  localparam int PassBound = 1500;

  bit clk = 1'b0;
  always #500 clk = ~clk;

  logic rst_n = 1'b0;

  string test_name = "random";
  int unsigned seed = 1;
  int bursts = 1500;
  int max_len = 15;
  longint last_progress = 0;
  int errors = 0;
  longint cycle = 0;

  function automatic void fail(input string message);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // ----------------------------------------------------------------------------
  // Design
  // ----------------------------------------------------------------------------
  logic [`HIC_ID_W-1:0] s_arid = '0;
  logic [`HIC_ADDR_W-1:0] s_araddr = '0;
  logic [`HIC_LEN_W-1:0] s_arlen = '0;
  logic [2:0] s_arsize = `HIC_SIZE_LINE;
  logic [1:0] s_arburst = `HIC_BURST_INCR;
  logic s_arvalid = 1'b0;
  wire s_arready;
  wire [`HIC_ID_W-1:0] s_rid;
  wire [DataW-1:0] s_rdata;
  wire [1:0] s_rresp;
  wire s_rlast;
  wire s_rvalid;
  logic s_rready = 1'b0;
  wire lq_valid;
  logic lq_ready = 1'b0;
  wire [LineW-1:0] lq_line;
  wire [TagW-1:0] lq_tag;
  logic [Lanes-1:0] pc_valid = '0;
  logic [Lanes*TagW-1:0] pc_tag = '0;
  logic [Lanes*2-1:0] pc_resp = '0;
  logic [Lanes-1:0] pc_zero = '0;
  logic rr_valid = 1'b0;
  logic [`HIC_SLOT_W-1:0] rr_slot = '0;
  logic [DataW-1:0] rr_data = '0;
  logic [1:0] rr_resp = '0;
  wire err_valid;
  wire idle;
  logic [2*`HIC_WR_SLOTS-1:0] haz_wait_wr;
  logic [2*`HIC_WR_SLOTS-1:0] release_wr = '0;
  bit hazard_on = 1'b0;
  bit hold_active[HeldPages];
  longint release_cycle[HeldPages];

  // A burst to a held page waits for the write entry of that page.
  always_comb begin
    int page;
    page = int'(s_araddr[`HIC_ADDR_W-1:12]);
    haz_wait_wr = '0;
    if (hazard_on && page < HeldPages && hold_active[page]) haz_wait_wr[page] = 1'b1;
  end

  hic_port_rd #(
      .PORT (Port),
      .SLOTS(SLOTS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_enable    (1'b1),
      .cfg_host_pages(`HIC_PAGE_W'(HostPages)),
      .s_arid        (s_arid),
      .s_araddr      (s_araddr),
      .s_arlen       (s_arlen),
      .s_arsize      (s_arsize),
      .s_arburst     (s_arburst),
      .s_arvalid     (s_arvalid),
      .s_arready     (s_arready),
      .s_rid         (s_rid),
      .s_rdata       (s_rdata),
      .s_rresp       (s_rresp),
      .s_rlast       (s_rlast),
      .s_rvalid      (s_rvalid),
      .s_rready      (s_rready),
      .haz_insert    (),
      .haz_index     (),
      .haz_key       (),
      .haz_low       (),
      .haz_high      (),
      .haz_wait_wr   (haz_wait_wr),
      .release_wr    (release_wr),
      .haz_release   (),
      .lq_valid      (lq_valid),
      .lq_ready      (lq_ready),
      .lq_line       (lq_line),
      .lq_tag        (lq_tag),
      .pc_valid      (pc_valid),
      .pc_tag        (pc_tag),
      .pc_resp       (pc_resp),
      .pc_zero       (pc_zero),
      .rr_valid      (rr_valid),
      .rr_slot       (rr_slot),
      .rr_data       (rr_data),
      .rr_resp       (rr_resp),
      .fr_valid      (1'b0),
      .fr_ready      (),
      .fr_slot       ('0),
      .fr_data       ('0),
      .fr_failed     (1'b0),
      .id_slot       ('0),
      .id_value      (),
      .err_valid     (err_valid),
      .err_rec       (),
      .err_taken     (1'b1),
      .line_err_valid(),
      .line_err_rec  (),
      .ev_line       (),
      .ev_error      (),
      .idle          (idle)
  );

  // ----------------------------------------------------------------------------
  // Memory behind the lookups
  // ----------------------------------------------------------------------------
  // Each line is served one fixed way: as a zero page through a completion
  // lane, as a failed return, or as data through the return lane.
  typedef enum int {
    SERVE_DATA,
    SERVE_ZERO,
    SERVE_ERROR
  } serve_t;

  function automatic serve_t serve_of(input longint line);
    longint unsigned mixed = 64'(line) * 64'h9E37_79B9_7F4A_7C15;
    if (mixed[40+:4] < 3) return SERVE_ZERO;
    if (mixed[50+:5] == 0) return SERVE_ERROR;
    return SERVE_DATA;
  endfunction

  function automatic logic [DataW-1:0] data_of(input longint line);
    return {DataW / 64{64'(line) * 64'hC2B2_AE3D_27D4_EB4F + 64'(seed)}};
  endfunction

  // ----------------------------------------------------------------------------
  // Lookups and their completions
  // ----------------------------------------------------------------------------
  typedef struct {
    longint due;
    longint line;
    int slot;
  } lookup_t;

  lookup_t waiting[$];
  bit slot_busy[64];
  int lookups = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      waiting.delete();
      foreach (slot_busy[slot]) slot_busy[slot] = 1'b0;
    end else if (lq_valid && lq_ready) begin
      lookup_t entry;
      entry.slot = int'(lq_tag[`HIC_SLOT_W-1:0]);
      entry.line = longint'(lq_line);
      entry.due = cycle + $urandom_range(1, MaxDelay);
      if (lq_tag[`HIC_TAG_PORT] != Port[0] || lq_tag[`HIC_TAG_WRITE])
        fail($sformatf("lookup tag %02x", lq_tag));
      if (slot_busy[entry.slot]) fail($sformatf("slot %0d looked up twice", entry.slot));
      if (hazard_on) check_hazard_lookup(entry.line);
      slot_busy[entry.slot] = 1'b1;
      waiting.push_back(entry);
      lookups++;
    end
  end

  // At most one return and four completions a cycle, each once per lookup
  always @(negedge clk) begin
    int lane;
    bit returned;
    lookup_t entry;
    serve_t serve;
    lane = 0;
    returned = 1'b0;
    rr_valid <= 1'b0;
    pc_valid <= '0;
    lq_ready <= rst_n && ($urandom_range(9) < 7);
    s_rready <= rst_n && ($urandom_range(9) < 8);
    if (rst_n) begin
      for (int index = 0; index < waiting.size(); index++) begin
        entry = waiting[index];
        if (entry.due > cycle) continue;
        serve = serve_of(entry.line);
        if (serve == SERVE_ZERO && lane < Lanes) begin
          pc_valid[lane] <= 1'b1;
          pc_tag[lane*TagW+:TagW] <= {Port[0], 1'b0, 6'(entry.slot)};
          pc_resp[lane*2+:2] <= `HIC_RESP_OKAY;
          pc_zero[lane] <= 1'b1;
          lane++;
        end else if (serve != SERVE_ZERO && !returned) begin
          rr_valid <= 1'b1;
          rr_slot <= 6'(entry.slot);
          rr_data <= data_of(entry.line);
          rr_resp <= (serve == SERVE_ERROR) ? `HIC_RESP_SLVERR : `HIC_RESP_OKAY;
          returned = 1'b1;
        end else begin
          continue;
        end
        slot_busy[entry.slot] = 1'b0;
        waiting.delete(index);
        index--;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Host bursts
  // ----------------------------------------------------------------------------
  // A burst is INCR within its page or WRAP, and now and then above
  // HOST_PAGES, which the port answers with DECERR on every beat and no
  // lookup.
  typedef struct {
    longint first_line;
    int len;
    bit wrap;
    bit decode_error;
    longint accepted_at;
  } burst_t;

  function automatic longint line_of(input burst_t burst, input int beat);
    longint mask = longint'(burst.len);
    if (!burst.wrap) return burst.first_line + beat;
    return (burst.first_line & ~mask) | ((burst.first_line + beat) & mask);
  endfunction

  burst_t expected[Ids][$];
  longint longest_pass = 0;

  // A line of a held page is looked up only after its release, and a later
  // burst of ID 0 only after every held page is released.
  function automatic void check_hazard_lookup(input longint line);
    int page;
    page = int'(line >> 6);
    if (page < HeldPages && hold_active[page])
      fail($sformatf("line %0h looked up while its page waits for a write", line));
    if (page >= HeldPages && page < HeldPages + FollowPages && hold_active[HeldPages-1])
      fail($sformatf("line %0h of ID 0 looked up ahead of an older burst of its ID", line));
  endfunction

  int accepted = 0;
  int answered = 0;
  int beats = 0;
  int expected_lookups = 0;

  // In the hazard test the first bursts are those of ID 0 and the rest use
  // the other IDs and pages above the held ones.
  task automatic drive_bursts(int count);
    for (int n = 0; n < count; n++) begin
      burst_t burst;
      int page;
      int start;
      int id;
      @(negedge clk);
      while ($urandom_range(3) == 0) @(negedge clk);
      burst.wrap = ($urandom_range(3) == 0);
      burst.len = burst.wrap ? (2 << $urandom_range(3)) - 1 : $urandom_range(max_len);
      burst.decode_error = ($urandom_range(39) == 0);
      page = burst.decode_error ? HostPages + $urandom_range(7) : $urandom_range(HostPages - 1);
      id = $urandom_range(Ids - 1);
      if (hazard_on && n < HeldPages + FollowPages) begin
        page = n;
        id = 0;
        burst.decode_error = 1'b0;
      end else if (hazard_on) begin
        page = burst.decode_error ? page : HeldPages + FollowPages +
            $urandom_range(HostPages - HeldPages - FollowPages - 1);
        id = 1 + $urandom_range(Ids - 2);
      end
      start = burst.wrap ? $urandom_range(63) : $urandom_range(63 - burst.len);
      burst.first_line = longint'(page) * 64 + start;
      s_arvalid = 1'b1;
      s_arid = `HIC_ID_W'(id);
      s_araddr = `HIC_ADDR_W'(burst.first_line) << 6;
      s_arlen = `HIC_LEN_W'(burst.len);
      s_arburst = burst.wrap ? `HIC_BURST_WRAP : `HIC_BURST_INCR;
      @(posedge clk);
      while (!s_arready && cycle - last_progress < StallCycles) @(posedge clk);
      if (!s_arready) begin
        fail($sformatf("watchdog: AR held off, %0d of %0d bursts accepted", accepted, count));
        s_arvalid = 1'b0;
        return;
      end
      burst.accepted_at = cycle;
      expected[s_arid].push_back(burst);
      if (!burst.decode_error) expected_lookups += burst.len + 1;
      accepted++;
      last_progress = cycle;
      @(negedge clk);
      s_arvalid = 1'b0;
    end
  endtask

  // ----------------------------------------------------------------------------
  // R channel checks
  // ----------------------------------------------------------------------------
  // Bursts of one ID return in AR order, the beats of a burst are not split
  // by another burst, and each beat carries its line's data and response.
  bit in_burst = 1'b0;
  int burst_id;
  int beat_index;
  burst_t current;

  always @(posedge clk) begin
    if (rst_n && s_rvalid && s_rready) begin
      longint line;
      bit last;
      serve_t serve;
      if (in_burst && s_rid != burst_id) begin
        fail($sformatf("beat of ID %0d inside a burst of ID %0d", s_rid, burst_id));
      end else if (!in_burst) begin
        if (s_rid >= Ids || expected[s_rid].size() == 0) begin
          fail($sformatf("beat of ID %0d with no burst outstanding", s_rid));
        end else begin
          current = expected[s_rid].pop_front();
          in_burst = 1'b1;
          burst_id = s_rid;
          beat_index = 0;
        end
      end
      if (in_burst) begin
        line = line_of(current, beat_index);
        last = (beat_index == current.len);
        serve = serve_of(line);
        if (s_rlast != last)
          fail($sformatf("ID %0d beat %0d of %0d: RLAST %0d", burst_id, beat_index,
                         current.len + 1, s_rlast));
        if (current.decode_error) begin
          if (s_rresp != `HIC_RESP_DECERR)
            fail($sformatf("ID %0d line %0h: RRESP %0d, expected DECERR", burst_id, line, s_rresp));
        end else if (serve == SERVE_ERROR) begin
          if (s_rresp != `HIC_RESP_SLVERR)
            fail($sformatf("ID %0d line %0h: RRESP %0d, expected SLVERR", burst_id, line, s_rresp));
        end else begin
          if (s_rresp != `HIC_RESP_OKAY)
            fail($sformatf("ID %0d line %0h: RRESP %0d, expected OKAY", burst_id, line, s_rresp));
          if (s_rdata != (serve == SERVE_ZERO ? '0 : data_of(line)))
            fail($sformatf("ID %0d line %0h beat %0d: wrong data", burst_id, line, beat_index));
        end
        beats++;
        beat_index++;
        last_progress = cycle;
        if (last) begin
          in_burst = 1'b0;
          answered++;
          if (hazard_on && burst_id != 0) begin
            if (cycle - current.accepted_at > longest_pass)
              longest_pass = cycle - current.accepted_at;
            if (cycle - current.accepted_at > PassBound)
              fail($sformatf("burst of ID %0d answered %0d cycles after its AR, bound %0d",
                             burst_id, cycle - current.accepted_at, PassBound));
          end
        end
      end
    end
  end

  // The held writes of the hazard test end one by one.
  task automatic release_holds();
    for (int page = 0; page < HeldPages; page++) begin
      while (cycle < ReleaseFirst + page * ReleaseStep) @(negedge clk);
      release_wr[page] = 1'b1;
      @(negedge clk);
      release_wr[page] = 1'b0;
      hold_active[page] = 1'b0;
      release_cycle[page] = cycle;
    end
  endtask

  // ----------------------------------------------------------------------------
  // Main
  // ----------------------------------------------------------------------------
  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    // long: INCR bursts of up to 64 lines, more than a reduced port has slots
    if (test_name == "long") begin
      bursts  = 400;
      max_len = 63;
    end else if (test_name == "hazard") begin
      // hazard: bursts pass others that wait for held writes
      bursts = 600;
      hazard_on = 1'b1;
      foreach (hold_active[page]) hold_active[page] = 1'b1;
      fork
        release_holds();
      join_none
    end else if (test_name != "random") begin
      fail($sformatf("unknown test %s", test_name));
    end
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    drive_bursts(bursts);
    while ((answered < accepted || !idle) && cycle - last_progress < StallCycles &&
           cycle < WatchdogCycles) @(posedge clk);
    if (answered != accepted) fail($sformatf("%0d of %0d bursts answered", answered, accepted));
    if (!idle) fail("port not idle after the last burst");
    if (lookups != expected_lookups)
      fail($sformatf("%0d lookups for %0d lines", lookups, expected_lookups));
    $display("MEASURE port_rd %s slots=%0d bursts=%0d beats=%0d cycles=%0d", test_name, SLOTS,
             accepted, beats, cycle);
    if (hazard_on) begin
      foreach (hold_active[page])
        if (hold_active[page]) fail($sformatf("page %0d never released", page));
      $display("MEASURE port_rd hazard longest_pass=%0d", longest_pass);
    end
    if (errors == 0) $display("PASS port_rd %s slots=%0d seed=%0d", test_name, SLOTS, seed);
    else $display("FAIL port_rd %s slots=%0d seed=%0d %0d errors", test_name, SLOTS, seed, errors);
    $finish;
  end

endmodule
