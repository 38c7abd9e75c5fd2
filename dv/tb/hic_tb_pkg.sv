// ============================================================================
// hic_tb_pkg.sv : testbench types, shared state and model imports
// ============================================================================

`include "hic_defs.vh"

package hic_tb_pkg;

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------
  import "DPI-C" function void ref_reset();
  import "DPI-C" function void ref_set_entry(
    input int page,
    input int state,
    input int frame,
    input int flip_a,
    input int flip_b,
    output bit [255:0] image
  );
  import "DPI-C" function void ref_entry_clean(
    input int page,
    output bit [255:0] image
  );
  import "DPI-C" function void ref_pattern(
    input longint unsigned line,
    output bit [511:0] data
  );
  import "DPI-C" function int ref_ar(
    input int port,
    input int id,
    input longint unsigned addr,
    input int len,
    input int size,
    input int burst,
    input longint unsigned cycle
  );
  import "DPI-C" function int ref_aw(
    input int port,
    input int id,
    input longint unsigned addr,
    input int len,
    input int size,
    input int burst,
    input longint unsigned cycle
  );
  import "DPI-C" function int ref_w(
    input int port,
    input bit [511:0] data,
    input bit [63:0] strb,
    input int last,
    input longint unsigned cycle
  );
  import "DPI-C" function int ref_r(
    input int port,
    input int id,
    input bit [511:0] data,
    input int resp,
    input int last,
    input longint unsigned cycle
  );
  import "DPI-C" function int ref_b(
    input int port,
    input int id,
    input int resp,
    input longint unsigned cycle
  );
  import "DPI-C" function int ref_dram_rd(
    input int mport,
    input int id,
    input longint unsigned line,
    input int resp,
    input longint unsigned cycle
  );
  import "DPI-C" function int ref_dram_wr(
    input int mport,
    input int id,
    input longint unsigned line,
    input bit [511:0] data,
    input bit [63:0] strb,
    input int resp,
    input longint unsigned cycle
  );
  import "DPI-C" function int ref_apb_wr(
    input int addr,
    input int unsigned data,
    input int slverr,
    input longint unsigned cycle
  );
  import "DPI-C" function int ref_apb_wr_strb(
    input int addr,
    input int unsigned data,
    input int strb,
    input int slverr,
    input longint unsigned cycle
  );
  import "DPI-C" function int ref_apb_rd(
    input int addr,
    input int unsigned data,
    input int slverr,
    input longint unsigned cycle
  );
  import "DPI-C" function int ref_elog_record(
    input int unsigned d0,
    input int unsigned d1,
    input int unsigned d2,
    input int unsigned d3,
    input longint unsigned cycle
  );
  import "DPI-C" function int ref_elog_done(
    input int count_read,
    input int overflow,
    input int dropped
  );
  import "DPI-C" function int ref_elog_expected();
  import "DPI-C" function int ref_outstanding();
  import "DPI-C" function int ref_end_check();
  import "DPI-C" function int ref_errors();
  import "DPI-C" function int ref_counter(input int index);
  import "DPI-C" function void ref_set_variant(input int far_variant);
  import "DPI-C" function void ref_set_epoch_reset(input int cycles);
  import "DPI-C" function void ref_allow(
    input int page,
    input longint unsigned lo,
    input longint unsigned hi
  );
  import "DPI-C" function void ref_mark_release(input longint unsigned cycle);
  import "DPI-C" context function int ref_load_page(
    input int page,
    input int tier,
    input int kind,
    input int param,
    input int frame
  );
  import "DPI-C" context function void ref_load_bitmaps();
  import "DPI-C" context function int ref_check_tables();
  import "DPI-C" context function void ref_init_keep(
    input int first,
    input int count
  );
  import "DPI-C" context function int ref_table_state(input int page);
  import "DPI-C" function void ref_expect_tiers(
    input int first,
    input int count,
    input int states
  );
  import "DPI-C" function int ref_tier_count(input int state);
  import "DPI-C" function int ref_far_rd(
    input int id,
    input longint unsigned line,
    input int resp,
    input longint unsigned cycle
  );
  import "DPI-C" function int ref_far_wr(
    input int id,
    input longint unsigned line,
    input bit [511:0] data,
    input bit [63:0] strb,
    input int resp,
    input longint unsigned cycle
  );
  import "DPI-C" function void ref_cmd_expect(
    input int status_mask,
    input int count_lo,
    input int count_hi
  );
  import "DPI-C" function int ref_cpl_check(
    input int unsigned d0,
    input int unsigned d1,
    input longint unsigned cycle
  );
  import "DPI-C" function int ref_cmd_outstanding();
  import "DPI-C" function int ref_irq_must();
  import "DPI-C" function int ref_irq_enable();
  import "DPI-C" function void ref_expect_elog(
    input int code,
    input longint unsigned addr,
    input int write,
    input int resp,
    input int mandatory
  );
  import "DPI-C" function void ref_expect_no_chunks(
    input int lo,
    input int hi
  );
  import "DPI-C" context function int ref_pages_with_chunks(
    input int lo,
    input int hi
  );
  import "DPI-C" context function int ref_pages_in_state(
    input int first,
    input int count,
    input int state
  );
  import "DPI-C" function void ref_allow_errors(input int page);
  import "DPI-C" context function void ref_flip_entry(
    input int page,
    input int flip
  );
  import "DPI-C" function void ref_sram_double_dirty(
    input int page,
    input int host_finds
  );
  import "DPI-C" context function int ref_free_frames();
  import "DPI-C" context function void ref_space_mark(
    input int on,
    input longint unsigned cycle
  );
  import "DPI-C" function int ref_space_predicted();
  import "DPI-C" function int ref_space_last();
  import "DPI-C" function int ref_space_free();
  import "DPI-C" function void ref_dump_pending(input longint unsigned cycle);
  import "DPI-C" function int ref_space_frames_margin(
    input int op,
    input int arg0,
    input int arg1
  );
  import "DPI-C" function void ref_block_corrupt(input int page);
  import "DPI-C" context function void ref_mark_incompressible(
    input int first,
    input int count
  );
  import "DPI-C" context function int ref_table_slot(
    input int page,
    input int k
  );
  import "DPI-C" context function int ref_check_parse(input int page);
  import "DPI-C" function int ref_pinned_in_set(input int page);

  // Memories the model reads and loads through these
  export "DPI-C" function tb_dram_peek_line;
  export "DPI-C" function tb_dram_poke_line;
  export "DPI-C" function tb_far_peek_half;
  export "DPI-C" function tb_far_poke_half;

  // --------------------------------------------------------------------------
  // Codes
  // --------------------------------------------------------------------------
  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam bit [1:0] RESP_DECERR = 2'b11;
  localparam bit [1:0] BURST_FIXED = 2'b00;
  localparam bit [1:0] BURST_INCR = 2'b01;
  localparam bit [1:0] BURST_WRAP = 2'b10;

  localparam int ST_ZERO = 0;
  localparam int ST_NEAR = 1;
  localparam int ST_COMP = 2;
  localparam int ST_FAR = 3;
  localparam int ST_ERROR = 4;

  // Page content kinds of the loader
  localparam int CONTENT_PATTERN = -1;
  localparam int CONTENT_ZERO = 0;
  localparam int CONTENT_CHUNKS = 1;
  localparam int CONTENT_RANDOM = 2;
  localparam int CONTENT_EXACT = 3;

  // Completion status codes
  localparam int CPL_OK = 0;
  localparam int CPL_NO_SPACE = 1;
  localparam int CPL_ERROR = 2;
  localparam int CPL_BAD_COMMAND = 3;

  // Model-only tallies of metadata fills and demand lines
  localparam int REF_CNT_META_FILLS = 12;
  localparam int REF_CNT_DEMAND = 14;

  // --------------------------------------------------------------------------
  // Geometry used by every test
  // --------------------------------------------------------------------------
  localparam int HOST_PAGES = 16384;
  localparam int TT_BASE = 'h100;
  localparam int CBMP_BASE = 'h200;
  localparam int FBMP_BASE = 'h280;
  localparam int MGD_BASE = 'h1000;
  localparam int MGD_FRAMES = 16384;
  localparam int MGD_CHUNKS = MGD_FRAMES * 8;
  localparam int POOL_LIMIT = 4096;
  localparam int POOL_FRAMES = POOL_LIMIT / 8;
  localparam int FAR_BASE = 'h8000;
  localparam int FAR_FRAMES = 1024;
  localparam int NEAR_PAGES = 8192;

  // Short reset epoch, so that policy tests reach their first tick early
  localparam int EPOCH_CYCLES_RESET = 16384;

  // Special pages of the standard map
  localparam int PG_ZERO = 100;
  localparam int PG_ERROR = 200;
  localparam int PG_RESERVED = 204;
  localparam int PG_COMP = 210;
  localparam int PG_FAR = 211;

  // --------------------------------------------------------------------------
  // Host requests
  // --------------------------------------------------------------------------
  typedef struct {
    bit [7:0]  id;
    bit [39:0] addr;
    bit [7:0]  len;
    bit [2:0]  size;
    bit [1:0]  burst;
    bit        lock;
    int        gap;
  } host_req_t;

  typedef struct {
    bit [511:0] data;
    bit [63:0]  strb;
    bit         last;
  } host_beat_t;

  host_req_t ar_q0[$];
  host_req_t ar_q1[$];
  host_req_t aw_q0[$];
  host_req_t aw_q1[$];
  host_beat_t w_q0[$];
  host_beat_t w_q1[$];

  // Host agent knobs
  int rready_pct[2] = '{100, 100};
  int bready_pct[2] = '{100, 100};
  int w_gap_pct[2] = '{0, 0};
  bit w_early[2] = '{1'b0, 1'b0};

  // Host bookkeeping kept by the monitor
  int unsigned presented;
  int unsigned rd_out[2];
  int unsigned wr_out[2];
  int unsigned aw_done[2];
  int unsigned ar_done[2];
  longint unsigned rd_lines_done;
  longint unsigned wr_lines_done;
  longint unsigned last_ar_cycle[2];
  longint unsigned first_rvalid_cycle[2];
  bit rvalid_seen[2];
  int unsigned same_cycle_ties;
  longint unsigned reset_release_cycle;
  longint unsigned first_accept_cycle;
  bit accept_seen;

  // Write data order against the address channel
  longint unsigned aw_beats[2];
  longint unsigned w_beats[2];
  int unsigned w_ahead_cycles[2];
  int unsigned w_with_aw_cycles[2];

  // --------------------------------------------------------------------------
  // DRAM model
  // --------------------------------------------------------------------------
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    int dir;
    int count;
    int pct;
    bit demand_only;
  } inject_t;

  bit [511:0] dram_mem[longint unsigned];
  bit [255:0] far_mem[longint unsigned];
  inject_t far_inject_rules[$];
  int far_lat_min = 40;
  int far_lat_max = 40;
  int far_ready_pct = 100;
  longint unsigned pattern_floor;
  inject_t inject_rules[$];
  int dram_lat_min = 20;
  int dram_lat_max = 60;
  int dram_ar_ready_pct = 100;
  int dram_aw_ready_pct = 100;
  int dram_w_ready_pct = 100;
  // read responses of a DRAM line range held back while set
  bit dram_hold_on;
  longint unsigned dram_hold_lo;
  longint unsigned dram_hold_hi;
  // write responses of a DRAM line range held back while set, for the lines
  // at or above an offset within their 4 KiB frame
  bit dram_wr_hold_on;
  longint unsigned dram_wr_hold_lo;
  longint unsigned dram_wr_hold_hi;
  int dram_wr_hold_offset;
  // migration writes of a DRAM line range, counted by line while armed, and
  // from the given write of a line on answered only once the gate opens
  bit dram_gate_armed;
  bit dram_gate_closed;
  longint unsigned dram_gate_lo;
  longint unsigned dram_gate_hi;
  int dram_gate_from;
  int unsigned dram_gate_writes[longint unsigned];
  longint unsigned dram_gate_log_line[$];
  longint unsigned dram_gate_log_cycle[$];
  int unsigned dram_rd_inflight[longint unsigned];
  int unsigned dram_wr_inflight[longint unsigned];
  longint unsigned dram_reads;
  longint unsigned dram_writes;

  // --------------------------------------------------------------------------
  // Metadata SRAM error injection
  // --------------------------------------------------------------------------
  // A test sets the request, and hic_tb_top inverts the masked bits of every
  // cached way that holds the page and clears it, giving the ways changed.
  bit sram_flip_request;
  int sram_flip_page;
  bit [255:0] sram_flip_mask;
  int sram_flip_ways;

  // Lines the block must never touch downstream
  bit forbidden_lines[longint unsigned];

  localparam int DIR_READ = 0;
  localparam int DIR_WRITE = 1;
  localparam int DIR_BOTH = 2;

  // --------------------------------------------------------------------------
  // APB requests
  // --------------------------------------------------------------------------
  typedef struct {
    bit        write;
    bit [11:0] addr;
    bit [31:0] data;
    bit [3:0]  strb;
  } apb_req_t;

  apb_req_t apb_q[$];
  bit apb_done;
  bit [31:0] apb_rdata;
  bit apb_slverr;

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------
  event tick;
  bit tb_rst_n;
  longint unsigned cycle;
  longint unsigned last_progress;
  longint unsigned max_cycles = 2000000;
  int tb_errors;
  bit check_constants;
  logic irq_pin;
  string test_name = "smoke";
  string variant_name;
  int seed = 1;
  int unsigned meta_rd_inflight;
  int unsigned meta_rd_inflight_max;
  longint unsigned ar_cycle_by_id[2][256];
  longint unsigned ar_cycle_by_page[int];
  longint unsigned r_done_by_id[2][256];
  longint unsigned b_done_by_id[2][256];
  longint unsigned dram_demand_writes;
  longint unsigned b_count_by_id[2][256];
  // R beats and SLVERR beats by ID, counted from reset
  longint unsigned r_count_by_id[2][256];
  longint unsigned r_slverr_by_id[2][256];
  longint unsigned far_aw_line_by_id[int];
  longint unsigned far_b_cycle_by_line[longint unsigned];
  longint unsigned max_read_wait;
  longint unsigned max_write_wait;
  longint unsigned max_burst_read_wait;
  // the same waits without the cycles in which the host withholds READY
  longint unsigned max_read_wait_net;
  longint unsigned max_write_wait_net;
  bit wait_measure;
  longint unsigned max_frame_wait;
  // requests the lock unit holds at this edge
  int unsigned lock_held_count;
  // ports at the falling edge, as the next rising edge samples them
  event fall;
  bit fall_rst_n;
  string fall_busy;
  bit [1:0] fall_arready;
  bit [1:0] fall_awready;
  bit [1:0] fall_arvalid;
  bit [1:0] fall_awvalid;

  // Classes of the cycles of a host line, from its lookup to its completion
  localparam int WAIT_LOOKUP = 0;
  localparam int WAIT_LOCK = 1;
  localparam int WAIT_ENGINE = 2;
  localparam int WAIT_FRAME = 3;
  localparam int WAIT_COPIER = 4;
  localparam int WAIT_DOWNSTREAM = 5;
  localparam int WAIT_CLASSES = 6;
  localparam string WaitClassName[WAIT_CLASSES] = '{
      "lookup", "lock", "engine", "frame", "copier", "downstream"
  };
  longint unsigned wait_worst_total;
  longint unsigned wait_worst_part[WAIT_CLASSES];
  bit wait_worst_write;
  // longest lock hold of a migration so far, by migration kind
  longint unsigned max_lock_hold[16];
  // from the migration checker: longest lock by kind since reset, and the
  // commits that waited for a hold place before a final pass
  longint unsigned mig_hold_max[16];
  longint unsigned mig_place_waits;
  longint unsigned mig_place_wait_max;
  longint unsigned mig_place_wait_age;
  // when nonzero, only requests accepted up to this cycle are measured
  longint unsigned measure_cutoff;
  // longest wait of a measured request still pending, taken on request
  bit pending_scan;
  longint unsigned oldest_pending_wait;

  // Migration traffic seen on a watched DRAM or far line range
  longint unsigned watch_lo = 1;
  longint unsigned watch_hi = 0;
  bit watch_far;
  bit watch_write;
  bit watch_hit;
  longint unsigned watch_cycle;
  // every watched DRAM read while the log is on, line and cycle
  bit watch_log_on;
  longint unsigned watch_log_line[$];
  longint unsigned watch_log_cycle[$];
  // DRAM reads of each line of any class while counting is on
  bit dram_read_count_on;
  int unsigned dram_read_count[longint unsigned];
  longint unsigned mig_reads;
  longint unsigned mig_writes;
  longint unsigned far_reads;
  longint unsigned far_writes;
  longint unsigned far_write_responses;
  // migration reads and write responses on a DRAM line range, for spans
  bit mig_log_on;
  longint unsigned mig_log_lo;
  longint unsigned mig_log_hi;
  longint unsigned mig_log_line[$];
  longint unsigned mig_log_cycle[$];
  bit mig_log_write[$];
  // demand writes on the same range while the log is on
  longint unsigned dem_log_line[$];
  longint unsigned dem_log_cycle[$];

  function automatic void tb_fail(string msg);
    tb_errors++;
    if (tb_errors <= 20) $display("TB ERROR @%0d: %s", cycle, msg);
  endfunction

  function automatic void end_test();
    int errors;
    errors = tb_errors + ref_errors();
    $display("INFO %s %s lines=%0d dram_reads=%0d dram_writes=%0d max_read_wait=%0d", variant_name,
             test_name, rd_lines_done + wr_lines_done, dram_reads, dram_writes, max_read_wait);
    if (errors == 0)
      $display("PASS %s %s seed=%0d cycles=%0d", variant_name, test_name, seed, cycle);
    else $display("FAIL %s %s seed=%0d errors=%0d", variant_name, test_name, seed, errors);
    $finish;
  endfunction

  // --------------------------------------------------------------------------
  // DRAM helpers
  // --------------------------------------------------------------------------
  function automatic bit [511:0] dram_peek(longint unsigned line);
    bit [511:0] data;
    if (dram_mem.exists(line)) return dram_mem[line];
    if (line >= pattern_floor) begin
      ref_pattern(line, data);
      return data;
    end
    return '0;
  endfunction

  function automatic void tb_dram_peek_line(input longint unsigned line, output bit [511:0] data);
    data = dram_peek(line);
  endfunction

  function automatic void tb_dram_poke_line(input longint unsigned line, input bit [511:0] data);
    dram_mem[line] = data;
  endfunction

  function automatic void tb_far_peek_half(input longint unsigned unit, output bit [255:0] data);
    data = far_mem.exists(unit) ? far_mem[unit] : '0;
  endfunction

  function automatic void tb_far_poke_half(input longint unsigned unit, input bit [255:0] data);
    far_mem[unit] = data;
  endfunction

  function automatic void dram_poke(longint unsigned line, bit [511:0] data, bit [63:0] strb);
    bit [511:0] old;
    old = dram_peek(line);
    for (int i = 0; i < 64; i++) begin
      if (strb[i]) old[8*i+:8] = data[8*i+:8];
    end
    dram_mem[line] = old;
  endfunction

  // A rule marked demand_only skips the metadata and migration classes,
  // whose IDs have bit 7 set.
  function automatic bit [1:0] dram_inject(longint unsigned line, bit write, bit [7:0] id);
    foreach (inject_rules[i]) begin
      if (line >= inject_rules[i].lo && line <= inject_rules[i].hi &&
          (inject_rules[i].dir == DIR_BOTH || inject_rules[i].dir == int'(write)) &&
          (!inject_rules[i].demand_only || !id[7]) &&
          inject_rules[i].count != 0 && $urandom_range(
              99
          ) < inject_rules[i].pct) begin
        if (inject_rules[i].count > 0) inject_rules[i].count--;
        return RESP_SLVERR;
      end
    end
    return RESP_OKAY;
  endfunction

  function automatic longint unsigned tt_line(int page);
    return (longint'(TT_BASE) << 6) + longint'(page / 2);
  endfunction

  // Near frames of the standard map lie above the chunk pool.
  function automatic longint unsigned near_frame(int page);
    return longint'(POOL_FRAMES + (page * 4099 + 77) % (MGD_FRAMES - POOL_FRAMES));
  endfunction

  function automatic longint unsigned data_line(int page, int line_in_page);
    return ((longint'(MGD_BASE) + near_frame(page)) << 6) + longint'(line_in_page);
  endfunction

  // Writes a page's entry through the model into the DRAM image.
  function automatic void set_entry(int page, int state, int frame, int flip_a = -1,
                                    int flip_b = -1);
    bit [255:0] image;
    bit [511:0] data;
    bit [ 63:0] strb;
    ref_set_entry(page, state, frame, flip_a, flip_b, image);
    data = {image, image};
    strb = page[0] ? {{32{1'b1}}, 32'h0} : {32'h0, {32{1'b1}}};
    dram_poke(tt_line(page), data, strb);
  endfunction

  function automatic bit [255:0] dram_entry(int page);
    bit [511:0] line;
    line = dram_peek(tt_line(page));
    return page[0] ? line[511:256] : line[255:0];
  endfunction

  // Heat and stamp are hints (HIC-POL-03): a sampled access may rewrite them
  // at any time, so an entry matches when every other payload bit is equal
  // and each word is a clean codeword.
  function automatic bit entry_matches(int page, bit [255:0] expected);
    bit [255:0] seen;
    bit [ 56:0] seen_data;
    bit [ 56:0] expected_data;
    bit [  5:0] syndrome;
    int         bit_index;
    seen = dram_entry(page);
    for (int word = 0; word < 4; word++) begin
      syndrome = 6'd0;
      for (int pos = 1; pos < 64; pos++) if (seen[64*word+pos]) syndrome ^= pos[5:0];
      if (syndrome != 6'd0 || ^seen[64*word+:64]) return 1'b0;
    end
    if (seen[255:64] !== expected[255:64]) return 1'b0;
    bit_index = 0;
    for (int pos = 1; pos < 64; pos++) begin
      if ((pos & (pos - 1)) != 0) begin
        seen_data[bit_index] = seen[pos];
        expected_data[bit_index] = expected[pos];
        bit_index++;
      end
    end
    seen_data[31:16] = 16'd0;
    expected_data[31:16] = 16'd0;
    return seen_data == expected_data;
  endfunction

  // --------------------------------------------------------------------------
  // Host request helpers
  // --------------------------------------------------------------------------
  function automatic void push_read(int port, int id, longint unsigned addr, int len,
                                    bit [1:0] burst = BURST_INCR, int size = 6, int gap = 0);
    host_req_t r;
    r.id = id[7:0];
    r.addr = addr[39:0];
    r.len = len[7:0];
    r.size = size[2:0];
    r.burst = burst;
    r.lock = 1'b0;
    r.gap = gap;
    if (port == 0) ar_q0.push_back(r);
    else ar_q1.push_back(r);
  endfunction

  function automatic bit [63:0] random_strb(int mode);
    bit [63:0] s;
    case (mode)
      0: s = '1;
      1: s = {$urandom, $urandom};
      2: s = '0;
      default: s = ($urandom_range(3) == 0) ? {$urandom, $urandom} : '1;
    endcase
    return s;
  endfunction

  function automatic bit [511:0] random_line();
    bit [511:0] d;
    for (int i = 0; i < 16; i++) d[32*i+:32] = $urandom;
    return d;
  endfunction

  function automatic void push_write(int port, int id, longint unsigned addr, int len,
                                     bit [1:0] burst = BURST_INCR, int size = 6, int gap = 0,
                                     int strb_mode = 3);
    host_req_t  r;
    host_beat_t b;
    r.id = id[7:0];
    r.addr = addr[39:0];
    r.len = len[7:0];
    r.size = size[2:0];
    r.burst = burst;
    r.lock = 1'b0;
    r.gap = gap;
    if (port == 0) aw_q0.push_back(r);
    else aw_q1.push_back(r);
    for (int i = 0; i <= len; i++) begin
      b.data = random_line();
      b.strb = random_strb(strb_mode);
      b.last = (i == len);
      if (port == 0) w_q0.push_back(b);
      else w_q1.push_back(b);
    end
  endfunction

  function automatic int host_pending();
    return ar_q0.size() + ar_q1.size() + aw_q0.size() + aw_q1.size() + w_q0.size() +
        w_q1.size() + presented + ref_outstanding();
  endfunction

  `include "hic_tb_env.svh"

endpackage
