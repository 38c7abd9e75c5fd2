// ============================================================================
// hic_port_wr_tb.sv : host write channel unit testbench
// ============================================================================

`include "hic_defs.vh"

module hic_port_wr_tb #(
    parameter int SLOTS = `HIC_WR_SLOTS
);

  localparam int Port = 0;
  localparam int HostPages = 64;
  localparam int Ids = 4;
  localparam int MaxDelay = 40;
  localparam int Lanes = 4;
  localparam int DataW = `HIC_DATA_W;
  localparam int StrbW = `HIC_STRB_W;
  localparam int LineW = `HIC_LINE_W;
  localparam int TagW = `HIC_TAG_W;
  localparam int WaitWrW = 2 * SLOTS;
  localparam int WaitRdW = 2 * `HIC_RD_SLOTS;
  localparam int WatchdogCycles = 1_000_000;
  localparam int StallCycles = 20_000;

  // hazard: single-line bursts of ID 0 wait for older writes to pages 0 to
  // HeldPages-1, and bursts of the other IDs must pass them. A waiting burst
  // keeps its buffered lines, so the held bursts are kept short.
  localparam int HeldPages = 4;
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
  logic [`HIC_ID_W-1:0] s_awid = '0;
  logic [`HIC_ADDR_W-1:0] s_awaddr = '0;
  logic [`HIC_LEN_W-1:0] s_awlen = '0;
  logic [2:0] s_awsize = `HIC_SIZE_LINE;
  logic [1:0] s_awburst = `HIC_BURST_INCR;
  logic s_awvalid = 1'b0;
  wire s_awready;
  logic [DataW-1:0] s_wdata = '0;
  logic [StrbW-1:0] s_wstrb = '0;
  logic s_wvalid = 1'b0;
  wire s_wready;
  wire [`HIC_ID_W-1:0] s_bid;
  wire [1:0] s_bresp;
  wire s_bvalid;
  logic s_bready = 1'b0;
  wire lq_valid;
  logic lq_ready = 1'b0;
  wire [LineW-1:0] lq_line;
  wire [TagW-1:0] lq_tag;
  wire lq_full;
  logic [Lanes-1:0] pc_valid = '0;
  logic [Lanes*TagW-1:0] pc_tag = '0;
  logic [Lanes*2-1:0] pc_resp = '0;
  logic br_valid = 1'b0;
  logic [`HIC_WSLOT_W-1:0] br_slot = '0;
  logic [1:0] br_resp = '0;
  logic wd_req;
  logic [`HIC_WSLOT_W-1:0] wd_slot;
  wire [DataW-1:0] wd_data;
  wire [StrbW-1:0] wd_strb;
  wire idle;
  logic [WaitWrW-1:0] haz_wait_wr;
  logic [WaitWrW-1:0] release_wr = '0;
  bit hazard_on = 1'b0;
  bit hold_active[HeldPages];

  // A burst to a held page waits for the write entry of that page.
  always_comb begin
    int page;
    page = int'(s_awaddr[`HIC_ADDR_W-1:12]);
    haz_wait_wr = '0;
    if (hazard_on && page < HeldPages && hold_active[page]) haz_wait_wr[page] = 1'b1;
  end

  hic_port_wr #(
      .PORT (Port),
      .SLOTS(SLOTS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_enable    (1'b1),
      .cfg_host_pages(`HIC_PAGE_W'(HostPages)),
      .s_awid        (s_awid),
      .s_awaddr      (s_awaddr),
      .s_awlen       (s_awlen),
      .s_awsize      (s_awsize),
      .s_awburst     (s_awburst),
      .s_awvalid     (s_awvalid),
      .s_awready     (s_awready),
      .s_wdata       (s_wdata),
      .s_wstrb       (s_wstrb),
      .s_wvalid      (s_wvalid),
      .s_wready      (s_wready),
      .s_bid         (s_bid),
      .s_bresp       (s_bresp),
      .s_bvalid      (s_bvalid),
      .s_bready      (s_bready),
      .haz_insert    (),
      .haz_index     (),
      .haz_key       (),
      .haz_low       (),
      .haz_high      (),
      .haz_wait_wr   (haz_wait_wr),
      .haz_wait_rd   (WaitRdW'(0)),
      .release_wr    (release_wr),
      .release_rd    (WaitRdW'(0)),
      .haz_release   (),
      .lq_valid      (lq_valid),
      .lq_ready      (lq_ready),
      .lq_line       (lq_line),
      .lq_tag        (lq_tag),
      .lq_full       (lq_full),
      .pc_valid      (pc_valid),
      .pc_tag        (pc_tag),
      .pc_resp       (pc_resp),
      .br_valid      (br_valid),
      .br_slot       (br_slot),
      .br_resp       (br_resp),
      .fb_valid      (1'b0),
      .fb_slot       ('0),
      .fb_failed     (1'b0),
      .wd_req        (wd_req),
      .wd_slot       (wd_slot),
      .wd_data       (wd_data),
      .wd_strb       (wd_strb),
      .id_slot       ('0),
      .id_value      (),
      .err_valid     (),
      .err_rec       (),
      .err_taken     (1'b1),
      .line_err_valid(),
      .line_err_rec  (),
      .ev_lines      (),
      .ev_error      (),
      .idle          (idle)
  );

  // ----------------------------------------------------------------------------
  // Beat contents
  // ----------------------------------------------------------------------------
  // Every beat carries its own line address and a running number, and its
  // strobes are all set or all but the lowest, so the data read for a
  // presented line shows which beat it is.
  int beat_serial = 0;

  function automatic logic [DataW-1:0] beat_data(input longint line, input int serial);
    return {DataW / 64{32'(serial), 32'(line)}};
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
  bit slot_busy[SLOTS];
  bit full_of_slot[SLOTS];
  int lookups = 0;
  bit read_pending = 1'b0;
  longint read_line;
  bit read_full;

  // A line of a held page is looked up only after its release.
  function automatic void check_hazard_lookup(input longint line);
    int page;
    page = int'(line >> 6);
    if (page < HeldPages && hold_active[page])
      fail($sformatf("line %0h looked up while its page waits for an older write", line));
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      waiting.delete();
      foreach (slot_busy[slot]) slot_busy[slot] = 1'b0;
    end else begin
      // the data of the line looked up in the cycle before
      if (read_pending) begin
        if (wd_data[31:0] != 32'(read_line))
          fail($sformatf("line %0h presented with the data of line %0h", read_line,
                         wd_data[31:0]));
        if ((&wd_strb) != read_full)
          fail($sformatf("line %0h: lq_full %0d, strobes %0h", read_line, read_full, wd_strb));
      end
      read_pending = 1'b0;
      if (lq_valid && lq_ready) begin
        lookup_t entry;
        entry.slot = int'(lq_tag[`HIC_WSLOT_W-1:0]);
        entry.line = longint'(lq_line);
        entry.due = cycle + $urandom_range(1, MaxDelay);
        if (lq_tag[`HIC_TAG_PORT] != Port[0] || !lq_tag[`HIC_TAG_WRITE])
          fail($sformatf("lookup tag %02x", lq_tag));
        if (slot_busy[entry.slot]) fail($sformatf("slot %0d looked up twice", entry.slot));
        if (hazard_on) check_hazard_lookup(entry.line);
        slot_busy[entry.slot] = 1'b1;
        waiting.push_back(entry);
        lookups++;
        read_pending = 1'b1;
        read_line = entry.line;
        read_full = lq_full;
      end
    end
  end

  // The write buffer is read at the lookup, as the downstream write would.
  always_comb begin
    wd_req  = lq_valid && lq_ready;
    wd_slot = lq_tag[`HIC_WSLOT_W-1:0];
  end

  // At most one write response and four completions a cycle
  always @(negedge clk) begin
    int lane;
    bit returned;
    lookup_t entry;
    lane = 0;
    returned = 1'b0;
    br_valid <= 1'b0;
    pc_valid <= '0;
    lq_ready <= rst_n && ($urandom_range(9) < 7);
    s_bready <= rst_n && ($urandom_range(9) < 8);
    if (rst_n) begin
      for (int index = 0; index < waiting.size(); index++) begin
        entry = waiting[index];
        if (entry.due > cycle) continue;
        if (entry.line[0] && lane < Lanes) begin
          pc_valid[lane] <= 1'b1;
          pc_tag[lane*TagW+:TagW] <= {Port[0], 1'b1, 6'(entry.slot)};
          pc_resp[lane*2+:2] <= `HIC_RESP_OKAY;
          lane++;
        end else if (!entry.line[0] && !returned) begin
          br_valid <= 1'b1;
          br_slot <= `HIC_WSLOT_W'(entry.slot);
          br_resp <= `HIC_RESP_OKAY;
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
  typedef struct {
    longint first_line;
    int len;
    bit wrap;
    longint accepted_at;
  } burst_t;

  function automatic longint line_of(input burst_t burst, input int beat);
    longint mask = longint'(burst.len);
    if (!burst.wrap) return burst.first_line + beat;
    return (burst.first_line & ~mask) | ((burst.first_line + beat) & mask);
  endfunction

  burst_t expected[Ids][$];
  burst_t data_order[$];
  int accepted = 0;
  int answered = 0;
  int expected_lookups = 0;
  longint longest_pass = 0;

  // In the hazard test the first bursts are those of ID 0 to the held
  // pages, and the rest use the other IDs and the pages above.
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
      page = $urandom_range(HostPages - 1);
      id = $urandom_range(Ids - 1);
      if (hazard_on && n < HeldPages) begin
        page = n;
        id = 0;
        burst.wrap = 1'b0;
        burst.len = 0;
      end else if (hazard_on) begin
        page = HeldPages + $urandom_range(HostPages - HeldPages - 1);
        id = 1 + $urandom_range(Ids - 2);
      end
      start = burst.wrap ? $urandom_range(63) : $urandom_range(63 - burst.len);
      burst.first_line = longint'(page) * 64 + start;
      s_awvalid = 1'b1;
      s_awid = `HIC_ID_W'(id);
      s_awaddr = `HIC_ADDR_W'(burst.first_line) << 6;
      s_awlen = `HIC_LEN_W'(burst.len);
      s_awburst = burst.wrap ? `HIC_BURST_WRAP : `HIC_BURST_INCR;
      @(posedge clk);
      while (!s_awready && cycle - last_progress < StallCycles) @(posedge clk);
      if (!s_awready) begin
        fail($sformatf("watchdog: AW held off, %0d of %0d bursts accepted", accepted, count));
        s_awvalid = 1'b0;
        return;
      end
      burst.accepted_at = cycle;
      expected[s_awid].push_back(burst);
      data_order.push_back(burst);
      expected_lookups += burst.len + 1;
      accepted++;
      last_progress = cycle;
      @(negedge clk);
      s_awvalid = 1'b0;
    end
  endtask

  // W beats follow the AW order.
  task automatic drive_data(int count);
    for (int n = 0; n < count; n++) begin
      burst_t burst;
      while (data_order.size() == 0) @(negedge clk);
      burst = data_order.pop_front();
      for (int beat = 0; beat <= burst.len; beat++) begin
        @(negedge clk);
        while ($urandom_range(3) == 0) @(negedge clk);
        s_wvalid = 1'b1;
        s_wdata = beat_data(line_of(burst, beat), beat_serial++);
        s_wstrb = ($urandom_range(1) == 0) ? '1 : {{(StrbW - 1) {1'b1}}, 1'b0};
        @(posedge clk);
        while (!s_wready && cycle - last_progress < StallCycles) @(posedge clk);
        if (!s_wready) begin
          fail("watchdog: W held off");
          s_wvalid = 1'b0;
          return;
        end
        @(negedge clk);
        s_wvalid = 1'b0;
      end
    end
  endtask

  // ----------------------------------------------------------------------------
  // B channel checks
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (rst_n && s_bvalid && s_bready) begin
      burst_t current;
      if (s_bid >= Ids || expected[s_bid].size() == 0) begin
        fail($sformatf("B of ID %0d with no burst outstanding", s_bid));
      end else begin
        current = expected[s_bid].pop_front();
        if (s_bresp != `HIC_RESP_OKAY) fail($sformatf("ID %0d: BRESP %0d", s_bid, s_bresp));
        answered++;
        last_progress = cycle;
        if (hazard_on && s_bid != 0) begin
          if (cycle - current.accepted_at > longest_pass)
            longest_pass = cycle - current.accepted_at;
          if (cycle - current.accepted_at > PassBound)
            fail($sformatf("burst of ID %0d answered %0d cycles after its AW, bound %0d", s_bid,
                           cycle - current.accepted_at, PassBound));
        end
      end
    end
  end

  // The older writes of the hazard test end one by one.
  task automatic release_holds();
    for (int page = 0; page < HeldPages; page++) begin
      while (cycle < ReleaseFirst + page * ReleaseStep) @(negedge clk);
      release_wr[page] = 1'b1;
      @(negedge clk);
      release_wr[page] = 1'b0;
      hold_active[page] = 1'b0;
    end
  endtask

  // ----------------------------------------------------------------------------
  // Main
  // ----------------------------------------------------------------------------
  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    if (test_name == "hazard") begin
      // hazard: bursts pass others that wait for older writes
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
    fork
      drive_bursts(bursts);
      drive_data(bursts);
    join
    while ((answered < accepted || !idle) && cycle - last_progress < StallCycles &&
           cycle < WatchdogCycles) @(posedge clk);
    if (answered != accepted) fail($sformatf("%0d of %0d bursts answered", answered, accepted));
    if (!idle) fail("port not idle after the last burst");
    if (lookups != expected_lookups)
      fail($sformatf("%0d lookups for %0d lines", lookups, expected_lookups));
    if (hazard_on) begin
      foreach (hold_active[page])
        if (hold_active[page]) fail($sformatf("page %0d never released", page));
      $display("MEASURE port_wr hazard longest_pass=%0d", longest_pass);
    end
    $display("MEASURE port_wr %s slots=%0d bursts=%0d cycles=%0d", test_name, SLOTS, accepted,
             cycle);
    if (errors == 0) $display("PASS port_wr %s slots=%0d seed=%0d", test_name, SLOTS, seed);
    else $display("FAIL port_wr %s slots=%0d seed=%0d %0d errors", test_name, SLOTS, seed, errors);
    $finish;
  end

endmodule
