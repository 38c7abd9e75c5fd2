// ============================================================================
// hic_cmd_tb_top.sv : command block unit testbench
// ============================================================================

`include "hic_defs.vh"

module hic_cmd_tb_top;

  parameter int FAR_EN = 0;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam int HOST_PAGES = 2048;
  localparam int TT_BASE = 'h300;
  localparam int MGD_CHUNKS = 32768;
  localparam int POOL_LIMIT = 16384;
  localparam int FAR_FRAMES = 512;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int MC_RESULT_FLUSH = 77;
  localparam int PAGE_W = `HIC_PAGE_W;
  localparam int IDX_W = `HIC_IDX_W;

  // --------------------------------------------------------------------------
  // Clock, reset and design ports
  // --------------------------------------------------------------------------
  bit clk = 1'b0;
  always #5 clk = ~clk;

  logic                      rst_n = 1'b0;
  logic                      cmd_valid = 1'b0;
  wire                       cmd_ready;
  logic [`HIC_CMD_REC_W-1:0] cmd_rec = '0;
  wire                       cpl_valid;
  logic                      cpl_ready = 1'b0;
  wire  [`HIC_CPL_REC_W-1:0] cpl_rec;
  wire                       st_busy;
  wire  [         IDX_W-1:0] st_pool_limit;
  wire                       st_gap;
  wire  [               1:0] st_far;
  logic                      cfg_far_online = 1'b0;
  wire                       cmd_idle;
  wire                       mc_cmd_valid;
  logic                      mc_cmd_ready = 1'b0;
  wire                       mc_cmd_flush;
  wire  [        PAGE_W-1:0] mc_cmd_page;
  wire  [        PAGE_W-1:0] mc_cmd_count;
  logic                      mc_cmd_done = 1'b0;
  logic [               1:0] mc_cmd_status = '0;
  logic [        PAGE_W-1:0] mc_cmd_result = '0;
  wire                       ab_valid;
  logic                      ab_ready = 1'b0;
  wire  [               1:0] ab_pool;
  wire  [         IDX_W-1:0] ab_bound;
  wire                       ax_valid;
  wire  [         IDX_W-1:0] ax_first;
  wire  [         IDX_W-1:0] ax_count;
  wire  [               1:0] al_op;
  logic                      al_busy = 1'b0;
  logic [         IDX_W-1:0] al_frames = 28'd1000;
  wire                       ms_valid;
  logic                      ms_ready = 1'b0;
  wire  [     `HIC_MK_W-1:0] ms_kind;
  wire  [        PAGE_W-1:0] ms_page;
  logic                      md_valid = 1'b0;
  logic [        PAGE_W-1:0] md_page = '0;
  logic [     `HIC_MD_W-1:0] md_status = '0;
  logic                      md_end = 1'b1;
  logic                      md_requeue = 1'b0;
  logic [     `HIC_MK_W-1:0] md_kind = '0;
  wire                       ini_valid;
  wire  [        PAGE_W-1:0] ini_first;
  wire  [        PAGE_W-1:0] ini_count;
  logic [              31:0] ctx_busy = '0;
  logic [              31:0] ctx_far = '0;
  wire  [               3:0] dis_valid;
  wire  [      4*PAGE_W-1:0] dis_first;
  wire  [      4*PAGE_W-1:0] dis_count;
  wire  [         IDX_W-1:0] bnd_chunk;
  wire  [         IDX_W-1:0] bnd_frame;
  wire  [               1:0] far_state;
  wire                       gp_req;
  logic [               3:0] gp_count = '0;
  logic [         IDX_W-1:0] pol_frame_low_wm = 28'd64;
  logic [         IDX_W-1:0] pol_frame_high_wm = 28'd256;
  wire                       frame_recover;
  logic                      epoch_tick = 1'b0;
  wire                       wm_valid;
  logic                      wm_ready = 1'b0;
  wire  [   `HIC_LINE_W-1:0] wm_addr;
  wire  [   `HIC_DSRC_W-1:0] wm_src;
  logic                      wmr_valid = 1'b0;
  logic [   `HIC_DSRC_W-1:0] wmr_src = '0;
  logic [   `HIC_DATA_W-1:0] wmr_data = '0;
  logic [               1:0] wmr_resp = '0;

  hic_mig_cmd #(
      .FAR_EN(FAR_EN)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .cmd_valid       (cmd_valid),
      .cmd_ready       (cmd_ready),
      .cmd_rec         (cmd_rec),
      .cpl_valid       (cpl_valid),
      .cpl_ready       (cpl_ready),
      .cpl_rec         (cpl_rec),
      .st_busy         (st_busy),
      .st_pool_limit   (st_pool_limit),
      .st_gap          (st_gap),
      .st_far          (st_far),
      .cfg_far_online  (cfg_far_online),
      .cmd_idle        (cmd_idle),
      .mc_cmd_valid    (mc_cmd_valid),
      .mc_cmd_ready    (mc_cmd_ready),
      .mc_cmd_flush    (mc_cmd_flush),
      .mc_cmd_page     (mc_cmd_page),
      .mc_cmd_count    (mc_cmd_count),
      .mc_cmd_done     (mc_cmd_done),
      .mc_cmd_status   (mc_cmd_status),
      .mc_cmd_result   (mc_cmd_result),
      .ab_valid        (ab_valid),
      .ab_ready        (ab_ready),
      .ab_pool         (ab_pool),
      .ab_bound        (ab_bound),
      .ax_valid        (ax_valid),
      .ax_first        (ax_first),
      .ax_count        (ax_count),
      .al_op           (al_op),
      .al_busy         (al_busy),
      .al_frames       (al_frames),
      .frame_recover   (frame_recover),
      .ms_valid        (ms_valid),
      .ms_ready        (ms_ready),
      .ms_kind         (ms_kind),
      .ms_page         (ms_page),
      .md_valid        (md_valid),
      .md_page         (md_page),
      .md_status       (md_status),
      .md_end          (md_end),
      .md_requeue      (md_requeue),
      .md_kind         (md_kind),
      .ctx_busy        (ctx_busy),
      .ctx_far         (ctx_far),
      .dis_valid       (dis_valid),
      .dis_first       (dis_first),
      .dis_count       (dis_count),
      .bnd_chunk       (bnd_chunk),
      .bnd_frame       (bnd_frame),
      .far_state       (far_state),
      .ini_valid       (ini_valid),
      .ini_first       (ini_first),
      .ini_count       (ini_count),
      .gp_req          (gp_req),
      .gp_count        (gp_count),
      .pol_frame_low_wm(pol_frame_low_wm),
      .pol_frame_high_wm(pol_frame_high_wm),
      .epoch_tick      (epoch_tick),
      .cfg_host_pages  (28'(HOST_PAGES)),
      .cfg_tt_base     (28'(TT_BASE)),
      .cfg_mgd_chunks  (28'(MGD_CHUNKS)),
      .cfg_pool_limit  (28'(POOL_LIMIT)),
      .cfg_far_frames  (28'(FAR_FRAMES)),
      .wm_valid        (wm_valid),
      .wm_ready        (wm_ready),
      .wm_addr         (wm_addr),
      .wm_src          (wm_src),
      .wmr_valid       (wmr_valid),
      .wmr_src         (wmr_src),
      .wmr_data        (wmr_data),
      .wmr_resp        (wmr_resp)
  );

  // --------------------------------------------------------------------------
  // Results
  // --------------------------------------------------------------------------
  string test_name;
  int unsigned seed;
  int errors = 0;
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // --------------------------------------------------------------------------
  // Translation table model and its SECDED encoding
  // --------------------------------------------------------------------------
  // The encoding is written from the specification, independently of the RTL.
  logic [`HIC_PAYLOAD_W-1:0] table_payload[HOST_PAGES];
  bit table_double[HOST_PAGES];
  bit table_read_error[HOST_PAGES/2];

  function automatic logic [63:0] secded_encode(logic [56:0] data);
    logic [63:0] word;
    int k;
    word = '0;
    k = 0;
    for (int position = 1; position < 64; position++) begin
      if ((position & (position - 1)) != 0) begin
        word[position] = data[k];
        k++;
      end
    end
    for (int j = 0; j < 6; j++) begin
      bit parity;
      parity = 1'b0;
      for (int position = 1; position < 64; position++) begin
        if ((position & (position - 1)) != 0 && ((position >> j) & 1) != 0)
          parity ^= word[position];
      end
      word[1<<j] = parity;
    end
    word[0] = ^word[63:1];
    return word;
  endfunction

  function automatic logic [255:0] entry_encode(logic [`HIC_PAYLOAD_W-1:0] payload, bit double);
    logic [255:0] entry;
    for (int w = 0; w < 4; w++) entry[w*64+:64] = secded_encode(payload[w*57+:57]);
    if (double) entry[10:9] = ~entry[10:9];
    return entry;
  endfunction

  function automatic logic [`HIC_PAYLOAD_W-1:0] make_entry(int state, int length, int slots[7]);
    logic [`HIC_PAYLOAD_W-1:0] payload;
    payload = '0;
    payload[2:0] = 3'(state);
    payload[15:4] = 12'(length);
    payload[23:16] = 8'($urandom_range(255));
    payload[31:24] = 8'($urandom_range(255));
    for (int k = 0; k < 7; k++) payload[32+28*k+:28] = 28'(slots[k]);
    return payload;
  endfunction

  function automatic int entry_state(int page);
    return int'(table_payload[page][2:0]);
  endfunction

  function automatic int entry_length(int page);
    return int'(table_payload[page][15:4]);
  endfunction

  function automatic int entry_slot(int page, int k);
    return int'(table_payload[page][32+28*k+:28]);
  endfunction

  function automatic int used_chunks(int page);
    return (entry_length(page) + 511) / 512;
  endfunction

  // Pages take random states. Near frames lie at or above the pool limit,
  // compressed chunks below it, and far frames below FAR_FRAMES.
  task automatic fill_table(int limit, bit with_far);
    int slots  [7];
    int state;
    int length;
    for (int page = 0; page < HOST_PAGES; page++) begin
      slots  = '{default: 0};
      state  = $urandom_range(with_far ? 3 : 2);
      length = 0;
      case (state)
        `HIC_ST_NEAR: slots[0] = $urandom_range(MGD_CHUNKS / 8 - 1, limit / 8);
        `HIC_ST_COMP: begin
          length = $urandom_range(3584, 1);
          for (int k = 0; k < (length + 511) / 512; k++) slots[k] = $urandom_range(limit - 1);
        end
        `HIC_ST_FAR: slots[0] = $urandom_range(FAR_FRAMES - 1);
        default: ;
      endcase
      table_payload[page] = make_entry(state, length, slots);
      table_double[page]  = 1'b0;
    end
    for (int line = 0; line < HOST_PAGES / 2; line++) table_read_error[line] = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Walker read port: random acceptance, latency and return order
  // --------------------------------------------------------------------------
  typedef struct {
    longint unsigned due;
    int source;
    int line;
  } read_t;
  read_t reads[$];
  int reads_total = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reads.delete();
      wm_ready  <= 1'b0;
      wmr_valid <= 1'b0;
    end else begin
      read_t read;
      int pick;
      wm_ready <= ($urandom_range(3) != 0);
      if (wm_valid && wm_ready) begin
        longint line_address;
        line_address = longint'(wm_addr) - (longint'(TT_BASE) << 6);
        if (line_address < 0 || line_address >= HOST_PAGES / 2)
          fail($sformatf("walker read outside the table: line address %0h", wm_addr));
        read.due = cycle + $urandom_range(60, 8);
        read.source = int'(wm_src);
        read.line = int'(line_address);
        reads.push_back(read);
        reads_total++;
      end
      wmr_valid <= 1'b0;
      pick = -1;
      foreach (reads[i]) if (pick < 0 && reads[i].due <= cycle) pick = i;
      if (pick >= 0) begin
        read = reads[pick];
        reads.delete(pick);
        wmr_valid <= 1'b1;
        wmr_src <= 6'(read.source);
        wmr_resp <= table_read_error[read.line] ? `HIC_RESP_SLVERR : `HIC_RESP_OKAY;
        wmr_data <= {
          entry_encode(table_payload[2*read.line+1], table_double[2*read.line+1]),
          entry_encode(table_payload[2*read.line], table_double[2*read.line])
        };
      end
    end
  end

  // --------------------------------------------------------------------------
  // Context block: page moves
  // --------------------------------------------------------------------------
  typedef struct {
    longint unsigned due;
    int page;
    int kind;
  } move_t;
  move_t moves[$];
  int moved_kind[int];
  int fail_page[int];
  int moves_in_flight_max = 6;
  bit moves_hold = 1'b0;

  // A move taken over by a demand promote comes back with md_requeue and must
  // be started again. A report is a commit into fenced space, which is not
  // the end of a walker move.
  typedef struct {
    int page;
    bit error;
  } report_t;
  int steal_left = 0;
  int stolen[int];
  int restarted[int];
  report_t reports[$];
  longint unsigned report_at[int];
  longint unsigned move_end_at[int];

  always @(posedge clk) begin
    if (!rst_n) begin
      moves.delete();
      ms_ready <= 1'b0;
      md_valid <= 1'b0;
    end else begin
      move_t move;
      int pick;
      ms_ready <= !moves_hold && moves.size() < moves_in_flight_max && ($urandom_range(2) != 0);
      if (ms_valid && ms_ready) begin
        if (stolen.exists(int'(ms_page))) begin
          if (stolen[int'(ms_page)] != int'(ms_kind))
            fail($sformatf("page %0d restarted as kind %0d", ms_page, ms_kind));
          stolen.delete(int'(ms_page));
          restarted[int'(ms_page)] = 1;
        end else if (moved_kind.exists(int'(ms_page))) begin
          fail($sformatf("page %0d started twice", ms_page));
        end
        moved_kind[int'(ms_page)] = int'(ms_kind);
        move.due = cycle + $urandom_range(80, 10);
        move.page = int'(ms_page);
        move.kind = int'(ms_kind);
        moves.push_back(move);
      end
      md_valid <= 1'b0;
      md_end <= 1'b1;
      md_requeue <= 1'b0;
      pick = -1;
      foreach (moves[i]) if (pick < 0 && moves[i].due <= cycle) pick = i;
      if (pick >= 0) begin
        move = moves[pick];
        moves.delete(pick);
        md_valid <= 1'b1;
        md_page  <= 28'(move.page);
        md_kind  <= 4'(move.kind);
        if (steal_left > 0 && !restarted.exists(move.page)) begin
          steal_left--;
          stolen[move.page] = move.kind;
          md_requeue <= 1'b1;
          md_status  <= `HIC_MD_SKIPPED;
        end else begin
          md_status <= fail_page.exists(move.page) ? 2'(fail_page[move.page]) : `HIC_MD_MOVED;
          move_end_at[move.page] = cycle;
        end
      end else if (reports.size() != 0) begin
        report_t report;
        report = reports.pop_front();
        report_at[report.page] = cycle;
        md_valid   <= 1'b1;
        md_end     <= 1'b0;
        md_requeue <= 1'b1;
        md_page    <= 28'(report.page);
        md_kind    <= `HIC_MK_FRAME_COMPACT;
        md_status  <= report.error ? `HIC_MD_ERROR : `HIC_MD_MOVED;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Cache, allocator and grace periods
  // --------------------------------------------------------------------------
  typedef struct {
    int pool;
    int bound;
    longint unsigned at;
    int grace;
  } bound_t;
  bound_t bound_log[$];
  int al_ops[$];
  int mc_flushes = 0;
  int mc_inits = 0;
  int mc_last_page = -1;
  int mc_last_count = -1;
  logic [1:0] mc_status_next = 2'd0;
  int al_busy_left = 0;
  int al_busy_max = 12;
  int mc_done_left = -1;
  int grace_timer = 0;
  bit ax_seen = 1'b0;
  int ax_first_seen = 0;
  int ax_count_seen = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      mc_cmd_ready <= 1'b0;
      mc_cmd_done  <= 1'b0;
      ab_ready     <= 1'b0;
      al_busy      <= 1'b0;
      gp_count     <= '0;
      mc_done_left = -1;
      al_busy_left = 0;
      grace_timer  = 0;
    end else begin
      bound_t entry;
      mc_cmd_ready <= ($urandom_range(1) == 0) && mc_done_left < 0;
      mc_cmd_done  <= 1'b0;
      if (mc_cmd_valid && mc_cmd_ready) begin
        if (mc_cmd_flush) mc_flushes++;
        else mc_inits++;
        mc_last_page  = int'(mc_cmd_page);
        mc_last_count = int'(mc_cmd_count);
        mc_cmd_result <= mc_cmd_flush ? 28'(MC_RESULT_FLUSH) : mc_cmd_count;
        mc_done_left = $urandom_range(40, 5);
      end
      if (mc_done_left == 0) begin
        mc_cmd_done   <= 1'b1;
        mc_cmd_status <= mc_status_next;
      end
      if (mc_done_left >= 0) mc_done_left--;

      // The allocator is busy for a few cycles after a bound move or an
      // operation, from the next cycle on, and refuses a bound move meanwhile.
      ab_ready <= (al_busy_left == 0) && ($urandom_range(1) == 0);
      if (ab_valid && ab_ready) begin
        if (al_busy) fail("bound move accepted while the allocator is busy");
        entry.pool = int'(ab_pool);
        entry.bound = int'(ab_bound);
        entry.at = cycle;
        entry.grace = int'(gp_count);
        bound_log.push_back(entry);
        al_busy_left = $urandom_range(al_busy_max, 1);
      end
      if (al_op != 2'd0) begin
        if (al_busy) fail("allocator operation offered while busy");
        al_ops.push_back(int'(al_op));
        al_busy_left = $urandom_range(30, 2);
      end
      al_busy <= (al_busy_left > 0);
      if (al_busy_left > 0 && al_busy) al_busy_left--;

      if (gp_req) begin
        grace_timer++;
        if (grace_timer >= 15) begin
          gp_count <= gp_count + 1'b1;
          grace_timer = 0;
        end
      end
      if (ax_valid) begin
        ax_seen = 1'b1;
        ax_first_seen = int'(ax_first);
        ax_count_seen = int'(ax_count);
      end
    end
  end

  // A drain takes the tier offline only after two grace periods that follow
  // its last move.
  int last_move_grace = 0;
  logic [1:0] far_before = `HIC_FAR_OFFLINE;

  always @(posedge clk) begin
    if (md_valid) last_move_grace = int'(gp_count);
    if (rst_n && far_before == `HIC_FAR_DRAINING && st_far == `HIC_FAR_OFFLINE &&
        ((int'(gp_count) - last_move_grace) & 15) < 2)
      fail("far tier went offline before two grace periods after the last move");
    far_before <= st_far;
  end

  // --------------------------------------------------------------------------
  // Command helpers
  // --------------------------------------------------------------------------
  int cpl_status;
  int cpl_count;
  int cpl_tag;
  int cpl_opcode;
  int next_tag = 1;

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    cmd_valid = 1'b0;
    cpl_ready = 1'b0;
    wait_cycles(4);
    rst_n = 1'b1;
    moved_kind.delete();
    fail_page.delete();
    bound_log.delete();
    al_ops.delete();
    mc_flushes = 0;
    mc_inits = 0;
    ax_seen = 1'b0;
    wait_cycles(2);
  endtask

  task automatic run_command(int opcode, int arg0, int arg1, int arg2);
    longint unsigned start;
    int tag;
    tag = next_tag;
    next_tag = (next_tag + 1) % 256;
    @(negedge clk);
    cmd_rec   = {24'(arg2), 32'(arg1), 32'(arg0), 8'(tag), 8'(opcode)};
    cmd_valid = 1'b1;
    do @(posedge clk); while (!cmd_ready);
    @(negedge clk);
    cmd_valid = 1'b0;
    start = cycle;
    while (1) begin
      @(negedge clk);
      cpl_ready = ($urandom_range(3) != 0);
      @(posedge clk);
      if (cpl_valid && cpl_ready) break;
      if (cycle - start > WATCHDOG_CYCLES) begin
        fail($sformatf("command %0h did not complete", opcode));
        return;
      end
    end
    cpl_opcode = int'(cpl_rec[7:0]);
    cpl_tag = int'(cpl_rec[15:8]);
    cpl_status = int'(cpl_rec[19:16]);
    cpl_count = int'(cpl_rec[63:32]);
    @(negedge clk);
    cpl_ready = 1'b0;
    if (cpl_opcode != opcode || cpl_tag != tag)
      fail($sformatf(
           "completion opcode %0h tag %0d, expected %0h tag %0d", cpl_opcode, cpl_tag, opcode, tag
           ));
  endtask

  task automatic expect_completion(string what, int status, int count);
    if (cpl_status != status || (count >= 0 && cpl_count != count))
      fail($sformatf(
           "%s: status %0d count %0d, expected status %0d count %0d",
           what,
           cpl_status,
           cpl_count,
           status,
           count
           ));
  endtask

  // The expected moves are computed from the table model before the command.
  task automatic check_moves(string what, int expected[int]);
    foreach (expected[page]) begin
      if (!moved_kind.exists(page)) fail($sformatf("%s: page %0d was not moved", what, page));
      else if (moved_kind[page] != expected[page])
        fail($sformatf(
             "%s: page %0d moved as kind %0d, expected %0d",
             what,
             page,
             moved_kind[page],
             expected[page]
             ));
    end
    foreach (moved_kind[page]) begin
      if (!expected.exists(page)) fail($sformatf("%s: page %0d moved unexpectedly", what, page));
    end
  endtask

  task automatic check_bound(string what, int index, int pool, int bound);
    if (bound_log.size() <= index) begin
      fail($sformatf("%s: bound move %0d missing", what, index));
    end else if (bound_log[index].pool != pool || bound_log[index].bound != bound) begin
      fail($sformatf(
           "%s: bound move %0d is pool %0d bound %0d, expected pool %0d bound %0d",
           what,
           index,
           bound_log[index].pool,
           bound_log[index].bound,
           pool,
           bound
           ));
    end
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  task automatic test_bad();
    int bad[$][4];
    fill_table(POOL_LIMIT, 1'b0);
    bad.push_back('{8'h00, 0, 1, 0});
    bad.push_back('{8'h09, 0, 1, 0});
    bad.push_back('{8'hFF, 0, 1, 0});
    bad.push_back('{`HIC_CMD_INIT, 0, 0, 0});
    bad.push_back('{`HIC_CMD_INIT, HOST_PAGES - 4, 5, 0});
    bad.push_back('{`HIC_CMD_INIT, 'h1000_0000, 1, 0});
    bad.push_back('{`HIC_CMD_INIT, 0, HOST_PAGES - 1, 1});
    bad.push_back('{`HIC_CMD_INIT, 1, HOST_PAGES - 1, 1});
    bad.push_back('{`HIC_CMD_RESIZE, 4095, 0, 0});
    bad.push_back('{`HIC_CMD_RESIZE, MGD_CHUNKS + 4096, 0, 0});
    bad.push_back('{`HIC_CMD_RESIZE, -4096, 0, 0});
    bad.push_back('{`HIC_CMD_RANGE_DISABLE, 10, 0, 0});
    bad.push_back('{`HIC_CMD_RANGE_DISABLE, HOST_PAGES, 1, 0});
    bad.push_back('{`HIC_CMD_RANGE_ENABLE, 10, 20, 0});
    bad.push_back('{`HIC_CMD_COMPACT, 0, 0, 0});
    bad.push_back('{`HIC_CMD_COMPACT, POOL_LIMIT - 10, 11, 0});
    if (FAR_EN == 0) begin
      bad.push_back('{`HIC_CMD_FAR_DRAIN, 0, 0, 0});
      bad.push_back('{`HIC_CMD_FAR_ONLINE, 0, 0, 0});
    end
    foreach (bad[i]) begin
      run_command(bad[i][0], bad[i][1], bad[i][2], bad[i][3]);
      expect_completion($sformatf("bad command %0d (opcode %0h)", i, bad[i][0]),
                        `HIC_CPL_BAD_COMMAND, 0);
    end
    if (mc_flushes + mc_inits != 0 || bound_log.size() != 0 || moved_kind.size() != 0 ||
        al_ops.size() != 0 || reads_total != 0 || dis_valid != 0)
      fail("a refused command acted");
  endtask

  task automatic test_init_flush();
    run_command(`HIC_CMD_INIT, 5, 100, 0);
    expect_completion("INIT", `HIC_CPL_OK, 100);
    if (mc_inits != 1 || mc_last_page != 5 || mc_last_count != 100)
      fail($sformatf(
           "INIT reached the cache %0d times, page %0d count %0d",
           mc_inits,
           mc_last_page,
           mc_last_count
           ));
    if (al_ops.size() != 0) fail("INIT without the clear bit cleared the bitmaps");
    run_command(`HIC_CMD_INIT, 0, HOST_PAGES, 1);
    expect_completion("INIT with clear", `HIC_CPL_OK, HOST_PAGES);
    if (al_ops.size() != 1 || al_ops[0] != 2) fail("INIT with clear did not clear the bitmaps");
    mc_status_next = 2'd2;
    run_command(`HIC_CMD_FLUSH, 0, 0, 0);
    expect_completion("FLUSH with a pinned entry", `HIC_CPL_ERROR, MC_RESULT_FLUSH);
    mc_status_next = 2'd0;
    run_command(`HIC_CMD_FLUSH, 0, 0, 0);
    expect_completion("FLUSH", `HIC_CPL_OK, MC_RESULT_FLUSH);
    if (mc_flushes != 2 || al_ops.size() != 3 || al_ops[1] != 1 || al_ops[2] != 1)
      fail("FLUSH did not return the free caches to the bitmaps");
  endtask

  function automatic void expect_resize(int target, ref int expected[int]);
    expected.delete();
    for (int page = 0; page < HOST_PAGES; page++) begin
      if (entry_state(page) == `HIC_ST_COMP) begin
        for (int k = 0; k < used_chunks(page); k++)
        if (entry_slot(page, k) >= target) expected[page] = `HIC_MK_EVACUATE;
      end else if (entry_state(page) == `HIC_ST_NEAR && entry_slot(page, 0) * 8 < target) begin
        expected[page] = `HIC_MK_FRAME_COMPACT;
      end
    end
  endfunction

  task automatic test_resize();
    int expected[int];
    fill_table(POOL_LIMIT, 1'b0);

    // shrink
    expect_resize(12288, expected);
    run_command(`HIC_CMD_RESIZE, 12288, 0, 0);
    expect_completion("shrink", `HIC_CPL_OK, expected.size());
    check_moves("shrink", expected);
    check_bound("shrink fence", 0, `HIC_POOL_CHUNK, 12288);
    check_bound("shrink hand-over", 1, `HIC_POOL_FRAME, 12288);
    if (bound_log.size() == 2 && ((bound_log[1].grace - bound_log[0].grace) & 15) < 2)
      fail("shrink: the frame bound moved before two grace periods");
    if (mc_flushes != 1) fail("shrink: the cache was not flushed before the walk");
    if (st_pool_limit != 12288 || bnd_chunk != 12288 || bnd_frame != 12288 || st_gap)
      fail($sformatf(
           "shrink: limit %0d bounds %0d %0d gap %0d", st_pool_limit, bnd_chunk, bnd_frame, st_gap
           ));

    // grow, with the table as it was
    moved_kind.delete();
    bound_log.delete();
    expect_resize(20480, expected);
    run_command(`HIC_CMD_RESIZE, 20480, 0, 0);
    expect_completion("grow", `HIC_CPL_OK, expected.size());
    check_moves("grow", expected);
    check_bound("grow fence", 0, `HIC_POOL_FRAME, 20480);
    check_bound("grow hand-over", 1, `HIC_POOL_CHUNK, 20480);
    if (st_pool_limit != 20480) fail("grow: POOL_LIMIT did not move");

    // same limit again does nothing
    moved_kind.delete();
    bound_log.delete();
    run_command(`HIC_CMD_RESIZE, 20480, 0, 0);
    expect_completion("resize to the same limit", `HIC_CPL_OK, 0);
    if (bound_log.size() != 0 || moved_kind.size() != 0) fail("resize to the same limit acted");
  endtask

  task automatic test_resize_fail();
    int expected[int];
    int victim;
    fill_table(POOL_LIMIT, 1'b0);
    expect_resize(12288, expected);
    victim = -1;
    foreach (expected[page]) if (victim < 0) victim = page;
    fail_page[victim] = `HIC_MD_ERROR;
    run_command(`HIC_CMD_RESIZE, 12288, 0, 0);
    expect_completion("shrink with a failed move", `HIC_CPL_ERROR, -1);
    if (!st_gap || bnd_chunk != 12288 || bnd_frame != POOL_LIMIT || st_pool_limit != POOL_LIMIT)
      fail($sformatf(
           "failed shrink: gap %0d bounds %0d %0d limit %0d",
           st_gap,
           bnd_chunk,
           bnd_frame,
           st_pool_limit
           ));
    if (bound_log.size() != 1) fail("failed shrink moved the receiving bound");

    fail_page.delete();
    moved_kind.delete();
    bound_log.delete();
    fail_page[victim] = `HIC_MD_NO_SPACE;
    run_command(`HIC_CMD_RESIZE, 12288, 0, 0);
    expect_completion("repeated shrink out of space", `HIC_CPL_NO_SPACE, -1);
    if (!st_gap || bound_log.size() != 0) fail("shrink out of space cleared the gap");

    fail_page.delete();
    moved_kind.delete();
    run_command(`HIC_CMD_RESIZE, 12288, 0, 0);
    expect_completion("repeated shrink", `HIC_CPL_OK, expected.size());
    check_moves("repeated shrink", expected);
    check_bound("repeated shrink hand-over", 0, `HIC_POOL_FRAME, 12288);
    if (st_gap || st_pool_limit != 12288) fail("repeated shrink left the gap");

    // an entry in the error state that holds a chunk being handed over
    fill_table(12288, 1'b0);
    for (int page = 0; page < HOST_PAGES; page++) begin
      if (entry_state(page) == `HIC_ST_COMP && entry_slot(page, 0) >= 8192) begin
        table_payload[page][2:0] = 3'(`HIC_ST_ERROR);
        break;
      end
    end
    moved_kind.delete();
    bound_log.delete();
    run_command(`HIC_CMD_RESIZE, 8192, 0, 0);
    expect_completion("shrink over a page in the error state", `HIC_CPL_ERROR, -1);
    if (!st_gap) fail("shrink over a page in the error state left no gap");

    // a grow past both bounds after the failed shrink, where the chunk bound
    // reaches the frame bound last (gap_means_split checks the cycle)
    moved_kind.delete();
    bound_log.delete();
    run_command(`HIC_CMD_RESIZE, 16384, 0, 0);
    expect_completion("grow after a failed shrink", `HIC_CPL_OK, -1);
    if (st_gap || bnd_chunk != 16384 || bnd_frame != 16384 || st_pool_limit != 16384)
      fail($sformatf(
           "grow after a failed shrink: gap %0d bounds %0d %0d limit %0d",
           st_gap,
           bnd_chunk,
           bnd_frame,
           st_pool_limit
           ));
  endtask

  task automatic test_ranges();
    int expected[int];
    int slots[7];
    fill_table(POOL_LIMIT, 1'b0);
    // compressed pages just outside both ends of the range
    slots = '{5, 6, 0, 0, 0, 0, 0};
    table_payload[99] = make_entry(`HIC_ST_COMP, 700, slots);
    table_payload[901] = make_entry(`HIC_ST_COMP, 700, slots);
    for (int page = 100; page < 901; page++)
      if (entry_state(page) == `HIC_ST_COMP) expected[page] = `HIC_MK_PROMOTE;
    run_command(`HIC_CMD_RANGE_DISABLE, 100, 801, 0);
    expect_completion("RANGE_DISABLE", `HIC_CPL_OK, expected.size());
    check_moves("RANGE_DISABLE", expected);
    moved_kind.delete();
    expected.delete();
    for (int page = 99; page < 900; page++)
      if (entry_state(page) == `HIC_ST_COMP) expected[page] = `HIC_MK_PROMOTE;
    run_command(`HIC_CMD_RANGE_DISABLE, 99, 801, 0);
    expect_completion("RANGE_DISABLE from an odd page", `HIC_CPL_OK, expected.size());
    check_moves("RANGE_DISABLE from an odd page", expected);
    run_command(`HIC_CMD_RANGE_ENABLE, 99, 801, 0);
    expect_completion("RANGE_ENABLE of the odd range", `HIC_CPL_OK, 0);
    if (dis_valid != 4'b0001 || dis_first[27:0] != 100 || dis_count[27:0] != 801)
      fail("RANGE_DISABLE did not add the range");
    moved_kind.delete();
    run_command(`HIC_CMD_RANGE_DISABLE, 7, 1, 0);
    run_command(`HIC_CMD_RANGE_DISABLE, 100, 801, 0);
    run_command(`HIC_CMD_RANGE_DISABLE, 2000, 48, 0);
    expect_completion("fourth range", `HIC_CPL_OK, -1);
    run_command(`HIC_CMD_RANGE_DISABLE, 3, 3, 0);
    expect_completion("fifth range", `HIC_CPL_BAD_COMMAND, 0);
    run_command(`HIC_CMD_RANGE_ENABLE, 100, 800, 0);
    expect_completion("enable of no range", `HIC_CPL_BAD_COMMAND, 0);
    run_command(`HIC_CMD_RANGE_ENABLE, 100, 801, 0);
    expect_completion("RANGE_ENABLE", `HIC_CPL_OK, 0);
    if (dis_valid != 4'b1110) fail($sformatf("RANGE_ENABLE left ranges %b", dis_valid));
    run_command(`HIC_CMD_RANGE_ENABLE, 100, 801, 0);
    run_command(`HIC_CMD_RANGE_ENABLE, 100, 801, 0);
    expect_completion("third enable of a range added twice", `HIC_CPL_BAD_COMMAND, 0);
    if (dis_valid != 4'b1010) fail($sformatf("enables left ranges %b", dis_valid));
  endtask

  task automatic test_reserve();
    fill_table(POOL_LIMIT, 1'b0);
    al_frames = 28'd60;
    fork
      run_command(`HIC_CMD_RANGE_DISABLE, 0, 400, 0);
      begin
        wait_cycles(3000);
        if (moved_kind.size() != 0) fail("walker promoted below the frame reserve");
        if (!frame_recover) fail("a walker paused at the reserve did not start frame recovery");
        repeat (2) begin
          @(negedge clk) epoch_tick = 1'b1;
          @(negedge clk) epoch_tick = 1'b0;
          wait_cycles(100);
        end
        al_frames = 28'd1000;
      end
    join
    expect_completion("disable with the reserve refilled", `HIC_CPL_OK, -1);
    if (moved_kind.size() == 0) fail("walker did not resume after the reserve was refilled");
    if (frame_recover) fail("frame recovery outlasted its walk");

    moved_kind.delete();
    al_frames = 28'd64;
    fork
      run_command(`HIC_CMD_RANGE_DISABLE, 400, 400, 0);
      begin
        wait_cycles(2000);
        repeat (4) begin
          @(negedge clk) epoch_tick = 1'b1;
          @(negedge clk) epoch_tick = 1'b0;
          wait_cycles(100);
        end
      end
    join
    expect_completion("disable with the reserve empty", `HIC_CPL_NO_SPACE, 0);
    al_frames = 28'd1000;
  endtask

  task automatic test_compact();
    int expected[int];
    bit hit;
    fill_table(POOL_LIMIT, 1'b0);
    for (int page = 0; page < HOST_PAGES; page++) begin
      if (entry_state(page) != `HIC_ST_COMP) continue;
      hit = 1'b0;
      for (int k = 0; k < used_chunks(page); k++)
      if (entry_slot(page, k) >= 4096 && entry_slot(page, k) < 8192) hit = 1'b1;
      if (hit) expected[page] = `HIC_MK_CHUNK_COMPACT;
    end
    run_command(`HIC_CMD_COMPACT, 4096, 4096, 0);
    expect_completion("COMPACT", `HIC_CPL_OK, expected.size());
    check_moves("COMPACT", expected);
    if (!ax_seen || ax_first_seen != 4096 || ax_count_seen != 4096)
      fail("COMPACT did not close its range");
    if (ax_valid) fail("COMPACT left its range closed");
  endtask

  task automatic test_errors();
    fill_table(POOL_LIMIT, 1'b0);
    table_double[11] = 1'b1;
    run_command(`HIC_CMD_RANGE_DISABLE, 12, 20, 0);
    expect_completion("uncorrectable entry outside the range", `HIC_CPL_OK, -1);
    moved_kind.delete();
    run_command(`HIC_CMD_RANGE_DISABLE, 10, 20, 0);
    expect_completion("uncorrectable entry", `HIC_CPL_ERROR, -1);
    table_double[11] = 1'b0;
    table_read_error[20] = 1'b1;
    run_command(`HIC_CMD_RANGE_DISABLE, 40, 1, 0);
    expect_completion("failed table read", `HIC_CPL_ERROR, -1);
    table_read_error[20] = 1'b0;
    mc_status_next = 2'd2;
    moved_kind.delete();
    run_command(`HIC_CMD_COMPACT, 0, 4096, 0);
    expect_completion("flush with a pinned entry", `HIC_CPL_ERROR, 0);
    mc_status_next = 2'd0;
    if (moved_kind.size() != 0 || ax_valid) fail("COMPACT ran after a failed flush");
  endtask

  // Contexts busy at the fence hold the walk back, and later ones do not.
  task automatic test_quiesce();
    int expected[int];
    fill_table(POOL_LIMIT, 1'b0);
    expect_resize(12288, expected);
    ctx_busy = 32'h0000_0005;
    ctx_far  = 32'h0000_0004;
    fork
      run_command(`HIC_CMD_RESIZE, 12288, 0, 0);
      begin
        wait_cycles(500);
        if (bound_log.size() != 1) fail("shrink did not fence before waiting for the contexts");
        if (mc_flushes != 0 || reads_total != 0)
          fail("shrink flushed or walked before the contexts busy at the fence finished");
        ctx_busy = 32'h0000_0009;
        wait_cycles(300);
        if (mc_flushes != 0) fail("shrink went on while context 0 was still busy");
        ctx_busy = 32'hFFFF_FFF8;
      end
    join
    expect_completion("shrink behind busy contexts", `HIC_CPL_OK, expected.size());
    check_moves("shrink behind busy contexts", expected);
    ctx_busy = '0;
    ctx_far  = '0;
  endtask

  // Walker moves taken over by demand promotes are started again, and pages
  // that commit into fenced frames, before the walk or after it, are moved
  // before the hand-over.
  task automatic test_requeue();
    int expected[int];
    int early;
    int late;
    fill_table(POOL_LIMIT, 1'b0);
    expect_resize(20480, expected);
    early = -1;
    late  = -1;
    for (int page = 0; page < HOST_PAGES; page++) begin
      if (!expected.exists(page)) begin
        if (early < 0) early = page;
        else if (late < 0) late = page;
      end
    end
    expected[early] = `HIC_MK_FRAME_COMPACT;
    expected[late]  = `HIC_MK_FRAME_COMPACT;
    steal_left = 3;
    ctx_busy = 32'h0000_0001;
    fork
      run_command(`HIC_CMD_RESIZE, 20480, 0, 0);
      begin
        wait_cycles(100);
        reports.push_back('{page: early, error: 1'b0});
        wait_cycles(50);
        ctx_busy = '0;
        @(posedge clk iff gp_req);
        reports.push_back('{page: late, error: 1'b0});
      end
    join
    expect_completion("grow with requeued moves", `HIC_CPL_OK, expected.size());
    check_moves("grow with requeued moves", expected);
    if (restarted.size() != 3 || stolen.size() != 0)
      fail($sformatf("%0d moves restarted, %0d never restarted", restarted.size(), stolen.size()));
    check_bound("grow hand-over", 1, `HIC_POOL_CHUNK, 20480);
    if (bound_log.size() > 1 && move_end_at.exists(late) && bound_log[1].at <= move_end_at[late])
      fail("grow handed the frames over before a page reported after the walk was moved");
  endtask

  // A page left in the error state in fenced frames ends the grow with ERROR.
  task automatic test_fenced_error();
    fill_table(POOL_LIMIT, 1'b0);
    ctx_busy = 32'h0000_0001;
    fork
      run_command(`HIC_CMD_RESIZE, 20480, 0, 0);
      begin
        wait_cycles(100);
        reports.push_back('{page: 3, error: 1'b1});
        wait_cycles(50);
        ctx_busy = '0;
      end
    join
    expect_completion("grow with an error page in fenced frames", `HIC_CPL_ERROR, -1);
    if (!st_gap) fail("grow that failed on a fenced error page left no gap");
    if (bound_log.size() != 1) fail("grow that failed on a fenced error page handed space over");

    // later commands that fail keep the gap
    table_double[11] = 1'b1;
    run_command(`HIC_CMD_RANGE_DISABLE, 10, 20, 0);
    expect_completion("failed RANGE_DISABLE after a failed grow", `HIC_CPL_ERROR, -1);
    table_double[11] = 1'b0;
    if (!st_gap) fail("a failed RANGE_DISABLE cleared the gap of a failed grow");
    mc_status_next = 2'd2;
    run_command(`HIC_CMD_COMPACT, 0, 4096, 0);
    expect_completion("failed flush after a failed grow", `HIC_CPL_ERROR, 0);
    mc_status_next = 2'd0;
    if (!st_gap) fail("a failed flush cleared the gap of a failed grow");
  endtask

  // A context that becomes busy four cycles after the fence, with the
  // allocator done at once, still holds the walk back.
  task automatic test_settle();
    int expected[int];
    fill_table(POOL_LIMIT, 1'b0);
    expect_resize(20480, expected);
    al_busy_max = 1;
    fork
      run_command(`HIC_CMD_RESIZE, 20480, 0, 0);
      begin
        @(posedge clk iff (ab_valid && ab_ready));
        repeat (3) @(posedge clk);
        @(negedge clk);
        ctx_busy = 32'h0000_0100;
        wait_cycles(300);
        if (mc_flushes != 0) fail("grow flushed while a context busy since the fence was busy");
        ctx_busy = '0;
      end
    join
    al_busy_max = 12;
    expect_completion("grow behind a late context", `HIC_CPL_OK, expected.size());
    check_moves("grow behind a late context", expected);
  endtask

  // INIT fences its range and waits for the contexts busy when it starts.
  task automatic test_init_fence();
    ctx_busy = 32'h0000_0010;
    fork
      run_command(`HIC_CMD_INIT, 40, 200, 0);
      begin
        wait_cycles(40);
        if (!ini_valid || ini_first != 40 || ini_count != 200)
          fail("INIT range not published while INIT waits");
        if (mc_inits != 0) fail("INIT reached the cache while a context was busy");
        ctx_busy = '0;
      end
    join
    expect_completion("INIT behind a busy context", `HIC_CPL_OK, 200);
    if (mc_inits != 1) fail("INIT did not reach the cache once");
    wait_cycles(2);
    if (ini_valid) fail("INIT range still published after the command");
  endtask

  task automatic test_far();
    int expected[int];
    fill_table(POOL_LIMIT, 1'b1);
    if (st_far != `HIC_FAR_OFFLINE) fail("far tier online after reset");
    run_command(`HIC_CMD_FAR_DRAIN, 0, 0, 0);
    expect_completion("drain of an offline tier", `HIC_CPL_OK, 0);
    @(negedge clk) cfg_far_online = 1'b1;
    @(negedge clk) cfg_far_online = 1'b0;
    wait_cycles(40);
    if (st_far != `HIC_FAR_ONLINE) fail("far tier not online after the enable pulse");
    check_bound("enable", 0, `HIC_POOL_FAR, 1);
    bound_log.delete();

    for (int page = 0; page < HOST_PAGES; page++)
      if (entry_state(page) == `HIC_ST_FAR) expected[page] = `HIC_MK_PROMOTE_FAR;
    ctx_busy = 32'h0000_0003;
    ctx_far  = 32'h0000_0002;
    fork
      run_command(`HIC_CMD_FAR_DRAIN, 0, 0, 0);
      begin
        wait_cycles(20);
        if (st_far != `HIC_FAR_DRAINING) fail("far tier not draining during the drain");
        wait_cycles(400);
        if (mc_flushes != 0) fail("drain went on while a far migration was in flight");
        ctx_far = 32'h0000_0000;
      end
    join
    ctx_busy = '0;
    expect_completion("FAR_DRAIN", `HIC_CPL_OK, expected.size());
    check_moves("FAR_DRAIN", expected);
    check_bound("drain", 0, `HIC_POOL_FAR, 0);
    if (st_far != `HIC_FAR_OFFLINE) fail("far tier not offline after the drain");

    run_command(`HIC_CMD_FAR_ONLINE, 0, 0, 0);
    expect_completion("FAR_ONLINE", `HIC_CPL_OK, 0);
    if (st_far != `HIC_FAR_ONLINE) fail("FAR_ONLINE left the tier offline");

    moved_kind.delete();
    bound_log.delete();
    foreach (expected[page]) begin
      fail_page[page] = `HIC_MD_ERROR;
      break;
    end
    run_command(`HIC_CMD_FAR_DRAIN, 0, 0, 0);
    expect_completion("drain with a far error", `HIC_CPL_ERROR, -1);
    if (st_far != `HIC_FAR_ONLINE) fail("far tier not back online after a failed drain");
    check_bound("failed drain close", 0, `HIC_POOL_FAR, 0);
    check_bound("failed drain reopen", 1, `HIC_POOL_FAR, 1);
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "resize";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    reset_dut();
    case (test_name)
      "bad": test_bad();
      "init_flush": test_init_flush();
      "resize": test_resize();
      "resize_fail": test_resize_fail();
      "ranges": test_ranges();
      "reserve": test_reserve();
      "compact": test_compact();
      "errors": test_errors();
      "far": test_far();
      "quiesce": test_quiesce();
      "requeue": test_requeue();
      "fenced_error": test_fenced_error();
      "settle": test_settle();
      "init_fence": test_init_fence();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    wait_cycles(20);
    if (st_busy || !cmd_idle) fail("command block not idle at the end");
    if (errors == 0) $display("PASS cmd_%s %s seed=%0d", FAR_EN ? "f" : "n", test_name, seed);
    else
      $display("FAIL cmd_%s %s seed=%0d %0d errors", FAR_EN ? "f" : "n", test_name, seed, errors);
    $finish;
  end

endmodule
