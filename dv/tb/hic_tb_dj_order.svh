// ============================================================================
// hic_tb_dj_order.svh : decompress-only reads of several lines
// ============================================================================

  localparam int DjOrderFirst = 9000;
  localparam int DjOrderPages = 8;
  localparam int DjOrderChunks = 5;
  localparam int DjOrderId = 8'h5A;
  localparam int DjOrderEarlyReads = 8;
  localparam int DjOrderNearPage = 300;

  int dj_order_length[DjOrderPages];

  // --------------------------------------------------------------------------
  // Bring-up with no frame free
  // --------------------------------------------------------------------------
  // Promotion keeps its reset enable and threshold, so each read would
  // promote if a frame were free. Every frame of the frame pool holds a near
  // page and demotion is off, so the reads stay decompress-only (HIC-PG-04).
  // An early bring-up does not wait after the enable. It sends eight
  // single-line reads of near pages on port 0 and returns once they are
  // answered, a few hundred cycles after the enable.
  task dj_order_bringup(bit early);
    int filled;
    program_geometry();
    preload_standard();
    for (int i = 0; i < DjOrderPages; i++) begin
      dj_order_length[i] = ref_load_page(DjOrderFirst + i, ST_COMP, CONTENT_CHUNKS, DjOrderChunks,
                                         -1);
      if (dj_order_length[i] <= 0) begin
        tb_fail($sformatf("no block of %0d chunks was made for page %0d", DjOrderChunks,
                          DjOrderFirst + i));
        end_test();
      end
    end

    // every near frame in use
    filled = 0;
    for (int page = NEAR_PAGES; page < HOST_PAGES && ref_free_frames() > 0; page++) begin
      if (page >= DjOrderFirst && page < DjOrderFirst + DjOrderPages) continue;
      if (ref_load_page(page, ST_NEAR, CONTENT_PATTERN, 0, -1) < 0) break;
      filled++;
    end
    if (ref_free_frames() != 0) begin
      tb_fail($sformatf("%0d frames still free after %0d more near pages", ref_free_frames(),
                        filled));
      end_test();
    end
    $display("INFO %0d more near pages fill every frame", filled);
    ref_load_bitmaps();
    apb_write(`HIC_REG_CTRL, 32'h1);
    if (early) begin
      for (int i = 0; i < DjOrderEarlyReads; i++)
        push_read(0, i, longint'(DjOrderNearPage + i) * 4096, 0);
      wait_idle();
    end else begin
      wait_status_idle();
      wait_cycles(1000);
    end
  endtask

  // --------------------------------------------------------------------------
  // One read on an idle block
  // --------------------------------------------------------------------------
  // The block takes ceil(length / 64) chunk lines, each read once by the one
  // job that serves every line of the read, or twice for a malformed block
  // because the job reads the chunks once more (HIC-MIG-08). Lines past the
  // block in its last chunk are not read. A malformed read answers SLVERR
  // for every line, since the faulty first sequence completes no line, and
  // writes one MALFORMED record of reason 1 (HIC-MIG-10, HIC-ERR-04). With
  // warm set, a read of line 63 first brings the page's entry into the
  // metadata cache, so the lines of the measured read hit instead of waiting
  // for one fill.
  task dj_order_case(string label, int index, int len, bit [1:0] burst, bit malformed,
                     bit warm);
    int page;
    int lines;
    int attempts;
    int reads;
    int expected_reads;
    int records;
    int slot;
    int count;
    int wrong;
    longint unsigned line;
    longint unsigned beats_before;
    longint unsigned slverr_before;
    longint unsigned beats;
    longint unsigned slverr;
    bit [31:0] log_before;
    bit [31:0] log_after;
    bit [31:0] word[4];
    bit slverr_apb;

    page = DjOrderFirst + index;
    lines = (dj_order_length[index] + 63) / 64;
    attempts = malformed ? 2 : 1;
    expected_reads = lines * attempts;
    checkpoint($sformatf("the %s read", label));
    if (warm) begin
      push_read(1, DjOrderId, longint'(page) * 4096 + 64 * 63, 0);
      wait_idle();
      wait_status_idle();
    end
    if (malformed) corrupt_block(page);
    read_elog_status(log_before);
    beats_before = r_count_by_id[0][DjOrderId];
    slverr_before = r_slverr_by_id[0][DjOrderId];
    dram_read_count.delete();
    dram_read_count_on = 1'b1;
    push_read(0, DjOrderId, longint'(page) * 4096, len, burst);
    wait_idle();
    wait_status_idle();
    wait_cycles(16);
    dram_read_count_on = 1'b0;

    // beats and responses
    beats = r_count_by_id[0][DjOrderId] - beats_before;
    slverr = r_slverr_by_id[0][DjOrderId] - slverr_before;
    if (beats != longint'(len + 1))
      tb_fail($sformatf("%s: %0d R beats for a read of %0d lines", label, beats, len + 1));
    if (slverr != (malformed ? longint'(len + 1) : 0))
      tb_fail($sformatf("%s: %0d of %0d lines answered SLVERR, expected %0d", label, slverr,
                        beats, malformed ? len + 1 : 0));

    // chunk line reads of the page
    reads = 0;
    wrong = 0;
    for (int k = 0; k < (dj_order_length[index] + 511) / 512; k++) begin
      slot = ref_table_slot(page, k);
      for (int n = 0; n < 8; n++) begin
        line = chunk_line(slot) + longint'(n);
        count = dram_read_count.exists(line) ? int'(dram_read_count[line]) : 0;
        reads += count;
        if (count != (8 * k + n < lines ? attempts : 0)) begin
          if (wrong == 0)
            tb_fail($sformatf("%s: chunk line %0d of page %0d (%09x) read %0d times, expected %0d",
                              label, 8 * k + n, page, line, count,
                              8 * k + n < lines ? attempts : 0));
          wrong++;
        end
      end
    end
    if (wrong > 1)
      tb_fail($sformatf("%s: %0d chunk lines of page %0d read a wrong number of times", label,
                        wrong, page));

    // error log
    read_elog_status(log_after);
    records = int'(log_after[4:0]) + int'(log_after[31:16]) - int'(log_before[4:0]) -
        int'(log_before[31:16]);
    for (int i = 0; i < int'(log_after[4:0]); i++) begin
      for (int k = 0; k < 4; k++)
        apb_read_raw(12'(`HIC_REG_ELOG_DATA0 + 4 * k), word[k], slverr_apb);
      if (word[0][7:0] != `HIC_EC_MALFORMED || {word[2][7:0], word[1]} != 40'(page) << 12 ||
          word[2][10:8] != 3'd1)
        tb_fail($sformatf("%s: record code %02x addr %02x%08x info %06x, expected %s %0d", label,
                          word[0][7:0], word[2][7:0], word[1], word[2][31:8],
                          "MALFORMED reason 1 for page", page));
      void'(ref_elog_record(word[0], word[1], word[2], word[3], cycle));
      apb_write(`HIC_REG_ELOG_POP, 32'h1);
    end

    $display("INFO %s of page %0d (block %0d bytes, %0d lines): %0d %s %0d, %s %0d",
             label, page, dj_order_length[index], lines, reads, "chunk line reads, expected",
             expected_reads, "error log records", records);
    $display("MEASURE dj_order_line_reads_%s=%0d", label, reads);
    $display("MEASURE dj_order_line_reads_%s_expected=%0d", label, expected_reads);
    $display("MEASURE dj_order_records_%s=%0d", label, records);
    if (reads != expected_reads)
      tb_fail($sformatf("%s: %0d chunk line reads of page %0d, expected %0d", label, reads, page,
                        expected_reads));
    if (records != (malformed ? 1 : 0))
      tb_fail($sformatf("%s: %0d error log records, expected %0d", label, records,
                        malformed ? 1 : 0));
    expect_tiers(page, 1, M_COMP);
  endtask

  // The late reads run on one block long after its enable, each page read
  // once with its entry missing and once with it cached. Each early read has
  // a block of its own, brought up again after a reset, because only the
  // first read after an early bring-up meets it.
  task test_dj_read_order();
    set_backpressure(100, 100, 20, 60);
    dj_order_bringup(1'b0);
    for (int warm = 0; warm < 2; warm++) begin
      dj_order_case(warm ? "incr_warm" : "incr", 4 * warm, 63, BURST_INCR, 1'b0, warm[0]);
      dj_order_case(warm ? "wrap_warm" : "wrap", 4 * warm + 1, 15, BURST_WRAP, 1'b0, warm[0]);
      dj_order_case(warm ? "incr_malformed_warm" : "incr_malformed", 4 * warm + 2, 63, BURST_INCR,
                    1'b1, warm[0]);
      dj_order_case(warm ? "wrap_malformed_warm" : "wrap_malformed", 4 * warm + 3, 15, BURST_WRAP,
                    1'b1, warm[0]);
    end
    finish_full();

    for (int kind = 0; kind < 4; kind++) begin
      reset_block(10);
      epoch_now = EPOCH_CYCLES_RESET;
      policy_en_now = 2;
      dj_order_bringup(1'b1);
      case (kind)
        0: dj_order_case("incr_early", 0, 63, BURST_INCR, 1'b0, 1'b0);
        1: dj_order_case("wrap_early", 1, 15, BURST_WRAP, 1'b0, 1'b0);
        2: dj_order_case("incr_malformed_early", 2, 63, BURST_INCR, 1'b1, 1'b0);
        default: dj_order_case("wrap_malformed_early", 3, 15, BURST_WRAP, 1'b1, 1'b0);
      endcase
      finish_full();
    end
  endtask
