// ============================================================================
// hic_decomp_tb.sv : decompressor unit testbench
// ============================================================================

`include "hic_defs.vh"

module hic_decomp_tb #(
    parameter int ENGINES = 4
);

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam int JOBS = 64;
  localparam int PAGE_BYTES = 4096;
  localparam int PAGE_LINES = 64;
  localparam int WATCHDOG_CYCLES = 20000;
  localparam int CLASSES = 5;
  localparam int BOUND_BASE = 256;
  localparam int BOUND_SLACK = 16;
  localparam int MAX_MESSAGES = 20;

  typedef enum int {
    KIND_PAGE,
    KIND_OFFSET,
    KIND_MALFORMED,
    KIND_LONG_RUN
  } job_kind_e;

  typedef struct {
    job_kind_e kind;
    int        a;
    int        b;
    int        c;
    int        seed;
    bit        demand;
  } job_spec_t;

  import "DPI-C" function int dpi_prepare_page(
    int slot,
    int page_class,
    int level,
    int seed
  );
  import "DPI-C" function int dpi_prepare_offset(
    int slot,
    int offset,
    int lead,
    int match_length,
    int seed
  );
  import "DPI-C" function int dpi_prepare_malformed(
    int slot,
    int reason,
    int variant,
    int seed
  );
  import "DPI-C" function int dpi_prepare_long_run(
    int slot,
    int lead,
    int run,
    int variant,
    int seed
  );
  import "DPI-C" function int dpi_block_byte(
    int slot,
    int index
  );
  import "DPI-C" function int dpi_page_byte(
    int slot,
    int index
  );
  import "DPI-C" function int dpi_expect_reason(int slot);
  import "DPI-C" function int dpi_good_bytes(int slot);
  import "DPI-C" function int dpi_sequences(int slot);

  // --------------------------------------------------------------------------
  // Clock, reset and design ports
  // --------------------------------------------------------------------------
  bit clk = 1'b0;
  always #5 clk = ~clk;

  logic                           rst_n = 1'b0;
  logic                           xj_valid = 1'b0;
  wire                            xj_ready;
  logic [         `HIC_JOB_W-1:0] xj_job = '0;
  logic [   `HIC_BLOCK_LEN_W-1:0] xj_length = '0;
  logic                           xj_demand = 1'b0;
  logic [          `HIC_JOBS-1:0] xj_urgent = '0;
  wire                            xj_spare;
  logic                           xi_valid = 1'b0;
  wire                            xi_ready;
  logic [         `HIC_JOB_W-1:0] xi_job = '0;
  logic [        `HIC_DATA_W-1:0] xi_data = '0;
  wire                            xo_valid;
  logic                           xo_ready = 1'b0;
  wire  [         `HIC_JOB_W-1:0] xo_job;
  wire  [`HIC_LINE_IN_PAGE_W-1:0] xo_line;
  wire  [        `HIC_DATA_W-1:0] xo_data;
  wire                            xs_valid;
  wire  [         `HIC_JOB_W-1:0] xs_job;
  wire                            xs_ok;
  wire  [         `HIC_MAL_W-1:0] xs_reason;

  hic_decomp #(
      .ENGINES(ENGINES)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .xj_valid (xj_valid),
      .xj_ready (xj_ready),
      .xj_job   (xj_job),
      .xj_length(xj_length),
      .xj_demand(xj_demand),
      .xj_spare (xj_spare),
      .xj_urgent(xj_urgent),
      .xi_valid (xi_valid),
      .xi_ready (xi_ready),
      .xi_job   (xi_job),
      .xi_data  (xi_data),
      .xo_valid (xo_valid),
      .xo_ready (xo_ready),
      .xo_job   (xo_job),
      .xo_line  (xo_line),
      .xo_data  (xo_data),
      .xs_valid (xs_valid),
      .xs_job   (xs_job),
      .xs_ok    (xs_ok),
      .xs_reason(xs_reason)
  );

  // --------------------------------------------------------------------------
  // Test state
  // --------------------------------------------------------------------------
  string test_name;
  int seed;
  int errors = 0;
  string first_error = "";
  longint cycle = 0;
  longint last_progress = 0;

  // knobs
  int max_active = 4;
  int input_gap_pct = 0;
  int output_stall_pct = 0;
  bit output_hold = 1'b0;
  bit hold_new = 1'b0;

  // job table, indexed by job id
  job_spec_t pending[$];
  int free_ids[$];
  job_spec_t spec_of[JOBS];
  bit active[JOBS];
  bit input_held[JOBS];
  int block_length[JOBS];
  int block_lines[JOBS];
  int lines_sent[JOBS];
  int next_line[JOBS];
  int expect_reason[JOBS];
  int expect_lines[JOBS];
  int sequences[JOBS];
  longint first_in[JOBS];
  longint last_out[JOBS];
  byte unsigned expect_page[JOBS][PAGE_BYTES];
  int active_count = 0;
  int jobs_done = 0;
  int jobs_failed_ok = 0;

  // events seen at the last clock edge
  bit xj_took = 1'b0;
  bit xi_took = 1'b0;
  int xo_order[$];
  bit xo_order_demand[$];

  // throughput per page class
  longint class_cycles[CLASSES];
  longint class_worst[CLASSES];
  longint class_pages[CLASSES];
  longint class_slack[CLASSES];
  longint class_sequences[CLASSES];
  bit measure = 1'b0;

  function automatic void fail(string message);
    errors++;
    if (errors == 1) first_error = message;
    if (errors <= MAX_MESSAGES) $display("ERROR %0t %s", $time, message);
  endfunction

  // --------------------------------------------------------------------------
  // Job preparation
  // --------------------------------------------------------------------------
  function automatic int prepare(int id, job_spec_t spec);
    int length;
    case (spec.kind)
      KIND_PAGE: length = dpi_prepare_page(id, spec.a, spec.b, spec.seed);
      KIND_OFFSET: length = dpi_prepare_offset(id, spec.a, spec.b, spec.c, spec.seed);
      KIND_LONG_RUN: length = dpi_prepare_long_run(id, spec.a, spec.b, spec.c, spec.seed);
      default: length = dpi_prepare_malformed(id, spec.a, spec.b, spec.seed);
    endcase
    if (length < 0) return length;
    spec_of[id] = spec;
    block_length[id] = length;
    block_lines[id] = (length + 63) / 64;
    lines_sent[id] = 0;
    next_line[id] = 0;
    expect_reason[id] = dpi_expect_reason(id);
    expect_lines[id] = dpi_good_bytes(id) / 64;
    sequences[id] = dpi_sequences(id);
    first_in[id] = -1;
    last_out[id] = -1;
    input_held[id] = 1'b0;
    for (int i = 0; i < PAGE_BYTES; i++) expect_page[id][i] = 8'(dpi_page_byte(id, i));
    return length;
  endfunction

  function automatic logic [`HIC_DATA_W-1:0] block_line(int id, int line);
    logic [`HIC_DATA_W-1:0] data;
    for (int b = 0; b < 64; b++) data[8*b+:8] = 8'(dpi_block_byte(id, line * 64 + b));
    return data;
  endfunction

  // --------------------------------------------------------------------------
  // Monitor
  // --------------------------------------------------------------------------
  // Readies carry no reset term, and the valids leave flops that are reset
  // at the first edge in reset, so valids are checked from the second.
  bit reset_held = 1'b0;

  always @(posedge clk) begin
    cycle++;
    xj_took = 1'b0;
    xi_took = 1'b0;
    if (!rst_n && reset_held && (xo_valid || xs_valid)) begin
      fail($sformatf("in reset: xo_valid=%0d xs_valid=%0d", xo_valid, xs_valid));
    end
    reset_held = !rst_n;
    if (rst_n) begin
      if (xj_valid && xj_ready) begin
        xj_took = 1'b1;
        if (active[xj_job]) fail($sformatf("job %0d started twice", xj_job));
        active[xj_job] = 1'b1;
        input_held[xj_job] = hold_new;
        active_count++;
        last_progress = cycle;
      end

      if (xi_valid && xi_ready) begin
        xi_took = 1'b1;
        if (!active[xi_job]) fail($sformatf("line of job %0d taken while not started", xi_job));
        if (first_in[xi_job] < 0) first_in[xi_job] = cycle;
        lines_sent[xi_job]++;
        last_progress = cycle;
      end

      if (xo_valid && xo_ready) begin
        int id;
        id = xo_job;
        last_progress = cycle;
        xo_order.push_back(id);
        xo_order_demand.push_back(spec_of[id].demand);
        if (!active[id]) begin
          fail($sformatf("page line of job %0d that is not running", id));
        end else if (32'(xo_line) != next_line[id]) begin
          fail($sformatf("job %0d line %0d out of order, expected %0d", id, xo_line, next_line[id]
               ));
        end else if (next_line[id] >= expect_lines[id]) begin
          fail($sformatf("job %0d line %0d beyond the %0d good lines", id, xo_line, expect_lines[id]
               ));
        end else begin
          for (int b = 0; b < 64; b++) begin
            if (xo_data[8*b+:8] != expect_page[id][xo_line*64+b]) begin
              fail($sformatf(
                   "job %0d line %0d byte %0d is %02x, expected %02x",
                   id,
                   xo_line,
                   b,
                   xo_data[8*b+:8],
                   expect_page[id][xo_line*64+b]
                   ));
              break;
            end
          end
        end
        next_line[id]++;
        last_out[id] = cycle;
      end

      if (xs_valid) begin
        int id;
        id = xs_job;
        last_progress = cycle;
        if (!active[id]) begin
          fail($sformatf("end of job %0d that is not running", id));
        end else begin
          if (expect_reason[id] == 0 && !(xs_ok && xs_reason == `HIC_MAL_NONE)) begin
            fail($sformatf("job %0d ended with ok=%0d reason=%0d, expected ok", id, xs_ok, xs_reason
                 ));
          end
          if (expect_reason[id] != 0 && (xs_ok || 32'(xs_reason) != expect_reason[id])) begin
            fail($sformatf(
                 "job %0d ended with ok=%0d reason=%0d, expected reason %0d",
                 id,
                 xs_ok,
                 xs_reason,
                 expect_reason[id]
                 ));
          end
          if (next_line[id] != expect_lines[id]) begin
            fail($sformatf(
                 "job %0d ended after %0d lines, expected %0d", id, next_line[id], expect_lines[id]
                 ));
          end
          if (lines_sent[id] != block_lines[id]) begin
            fail($sformatf(
                 "job %0d ended with %0d of %0d input lines taken",
                 id,
                 lines_sent[id],
                 block_lines[id]
                 ));
          end
          if (!xs_ok) jobs_failed_ok++;
          if (measure && expect_reason[id] == 0) record_cycles(id);
          active[id] = 1'b0;
          active_count--;
          jobs_done++;
          free_ids.push_back(id);
        end
      end
    end
  end

  function automatic void record_cycles(int id);
    int page_class;
    longint cycles;
    longint bound;
    page_class = spec_of[id].a;
    cycles = last_out[id] - first_in[id];
    bound = BOUND_BASE + sequences[id] + BOUND_SLACK;
    class_cycles[page_class] += cycles;
    class_pages[page_class]++;
    class_sequences[page_class] += sequences[id];
    if (cycles > class_worst[page_class]) class_worst[page_class] = cycles;
    if (class_pages[page_class] == 1 || bound - cycles < class_slack[page_class]) begin
      class_slack[page_class] = bound - cycles;
    end
    if (cycles > bound) begin
      fail($sformatf(
           "job %0d (class %0d, %0d sequences) took %0d cycles, bound %0d",
           id,
           page_class,
           sequences[id],
           cycles,
           bound
           ));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Driver
  // --------------------------------------------------------------------------
  int offer_id = -1;
  int send_id = -1;
  int reset_left = 0;
  int jobs_lost = 0;

  // Every job in flight is lost, and ids and offers start afresh.
  task automatic start_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    reset_left = cycles;
    if (offer_id >= 0) begin
      pending.push_front(spec_of[offer_id]);
      free_ids.push_back(offer_id);
    end
    offer_id = -1;
    send_id  = -1;
    for (int id = 0; id < JOBS; id++) begin
      if (active[id]) begin
        active[id] = 1'b0;
        free_ids.push_back(id);
        jobs_lost++;
      end
    end
    active_count = 0;
  endtask

  task automatic drive_cycle();
    @(negedge clk);

    // reset in mid-traffic, inputs presented all through it
    if (reset_left > 0) begin
      reset_left--;
      rst_n = (reset_left == 0);
      xj_valid = 1'b1;
      xi_valid = 1'b1;
      xo_ready = 1'b1;
      if (reset_left != 0) return;
      xj_valid = 1'b0;
      xi_valid = 1'b0;
      xj_took  = 1'b0;
      xi_took  = 1'b0;
    end

    // job start
    if (xj_took) begin
      xj_valid = 1'b0;
      offer_id = -1;
    end
    if (offer_id < 0 && pending.size() != 0 && free_ids.size() != 0 &&
        active_count < max_active) begin
      job_spec_t spec;
      int id;
      spec = pending.pop_front();
      id   = free_ids.pop_front();
      if (prepare(id, spec) < 0) begin
        fail($sformatf(
             "job spec kind %0d class %0d seed %0d gave no usable block",
             spec.kind,
             spec.a,
             spec.seed
             ));
        free_ids.push_back(id);
      end else begin
        offer_id  = id;
        xj_valid  = 1'b1;
        xj_job    = 6'(id);
        xj_length = 12'(block_length[id]);
        xj_demand = spec.demand;
      end
    end

    // block lines, any running job in random order
    if (xi_took) begin
      xi_valid = 1'b0;
      send_id  = -1;
    end
    if (send_id < 0 && $urandom_range(99) >= input_gap_pct) begin
      int candidates[$];
      for (int id = 0; id < JOBS; id++) begin
        if (active[id] && !input_held[id] && lines_sent[id] < block_lines[id]) begin
          candidates.push_back(id);
        end
      end
      if (candidates.size() != 0) begin
        send_id  = candidates[$urandom_range(candidates.size()-1)];
        xi_valid = 1'b1;
        xi_job   = 6'(send_id);
        xi_data  = block_line(send_id, lines_sent[send_id]);
      end
    end

    xo_ready = !output_hold && ($urandom_range(99) >= output_stall_pct);
  endtask

  task automatic run_until_idle(int limit_cycles);
    longint start_cycle;
    start_cycle   = cycle;
    last_progress = cycle;
    while (pending.size() != 0 || active_count != 0 || xj_valid) begin
      drive_cycle();
      if (cycle - last_progress > WATCHDOG_CYCLES) begin
        fail($sformatf(
             "no progress for %0d cycles, %0d jobs running, %0d pending",
             WATCHDOG_CYCLES,
             active_count,
             pending.size()
             ));
        break;
      end
      if (cycle - start_cycle > limit_cycles) begin
        fail($sformatf("run did not finish in %0d cycles", limit_cycles));
        break;
      end
    end
    repeat (4) drive_cycle();
  endtask

  function automatic job_spec_t page_job(int page_class, int level, int job_seed, bit demand);
    job_spec_t spec;
    spec.kind = KIND_PAGE;
    spec.a = page_class;
    spec.b = level;
    spec.c = 0;
    spec.seed = job_seed;
    spec.demand = demand;
    return spec;
  endfunction

  function automatic job_spec_t other_job(job_kind_e kind, int a, int b, int c, int job_seed,
                                          bit demand);
    job_spec_t spec;
    spec.kind = kind;
    spec.a = a;
    spec.b = b;
    spec.c = c;
    spec.seed = job_seed;
    spec.demand = demand;
    return spec;
  endfunction

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  `include "hic_decomp_tb_tests.svh"

  function automatic void finish_test();
    if (jobs_done == 0) fail("no job completed");
    if (errors == 0) $display("PASS decomp %s seed=%0d", test_name, seed);
    else begin
      $display("FAIL decomp %s seed=%0d %0d errors, first: %s", test_name, seed, errors,
               first_error);
    end
    $finish;
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "lz4_default";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int id = 0; id < JOBS; id++) begin
      free_ids.push_back(id);
      active[id] = 1'b0;
    end
    for (int c = 0; c < CLASSES; c++) begin
      class_cycles[c] = 0;
      class_worst[c] = 0;
      class_pages[c] = 0;
      class_slack[c] = 0;
      class_sequences[c] = 0;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    run_test(test_name);
    finish_test();
  end

endmodule
