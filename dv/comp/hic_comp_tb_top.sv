// ============================================================================
// hic_comp_tb_top.sv : compressor unit testbench
// ============================================================================

`include "hic_defs.vh"

module hic_comp_tb_top #(
    parameter int ENGINES = 4
);

  // --------------------------------------------------------------------------
  // Constants and DPI
  // --------------------------------------------------------------------------
  localparam int PageBytes = 4096;
  localparam int BlockBytes = 8192;
  localparam int BlockMax = `HIC_BLOCK_MAX;
  localparam int Contexts = 32;
  localparam int PageLines = 64;
  localparam int IncompLines = BlockMax / 64;

  // An engine takes a page every 512 cycles plus its turnaround. A waiting
  // start is taken 20 cycles after the last input line of the job on its
  // input side, or 1 cycle after the status of its other job, whichever is
  // later.
  localparam int TurnaroundCycles = 6;
  localparam int PageCycles = 512 + TurnaroundCycles;
  localparam int LastLineCycles = 20;
  localparam int StatusCycles = 1;

  localparam int KindZero = 0;
  localparam int KindRandom = 1;
  localparam int KindText = 2;
  localparam int KindZeroHeavy = 3;
  localparam int KindOneByte = 4;
  localparam int KindRuns = 5;
  localparam int KindLibrary = 6;
  localparam int Kinds = 7;

  typedef byte unsigned page_t[PageBytes];
  typedef byte unsigned block_t[BlockBytes];

  import "DPI-C" function int hic_comp_tb_expect(
    input  byte unsigned page [ PageBytes],
    output byte unsigned block[BlockBytes]
  );
  import "DPI-C" function int hic_comp_tb_decode(
    input byte unsigned block[BlockBytes],
    input int length,
    output byte unsigned page[PageBytes]
  );
  import "DPI-C" function int hic_comp_tb_liblz4_length(input byte unsigned page[PageBytes]);
  import "DPI-C" function void hic_comp_tb_page(
    input int kind,
    input int seed,
    output byte unsigned page[PageBytes]
  );
  import "DPI-C" function int hic_comp_tb_search(
    input int target,
    input int seed,
    output byte unsigned page[PageBytes]
  );
  import "DPI-C" function int hic_comp_corpus_build(
    input string list,
    input int seed
  );
  import "DPI-C" function int hic_comp_corpus_page(
    input int index,
    output byte unsigned page[PageBytes]
  );

  // --------------------------------------------------------------------------
  // Clock, reset and unit
  // --------------------------------------------------------------------------
  bit clk = 1'b0;
  always #1500 clk = ~clk;

  logic                        rst_n;
  logic                        cj_valid;
  logic                        cj_ready;
  logic [                 4:0] cj_ctx;
  logic                        ci_valid;
  logic                        ci_ready;
  logic [                 4:0] ci_ctx;
  logic [               511:0] ci_data;
  logic                        co_valid;
  logic                        co_ready;
  logic [                 4:0] co_ctx;
  logic [                 5:0] co_index;
  logic [               511:0] co_data;
  logic                        cs_valid;
  logic [                 4:0] cs_ctx;
  logic [       `HIC_CS_W-1:0] cs_status;
  logic [`HIC_BLOCK_LEN_W-1:0] cs_length;
  logic                        cx_valid;
  logic [                 4:0] cx_ctx;

  hic_comp #(
      .ENGINES(ENGINES)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .cj_valid (cj_valid),
      .cj_ready (cj_ready),
      .cj_ctx   (cj_ctx),
      .ci_valid (ci_valid),
      .ci_ready (ci_ready),
      .ci_ctx   (ci_ctx),
      .ci_data  (ci_data),
      .co_valid (co_valid),
      .co_ready (co_ready),
      .co_ctx   (co_ctx),
      .co_index (co_index),
      .co_data  (co_data),
      .cs_valid (cs_valid),
      .cs_ctx   (cs_ctx),
      .cs_status(cs_status),
      .cs_length(cs_length),
      .cx_valid (cx_valid),
      .cx_ctx   (cx_ctx)
  );

  // --------------------------------------------------------------------------
  // Test state
  // --------------------------------------------------------------------------
  string  test_name;
  int     seed;
  int     errors;
  longint cycle;

  // pending pages, in order
  page_t  pending_page       [       $];
  int     pending_class      [       $];

  // jobs by context
  page_t  job_page           [Contexts];
  block_t job_block          [Contexts];
  bit     job_busy           [Contexts];
  bit     job_started        [Contexts];
  bit     job_cancelled      [Contexts];
  int     job_class          [Contexts];
  int     job_lines_in       [Contexts];
  int     job_lines_out      [Contexts];
  longint job_start_cycle    [Contexts];

  // knobs
  int     ready_percent;
  int     input_percent;
  int     cancel_permille;
  int     max_jobs;

  // results
  int     jobs_done;
  int     jobs_cancelled;
  int     busy_now;
  int     busy_peak;
  int     status_count       [       4];
  longint class_cycles       [   Kinds];
  int     class_jobs         [   Kinds];
  longint design_chunks;
  longint liblz4_chunks;
  bit     measure_ratio;
  int     length_seen_3584;
  int     length_seen_3585;

  // restarts of a full engine, checked with one engine only
  longint job_last_line_cycle[Contexts];
  int     front_ctx;
  int     back_ctx;
  longint back_status_cycle;
  bit     start_blocked;
  int     restart_checks;
  int     restart_slow;
  longint restart_worst;

  // job start times of a rate run
  longint rate_start_cycle   [       $];

  function automatic int chunks_of(int length);
    if (length == 0) return 0;
    if (length > BlockMax) return 8;
    return (length + 511) / 512;
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR %s cycle=%0d %s", test_name, cycle, message);
  endtask

  // A failing page can be written out and run again alone with +page=
  task automatic dump_page(int ctx);
    string path;
    int    file;
    if (!$value$plusargs("dump=%s", path)) return;
    file = $fopen(path, "w");
    for (int i = 0; i < PageBytes; i++) $fwrite(file, "%02x\n", job_page[ctx][i]);
    $fclose(file);
  endtask

  // --------------------------------------------------------------------------
  // Job checks
  // --------------------------------------------------------------------------
  task automatic check_job(int ctx, int status, int length);
    block_t expected;
    page_t  decoded;
    int     expected_length;
    int     decoded_length;
    int     lines;
    int     design_length;
    int     liblz4_length;

    int     errors_before = errors;

    expected_length = hic_comp_tb_expect(job_page[ctx], expected);
    if (expected_length == BlockMax) length_seen_3584++;
    if (expected_length == BlockMax + 1) length_seen_3585++;
    if (expected_length == 0) begin
      if (status != 32'(`HIC_CS_ZERO))
        fail($sformatf("ctx %0d zero page ended with status %0d", ctx, status));
      if (job_lines_out[ctx] != 0)
        fail($sformatf("ctx %0d zero page sent %0d lines", ctx, job_lines_out[ctx]));
      design_length = 0;
    end else if (expected_length <= BlockMax) begin
      lines = (expected_length + 63) / 64;
      if (status != 32'(`HIC_CS_BLOCK) || length != expected_length)
        fail($sformatf(
             "ctx %0d status %0d length %0d, model predicts a block of %0d",
             ctx,
             status,
             length,
             expected_length
             ));
      if (job_lines_out[ctx] != lines)
        fail($sformatf("ctx %0d sent %0d lines, block needs %0d", ctx, job_lines_out[ctx], lines));
      for (int i = 0; i < expected_length; i++) begin
        if (job_block[ctx][i] != expected[i]) begin
          fail($sformatf(
               "ctx %0d block byte %0d is %02x, model predicts %02x",
               ctx,
               i,
               job_block[ctx][i],
               expected[i]
               ));
          break;
        end
      end
      decoded_length = hic_comp_tb_decode(job_block[ctx], length, decoded);
      if (decoded_length != PageBytes) begin
        fail($sformatf("ctx %0d liblz4 decodes %0d bytes from the block", ctx, decoded_length));
      end else begin
        for (int i = 0; i < PageBytes; i++) begin
          if (decoded[i] != job_page[ctx][i]) begin
            fail($sformatf("ctx %0d liblz4 output byte %0d differs from the page", ctx, i));
            break;
          end
        end
      end
      design_length = length;
    end else begin
      if (status != 32'(`HIC_CS_INCOMP))
        fail($sformatf(
             "ctx %0d status %0d, model predicts %0d bytes (incompressible)",
             ctx,
             status,
             expected_length
             ));
      if (job_lines_out[ctx] != IncompLines)
        fail($sformatf("ctx %0d incompressible job sent %0d lines", ctx, job_lines_out[ctx]));
      for (int i = 0; i < BlockMax; i++) begin
        if (job_block[ctx][i] != expected[i]) begin
          fail($sformatf("ctx %0d incompressible prefix byte %0d differs", ctx, i));
          break;
        end
      end
      design_length = BlockMax + 1;
    end
    if (errors != errors_before) dump_page(ctx);
    if (measure_ratio) begin
      liblz4_length = (expected_length == 0) ? 0 : hic_comp_tb_liblz4_length(job_page[ctx]);
      design_chunks += chunks_of(design_length);
      liblz4_chunks += chunks_of(liblz4_length);
    end
  endtask

  // --------------------------------------------------------------------------
  // Driver and monitors
  // --------------------------------------------------------------------------
  int next_input_ctx;

  function automatic int free_context();
    for (int i = 0; i < Contexts; i++) begin
      int ctx = (i + 7 * jobs_done) % Contexts;
      if (!job_busy[ctx]) return ctx;
    end
    return -1;
  endfunction

  function automatic int input_candidate();
    for (int i = 0; i < Contexts; i++) begin
      int ctx = (next_input_ctx + i) % Contexts;
      if (job_busy[ctx] && job_started[ctx] && !job_cancelled[ctx] && job_lines_in[ctx] < PageLines)
        return ctx;
    end
    return -1;
  endfunction

  function automatic logic [511:0] page_line(int ctx, int line);
    logic [511:0] data;
    for (int i = 0; i < 64; i++) data[i*8+:8] = job_page[ctx][line*64+i];
    return data;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      int ctx;

      // observed handshakes
      if (cj_valid && cj_ready) begin
        job_started[cj_ctx] = 1'b1;
        job_start_cycle[cj_ctx] = cycle;
        rate_start_cycle.push_back(cycle);
      end
      if (ci_valid && ci_ready) begin
        job_lines_in[ci_ctx]++;
        if (job_lines_in[ci_ctx] == PageLines) job_last_line_cycle[ci_ctx] = cycle;
      end
      if (co_valid && co_ready) begin
        if (!job_busy[co_ctx] || !job_started[co_ctx]) begin
          fail($sformatf("output line for idle ctx %0d", co_ctx));
        end else if (job_cancelled[co_ctx]) begin
          fail($sformatf("output line for cancelled ctx %0d", co_ctx));
        end else if (32'(co_index) != job_lines_out[co_ctx] || co_index > 6'(IncompLines - 1)) begin
          fail($sformatf(
               "ctx %0d line index %0d, expected %0d", co_ctx, co_index, job_lines_out[co_ctx]));
        end else begin
          for (int i = 0; i < 64; i++) job_block[co_ctx][co_index*64+i] = co_data[i*8+:8];
          job_lines_out[co_ctx]++;
        end
      end
      if (cs_valid) begin
        if (!job_busy[cs_ctx] || !job_started[cs_ctx] || job_cancelled[cs_ctx]) begin
          fail($sformatf("status for ctx %0d that has no live job", cs_ctx));
        end else begin
          if (job_lines_in[cs_ctx] != PageLines)
            fail($sformatf("ctx %0d ended after %0d input lines", cs_ctx, job_lines_in[cs_ctx]));
          check_job(32'(cs_ctx), 32'(cs_status), 32'(cs_length));
          status_count[cs_status]++;
          class_cycles[job_class[cs_ctx]] += cycle - job_start_cycle[cs_ctx];
          class_jobs[job_class[cs_ctx]]++;
          job_busy[cs_ctx] = 1'b0;
          busy_now--;
          jobs_done++;
          if (32'(cs_ctx) == back_ctx) begin
            back_ctx          = -1;
            back_status_cycle = cycle;
          end
        end
      end

      // restart of a full engine: the input side holds a job with every line
      // in, and it is free when its latest of two times has passed
      if (ENGINES == 1 && cj_valid && cj_ready) begin
        if (start_blocked && front_ctx >= 0 && job_lines_in[front_ctx] == PageLines) begin
          automatic longint free_cycle = job_last_line_cycle[front_ctx] + LastLineCycles;
          if (back_ctx < 0 && back_status_cycle + StatusCycles > free_cycle)
            free_cycle = back_status_cycle + StatusCycles;
          restart_checks++;
          if (cycle - free_cycle > restart_worst) restart_worst = cycle - free_cycle;
          if (cycle > free_cycle) restart_slow++;
        end
        if (front_ctx >= 0 && job_busy[front_ctx] && !job_cancelled[front_ctx])
          back_ctx = front_ctx;
        front_ctx = 32'(cj_ctx);
      end
      start_blocked = cj_valid && !cj_ready;

      // a cancel that meets the status of its job has no effect
      if (cx_valid && job_busy[cx_ctx]) begin
        job_cancelled[cx_ctx] = 1'b1;
      end

      // cancelled jobs free their context once the cancel is seen
      for (int i = 0; i < Contexts; i++) begin
        if (job_busy[i] && job_cancelled[i]) begin
          job_busy[i] = 1'b0;
          busy_now--;
          jobs_cancelled++;
          if (i == front_ctx) front_ctx = -1;
          if (i == back_ctx) begin
            back_ctx          = -1;
            back_status_cycle = cycle;
          end
        end
      end

      // job start, held until taken
      if (!(cj_valid && !cj_ready)) begin
        cj_valid <= 1'b0;
        if (pending_page.size() != 0 && (max_jobs == 0 || busy_now < max_jobs)) begin
          ctx = free_context();
          if (ctx >= 0) begin
            job_page[ctx]      = pending_page.pop_front();
            job_class[ctx]     = pending_class.pop_front();
            job_busy[ctx]      = 1'b1;
            job_started[ctx]   = 1'b0;
            job_cancelled[ctx] = 1'b0;
            job_lines_in[ctx]  = 0;
            job_lines_out[ctx] = 0;
            busy_now++;
            if (busy_now > busy_peak) busy_peak = busy_now;
            cj_valid <= 1'b1;
            cj_ctx   <= 5'(ctx);
          end
        end
      end

      // cancel of a started job
      cx_valid <= 1'b0;
      if (cancel_permille != 0 && ($urandom % 1000) < cancel_permille) begin
        // aim at the job on the output or input lane half of the time
        case ($urandom % 4)
          0: ctx = co_valid ? 32'(co_ctx) : $urandom % Contexts;
          1: ctx = ci_valid ? 32'(ci_ctx) : $urandom % Contexts;
          default: ctx = $urandom % Contexts;
        endcase
        if (job_busy[ctx] && job_started[ctx] && !job_cancelled[ctx]) begin
          cx_valid <= 1'b1;
          cx_ctx   <= 5'(ctx);
        end
      end

      // input line, held until taken or withdrawn by a cancel
      if (ci_valid && !ci_ready && !job_cancelled[ci_ctx]) begin
        ci_valid <= 1'b1;
      end else begin
        ci_valid <= 1'b0;
        if (($urandom % 100) < input_percent) begin
          ctx = input_candidate();
          if (ctx >= 0) begin
            ci_valid <= 1'b1;
            ci_ctx   <= 5'(ctx);
            ci_data  <= page_line(ctx, job_lines_in[ctx]);
            next_input_ctx = (ctx + 1) % Contexts;
          end
        end
      end

      co_ready <= (($urandom % 100) < ready_percent);
    end else begin
      start_blocked = 1'b0;
      front_ctx     = -1;
      back_ctx      = -1;
    end
  end

  // --------------------------------------------------------------------------
  // Test sequences
  // --------------------------------------------------------------------------
  task automatic add_page(int kind, int page_seed);
    page_t page;
    hic_comp_tb_page(kind, page_seed, page);
    pending_page.push_back(page);
    pending_class.push_back(kind);
  endtask

  task automatic run_jobs(longint limit);
    longint stop = cycle + limit;
    while ((pending_page.size() != 0 || busy_now != 0) && cycle < stop) @(posedge clk);
    if (cycle >= stop)
      fail($sformatf("jobs did not finish, %0d pending, %0d busy", pending_page.size(), busy_now));
    repeat (20) @(posedge clk);
  endtask

  task automatic reset_unit(int cycles);
    rst_n    = 1'b0;
    cj_valid = 1'b0;
    ci_valid = 1'b0;
    cx_valid = 1'b0;
    co_ready = 1'b0;
    repeat (cycles) @(posedge clk);
    if (cj_ready || ci_ready || co_valid || cs_valid) fail("handshake output high in reset");
    rst_n = 1'b1;
  endtask

  // Reset in mid-traffic. Jobs in flight are dropped, and a job start is
  // presented in the first cycle after the reset ends.
  task automatic reset_in_traffic(int cycles);
    int ctx;
    @(negedge clk);
    rst_n    = 1'b0;
    cj_valid = 1'b0;
    ci_valid = 1'b0;
    cx_valid = 1'b0;
    co_ready = 1'b0;
    for (int i = 0; i < Contexts; i++) job_busy[i] = 1'b0;
    busy_now  = 0;
    front_ctx = -1;
    back_ctx  = -1;
    repeat (cycles) @(negedge clk);
    if (cj_ready || ci_ready || co_valid || cs_valid) fail("handshake output high in reset");
    ctx                = free_context();
    job_page[ctx]      = pending_page.pop_front();
    job_class[ctx]     = pending_class.pop_front();
    job_busy[ctx]      = 1'b1;
    job_started[ctx]   = 1'b0;
    job_cancelled[ctx] = 1'b0;
    job_lines_in[ctx]  = 0;
    job_lines_out[ctx] = 0;
    busy_now           = 1;
    rst_n              = 1'b1;
    cj_valid           = 1'b1;
    cj_ctx             = 5'(ctx);
  endtask

  // Zeros with a run of nonzero bytes, so a literal run of exactly count
  // bytes ends the page (tail 0) or sits between two zero matches
  task automatic add_literal_run(int count, int tail);
    page_t page;
    int    start = 4096 - tail - count;
    for (int i = 0; i < PageBytes; i++) page[i] = 8'd0;
    for (int i = start; i < start + count; i++) page[i] = 8'(1 + $urandom % 255);
    for (int i = PageBytes - tail; i < PageBytes; i++) page[i] = 8'(1 + $urandom % 255);
    pending_page.push_back(page);
    pending_class.push_back(KindZeroHeavy);
  endtask

  // Random bytes with one copied segment of the given length, then zeros
  task automatic add_match_run(int length, int offset);
    page_t page;
    for (int i = 0; i < PageBytes; i++) page[i] = (i < 3000) ? 8'($urandom) : 8'd0;
    for (int i = 0; i < length; i++) page[2000+i] = page[2000-offset+i];
    pending_page.push_back(page);
    pending_class.push_back(KindRandom);
  endtask

  task automatic add_boundary(int target);
    page_t page;
    if (hic_comp_tb_search(target, seed, page) == 0) begin
      fail($sformatf("no page found whose model block is %0d bytes", target));
    end else begin
      pending_page.push_back(page);
      pending_class.push_back(KindText);
    end
  endtask

  // Shared-library pages of the corpus, in corpus order from a seeded start
  task automatic add_library(int pages);
    page_t page;
    int    count;
    int    added = 0;
    string list;
    if (!$value$plusargs("corpus=%s", list)) list = "dv/tests/cases/corpus.list";
    count = hic_comp_corpus_build(list, seed);
    for (int i = 0; i < count && added < pages; i++) begin
      if (hic_comp_corpus_page((i + seed * 37) % count, page) == 1) begin
        pending_page.push_back(page);
        pending_class.push_back(KindLibrary);
        added++;
      end
    end
    if (added < pages) fail($sformatf("corpus holds %0d library pages, %0d needed", added, pages));
  endtask

  task automatic add_corpus();
    page_t page;
    int    count;
    int    page_class;
    string list;
    if (!$value$plusargs("corpus=%s", list)) list = "dv/tests/cases/corpus.list";
    count = hic_comp_corpus_build(list, seed);
    if (count <= 0) begin
      fail("corpus could not be built");
      return;
    end
    for (int i = 0; i < count; i++) begin
      page_class = hic_comp_corpus_page(i, page);
      pending_page.push_back(page);
      pending_class.push_back(page_class);
    end
    $display("corpus: %0d pages", count);
  endtask

  // Starts that waited on the full engine and came after its input side was
  // free
  task automatic check_restarts();
    if (restart_checks != 0)
      $display(
          "restart: %0d checked, %0d late, worst %0d cycles after free",
          restart_checks,
          restart_slow,
          restart_worst
      );
    if (restart_slow != 0)
      fail($sformatf("%0d starts on the full engine came after it was free", restart_slow));
  endtask

  // Pages of one class back to back. An engine takes its next job only when
  // the page before the last has left it, so the job starts follow the
  // slower of its two halves. The first two jobs of every engine fill it,
  // and the rate is taken over the starts after them.
  task automatic run_rate(int kind, string name, int pages);
    longint first;
    longint last;
    int     counted;
    longint per_page;
    rate_start_cycle.delete();
    run_jobs(200000);
    if (rate_start_cycle.size() < 2 * ENGINES + 2) begin
      fail($sformatf("rate run of %s started %0d jobs", name, rate_start_cycle.size()));
      return;
    end
    first    = rate_start_cycle[2*ENGINES-1];
    last     = rate_start_cycle[rate_start_cycle.size()-1];
    counted  = rate_start_cycle.size() - 2 * ENGINES;
    per_page = ((last - first) * ENGINES + counted / 2) / counted;
    $display("MEASURE comp rate engines=%0d class=%s cycles_per_page=%0d bytes_per_cycle=%0.2f",
             ENGINES, name, per_page, 4096.0 * counted / real'((last - first) * ENGINES));
    if (per_page > PageCycles)
      fail($sformatf("%s pages take %0d cycles an engine, over %0d", name, per_page, PageCycles));
  endtask

  string class_names[5] = '{"text", "binary", "zero_heavy", "random", "zero"};
  string kind_names[Kinds] = '{
      "zero",
      "random",
      "text",
      "zero_heavy",
      "one_byte",
      "runs",
      "library"
  };

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "back_to_back";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors            = 0;
    cycle             = 0;
    ready_percent     = 100;
    input_percent     = 100;
    cancel_permille   = 0;
    max_jobs          = 0;
    measure_ratio     = 1'b0;
    next_input_ctx    = 0;
    start_blocked     = 1'b0;
    front_ctx         = -1;
    back_ctx          = -1;
    back_status_cycle = 0;
    restart_checks    = 0;
    restart_slow      = 0;
    restart_worst     = 0;
    for (int i = 0; i < Contexts; i++) job_busy[i] = 1'b0;

    reset_unit(8);

    case (test_name)
      "zero": begin
        for (int i = 0; i < 4; i++) add_page(KindZero, i);
        for (int i = 0; i < 8; i++) add_page(KindOneByte, seed * 100 + i);
        for (int i = 0; i < 8; i++) add_page(KindZeroHeavy, seed * 100 + i);
        run_jobs(200000);
        if (status_count[`HIC_CS_ZERO] < 4) fail("zero pages did not all end ZERO");
      end
      "literal_edges": begin
        static
        int
        counts[] = '{1, 5, 13, 14, 15, 16, 17, 18, 31, 32, 33, 268, 269, 270, 271, 524, 525};
        foreach (counts[i]) begin
          if (counts[i] >= 5) add_literal_run(counts[i], 0);
          add_literal_run(counts[i], 600);
        end
        ready_percent = 50;
        run_jobs(400000);
      end
      "match_edges": begin
        static int lengths[] = '{4, 5, 6, 17, 18, 19, 20, 21, 272, 273, 274, 275, 276, 529, 530};
        foreach (lengths[i]) begin
          add_match_run(lengths[i], 1 + $urandom % 1900);
          add_match_run(lengths[i], 1 + $urandom % 15);
        end
        ready_percent = 50;
        run_jobs(400000);
      end
      "random": begin
        for (int i = 0; i < 12; i++) add_page(KindRandom, seed * 100 + i);
        run_jobs(200000);
      end
      "text": begin
        for (int i = 0; i < 16; i++) add_page(KindText, seed * 100 + i);
        run_jobs(200000);
      end
      "boundary": begin
        add_boundary(BlockMax);
        add_boundary(BlockMax + 1);
        add_boundary(BlockMax - 1);
        run_jobs(100000);
        if (length_seen_3584 == 0 || length_seen_3585 == 0)
          fail("the 3,584 and 3,585 byte pages were not both run");
      end
      "back_to_back": begin
        for (int i = 0; i < 48; i++) add_page(i % 5, seed * 1000 + i);
        run_jobs(400000);
        if (busy_peak < 2 * ENGINES) fail($sformatf("only %0d jobs ran at once", busy_peak));
        if (ENGINES == 1 && restart_checks == 0) fail("no start waited on the full engine");
      end
      "cancel": begin
        cancel_permille = 6;
        ready_percent   = 50;
        for (int i = 0; i < 48; i++) add_page(1 + (i % 3), seed * 1000 + i);
        run_jobs(600000);
        // every context works again after the cancels
        cancel_permille = 0;
        for (int i = 0; i < 8; i++) add_page(KindText, seed * 2000 + i);
        run_jobs(200000);
        if (jobs_cancelled == 0) fail("no job was cancelled");
        $display("cancel: %0d jobs cancelled, %0d completed", jobs_cancelled, jobs_done);
      end
      "backpressure": begin
        ready_percent = 20;
        input_percent = 60;
        for (int i = 0; i < 24; i++) add_page(1 + (i % 4), seed * 1000 + i);
        run_jobs(800000);
      end
      "page": begin
        string path;
        page_t page;
        if (!$value$plusargs("page=%s", path)) fail("+page= is not given");
        else begin
          $readmemh(path, page);
          if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 100;
          pending_page.push_back(page);
          pending_class.push_back(KindText);
          run_jobs(100000);
        end
      end
      "reset": begin
        ready_percent = 80;
        for (int i = 0; i < 40; i++) add_page(1 + (i % 4), seed * 1000 + i);
        repeat (1500 + $urandom % 2000) @(posedge clk);
        reset_in_traffic(3);
        repeat (500 + $urandom % 2000) @(posedge clk);
        reset_in_traffic(1);
        run_jobs(600000);
      end
      "latency": begin
        // one job at a time, so each figure is the time from start to status
        max_jobs = 1;
        for (int kind = 0; kind < KindLibrary; kind++) begin
          for (int i = 0; i < 4; i++) add_page(kind, seed * 100 + i);
        end
        run_jobs(400000);
        for (int kind = 0; kind < KindLibrary; kind++) begin
          if (class_jobs[kind] != 0)
            $display(
                "MEASURE comp latency engines=%0d class=%s cycles=%0d",
                ENGINES,
                kind_names[kind],
                class_cycles[kind] / class_jobs[kind]
            );
        end
      end
      "wrap": begin
        // More jobs than an engine has hash tags, on few distinct pages, so
        // an entry that outlived its tag would give a candidate that the
        // model does not predict
        for (int i = 0; i < 1100 * ENGINES; i++) begin
          add_page((i % 3 == 0) ? KindZeroHeavy : KindText, i % 8);
        end
        run_jobs(2000000 * ENGINES);
      end
      "rate": begin
        automatic int pages = 16 * ENGINES;
        for (int kind = 0; kind < KindLibrary; kind++) begin
          for (int i = 0; i < pages; i++) add_page(kind, seed * 1000 + i);
          run_rate(kind, kind_names[kind], pages);
        end
        add_library(pages);
        run_rate(KindLibrary, kind_names[KindLibrary], pages);
      end
      "corpus": begin
        longint first;
        measure_ratio = 1'b1;
        add_corpus();
        first = cycle;
        run_jobs(20000000);
        for (int page_class = 0; page_class < 5; page_class++) begin
          if (class_jobs[page_class] != 0)
            $display(
                "MEASURE comp corpus_latency class=%s cycles=%0d",
                class_names[page_class],
                class_cycles[page_class] / class_jobs[page_class]
            );
        end
        $display("MEASURE comp corpus_rate engines=%0d pages=%0d cycles=%0d bytes_per_cycle=%0.2f",
                 ENGINES, jobs_done, cycle - first, 4096.0 * jobs_done / real'(cycle - first));
        if (liblz4_chunks == 0) begin
          fail("liblz4 total is zero");
        end else begin
          $display("MEASURE corpus ratio=%0.4f design_chunks=%0d liblz4_chunks=%0d",
                   real'(design_chunks) / real'(liblz4_chunks), design_chunks, liblz4_chunks);
          if (real'(design_chunks) > 1.15 * real'(liblz4_chunks)) fail("corpus ratio above 1.15");
        end
      end
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    check_restarts();
    if (jobs_done == 0) fail("no job completed");
    if (errors == 0)
      $display("PASS comp %s engines=%0d seed=%0d jobs=%0d", test_name, ENGINES, seed, jobs_done);
    else $display("FAIL comp %s engines=%0d seed=%0d errors=%0d", test_name, ENGINES, seed, errors);
    $finish;
  end

endmodule
