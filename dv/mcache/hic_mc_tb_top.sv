// ============================================================================
// hic_mc_tb_top.sv : metadata cache unit testbench
// ============================================================================

`include "hic_defs.vh"

module hic_mc_tb_top #(
    parameter int MC_SETS  = `HIC_MC_SETS,
    parameter int MC_MSHRS = `HIC_MC_MSHRS,
    parameter int MC_WBUF  = `HIC_MC_WBUF
);
  import hic_mc_tb_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam int WATCHDOG_CYCLES = 4000;
  localparam int TABLE_PAGES = 1 << 20;
  localparam int MSHR_SOURCES = 16;
  localparam int WBUF_SOURCE_FIRST = 16;
  localparam int WBUF_SOURCE_LAST = 31;
  localparam int RACE_SLACK = 4;
  localparam int ERROR_SETTLE = 16;
  localparam int MAX_MESSAGES = 20;
  localparam string UNIT_NAME = (MC_SETS == `HIC_MC_SETS && MC_MSHRS == `HIC_MC_MSHRS &&
                                 MC_WBUF == `HIC_MC_WBUF) ? "mcache" : "mcache_reduced";

  // --------------------------------------------------------------------------
  // Clock, reset and design ports
  // --------------------------------------------------------------------------
  bit clk = 1'b0;
  always #5 clk = ~clk;

  logic                       rst_n = 1'b0;
  logic [          LANES-1:0] lq_valid = '0;
  wire  [          LANES-1:0] lq_ready;
  logic [   LANES*LINE_W-1:0] lq_line = '0;
  logic [    LANES*TAG_W-1:0] lq_tag = '0;
  wire  [          LANES-1:0] dp_valid;
  wire  [    LANES*TAG_W-1:0] dp_tag;
  wire  [   LANES*LINE_W-1:0] dp_line;
  wire  [        LANES*2-1:0] dp_kind;
  wire  [LANES*PAYLOAD_W-1:0] dp_entry;
  logic [          LANES-1:0] dp_ready = '0;
  wire                        mr_valid;
  logic                       mr_ready = 1'b0;
  wire  [         LINE_W-1:0] mr_addr;
  wire  [                5:0] mr_src;
  wire                        mw_valid;
  logic                       mw_ready = 1'b0;
  wire  [         LINE_W-1:0] mw_addr;
  wire  [                5:0] mw_src;
  wire  [              511:0] mw_data;
  wire  [               63:0] mw_strb;
  logic                       mrr_valid = 1'b0;
  logic [                5:0] mrr_src = '0;
  logic [              511:0] mrr_data = '0;
  logic [                1:0] mrr_resp = '0;
  logic                       mbr_valid = 1'b0;
  logic [                5:0] mbr_src = '0;
  logic [                1:0] mbr_resp = '0;
  logic [         PAGE_W-1:0] cfg_tt_base = '0;
  wire                        err_valid;
  wire  [     `HIC_ERR_W-1:0] err_rec;
  wire                        err_host;
  wire  [                2:0] err_drop;
  wire  [                2:0] ev_meta_hit;
  wire  [                2:0] ev_meta_miss;
  wire                        ev_meta_wb;
  wire                        ev_ecc_corr;
  wire                        ev_ecc_uncorr;
  wire                        mc_idle;

  // operation, replay, heat and command lanes
  localparam int CODE_W = 3;
  localparam int CTX_W = 5;
  localparam int MK_W = 4;
  logic [          LANES-1:0] lq_full = '0;
  logic [          LANES-1:0] lr_valid = '0;
  wire  [          LANES-1:0] lr_ready;
  logic [   LANES*LINE_W-1:0] lr_line = '0;
  logic [    LANES*TAG_W-1:0] lr_tag = '0;
  logic [          LANES-1:0] lr_full = '0;
  logic [          LANES-1:0] mo_valid = '0;
  wire  [          LANES-1:0] mo_ready;
  logic [   LANES*CODE_W-1:0] mo_code = '0;
  logic [   LANES*PAGE_W-1:0] mo_page = '0;
  logic [    LANES*CTX_W-1:0] mo_ctx = '0;
  logic [     LANES*MK_W-1:0] mo_kind = '0;
  logic [LANES*PAYLOAD_W-1:0] mo_entry = '0;
  logic [          LANES-1:0] ho_valid = '0;
  wire  [          LANES-1:0] ho_ready;
  logic [   LANES*PAGE_W-1:0] ho_page = '0;
  wire  [          LANES-1:0] cq_valid;
  wire  [   LANES*PAGE_W-1:0] cq_page;
  wire  [    LANES*TAG_W-1:0] cq_tag;
  wire  [LANES*`HIC_LINE_IN_PAGE_W-1:0] cq_line;
  wire  [   LANES*CODE_W-1:0] dp_op;
  wire  [    LANES*CTX_W-1:0] dp_ctx;
  wire  [     LANES*MK_W-1:0] dp_mkind;
  wire  [LANES*PAYLOAD_W-1:0] dp_new;
  wire  [          LANES-1:0] dp_miss;
  wire  [          LANES-1:0] dp_full;
  logic [          LANES-1:0] dw_valid = '0;
  logic [LANES*PAYLOAD_W-1:0] dw_entry = '0;
  wire  [          LANES-1:0] fe_valid;
  wire  [   LANES*PAGE_W-1:0] fe_page;
  wire  [          LANES-1:0] wf_valid;
  int                         wf_seen      [LANES];

  // ways made clean, counted per bank
  always @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (!rst_n) wf_seen[lane] <= 0;
      else if (wf_valid[lane]) wf_seen[lane] <= wf_seen[lane] + 1;
    end
  end
  logic                       mc_cmd_valid = 1'b0;
  wire                        mc_cmd_ready;
  logic                       mc_cmd_flush = 1'b0;
  logic [         PAGE_W-1:0] mc_cmd_page = '0;
  logic [         PAGE_W-1:0] mc_cmd_count = '0;
  wire                        mc_cmd_done;
  wire  [                1:0] mc_cmd_status;
  wire  [         PAGE_W-1:0] mc_cmd_result;

  hic_mcache #(
      .SETS (MC_SETS),
      .MSHRS(MC_MSHRS),
      .WBUF (MC_WBUF)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .lq_valid     (lq_valid),
      .lq_ready     (lq_ready),
      .lq_line      (lq_line),
      .lq_tag       (lq_tag),
      .lq_full      (lq_full),
      .lr_valid     (lr_valid),
      .lr_ready     (lr_ready),
      .lr_line      (lr_line),
      .lr_tag       (lr_tag),
      .lr_full      (lr_full),
      .mo_valid     (mo_valid),
      .mo_ready     (mo_ready),
      .mo_code      (mo_code),
      .mo_page      (mo_page),
      .mo_ctx       (mo_ctx),
      .mo_kind      (mo_kind),
      .mo_entry     (mo_entry),
      .ho_valid     (ho_valid),
      .ho_ready     (ho_ready),
      .ho_page      (ho_page),
      .cq_valid     (cq_valid),
      .cq_page      (cq_page),
      .cq_line      (cq_line),
      .cq_tag       (cq_tag),
      .dp_valid     (dp_valid),
      .dp_tag       (dp_tag),
      .dp_line      (dp_line),
      .dp_kind      (dp_kind),
      .dp_entry     (dp_entry),
      .dp_op        (dp_op),
      .dp_ctx       (dp_ctx),
      .dp_mkind     (dp_mkind),
      .dp_new       (dp_new),
      .dp_miss      (dp_miss),
      .dp_full      (dp_full),
      .dp_ready     (dp_ready),
      .dw_valid     (dw_valid),
      .dw_entry     (dw_entry),
      .fe_valid     (fe_valid),
      .fe_page      (fe_page),
      .wf_valid     (wf_valid),
      .mc_cmd_valid (mc_cmd_valid),
      .mc_cmd_ready (mc_cmd_ready),
      .mc_cmd_flush (mc_cmd_flush),
      .mc_cmd_page  (mc_cmd_page),
      .mc_cmd_count (mc_cmd_count),
      .mc_cmd_done  (mc_cmd_done),
      .mc_cmd_status(mc_cmd_status),
      .mc_cmd_result(mc_cmd_result),
      .mr_valid     (mr_valid),
      .mr_ready     (mr_ready),
      .mr_addr      (mr_addr),
      .mr_src       (mr_src),
      .mw_valid     (mw_valid),
      .mw_ready     (mw_ready),
      .mw_addr      (mw_addr),
      .mw_src       (mw_src),
      .mw_data      (mw_data),
      .mw_strb      (mw_strb),
      .mrr_valid    (mrr_valid),
      .mrr_src      (mrr_src),
      .mrr_data     (mrr_data),
      .mrr_resp     (mrr_resp),
      .mbr_valid    (mbr_valid),
      .mbr_src      (mbr_src),
      .mbr_resp     (mbr_resp),
      .cfg_tt_base  (cfg_tt_base),
      .err_valid    (err_valid),
      .err_rec      (err_rec),
      .err_host     (err_host),
      .err_drop     (err_drop),
      .ev_meta_hit  (ev_meta_hit),
      .ev_meta_miss (ev_meta_miss),
      .ev_meta_wb   (ev_meta_wb),
      .ev_ecc_corr  (ev_ecc_corr),
      .ev_ecc_uncorr(ev_ecc_uncorr),
      .mc_idle      (mc_idle)
  );

  // --------------------------------------------------------------------------
  // Knobs set by the tests
  // --------------------------------------------------------------------------
  int lq_rate = 100;
  int dp_ready_rate = 100;
  int mr_ready_rate = 100;
  int mw_ready_rate = 100;
  bit mw_hold = 1'b0;
  int read_latency_min = 10;
  int read_latency_max = 10;
  int write_latency_min = 10;
  int write_latency_max = 10;
  bit reorder = 1'b0;
  int read_error_permille = 0;
  int write_error_permille = 0;
  int exokay_percent = 0;
  int reset_cycles_left = 0;
  bit present_on_release = 1'b0;
  int fail_read_next            [bit [LINE_W-1:0]];
  int fail_write_next           [bit [LINE_W-1:0]];
  bit fail_write_always         [bit [LINE_W-1:0]];
  bit fail_page_always          [int];

  // --------------------------------------------------------------------------
  // Testbench state
  // --------------------------------------------------------------------------
  typedef struct {
    bit [LINE_W-1:0] line;
    int              id;
    bit              full;
  } request_t;

  typedef struct {
    bit [LINE_W-1:0] line;
    bit [5:0]        src;
    longint          due;
  } read_t;

  typedef struct {
    bit [LINE_W-1:0] line;
    bit [5:0]        src;
    bit [511:0]      data;
    bit [63:0]       strb;
    longint          due;
  } write_t;

  typedef struct {
    bit [LINE_W-1:0] line;
    longint          time_of;
    bit              failed;
    entry_status_t   status[2];
  } fill_event_t;

  string                    test_name = "none";
  int unsigned              seed = 1;
  longint                   cycle = 0;
  int                       errors = 0;
  string                    first_error = "";
  longint                   last_progress = 0;
  bit                       test_done = 1'b0;

  // Request streams and scoreboard
  request_t                 stream_q                   [LANES]                [$];
  bit                       present_valid              [LANES];
  request_t                 present_request            [LANES];
  bit          [ TAG_W-1:0] present_tag                [LANES];
  bit                       tag_busy                   [  256];
  bit                       sb_valid                   [  256];
  bit                       sb_held                    [  256];
  bit                       sb_full                    [  256];
  bit          [LINE_W-1:0] sb_line                    [  256];
  int                       sb_id                      [  256];
  longint                   sb_handshake               [  256];
  int                       next_id = 0;
  int                       release_id = -1;
  longint                   release_cycle = 0;
  longint                   handshake_of               [int];
  int                       outstanding = 0;
  int                       accepted = 0;
  int                       dispatched = 0;

  // Results by request id
  bit                       result_done                [int];
  bit          [       1:0] result_kind                [int];
  payload_t                 result_payload             [int];
  int                       result_latency             [int];

  // DRAM model
  bit          [     511:0] memory                     [bit     [LINE_W-1:0]];
  payload_t                 ref_payload                [int];
  bit                       dirty                      [int];
  longint                   error_since                [int];
  bit                       dram_error                 [int];
  int                       writeback_fails            [int];
  bit                       pinned                     [int];
  int                       set_pinned                 [int];
  longint                   set_full_to                [int];
  int                       pinned_total = 0;
  longint                   stuck_from = -1;
  longint                   stuck_to = -1;
  read_t                    reads_in_flight            [    $];
  write_t                   writes_in_flight           [    $];
  fill_event_t              fill_events                [    $];
  int                       read_count                 [bit     [LINE_W-1:0]];
  int                       corrected_fills            [bit     [LINE_W-1:0]];
  int                       write_count                [bit     [LINE_W-1:0]];
  longint                   write_times                [int]                  [$];
  bit                       read_src_busy              [   64];
  bit                       write_src_busy             [   64];
  int                       max_reads_in_flight = 0;
  bit                       mr_stall = 1'b0;
  bit          [LINE_W-1:0] mr_stall_addr;
  bit          [       5:0] mr_stall_src;
  bit                       mw_stall = 1'b0;
  bit          [LINE_W-1:0] mw_stall_addr;
  bit          [       5:0] mw_stall_src;
  bit          [     511:0] mw_stall_data;
  bit          [      63:0] mw_stall_strb;

  // Expected and observed event counts
  longint                   total_hit = 0;
  longint                   total_miss = 0;
  longint                   total_wb = 0;
  longint                   total_corr = 0;
  longint                   total_uncorr = 0;
  longint                   expect_corr = 0;
  longint                   expect_uncorr = 0;
  longint                   mw_handshakes = 0;
  longint                   mr_handshakes = 0;
  longint                   records                    [bit     [       7:0]];
  longint                   expect_records             [bit     [       7:0]];
  longint                   dropped = 0;
  longint                   pinned_dispatches = 0;
  longint                   clean_writebacks = 0;
  bit                       pinned_line_address = 1'b0;
  bit          [`HIC_ERR_W-1:0] last_record;
  bit                       last_record_host;
  bit                       sram_broken                [int];
  longint                   kind_count                 [    4];
  longint                   error_entries = 0;
  longint                   lq_stall_cycles = 0;
  longint                   dp_low_dispatches = 0;
  string                    tb_fault = "";

  // Admission control
  int                       low_run_dispatches         [LANES];

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic void fail(string message);
    errors++;
    if (errors == 1) first_error = message;
    if (errors <= MAX_MESSAGES) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  function automatic bit [LINE_W-1:0] table_line(int page);
    return (LINE_W'(cfg_tt_base) << 6) + LINE_W'(page >> 1);
  endfunction

  function automatic bit [LINE_W-1:0] host_line(int page, int offset);
    return {PAGE_W'(page), 6'(offset)};
  endfunction

  function automatic int page_of_host_line(bit [LINE_W-1:0] line);
    return int'(line[LINE_W-1:6]);
  endfunction

  function automatic int set_key(int page);
    return page & (4 * MC_SETS - 1);
  endfunction

  // Creates the two entries of a table line on first use
  function automatic void ensure_line(bit [LINE_W-1:0] line);
    bit [511:0] data;
    int page_pair;
    if (memory.exists(line)) return;
    page_pair = int'(line - (LINE_W'(cfg_tt_base) << 6));
    for (int half = 0; half < 2; half++) begin
      int page;
      page = page_pair * 2 + half;
      if (!ref_payload.exists(page)) ref_payload[page] = random_payload();
      data[half*ENTRY_W+:ENTRY_W] = entry_encode(ref_payload[page]);
      if (tb_fault == "payload") ref_payload[page][100] = ~ref_payload[page][100];
    end
    memory[line] = data;
  endfunction

  function automatic void ensure_page(int page);
    ensure_line(table_line(page));
  endfunction

  function automatic entry_t dram_entry(int page);
    ensure_page(page);
    return memory[table_line(page)][(page&1)*ENTRY_W+:ENTRY_W];
  endfunction

  function automatic void set_dram_entry(int page, entry_t entry);
    bit [511:0] data;
    ensure_page(page);
    data = memory[table_line(page)];
    data[(page&1)*ENTRY_W+:ENTRY_W] = entry;
    memory[table_line(page)] = data;
  endfunction

  // Flips one bit, or two bits of one word, of the DRAM copy
  function automatic void inject_error(int page, int flips, int word = -1, int bit0 = -1);
    entry_t entry;
    int first;
    int second;
    entry = dram_entry(page);
    if (word < 0) word = $urandom_range(0, WORDS - 1);
    first = (bit0 < 0) ? $urandom_range(0, CW_W - 1) : bit0;
    entry[word*CW_W+first] = ~entry[word*CW_W+first];
    if (flips == 2) begin
      do second = $urandom_range(0, CW_W - 1); while (second == first);
      entry[word*CW_W+second] = ~entry[word*CW_W+second];
    end
    set_dram_entry(page, entry);
  endfunction

  function automatic void repair_entry(int page);
    set_dram_entry(page, entry_encode(ref_payload[page]));
  endfunction

  function automatic int page_of_write(bit [LINE_W-1:0] line, bit [63:0] strb);
    int page_pair;
    page_pair = int'(line - (LINE_W'(cfg_tt_base) << 6));
    return page_pair * 2 + (strb[32] ? 1 : 0);
  endfunction

  function automatic bit error_state_now(int page);
    return error_since.exists(page) && error_since[page] >= 0;
  endfunction

  // Marks the page as held in the ERROR state
  function automatic void enter_error(int page);
    int key;
    error_since[page] = cycle;
    error_entries++;
    if (!pinned.exists(page) || !pinned[page]) begin
      pinned[page] = 1'b1;
      key = set_key(page);
      if (!set_pinned.exists(key)) set_pinned[key] = 0;
      set_pinned[key]++;
      if (set_pinned[key] >= `HIC_MC_WAYS) set_full_to[key] = -1;
      pinned_total++;
      if (pinned_total >= MC_WBUF && stuck_from < 0) stuck_from = cycle;
    end
  endfunction

  function automatic void leave_pinned(int page);
    int key;
    if (pinned.exists(page) && pinned[page]) begin
      pinned[page] = 1'b0;
      key = set_key(page);
      if (set_pinned[key] >= `HIC_MC_WAYS && set_pinned[key] - 1 < `HIC_MC_WAYS)
        set_full_to[key] = cycle;
      set_pinned[key]--;
      pinned_total--;
      if (pinned_total < MC_WBUF && stuck_from >= 0) begin
        stuck_from = -1;
        stuck_to   = cycle;
      end
    end
  endfunction

  // Every write-back buffer entry holds a pinned entry, so a miss whose
  // victims are all dirty answers PINNED as well
  function automatic bit buffer_was_stuck(longint since);
    return stuck_from >= 0 || stuck_to >= since - RACE_SLACK;
  endfunction

  function automatic bit set_was_full(int page, longint since);
    int key;
    key = set_key(page);
    if (set_pinned.exists(key) && set_pinned[key] >= `HIC_MC_WAYS) return 1'b1;
    return set_full_to.exists(key) && set_full_to[key] >= since - RACE_SLACK;
  endfunction

  function automatic bit fill_event_seen(int page, longint since, longint latest, bit failed,
                                         entry_status_t status);
    bit [LINE_W-1:0] line;
    line = table_line(page);
    foreach (fill_events[i]) begin
      if (fill_events[i].line == line && fill_events[i].time_of >= since - RACE_SLACK &&
          fill_events[i].time_of <= latest && fill_events[i].failed == failed &&
          (failed || fill_events[i].status[page&1] == status))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Dispatch check against the reference table
  // --------------------------------------------------------------------------
  function automatic void check_dispatch(int lane, bit [TAG_W-1:0] tag, bit [LINE_W-1:0] line,
                                         bit [1:0] kind, payload_t payload);
    int page;
    longint since;
    if (!sb_valid[tag]) begin
      fail($sformatf("lane %0d dispatched tag %02x that is not outstanding", lane, tag));
      return;
    end
    if (sb_line[tag] != line)
      fail($sformatf("lane %0d tag %02x line %09x, expected %09x", lane, tag, line, sb_line[tag]));
    if (dp_full[lane] != sb_full[tag])
      fail($sformatf("lane %0d tag %02x dp_full %0d, expected %0d", lane, tag, dp_full[lane],
                     sb_full[tag]));
    page  = page_of_host_line(sb_line[tag]);
    since = sb_handshake[tag];
    if ((page & 3) != lane) fail($sformatf("page %07x dispatched on lane %0d", page, lane));
    case (kind)
      KIND_OK: begin
        ensure_page(page);
        if (error_state_now(page) && cycle > error_since[page] + ERROR_SETTLE) begin
          if (payload[2:0] != STATE_ERROR)
            fail($sformatf(
                 "page %07x in ERROR since cycle %0d dispatched state %0d",
                 page,
                 error_since[page],
                 payload[2:0]
                 ));
        end else if (error_state_now(page)) begin
          if (payload[2:0] != STATE_ERROR && payload != ref_payload[page])
            fail($sformatf("page %07x payload mismatch around its ERROR transition", page));
        end else if (payload != ref_payload[page]) begin
          fail($sformatf(
               "page %07x tag %02x payload %057x, expected %057x",
               page,
               tag,
               payload,
               ref_payload[page]
               ));
        end
      end
      KIND_UNCORR: begin
        if (!fill_event_seen(page, since, cycle, 1'b0, ENTRY_DOUBLE) && !sram_broken.exists(page))
          fail($sformatf("page %07x tag %02x UNCORR without a double-error fill", page, tag));
      end
      KIND_FILL_ERR: begin
        if (!fill_event_seen(page, since, cycle, 1'b1, ENTRY_CLEAN))
          fail($sformatf("page %07x tag %02x FILL_ERR without a failed fill", page, tag));
      end
      default: begin
        pinned_dispatches++;
        if (!set_was_full(page, since) && !buffer_was_stuck(since))
          fail($sformatf(
               "page %07x tag %02x PINNED while its set has %0d pinned entries",
               page,
               tag,
               set_pinned.exists(
                   set_key(page)
               ) ? set_pinned[set_key(
                   page
               )] : 0
               ));
      end
    endcase
    kind_count[kind]++;
    dispatched++;
    if (kind == KIND_OK && hold_host(page, tag, line, dp_full[lane])) return;
    result_done[sb_id[tag]] = 1'b1;
    result_kind[sb_id[tag]] = kind;
    result_payload[sb_id[tag]] = payload;
    result_latency[sb_id[tag]] = int'(cycle - since);
    sb_valid[tag] = 1'b0;
    tag_busy[tag] = 1'b0;
    outstanding--;
  endfunction

  // --------------------------------------------------------------------------
  // Metadata write check
  // --------------------------------------------------------------------------
  function automatic void check_write(bit [LINE_W-1:0] line, bit [5:0] src, bit [511:0] data,
                                      bit [63:0] strb);
    int page;
    payload_t payload;
    entry_status_t status;
    bit [LINE_W-1:0] table_first;
    table_first = LINE_W'(cfg_tt_base) << 6;
    if (line < table_first || line >= table_first + TABLE_PAGES / 2) begin
      fail($sformatf("metadata write to line %09x outside the table", line));
      return;
    end
    if (src < WBUF_SOURCE_FIRST || src > WBUF_SOURCE_LAST)
      fail($sformatf("metadata write with source %0d", src));
    if (strb != 64'h0000_0000_FFFF_FFFF && strb != 64'hFFFF_FFFF_0000_0000) begin
      fail($sformatf("metadata write to line %09x with strobes %016x", line, strb));
      return;
    end
    page   = page_of_write(line, strb);
    status = entry_decode(data[(page&1)*ENTRY_W+:ENTRY_W], payload);
    ensure_page(page);
    if (status != ENTRY_CLEAN) fail($sformatf("write-back of page %07x is not a codeword", page));
    if (error_state_now(page)) begin
      if (payload[2:0] != STATE_ERROR)
        fail($sformatf("write-back of page %07x in ERROR carries state %0d", page, payload[2:0]));
    end else if (data[(page&1)*ENTRY_W+:ENTRY_W] != entry_encode(ref_payload[page]) &&
                 !is_version(page, data[(page&1)*ENTRY_W+:ENTRY_W])) begin
      fail($sformatf("write-back of page %07x differs from the corrected entry", page));
    end
    if (!(dirty.exists(page) && dirty[page]) && !error_state_now(page)) clean_writebacks++;
    write_times[page].push_back(cycle);
  endfunction

  // --------------------------------------------------------------------------
  // Cycle model
  // --------------------------------------------------------------------------
  // Outputs carry no reset term and are checked from the second edge in
  // reset, when the flops behind them have been reset.
  bit reset_held = 1'b0;

  always @(posedge clk) reset_held <= !rst_n;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      // Outputs while in reset
      if (reset_held && (lq_ready != '0 || dp_valid != '0 || mr_valid || mw_valid || err_valid))
        fail($sformatf(
             "output valid or ready during reset: lq_ready %b dp_valid %b mr %b mw %b err %b",
             lq_ready,
             dp_valid,
             mr_valid,
             mw_valid,
             err_valid
             ));
      reset_models();
      last_progress = cycle;
      if (reset_cycles_left > 0) reset_cycles_left--;
      if (reset_cycles_left == 0) begin
        rst_n <= 1'b1;
        if (present_on_release) begin
          present_on_release = 1'b0;
          try_present(0, 1'b1);
          if (present_valid[0]) begin
            release_id = present_request[0].id;
            release_cycle = cycle + 1;
          end
        end
      end
      drive_requests(reset_cycles_left == 0);
      if (reset_cycles_left == 0) dp_ready <= '1;
    end else begin
      monitor_lookups();
      monitor_lanes();
      monitor_dispatch();
      remember_compare();
      monitor_metadata();
      monitor_events();
      check_idle();
      if (reset_cycles_left > 0) begin
        rst_n <= 1'b0;
        drive_idle();
      end else begin
        for (int s = 0; s < LANES; s++) try_present(s, 1'b0);
        drive_requests(1'b1);
        drive_lanes(1'b1);
        drive_responses();
      end
      if ((outstanding > 0 || pending_requests() > 0) &&
          cycle - last_progress > WATCHDOG_CYCLES && !test_done) begin
        fail($sformatf(
             "watchdog: no progress for %0d cycles, %0d outstanding, %0d waiting",
             WATCHDOG_CYCLES,
             outstanding,
             pending_requests()
             ));
        finish_test();
      end
    end
  end

  function automatic int pending_requests();
    int count;
    count = 0;
    for (int s = 0; s < LANES; s++) count += stream_q[s].size() + int'(present_valid[s]);
    return count;
  endfunction

  function automatic void reset_models();
    for (int s = 0; s < LANES; s++) begin
      if (present_valid[s]) tag_busy[present_tag[s]] = 1'b0;
      present_valid[s] = 1'b0;
      low_run_dispatches[s] = 0;
    end
    for (int t = 0; t < 256; t++) begin
      if (sb_valid[t]) outstanding--;
      sb_valid[t] = 1'b0;
      tag_busy[t] = 1'b0;
    end
    reads_in_flight.delete();
    writes_in_flight.delete();
    for (int i = 0; i < 64; i++) begin
      read_src_busy[i]  = 1'b0;
      write_src_busy[i] = 1'b0;
    end
    mr_stall = 1'b0;
    mw_stall = 1'b0;
    reset_lanes();
    foreach (error_since[page])
    if (!(dram_error.exists(page) && dram_error[page])) error_since[page] = -1;
    foreach (pinned[page]) leave_pinned(page);
    foreach (writeback_fails[page]) writeback_fails[page] = 0;
    foreach (dirty[page]) dirty[page] = 1'b0;
    total_hit = 0;
    total_miss = 0;
    total_wb = 0;
    total_corr = 0;
    total_uncorr = 0;
    expect_corr = 0;
    expect_uncorr = 0;
    mw_handshakes = 0;
    accepted = 0;
    dispatched = 0;
    records.delete();
    expect_records.delete();
    sram_broken.delete();
    dropped = 0;
    pinned_dispatches = 0;
    mrr_valid <= 1'b0;
    mbr_valid <= 1'b0;
    mr_ready  <= 1'b0;
    mw_ready  <= 1'b0;
    dp_ready  <= '0;
  endfunction

  function automatic void drive_idle();
    lq_valid  <= '0;
    mo_valid  <= '0;
    ho_valid  <= '0;
    lr_valid  <= '0;
    dw_valid  <= '0;
    mrr_valid <= 1'b0;
    mbr_valid <= 1'b0;
    mr_ready  <= 1'b0;
    mw_ready  <= 1'b0;
    dp_ready  <= '0;
  endfunction

  // Lookup handshakes
  function automatic void monitor_lookups();
    for (int b = 0; b < LANES; b++) lq_granted_bank[b] = 1'b0;
    for (int s = 0; s < LANES; s++) begin
      if (lq_valid[s] !== present_valid[s]) fail($sformatf("stream %0d valid out of step", s));
      if (lq_valid[s] && !lq_ready[s]) lq_stall_cycles++;
      if (lq_valid[s] && lq_ready[s]) begin
        bit [TAG_W-1:0] tag;
        int page;
        tag  = present_tag[s];
        page = page_of_host_line(present_request[s].line);
        if (!dp_ready[page&3])
          fail($sformatf("stream %0d admitted to bank %0d while its dp_ready is low", s, page & 3));
        lq_granted_bank[page&3] = 1'b1;
        sb_valid[tag] = 1'b1;
        sb_held[tag] = 1'b0;
        sb_full[tag] = present_request[s].full && s[0];
        sb_line[tag] = present_request[s].line;
        sb_id[tag] = present_request[s].id;
        sb_handshake[tag] = cycle;
        handshake_of[present_request[s].id] = cycle;
        present_valid[s] = 1'b0;
        outstanding++;
        accepted++;
        last_progress = cycle;
      end
    end
  endfunction

  // Dispatch lanes and the admission bound
  function automatic void monitor_dispatch();
    logic [LANES-1:0] write_valid;
    logic [LANES*PAYLOAD_W-1:0] write_entry;
    write_valid = '0;
    write_entry = dw_entry;
    for (int b = 0; b < LANES; b++) begin
      if (dp_valid[b]) check_compare(b);
      if (dp_valid[b] && dp_op[b*CODE_W+:CODE_W] != OP_HOST) begin
        bit write;
        payload_t written;
        check_operation(b, write, written);
        write_valid[b] = write;
        if (write) write_entry[b*PAYLOAD_W+:PAYLOAD_W] = written;
        last_progress = cycle;
      end else if (dp_valid[b]) begin
        check_dispatch(b, dp_tag[b*TAG_W+:TAG_W], dp_line[b*LINE_W+:LINE_W], dp_kind[b*2+:2],
                       dp_entry[b*PAYLOAD_W+:PAYLOAD_W]);
        last_progress = cycle;
        if (!dp_ready[b]) begin
          low_run_dispatches[b]++;
          dp_low_dispatches++;
        end
      end
      if (dp_ready[b]) low_run_dispatches[b] = 0;
      else if (low_run_dispatches[b] > 4)
        fail($sformatf(
             "lane %0d dispatched %0d times while dp_ready was low", b, low_run_dispatches[b]));
    end
    dw_valid <= write_valid;
    dw_entry <= write_entry;
  endfunction

  // Metadata requests
  function automatic void monitor_metadata();
    bit [LINE_W-1:0] table_first;
    table_first = LINE_W'(cfg_tt_base) << 6;

    if (mr_stall && (!mr_valid || mr_addr != mr_stall_addr || mr_src != mr_stall_src))
      fail("metadata read changed or dropped before mr_ready");
    if (mw_stall && (!mw_valid || mw_addr != mw_stall_addr || mw_src != mw_stall_src ||
                     mw_data != mw_stall_data || mw_strb != mw_stall_strb))
      fail("metadata write changed or dropped before mw_ready");
    mr_stall = mr_valid && !mr_ready;
    mr_stall_addr = mr_addr;
    mr_stall_src = mr_src;
    mw_stall = mw_valid && !mw_ready;
    mw_stall_addr = mw_addr;
    mw_stall_src = mw_src;
    mw_stall_data = mw_data;
    mw_stall_strb = mw_strb;

    if (mr_valid && mr_ready) begin
      read_t read;
      mr_handshakes++;
      if (mr_addr < table_first || mr_addr >= table_first + TABLE_PAGES / 2)
        fail($sformatf("metadata read of line %09x outside the table", mr_addr));
      if (mr_src >= MSHR_SOURCES) fail($sformatf("metadata read with source %0d", mr_src));
      if (read_src_busy[mr_src])
        fail($sformatf("metadata read source %0d reused in flight", mr_src));
      foreach (writes_in_flight[i])
      if (writes_in_flight[i].line == mr_addr)
        fail($sformatf("metadata read of line %09x while its write-back is in flight", mr_addr));
      if (mw_valid && mw_addr == mr_addr)
        fail($sformatf("metadata read of line %09x while its write-back waits for mw_ready", mr_addr
             ));
      read_src_busy[mr_src] = 1'b1;
      read.line = mr_addr;
      read.src = mr_src;
      read.due = cycle + $urandom_range(read_latency_min, read_latency_max);
      if (tb_fault == "line") read.line ^= 1;
      reads_in_flight.push_back(read);
      if (reads_in_flight.size() > max_reads_in_flight)
        max_reads_in_flight = reads_in_flight.size();
      if (reads_in_flight.size() > MC_MSHRS)
        fail($sformatf("%0d metadata reads in flight", reads_in_flight.size()));
      if (!read_count.exists(mr_addr)) read_count[mr_addr] = 0;
      read_count[mr_addr]++;
      last_progress = cycle;
    end

    if (mw_valid && mw_ready) begin
      write_t write;
      mw_handshakes++;
      check_write(mw_addr, mw_src, mw_data, mw_strb);
      if (write_src_busy[mw_src])
        fail($sformatf("metadata write source %0d reused in flight", mw_src));
      write_src_busy[mw_src] = 1'b1;
      write.line = mw_addr;
      write.src = mw_src;
      write.data = mw_data;
      write.strb = mw_strb;
      write.due = cycle + $urandom_range(write_latency_min, write_latency_max);
      foreach (writes_in_flight[i])
      if (writes_in_flight[i].line == mw_addr && writes_in_flight[i].strb == mw_strb)
        fail($sformatf("two writes of one entry of line %09x in flight", mw_addr));
      writes_in_flight.push_back(write);
      if (!write_count.exists(mw_addr)) write_count[mw_addr] = 0;
      write_count[mw_addr]++;
    end
  endfunction

  // Events, error records and idle
  function automatic void monitor_events();
    total_hit += ev_meta_hit;
    total_miss += ev_meta_miss;
    total_wb += ev_meta_wb;
    total_corr += ev_ecc_corr;
    total_uncorr += ev_ecc_uncorr;
    dropped += err_drop;
    if (err_valid) begin
      bit [7:0] code;
      bit [`HIC_ADDR_W-1:0] address;
      code = err_rec[`HIC_ERR_CODE];
      address = err_rec[`HIC_ERR_ADDR];
      if (!records.exists(code)) records[code] = 0;
      records[code]++;
      // A pinned-set miss and a broken SRAM copy found by a host line are
      // logged per line, so they may carry the line address
      if ((code == EC_PINNED || err_host) ? address[5:0] != 0 : address[11:0] != 0)
        fail($sformatf("error record code %02x address %010x is not a page address", code, address
             ));
      if (code == EC_PINNED && address[11:6] != 0) pinned_line_address = 1'b1;
      last_record = err_rec;
      last_record_host = err_host;
    end
  endfunction

  function automatic void check_idle();
    if (mc_idle) begin
      if (reads_in_flight.size() != 0 || writes_in_flight.size() != 0 || mr_valid || mw_valid)
        fail($sformatf(
             "mc_idle with %0d reads and %0d writes in flight, mr_valid %b mw_valid %b",
             reads_in_flight.size(),
             writes_in_flight.size(),
             mr_valid,
             mw_valid
             ));
      for (int t = 0; t < 256; t++)
      if (sb_valid[t] && !sb_held[t] && cycle - sb_handshake[t] > 8) begin
        fail($sformatf("mc_idle while tag %02x has waited %0d cycles", t, cycle - sb_handshake[t]));
        break;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Drivers
  // --------------------------------------------------------------------------
  function automatic void try_present(int s, bit force_now);
    int slots;
    int start;
    if (present_valid[s] || stream_q[s].size() == 0) return;
    if (!force_now && $urandom_range(0, 99) >= lq_rate) return;
    slots = (s & 1) ? `HIC_WR_SLOTS : `HIC_RD_SLOTS;
    start = $urandom_range(0, slots - 1);
    for (int i = 0; i < slots; i++) begin
      bit [TAG_W-1:0] tag;
      tag = TAG_W'(s * 64 + (start + i) % slots);
      if (!tag_busy[tag]) begin
        tag_busy[tag] = 1'b1;
        present_tag[s] = tag;
        present_request[s] = stream_q[s].pop_front();
        present_valid[s] = 1'b1;
        return;
      end
    end
  endfunction

  function automatic void drive_requests(bit running);
    logic [LANES-1:0] valid;
    logic [LANES*LINE_W-1:0] lines;
    logic [LANES*TAG_W-1:0] tags;
    logic [LANES-1:0] ready;
    logic [LANES-1:0] fulls;
    lines = lq_line;
    tags  = lq_tag;
    for (int s = 0; s < LANES; s++) begin
      valid[s] = present_valid[s];
      fulls[s] = 1'b0;
      if (present_valid[s]) begin
        lines[s*LINE_W+:LINE_W] = present_request[s].line;
        tags[s*TAG_W+:TAG_W] = present_tag[s];
        fulls[s] = present_request[s].full && s[0];
      end else begin
        lines[s*LINE_W+:LINE_W] = LINE_W'({$urandom, $urandom});
        tags[s*TAG_W+:TAG_W] = TAG_W'($urandom);
      end
      ready[s] = running && ($urandom_range(0, 99) < dp_ready_rate);
    end
    lq_valid <= valid;
    lq_line  <= lines;
    lq_tag   <= tags;
    lq_full  <= fulls;
    dp_ready <= ready;
  endfunction

  function automatic int pick_due_read();
    int chosen;
    int candidates;
    chosen = -1;
    candidates = 0;
    foreach (reads_in_flight[i]) begin
      if (reads_in_flight[i].due <= cycle) begin
        candidates++;
        if (chosen < 0 || (reorder && $urandom_range(1, candidates) == 1)) chosen = i;
      end else if (!reorder) begin
        break;
      end
    end
    return chosen;
  endfunction

  function automatic int pick_due_write();
    int chosen;
    int candidates;
    chosen = -1;
    candidates = 0;
    foreach (writes_in_flight[i]) begin
      if (writes_in_flight[i].due <= cycle) begin
        candidates++;
        if (chosen < 0 || (reorder && $urandom_range(1, candidates) == 1)) chosen = i;
      end else if (!reorder) begin
        break;
      end
    end
    return chosen;
  endfunction

  function automatic bit [1:0] good_response();
    return ($urandom_range(0, 99) < exokay_percent) ? `HIC_RESP_EXOKAY : `HIC_RESP_OKAY;
  endfunction

  function automatic bit [1:0] bad_response();
    return ($urandom_range(0, 3) == 0) ? `HIC_RESP_DECERR : `HIC_RESP_SLVERR;
  endfunction

  function automatic void drive_responses();
    int index;

    // Write responses
    index = pick_due_write();
    if (index >= 0) begin
      write_t write;
      bit failed;
      int page;
      write = writes_in_flight[index];
      writes_in_flight.delete(index);
      write_src_busy[write.src] = 1'b0;
      page = page_of_write(write.line, write.strb);
      if (fail_write_always.exists(write.line) && fail_write_always[write.line]) failed = 1'b1;
      else if (fail_page_always.exists(page) && fail_page_always[page]) failed = 1'b1;
      else if (fail_write_next.exists(write.line) && fail_write_next[write.line] > 0) begin
        fail_write_next[write.line]--;
        failed = 1'b1;
      end else failed = $urandom_range(0, 999) < write_error_permille;
      if (failed) begin
        if (!writeback_fails.exists(page)) writeback_fails[page] = 0;
        writeback_fails[page]++;
        if (writeback_fails[page] == 2 && !error_state_now(page)) begin
          enter_error(page);
          if (!expect_records.exists(EC_META_WB)) expect_records[EC_META_WB] = 0;
          expect_records[EC_META_WB]++;
        end
      end else begin
        bit [511:0] data;
        ensure_line(write.line);
        data = memory[write.line];
        for (int i = 0; i < 64; i++) if (write.strb[i]) data[i*8+:8] = write.data[i*8+:8];
        memory[write.line] = data;
        writeback_fails[page] = 0;
        dirty[page] = 1'b0;
        if (error_state_now(page)) begin
          dram_error[page] = 1'b1;
          leave_pinned(page);
        end
      end
      mbr_valid <= 1'b1;
      mbr_src   <= write.src;
      mbr_resp  <= failed ? bad_response() : good_response();
    end else begin
      mbr_valid <= 1'b0;
      mbr_src   <= 6'($urandom);
      mbr_resp  <= 2'($urandom);
    end

    // Read responses
    index = pick_due_read();
    if (index >= 0) begin
      read_t read;
      bit failed;
      fill_event_t event_record;
      int page_pair;
      bit fetchable[2];
      read = reads_in_flight[index];
      reads_in_flight.delete(index);
      read_src_busy[read.src] = 1'b0;
      ensure_line(read.line);
      if (fail_read_next.exists(read.line) && fail_read_next[read.line] > 0) begin
        fail_read_next[read.line]--;
        failed = 1'b1;
      end else failed = $urandom_range(0, 999) < read_error_permille;
      event_record.line = read.line;
      event_record.time_of = cycle + 1;
      event_record.failed = failed;
      page_pair = int'(read.line - (LINE_W'(cfg_tt_base) << 6));
      for (int half = 0; half < 2; half++) begin
        payload_t payload;
        event_record.status[half] = entry_decode(memory[read.line][half*ENTRY_W+:ENTRY_W], payload);
        fetchable[half] = awaits_entry(page_pair * 2 + half);
      end
      fill_events.push_back(event_record);

      // A fill decodes only the entry of its page, the other half of the
      // line is not checked. The fill is for a page that a lookup or an
      // operation is waiting on, and both halves count only when both wait.
      if (!fetchable[0] && !fetchable[1]) begin
        fetchable[0] = 1'b1;
        fetchable[1] = 1'b1;
      end
      if (failed) begin
        if (!expect_records.exists(EC_META_FILL)) expect_records[EC_META_FILL] = 0;
        expect_records[EC_META_FILL]++;
      end else if ((fetchable[0] && event_record.status[0] == ENTRY_DOUBLE) ||
                   (fetchable[1] && event_record.status[1] == ENTRY_DOUBLE)) begin
        expect_uncorr++;
        if (!expect_records.exists(EC_META_UNC)) expect_records[EC_META_UNC] = 0;
        expect_records[EC_META_UNC]++;
      end else if ((fetchable[0] && event_record.status[0] == ENTRY_SINGLE) ||
                   (fetchable[1] && event_record.status[1] == ENTRY_SINGLE)) begin
        expect_corr++;
        if (!corrected_fills.exists(read.line)) corrected_fills[read.line] = 0;
        corrected_fills[read.line]++;
        for (int half = 0; half < 2; half++)
        if (fetchable[half] && event_record.status[half] == ENTRY_SINGLE)
          dirty[page_pair*2+half] = 1'b1;
      end
      mrr_valid <= 1'b1;
      mrr_src   <= read.src;
      mrr_data  <= memory[read.line];
      mrr_resp  <= failed ? bad_response() : good_response();
    end else begin
      mrr_valid <= 1'b0;
      mrr_src   <= 6'($urandom);
      mrr_data  <= {16{$urandom}};
      mrr_resp  <= 2'($urandom);
    end

    mr_ready <= $urandom_range(0, 99) < mr_ready_rate;
    mw_ready <= !mw_hold && ($urandom_range(0, 99) < mw_ready_rate);
  endfunction

  // --------------------------------------------------------------------------
  // Test services
  // --------------------------------------------------------------------------
  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  function automatic int issue(int stream, bit [LINE_W-1:0] line);
    request_t request;
    request.line = line;
    request.id   = next_id++;
    request.full = 1'((request.id >> 1) & 1);
    stream_q[stream].push_back(request);
    ensure_page(page_of_host_line(line));
    return request.id;
  endfunction

  // Waits until every issued request has been dispatched
  task automatic drain(int limit = 20000);
    int waited;
    waited = 0;
    while ((pending_requests() > 0 || outstanding > 0) && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= limit)
      fail($sformatf(
           "drain: %0d requests still outstanding after %0d cycles",
           pending_requests() + outstanding,
           limit
           ));
  endtask

  task automatic wait_idle(int limit = 20000);
    int waited;
    drain(limit);
    waited = 0;
    while (!(mc_idle && reads_in_flight.size() == 0 && writes_in_flight.size() == 0) &&
           waited < limit) begin
      @(negedge clk);
      waited++;
    end
    if (waited >= limit) fail($sformatf("mc_idle not reached within %0d cycles", limit));
    wait_cycles(8);
  endtask

  // One lookup on an otherwise quiet bank, with the reads it caused
  task automatic lookup_once(int stream, int page, output bit [1:0] kind, output int reads,
                             output int latency);
    int id;
    longint reads_at_issue;
    reads_at_issue = mr_handshakes;
    id = issue(stream, host_line(page, $urandom_range(0, 63)));
    while (!(result_done.exists(id) && result_done[id]) && !test_done) @(negedge clk);
    kind = result_kind[id];
    latency = result_latency[id];
    reads = int'(mr_handshakes - reads_at_issue);
  endtask

  function automatic int reads_of_page(int page);
    bit [LINE_W-1:0] line;
    line = table_line(page);
    return read_count.exists(line) ? read_count[line] : 0;
  endfunction

  function automatic int corrected_fills_of(int page);
    bit [LINE_W-1:0] line;
    line = table_line(page);
    return corrected_fills.exists(line) ? corrected_fills[line] : 0;
  endfunction

  function automatic int writes_of_page(int page);
    bit [LINE_W-1:0] line;
    line = table_line(page);
    return write_count.exists(line) ? write_count[line] : 0;
  endfunction

  // The lookup is queued once reset is asserted, so it is presented in the
  // first cycle after release
  task automatic start_reset(int cycles, bit [LINE_W-1:0] first_line);
    reset_cycles_left = cycles;
    while (rst_n) @(negedge clk);
    stream_q[0].delete();
    void'(issue(0, first_line));
    present_on_release = 1'b1;
    while (reset_cycles_left > 0 || !rst_n) @(negedge clk);
  endtask

  function automatic void expect_equal(string what, longint seen, longint expected);
    if (seen != expected) fail($sformatf("%s: %0d, expected %0d", what, seen, expected));
  endfunction

  // Counters and records once the cache is idle
  function automatic void final_checks();
    longint total_records;
    longint total_expected;
    expect_equal("hit plus miss events against lookups", total_hit + total_miss,
                 accepted - replays_accepted);
    expect_equal("accepted against dispatched lookups", accepted, dispatched);
    expect_equal("ev_ecc_corr events", total_corr, expect_corr);
    expect_equal("ev_ecc_uncorr events", total_uncorr, expect_uncorr);
    expect_equal("ev_meta_wb events against metadata writes", total_wb, mw_handshakes);
    if (!expect_records.exists(EC_PINNED)) expect_records[EC_PINNED] = 0;
    expect_records[EC_PINNED] = pinned_dispatches;
    total_records = 0;
    total_expected = 0;
    foreach (records[code]) begin
      longint expected;
      expected = expect_records.exists(code) ? expect_records[code] : 0;
      if (records[code] > expected)
        fail($sformatf("%0d error records of code %02x, expected %0d", records[code], code, expected
             ));
      total_records += records[code];
    end
    foreach (expect_records[code]) total_expected += expect_records[code];
    expect_equal("error records plus drops", total_records + dropped, total_expected);
    $display(
        "STATS %s lookups %0d hits %0d misses %0d kinds OK %0d UNCORR %0d FILL_ERR %0d PINNED %0d",
        test_name, accepted, total_hit, total_miss, kind_count[0], kind_count[1], kind_count[2],
        kind_count[3]);
    $display(
        "STATS %s metadata reads %0d writes %0d corrected %0d uncorrectable %0d ERROR entries %0d",
        test_name, mr_handshakes, mw_handshakes, total_corr, total_uncorr, error_entries);
    $display(
        "STATS %s lq stall cycles %0d dispatches with dp_ready low %0d most reads in flight %0d",
        test_name, lq_stall_cycles, dp_low_dispatches, max_reads_in_flight);
    if (pinned_line_address) $display("NOTE pinned-set records carry the line address");
    if (clean_writebacks != 0)
      $display("NOTE %0d write-backs of entries that were not dirty", clean_writebacks);
  endfunction

  function automatic void finish_test();
    if (test_done) return;
    test_done = 1'b1;
    if (errors == 0) $display("PASS %s %s seed=%0d", UNIT_NAME, test_name, seed);
    else
      $display(
          "FAIL %s %s seed=%0d %0d errors, first: %s", UNIT_NAME, test_name, seed, errors,
          first_error
      );
    $finish;
  endfunction

  // --------------------------------------------------------------------------
  // SRAM error injection
  // --------------------------------------------------------------------------
  // The bank macros are reached by name, so this follows the default cache
  // geometry: tag rows of three 128x64 macros, data in four 256x256 macros.
  bit         sram_flip_request = 1'b0;
  int         sram_flip_page;
  bit [255:0] sram_flip_mask;
  int         sram_flip_ways;

  // A reduced cache has other macros, so its build has no SRAM hooks and
  // runs no SRAM test.
  genvar sram_bank;
  generate
    if (MC_SETS == 128) begin : g_sram_hooks
      for (sram_bank = 0; sram_bank < 4; sram_bank++) begin : g_sram_flip
        always @(negedge clk) begin : flip
          logic [  6:0] set;
          logic [ 18:0] tag;
          logic [191:0] tag_row;
          logic [  9:0] entry;
          if (sram_flip_request && sram_flip_page[1:0] == sram_bank) begin
            set = sram_flip_page[2+:7];
            tag = sram_flip_page[9+:19];
            tag_row = {
              u_dut.g_bank[sram_bank].u_bank.u_tag_ram.g_macro.g_row[0].g_column[2].g_128x64.u_macro.peek(
                  set
              ),
              u_dut.g_bank[sram_bank].u_bank.u_tag_ram.g_macro.g_row[0].g_column[1].g_128x64.u_macro.peek(
                  set
              ),
              u_dut.g_bank[sram_bank].u_bank.u_tag_ram.g_macro.g_row[0].g_column[0].g_128x64.u_macro.peek(
                  set
              )
            };
            sram_flip_ways = 0;
            for (int way = 0; way < 8; way++) begin
              if (tag_row[way*19+:19] == tag) begin
                entry = {set, 3'(way)};
                case (entry[9:8])
                  2'd0:
                  u_dut.g_bank[sram_bank].u_bank.u_data_ram.g_macro.g_row[0].g_column[0].g_256x256.u_macro.flip_bits(
                      entry[7:0], sram_flip_mask
                  );
                  2'd1:
                  u_dut.g_bank[sram_bank].u_bank.u_data_ram.g_macro.g_row[1].g_column[0].g_256x256.u_macro.flip_bits(
                      entry[7:0], sram_flip_mask
                  );
                  2'd2:
                  u_dut.g_bank[sram_bank].u_bank.u_data_ram.g_macro.g_row[2].g_column[0].g_256x256.u_macro.flip_bits(
                      entry[7:0], sram_flip_mask
                  );
                  default:
                  u_dut.g_bank[sram_bank].u_bank.u_data_ram.g_macro.g_row[3].g_column[0].g_256x256.u_macro.flip_bits(
                      entry[7:0], sram_flip_mask
                  );
                endcase
                sram_flip_ways++;
              end
            end
            sram_flip_request = 1'b0;
          end
        end
      end
    end
  endgenerate

  `include "hic_mc_tb_lock.svh"
  `include "hic_mc_tb_tests.svh"

  // --------------------------------------------------------------------------
  // Test selection
  // --------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int s = 0; s < LANES; s++) begin
      present_valid[s] = 1'b0;
      low_run_dispatches[s] = 0;
    end
    for (int t = 0; t < 256; t++) begin
      tag_busy[t] = 1'b0;
      sb_valid[t] = 1'b0;
    end
    if (codec_self_test() != 0) fail("entry codec does not match the specification's vectors");
    void'($value$plusargs("tb_fault=%s", tb_fault));
    for (int k = 0; k < 4; k++) kind_count[k] = 0;
    cfg_tt_base = PAGE_W'($urandom_range(1, (1 << 20) - 1));
    reset_cycles_left = 6;
    while (reset_cycles_left > 0 || !rst_n) @(negedge clk);
    run_test(test_name);
    finish_test();
  end

endmodule
