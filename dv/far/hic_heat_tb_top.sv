// ============================================================================
// hic_heat_tb_top.sv : heat sampling and sweep candidate testbench
// ============================================================================

`include "hic_defs.vh"

module hic_heat_tb_top;

  localparam int Lanes = `HIC_MC_BANKS;
  localparam int PageW = `HIC_PAGE_W;
  localparam int HostPages = 41;
  localparam int TableLines = (HostPages + 1) / 2;

  bit clk = 1'b0;
  bit rst_n = 1'b0;
  always #500 clk = !clk;

  string test_name;
  int seed;
  int errors = 0;
  longint cycle = 0;

  // ----------------------------------------------------------------------------
  // Design ports
  // ----------------------------------------------------------------------------
  logic [Lanes-1:0] hs_valid = '0;
  logic [Lanes*PageW-1:0] hs_page = '0;
  logic [Lanes-1:0] hot_valid = '0;
  logic [Lanes*PageW-1:0] hot_page = '0;
  logic [Lanes-1:0] ho_valid, ho_ready = '0;
  logic [Lanes*PageW-1:0] ho_page;
  logic sw_valid, sw_ready = 0;
  logic [33:0] sw_addr;
  logic [5:0] sw_src;
  logic swr_valid = 0;
  logic [5:0] swr_src = 0;
  logic [511:0] swr_data = '0;
  logic [1:0] swr_resp = 0;
  logic hc_demote_valid, hc_demote_ready = 0;
  logic [PageW-1:0] hc_demote_page;
  logic hc_promote_valid, hc_promote_ready = 0;
  logic [PageW-1:0] hc_promote_page;
  logic [7:0] pol_promote_th = 8'd20, pol_demote_th = 8'd10;
  logic [3:0] pol_sample_rate = 4'd0, pol_en = 4'hF;
  logic [31:0] epoch = 32'h0000_0105;
  logic epoch_tick = 0;
  logic cfg_enable = 0;
  logic [27:0] cfg_tt_base = 28'h123;
  logic [27:0] cfg_host_pages = HostPages;

  hic_heat #(
      .FAR_EN(1)
  ) u_heat (
      .clk             (clk),
      .rst_n           (rst_n),
      .hs_valid        (hs_valid),
      .hs_page         (hs_page),
      .hot_valid       (hot_valid),
      .hot_page        (hot_page),
      .ho_valid        (ho_valid),
      .ho_ready        (ho_ready),
      .ho_page         (ho_page),
      .sw_valid        (sw_valid),
      .sw_ready        (sw_ready),
      .sw_addr         (sw_addr),
      .sw_src          (sw_src),
      .swr_valid       (swr_valid),
      .swr_src         (swr_src),
      .swr_data        (swr_data),
      .swr_resp        (swr_resp),
      .hc_demote_valid (hc_demote_valid),
      .hc_demote_ready (hc_demote_ready),
      .hc_demote_page  (hc_demote_page),
      .hc_promote_valid(hc_promote_valid),
      .hc_promote_ready(hc_promote_ready),
      .hc_promote_page (hc_promote_page),
      .pol_promote_th  (pol_promote_th),
      .pol_demote_th   (pol_demote_th),
      .pol_sample_rate (pol_sample_rate),
      .pol_en          (pol_en),
      .epoch           (epoch),
      .epoch_tick      (epoch_tick),
      .cfg_enable      (cfg_enable),
      .cfg_tt_base     (cfg_tt_base),
      .cfg_host_pages  (cfg_host_pages)
  );

  task automatic fail(string message);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // ----------------------------------------------------------------------------
  // Translation entries, encoded as the Interface Specification, Section 4.2
  // ----------------------------------------------------------------------------
  function automatic logic [63:0] encode_word(logic [56:0] data);
    logic [63:0] word = '0;
    int data_bit = 0;
    for (int position = 1; position < 64; position++) begin
      if ((position & (position - 1)) != 0) begin
        word[position] = data[data_bit];
        data_bit++;
      end
    end
    for (int check = 0; check < 6; check++) begin
      logic parity = 1'b0;
      for (int position = 1; position < 64; position++) begin
        if ((position & (position - 1)) != 0 && position[check]) parity ^= word[position];
      end
      word[1<<check] = parity;
    end
    word[0] = ^word[63:1];
    return word;
  endfunction

  function automatic logic [255:0] encode_entry(logic [227:0] payload);
    logic [255:0] entry;
    for (int word = 0; word < 4; word++) begin
      logic [56:0] data = '0;
      for (int bit_index = 0; bit_index < 57; bit_index++) begin
        if (word * 57 + bit_index < 228) data[bit_index] = payload[word*57+bit_index];
      end
      entry[word*64+:64] = encode_word(data);
    end
    return entry;
  endfunction

  logic [255:0] table_entry[HostPages];
  bit expect_demote[HostPages];
  bit expect_promote[HostPages];
  int seen_demote[HostPages];
  int seen_promote[HostPages];
  bit bad_line[TableLines];

  // expected candidates, from the fields as written
  task automatic build_table(bit with_errors);
    for (int page = 0; page < HostPages; page++) begin
      logic [227:0] payload = '0;
      int state = $urandom_range(0, 4);
      int heat = $urandom_range(0, 60);
      int age = $urandom_range(0, 10);
      bit incomp = ($urandom_range(0, 3) == 0);
      int decayed = (age >= 8) ? 0 : (heat >> age);
      int flips = with_errors ? $urandom_range(0, 2) : 0;
      int flip_bit = $urandom_range(0, 63);
      payload[2:0] = state;
      payload[3] = incomp;
      payload[23:16] = heat;
      payload[31:24] = epoch[7:0] - age;
      payload[59:32] = $urandom;
      table_entry[page] = encode_entry(payload);
      // a single flip is corrected, a double flip in one word is skipped
      if (flips >= 1) table_entry[page][flip_bit] ^= 1'b1;
      if (flips == 2) table_entry[page][64+:64] ^= 64'h0000_0000_0003_0000;
      expect_demote[page] = (flips < 2) && (state == 1) && pol_en[0] &&
          (!incomp || pol_en[2]) && (decayed <= pol_demote_th);
      expect_promote[page] = (flips < 2) && (state == 3) && pol_en[3] &&
          (decayed >= pol_promote_th);
      seen_demote[page] = 0;
      seen_promote[page] = 0;
    end
    for (int line = 0; line < TableLines; line++) begin
      bad_line[line] = with_errors && ($urandom_range(0, 4) == 0);
      if (bad_line[line]) begin
        expect_demote[2*line]  = 1'b0;
        expect_promote[2*line] = 1'b0;
        if (2 * line + 1 < HostPages) begin
          expect_demote[2*line+1]  = 1'b0;
          expect_promote[2*line+1] = 1'b0;
        end
      end
    end
  endtask

  // ----------------------------------------------------------------------------
  // Metadata port model
  // ----------------------------------------------------------------------------
  typedef struct {
    int     line;
    int     source;
    longint due;
  } read_t;

  read_t reads[$];
  int reads_issued = 0;
  int reads_allowed = 0;

  // ----------------------------------------------------------------------------
  // Hot far pages, each offered once and spaced per lane
  // ----------------------------------------------------------------------------
  bit hot_on = 0;
  int hot_pct = 20;
  int hot_gap = 16;
  int hot_offered = 0;
  int hot_taken = 0;
  longint hot_outstanding[int];
  longint hot_lane_free[Lanes];

  // ----------------------------------------------------------------------------
  // Sampling statistics
  // ----------------------------------------------------------------------------
  int samples_offered = 0;
  int updates_taken = 0;
  bit exact_sampling = 0;
  logic [Lanes*PageW-1:0] hs_page_q;
  logic [Lanes-1:0] hs_valid_q = '0;
  bit sampling_on = 0;

  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      // ---- heat lanes
      for (int lane = 0; lane < Lanes; lane++) begin
        if (ho_valid[lane] && ho_ready[lane]) begin
          updates_taken++;
          if (ho_page[lane*PageW+:2] != lane[1:0]) fail("heat update on the wrong lane");
          if (exact_sampling && (!hs_valid_q[lane] ||
                                 ho_page[lane*PageW+:PageW] != hs_page_q[lane*PageW+:PageW]))
            fail($sformatf("lane %0d update is not the sample of the last cycle", lane));
        end
        if (hs_valid[lane]) samples_offered++;
      end
      hs_valid_q <= hs_valid;
      hs_page_q  <= hs_page;
      for (int lane = 0; lane < Lanes; lane++) begin
        hs_valid[lane] <= sampling_on;
        hs_page[lane*PageW+:PageW] <= {$urandom_range(0, HostPages / 4 - 1), lane[1:0]};
      end

      // ---- sweep reads
      if (sw_valid && sw_ready) begin
        automatic read_t  read;
        automatic longint offset = longint'(sw_addr) - longint'({cfg_tt_base, 6'd0});
        if (offset < 0 || offset >= TableLines)
          fail($sformatf("sweep address %h outside", sw_addr));
        if (offset != reads_issued % TableLines)
          fail($sformatf("sweep read %0d of line %0d", reads_issued, offset));
        read.line = int'(offset);
        read.source = sw_src;
        read.due = cycle + $urandom_range(2, 30);
        reads.push_back(read);
        reads_issued++;
      end
      sw_ready  <= (reads_issued < reads_allowed) && ($urandom_range(0, 99) < 60);

      swr_valid <= 1'b0;
      foreach (reads[index]) begin
        if (reads[index].due <= cycle && $urandom_range(0, 1) == 0) begin
          automatic int line = reads[index].line;
          swr_valid <= 1'b1;
          swr_src <= reads[index].source;
          swr_data[255:0] <= table_entry[2*line];
          swr_data[511:256] <= (2 * line + 1 < HostPages) ? table_entry[2*line+1] : {8{32'hDEAD_BEEF}};
          swr_resp <= bad_line[line] ? `HIC_RESP_SLVERR : `HIC_RESP_OKAY;
          reads.delete(index);
          break;
        end
      end

      // ---- candidates
      if (hc_demote_valid && hc_demote_ready) begin
        if (hc_demote_page >= HostPages) fail("demote page out of range");
        else seen_demote[hc_demote_page]++;
      end
      if (hc_promote_valid && hc_promote_ready) begin
        if (hc_promote_page >= HostPages) begin
          fail("promote page out of range");
        end else if (hot_outstanding.exists(hc_promote_page)) begin
          hot_outstanding.delete(hc_promote_page);
          hot_taken++;
        end else begin
          seen_promote[hc_promote_page]++;
        end
      end
      // ---- hot far pages
      for (int lane = 0; lane < Lanes; lane++) begin
        automatic int page = $urandom_range(0, HostPages / 4 - 1) * 4 + lane;
        hot_valid[lane] <= 1'b0;
        if (hot_on && page < HostPages && !hot_outstanding.exists(
                page
            ) && cycle >= hot_lane_free[lane] && $urandom_range(
                0, 99
            ) < hot_pct) begin
          hot_valid[lane] <= 1'b1;
          hot_page[lane*PageW+:PageW] <= page;
          hot_outstanding[page] = cycle;
          hot_offered++;
          hot_lane_free[lane] = cycle + hot_gap;
        end
      end

      hc_demote_ready <= ($urandom_range(0, 99) < 70);
      hc_promote_ready <= ($urandom_range(0, 99) < 70);
      ho_ready <= exact_sampling ? '1 : Lanes'($urandom);
    end
  end

  // ----------------------------------------------------------------------------
  // Test body
  // ----------------------------------------------------------------------------
  task automatic sweep_pass(bit with_errors);
    build_table(with_errors);
    reads_allowed = reads_issued + TableLines;
    wait (reads_issued == reads_allowed && reads.size() == 0);
    repeat (100) @(posedge clk);
    for (int page = 0; page < HostPages; page++) begin
      if (seen_demote[page] != int'(expect_demote[page]))
        fail($sformatf(
             "page %0d demote seen %0d expected %0d", page, seen_demote[page], expect_demote[page]
             ));
      if (seen_promote[page] != int'(expect_promote[page]))
        fail(
            $sformatf(
            "page %0d promote seen %0d expected %0d", page, seen_promote[page], expect_promote[page]
            ));
    end
  endtask

  task automatic sampling_run(int rate, int cycles);
    int  offered;
    int  taken;
    real ratio;
    real expected;
    pol_sample_rate = rate;
    exact_sampling = 1'b1;
    samples_offered = 0;
    updates_taken = 0;
    sampling_on = 1'b1;
    repeat (cycles) @(posedge clk);
    sampling_on = 1'b0;
    repeat (5) @(posedge clk);
    offered = samples_offered;
    taken = updates_taken;
    ratio = real'(taken) / real'(offered);
    expected = 1.0 / real'(1 << rate);
    if (ratio < expected * 0.85 || ratio > expected * 1.15)
      fail($sformatf("rate %0d sampled %0d of %0d", rate, taken, offered));
    exact_sampling = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "sweep";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    case (test_name)
      "sweep": begin
        cfg_enable = 1'b1;
        sweep_pass(0);
        pol_en = 4'b1001;
        pol_demote_th = 8'd3;
        sweep_pass(0);
        pol_en = 4'b0101;
        pol_demote_th = 8'd40;
        sweep_pass(1);
      end
      "disabled": begin
        cfg_enable = 1'b0;
        reads_allowed = TableLines;
        repeat (2000) @(posedge clk);
        if (reads_issued != 0) fail("sweep read while disabled");
        if (updates_taken != 0) fail("heat update while disabled");
        cfg_enable = 1'b1;
        reads_allowed = 0;
        sweep_pass(0);
      end
      "sampling": begin
        cfg_enable = 1'b1;
        sampling_run(0, 2000);
        sampling_run(2, 20000);
        sampling_run(4, 40000);
        exact_sampling = 1'b0;
        sampling_on = 1'b1;
        repeat (5000) @(posedge clk);
        sampling_on = 1'b0;
      end
      "reset": begin
        // reset in mid sweep with samples in flight, the model with it
        cfg_enable  = 1'b1;
        sampling_on = 1'b1;
        build_table(0);
        reads_allowed = reads_issued + TableLines / 2;
        wait (reads_issued == reads_allowed);
        @(posedge clk);
        rst_n <= 1'b0;
        @(posedge clk);
        reads.delete();
        reads_issued  = 0;
        reads_allowed = 0;
        sampling_on   = 1'b0;
        repeat (3) @(posedge clk);
        rst_n <= 1'b1;
        sweep_pass(0);
      end
      // Hot pages are offered at most once every hot_gap cycles per lane, so
      // none is replaced while it waits, and every one must reach the promote
      // queue. A sweep pass runs beside them, so both sources push.
      "hot": begin
        cfg_enable = 1'b1;
        pol_en = 4'b1000;
        hot_on = 1'b1;
        sweep_pass(0);
        repeat (3000) @(posedge clk);
        hot_on = 1'b0;
        repeat (200) @(posedge clk);
        if (hot_offered < 100) fail($sformatf("only %0d hot pages offered", hot_offered));
        if (hot_outstanding.size() != 0)
          fail($sformatf(
               "%0d of %0d hot pages never reached the promote queue",
               hot_outstanding.size(),
               hot_offered
               ));
        // with FAR_PROMOTE off a hot page is not queued
        pol_en = 4'b0001;
        hot_on = 1'b1;
        hot_taken = 0;
        repeat (500) @(posedge clk);
        hot_on = 1'b0;
        repeat (200) @(posedge clk);
        if (hot_taken != 0) fail($sformatf("%0d hot pages queued with FAR_PROMOTE off", hot_taken));
        hot_outstanding.delete();
      end
      default: fail("unknown test");
    endcase

    if (errors == 0) $display("PASS heat %s seed=%0d cycles=%0d", test_name, seed, cycle);
    else $display("FAIL heat %s seed=%0d %0d errors", test_name, seed, errors);
    $finish;
  end

  initial begin
    #(1000 * 400000);
    $display("FAIL heat %s seed=%0d time-out", test_name, seed);
    $finish;
  end

endmodule
