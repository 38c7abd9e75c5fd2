// ============================================================================
// hic_lock_tb.sv : directed lock table tests with a bank pipeline model
// ============================================================================

`timescale 1ps / 1ps
`include "hic_defs.vh"

module hic_lock_tb;

  localparam int Lanes = `HIC_MC_BANKS;
  localparam int MgdBase = 28'h100;
  localparam int Timeout = 60;
  localparam int LongTimeout = 700;

  // ----------------------------------------------------------------------------
  // Clock, reset and DUT ports
  // ----------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #500 clk = ~clk;

  logic [Lanes-1:0] cq_valid;
  logic [Lanes*`HIC_PAGE_W-1:0] cq_page;
  logic [Lanes*`HIC_TAG_W-1:0] cq_tag;
  logic [Lanes*`HIC_LINE_IN_PAGE_W-1:0] cq_line;
  logic [Lanes-1:0] dp_valid;
  logic [Lanes*`HIC_TAG_W-1:0] dp_tag;
  logic [Lanes*`HIC_LINE_W-1:0] dp_line;
  logic [Lanes*`HIC_LK_W-1:0] dp_kind;
  logic [Lanes*`HIC_PAYLOAD_W-1:0] dp_entry;
  logic [Lanes*`HIC_OP_W-1:0] dp_op;
  logic [Lanes*`HIC_CTX_W-1:0] dp_ctx;
  logic [Lanes*`HIC_MK_W-1:0] dp_mkind;
  logic [Lanes*`HIC_PAYLOAD_W-1:0] dp_new;
  logic [Lanes-1:0] dp_miss;
  logic [Lanes-1:0] dp_full;
  wire [Lanes-1:0] dp_ready;
  wire [Lanes-1:0] dw_valid;
  wire [Lanes*`HIC_PAYLOAD_W-1:0] dw_entry;
  wire [Lanes-1:0] lr_valid;
  logic [Lanes-1:0] lr_ready;
  wire [Lanes*`HIC_LINE_W-1:0] lr_line;
  wire [Lanes*`HIC_TAG_W-1:0] lr_tag;
  wire [Lanes-1:0] lr_full;
  wire [Lanes-1:0] mres_valid;
  wire [Lanes*`HIC_CTX_W-1:0] mres_ctx;
  wire [Lanes*`HIC_OP_W-1:0] mres_code;
  wire [Lanes*`HIC_OS_W-1:0] mres_status;
  wire [Lanes*`HIC_PAYLOAD_W-1:0] mres_entry;
  logic fd_valid;
  logic [`HIC_IDX_W-1:0] fd_frame;
  wire fd_free = 1'b0;
  wire fd_pop;
  wire fd_want;
  wire [`HIC_LK_ENTRIES-1:0] ctx_waited;
  wire ps_valid;
  wire [`HIC_CTX_W-1:0] ps_ctx;
  wire [`HIC_MK_W-1:0] ps_kind;
  wire [`HIC_PAGE_W-1:0] ps_page;
  wire [`HIC_PAYLOAD_W-1:0] ps_entry;
  wire [`HIC_IDX_W-1:0] ps_frame;
  wire ps_trig;
  wire [`HIC_TAG_W-1:0] ps_tag;
  wire [`HIC_LINE_IN_PAGE_W-1:0] ps_line;
  wire dj_valid;
  logic dj_ready;
  wire [`HIC_PAGE_W-1:0] dj_page;
  wire [`HIC_PAYLOAD_W-1:0] dj_entry;
  wire [`HIC_TAG_W-1:0] dj_tag;
  wire [`HIC_LINE_IN_PAGE_W-1:0] dj_line;
  logic lc_valid;
  wire lc_ready;
  logic [`HIC_CTX_W-1:0] lc_ctx;
  logic [`HIC_LINE_IN_PAGE_W-1:0] lc_line;
  logic lc_redo;
  wire lcr_valid;
  wire [`HIC_CTX_W-1:0] lcr_ctx;
  wire [`HIC_LINE_IN_PAGE_W-1:0] lcr_line;
  wire lcr_go;
  logic ld_valid;
  logic [`HIC_CTX_W-1:0] ld_ctx;
  logic [`HIC_LINE_IN_PAGE_W-1:0] ld_line;
  logic ld_ok;
  logic gp_req;
  wire [3:0] gp_count;
  logic gp_frame_req = 1'b0;
  wire [3:0] gp_frame_count;
  wire [Lanes-1:0] hs_valid;
  wire [Lanes*`HIC_PAGE_W-1:0] hs_page;
  wire [Lanes-1:0] hot_valid;
  wire [Lanes*`HIC_PAGE_W-1:0] hot_page;
  logic fr_valid;
  logic fr_ready;
  logic [`HIC_TAG_W-1:0] fr_tag;
  logic [1:0] rr_valid;
  logic [2*`HIC_SLOT_W-1:0] rr_slot;
  logic [1:0] br_valid;
  logic [2*`HIC_WSLOT_W-1:0] br_slot;
  wire [Lanes-1:0] dq_valid;
  wire [Lanes-1:0] dq_write;
  wire [Lanes*`HIC_LINE_W-1:0] dq_addr;
  wire [Lanes*`HIC_TAG_W-1:0] dq_tag;
  logic [Lanes-1:0] dq_ready;
  wire fh_valid;
  logic fh_ready;
  wire fh_write;
  wire [`HIC_LINE_W-1:0] fh_addr;
  wire [`HIC_LINE_W-1:0] fh_line;
  wire [`HIC_TAG_W-1:0] fh_tag;
  logic fb_valid;
  logic [`HIC_TAG_W-1:0] fb_tag;
  wire [Lanes-1:0] pc_valid;
  wire [Lanes*`HIC_TAG_W-1:0] pc_tag;
  wire [2*Lanes-1:0] pc_resp;
  wire [Lanes-1:0] pc_zero;
  logic [3:0] pol_en;
  logic [7:0] pol_promote_th;
  logic far_draining;
  logic [31:0] epoch;
  logic [31:0] cfg_alloc_timeout;
  logic [3:0] dis_valid;
  logic [4*`HIC_PAGE_W-1:0] dis_first;
  logic [4*`HIC_PAGE_W-1:0] dis_count;
  logic ini_valid;
  logic [`HIC_PAGE_W-1:0] ini_first;
  logic [`HIC_PAGE_W-1:0] ini_count;
  wire err_valid;
  wire [`HIC_ERR_W-1:0] err_rec;
  wire [2:0] err_drop;
  wire [`HIC_MC_BANK_W:0] ev_zero_rd;
  wire [`HIC_MC_BANK_W:0] ev_err_page;
  wire demand_open = 1'b1;
  logic [`HIC_LK_ENTRIES-1:0] ctx_active;

  hic_lock #(
      .ERR_DROP_W(3)
  ) dut (
      .*,
      .cfg_mgd_base(28'(MgdBase))
  );

  // ----------------------------------------------------------------------------
  // Translation entries and the bank pipeline model
  // ----------------------------------------------------------------------------
  typedef struct {
    logic [`HIC_OP_W-1:0] op;
    logic [`HIC_TAG_W-1:0] tag;
    logic [`HIC_LINE_W-1:0] line;
    logic full;
    logic [`HIC_CTX_W-1:0] ctx;
    logic [`HIC_MK_W-1:0] mkind;
    logic [`HIC_PAYLOAD_W-1:0] new_entry;
    logic [`HIC_LK_W-1:0] kind;
  } request_t;

  logic [`HIC_PAYLOAD_W-1:0] entries[int];
  request_t waiting[Lanes][$];
  request_t stage2[Lanes];
  request_t stage3[Lanes];
  logic [Lanes-1:0] stage2_valid;
  logic [Lanes-1:0] stage3_valid;
  logic [`HIC_PAGE_W-1:0] last_page[Lanes];

  function automatic logic [`HIC_PAYLOAD_W-1:0] make_entry(int state, int frame, int heat = 0);
    logic [`HIC_PAYLOAD_W-1:0] entry;
    entry = '0;
    entry[`HIC_E_STATE] = 3'(state);
    entry[`HIC_E_SLOT0] = 28'(frame);
    entry[`HIC_E_HEAT] = 8'(heat);
    if (state == `HIC_ST_COMP) entry[`HIC_E_LENGTH] = 12'd700;
    return entry;
  endfunction

  function automatic logic [`HIC_PAYLOAD_W-1:0] entry_of(int page);
    return entries.exists(page) ? entries[page] : '0;
  endfunction

  // dispatch stage drives, with the entry write of the last cycle forwarded
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      int page;
      logic [`HIC_PAYLOAD_W-1:0] entry;
      page  = int'(stage3[lane].line[`HIC_LINE_W-1:6]);
      entry = entry_of(page);
      if (dw_valid[lane] && last_page[lane] == 28'(page)) begin
        entry = dw_entry[lane*`HIC_PAYLOAD_W+:`HIC_PAYLOAD_W];
      end
      dp_valid[lane] = stage3_valid[lane];
      dp_tag[lane*`HIC_TAG_W+:`HIC_TAG_W] = stage3[lane].tag;
      dp_line[lane*`HIC_LINE_W+:`HIC_LINE_W] = stage3[lane].line;
      dp_kind[lane*`HIC_LK_W+:`HIC_LK_W] = stage3[lane].kind;
      dp_entry[lane*`HIC_PAYLOAD_W+:`HIC_PAYLOAD_W] = entry;
      dp_op[lane*`HIC_OP_W+:`HIC_OP_W] = stage3[lane].op;
      dp_ctx[lane*`HIC_CTX_W+:`HIC_CTX_W] = stage3[lane].ctx;
      dp_mkind[lane*`HIC_MK_W+:`HIC_MK_W] = stage3[lane].mkind;
      dp_new[lane*`HIC_PAYLOAD_W+:`HIC_PAYLOAD_W] = stage3[lane].new_entry;
      dp_miss[lane] = 1'b0;
      dp_full[lane] = stage3[lane].full;
      cq_valid[lane] = stage2_valid[lane];
      cq_page[lane*`HIC_PAGE_W+:`HIC_PAGE_W] = stage2[lane].line[`HIC_LINE_W-1:6];
      cq_tag[lane*`HIC_TAG_W+:`HIC_TAG_W] = stage2[lane].tag;
      cq_line[lane*`HIC_LINE_IN_PAGE_W+:`HIC_LINE_IN_PAGE_W] = stage2[lane].line[5:0];
      lr_ready[lane] = lr_valid[lane];
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      if (dw_valid[lane])
        entries[int'(last_page[lane])] = dw_entry[lane*`HIC_PAYLOAD_W+:`HIC_PAYLOAD_W];
      last_page[lane] <= stage3[lane].line[`HIC_LINE_W-1:6];
      stage3[lane] <= stage2[lane];
      stage3_valid[lane] <= stage2_valid[lane] && rst_n;
      // replays go ahead of new requests, and new requests wait for admission
      if (lr_valid[lane]) begin
        request_t replay;
        replay.op = `HIC_OP_HOST;
        replay.tag = lr_tag[lane*`HIC_TAG_W+:`HIC_TAG_W];
        replay.line = lr_line[lane*`HIC_LINE_W+:`HIC_LINE_W];
        replay.full = lr_full[lane];
        replay.ctx = '0;
        replay.mkind = '0;
        replay.new_entry = '0;
        replay.kind = `HIC_LK_OK;
        stage2[lane] <= replay;
        stage2_valid[lane] <= rst_n;
      end else if (waiting[lane].size() > 0 && dp_ready[lane]) begin
        stage2[lane] <= waiting[lane].pop_front();
        stage2_valid[lane] <= rst_n;
      end else begin
        stage2_valid[lane] <= 1'b0;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Downstream and forwarded completions
  // ----------------------------------------------------------------------------
  typedef struct {
    int due;
    logic [`HIC_TAG_W-1:0] tag;
  } pending_t;

  pending_t reads[$];
  pending_t writes[$];
  pending_t forwards[$];
  int cycle = 0;
  int dq_seen[$];
  logic [`HIC_LINE_W-1:0] dq_seen_addr[$];
  logic [`HIC_TAG_W-1:0] dq_seen_tag[$];
  logic [`HIC_TAG_W-1:0] pc_seen_tag[$];
  logic [1:0] pc_seen_resp[$];
  logic pc_seen_zero[$];
  logic [`HIC_TAG_W-1:0] dj_seen_tag[$];
  logic [`HIC_OS_W-1:0] mres_seen[$];
  logic lcr_seen_go[$];
  logic [`HIC_ERR_W-1:0] err_seen[$];
  int ps_seen = 0;
  logic [`HIC_TAG_W-1:0] ps_seen_tag;
  logic ps_seen_trig;
  logic [`HIC_CTX_W-1:0] ps_seen_ctx;
  logic [`HIC_IDX_W-1:0] ps_seen_frame;
  int errors = 0;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    rr_valid <= '0;
    br_valid <= '0;
    fr_valid <= 1'b0;
    if (reads.size() > 0 && reads[0].due <= cycle) begin
      pending_t done;
      done = reads.pop_front();
      rr_valid[done.tag[`HIC_TAG_PORT]] <= 1'b1;
      rr_slot[done.tag[`HIC_TAG_PORT]*`HIC_SLOT_W+:`HIC_SLOT_W] <= done.tag[`HIC_TAG_SLOT];
    end
    if (writes.size() > 0 && writes[0].due <= cycle) begin
      pending_t done;
      done = writes.pop_front();
      br_valid[done.tag[`HIC_TAG_PORT]] <= 1'b1;
      br_slot[done.tag[`HIC_TAG_PORT]*`HIC_WSLOT_W+:`HIC_WSLOT_W] <= done.tag[`HIC_WSLOT_W-1:0];
    end
    if (forwards.size() > 0 && forwards[0].due <= cycle) begin
      pending_t done;
      done = forwards.pop_front();
      fr_valid <= 1'b1;
      fr_tag   <= done.tag;
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      if (dq_valid[lane]) begin
        pending_t access;
        access.due = cycle + 12;
        access.tag = dq_tag[lane*`HIC_TAG_W+:`HIC_TAG_W];
        if (dq_write[lane]) writes.push_back(access);
        else reads.push_back(access);
        dq_seen.push_back(int'(dq_write[lane]));
        dq_seen_addr.push_back(dq_addr[lane*`HIC_LINE_W+:`HIC_LINE_W]);
        dq_seen_tag.push_back(access.tag);
      end
      if (pc_valid[lane]) begin
        pc_seen_tag.push_back(pc_tag[lane*`HIC_TAG_W+:`HIC_TAG_W]);
        pc_seen_resp.push_back(pc_resp[lane*2+:2]);
        pc_seen_zero.push_back(pc_zero[lane]);
      end
      if (mres_valid[lane]) mres_seen.push_back(mres_status[lane*`HIC_OS_W+:`HIC_OS_W]);
    end
    if (dj_valid && dj_ready) begin
      pending_t job;
      job.due = cycle + 20;
      job.tag = dj_tag;
      forwards.push_back(job);
      dj_seen_tag.push_back(dj_tag);
    end
    if (ps_valid) begin
      ps_seen <= ps_seen + 1;
      ps_seen_tag <= ps_tag;
      ps_seen_trig <= ps_trig;
      ps_seen_ctx <= ps_ctx;
      ps_seen_frame <= ps_frame;
      if (ps_trig) begin
        pending_t trigger;
        trigger.due = cycle + 20;
        trigger.tag = ps_tag;
        forwards.push_back(trigger);
      end
    end
    if (lcr_valid) lcr_seen_go.push_back(lcr_go);
    if (err_valid) err_seen.push_back(err_rec);
  end

  // ----------------------------------------------------------------------------
  // Test helpers
  // ----------------------------------------------------------------------------
  function automatic logic [`HIC_TAG_W-1:0] read_tag(int port, int slot);
    return {1'(port), 1'b0, 6'(slot)};
  endfunction

  function automatic logic [`HIC_TAG_W-1:0] write_tag(int port, int slot);
    return {1'(port), 1'b1, 1'b0, 5'(slot)};
  endfunction

  task automatic host(logic [`HIC_TAG_W-1:0] tag, int page, int line, bit full = 1'b1);
    request_t request;
    request.op = `HIC_OP_HOST;
    request.tag = tag;
    request.line = {28'(page), 6'(line)};
    request.full = full;
    request.ctx = '0;
    request.mkind = '0;
    request.new_entry = '0;
    request.kind = `HIC_LK_OK;
    waiting[page%Lanes].push_back(request);
  endtask

  task automatic operation(int code, int page, int ctx, int mkind = 0,
                           logic [`HIC_PAYLOAD_W-1:0] new_entry = '0,
                           logic [`HIC_LK_W-1:0] kind = `HIC_LK_OK);
    request_t request;
    request.op = 3'(code);
    request.tag = '0;
    request.line = {28'(page), 6'd0};
    request.full = 1'b0;
    request.ctx = 5'(ctx);
    request.mkind = 4'(mkind);
    request.new_entry = new_entry;
    request.kind = kind;
    waiting[page%Lanes].push_back(request);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic claim(int ctx, int line, bit redo = 1'b0);
    @(negedge clk);
    lc_valid = 1'b1;
    lc_ctx   = 5'(ctx);
    lc_line  = 6'(line);
    lc_redo  = redo;
    do @(posedge clk); while (!lc_ready);
    @(negedge clk);
    lc_valid = 1'b0;
  endtask

  task automatic written(int ctx, int line);
    @(negedge clk);
    ld_valid = 1'b1;
    ld_ctx = 5'(ctx);
    ld_line = 6'(line);
    ld_ok = 1'b1;
    @(negedge clk);
    ld_valid = 1'b0;
  endtask

  // a promote started by a read of line 0, its context returned
  task automatic start_promote(logic [`HIC_TAG_W-1:0] tag, int page, int frame, output int ctx);
    fd_valid = 1'b1;
    fd_frame = 28'(frame);
    host(tag, page, 0);
    wait_cycles(6);
    ctx = int'(ps_seen_ctx);
    fd_valid = 1'b0;
  endtask

  task automatic fail(string message);
    $display("FAIL lock %s", message);
    errors++;
  endtask

  function automatic int dq_find(logic [`HIC_TAG_W-1:0] tag);
    foreach (dq_seen_tag[index]) if (dq_seen_tag[index] == tag) return index;
    return -1;
  endfunction

  function automatic int pc_find(logic [`HIC_TAG_W-1:0] tag);
    foreach (pc_seen_tag[index]) if (pc_seen_tag[index] == tag) return index;
    return -1;
  endfunction

  task automatic expect_demand(string name, logic [`HIC_TAG_W-1:0] tag, int frame, int line);
    int index;
    index = dq_find(tag);
    if (index < 0) fail($sformatf("%s: tag %02x has no demand access", name, tag));
    else if (dq_seen_addr[index] != {28'(MgdBase + frame), 6'(line)})
      fail($sformatf(
           "%s: tag %02x at %09x, expected frame %0d line %0d",
           name,
           tag,
           dq_seen_addr[index],
           frame,
           line
           ));
  endtask

  task automatic expect_none(string name, logic [`HIC_TAG_W-1:0] tag);
    if (dq_find(tag) >= 0 || pc_find(tag) >= 0)
      fail($sformatf("%s: tag %02x completed while it should be held", name, tag));
  endtask

  task automatic expect_completion(string name, logic [`HIC_TAG_W-1:0] tag, logic [1:0] resp,
                                   bit zero);
    int index;
    index = pc_find(tag);
    if (index < 0) fail($sformatf("%s: tag %02x has no completion", name, tag));
    else if (pc_seen_resp[index] != resp || pc_seen_zero[index] != zero)
      fail($sformatf(
           "%s: tag %02x completed resp %0d zero %0d",
           name,
           tag,
           pc_seen_resp[index],
           pc_seen_zero[index]
           ));
  endtask

  task automatic expect_status(string name, logic [`HIC_OS_W-1:0] status);
    if (mres_seen.size() == 0) fail($sformatf("%s: no operation result", name));
    else begin
      logic [`HIC_OS_W-1:0] seen;
      seen = mres_seen.pop_front();
      if (seen != status) fail($sformatf("%s: status %0d, expected %0d", name, seen, status));
    end
  endtask

  task automatic clear_seen();
    dq_seen.delete();
    dq_seen_addr.delete();
    dq_seen_tag.delete();
    pc_seen_tag.delete();
    pc_seen_resp.delete();
    pc_seen_zero.delete();
    dj_seen_tag.delete();
    mres_seen.delete();
    lcr_seen_go.delete();
    err_seen.delete();
  endtask

  // ----------------------------------------------------------------------------
  // Tests
  // ----------------------------------------------------------------------------
  // Pages: 40 near in frame 900, 41 zero, 42, 46 and 48 compressed, 43 near
  // in frame 901, 45 compressed, 47 near in frame 902.
  task automatic load_pages();
    entries.delete();
    entries[40] = make_entry(`HIC_ST_NEAR, 900);
    entries[41] = make_entry(`HIC_ST_ZERO, 0);
    entries[42] = make_entry(`HIC_ST_COMP, 5);
    entries[43] = make_entry(`HIC_ST_NEAR, 901);
    entries[45] = make_entry(`HIC_ST_COMP, 9);
    entries[46] = make_entry(`HIC_ST_COMP, 13);
    entries[47] = make_entry(`HIC_ST_NEAR, 902);
    entries[48] = make_entry(`HIC_ST_COMP, 17);
  endtask

  task automatic test_plain();
    clear_seen();
    host(read_tag(0, 1), 40, 3);
    host(read_tag(1, 2), 41, 4);
    host(write_tag(0, 3), 40, 5);
    wait_cycles(8);
    expect_demand("plain near read", read_tag(0, 1), 900, 3);
    expect_demand("plain near write", write_tag(0, 3), 900, 5);
    expect_completion("plain zero read", read_tag(1, 2), `HIC_RESP_OKAY, 1'b1);
  endtask

  // DR-01 and Section 6.2: burst to a compressed page starts one promote,
  // other lines wait for their copy, a full write is redirected, a partial
  // write waits, and the commit releases everything.
  task automatic test_promote();
    int ctx;
    clear_seen();
    fd_valid = 1'b1;
    fd_frame = 28'd777;
    host(read_tag(0, 10), 42, 0);
    host(read_tag(0, 11), 42, 1);
    wait_cycles(6);
    if (ps_seen != 1) fail($sformatf("promote: %0d starts for a two-line burst", ps_seen));
    if (!ps_seen_trig || ps_seen_tag != read_tag(0, 10) || ps_seen_frame != 28'd777)
      fail("promote: start does not name the triggering read and the frame");
    ctx = int'(ps_seen_ctx);
    fd_valid = 1'b0;
    expect_none("promote second line held", read_tag(0, 11));
    host(write_tag(1, 4), 42, 2, 1'b1);
    host(write_tag(1, 5), 42, 3, 1'b0);
    wait_cycles(8);
    expect_demand("promote full write redirected", write_tag(1, 4), 777, 2);
    expect_none("promote partial write held", write_tag(1, 5));
    claim(ctx, 1);
    claim(ctx, 2);
    claim(ctx, 3);
    wait_cycles(2);
    if (lcr_seen_go.size() != 3 || lcr_seen_go[0] != 1'b1 || lcr_seen_go[1] != 1'b0 ||
        lcr_seen_go[2] != 1'b1)
      fail("promote: claims of lines 1, 2 and 3 did not answer go, skip, go");
    written(ctx, 1);
    wait_cycles(10);
    expect_demand("promote held read redirected", read_tag(0, 11), 777, 1);
    expect_none("promote partial write still held", write_tag(1, 5));
    written(ctx, 3);
    wait_cycles(10);
    expect_demand("promote partial write redirected", write_tag(1, 5), 777, 3);
    host(read_tag(0, 12), 42, 5);
    wait_cycles(6);
    expect_none("promote uncopied read held", read_tag(0, 12));
    operation(`HIC_OP_COMMIT, 42, ctx, 0, make_entry(`HIC_ST_NEAR, 777));
    wait_cycles(12);
    expect_status("promote commit", `HIC_OS_OK);
    expect_demand("promote read after commit", read_tag(0, 12), 777, 5);
  endtask

  // HIC-MIG-11: a demand promote takes only an entry whose migration context
  // is idle, and a read that finds none becomes a decompress-only job.
  task automatic test_spare_active();
    int ctx;
    int starts;
    clear_seen();
    ctx_active = 32'h0000_FFFF;
    starts = ps_seen;
    start_promote(read_tag(0, 13), 48, 790, ctx);
    if (ps_seen != starts + 1) fail("spare: no promote with sixteen idle contexts");
    else if (ctx < 16) fail($sformatf("spare: promote given active context %0d", ctx));
    operation(`HIC_OP_RELEASE, 48, ctx);
    wait_cycles(12);
    expect_status("spare promote release", `HIC_OS_OK);
    clear_seen();
    ctx_active = '1;
    starts = ps_seen;
    fd_valid = 1'b1;
    fd_frame = 28'd791;
    host(read_tag(0, 14), 48, 2);
    wait_cycles(8);
    fd_valid = 1'b0;
    if (ps_seen != starts) fail("spare: promote started with every context active");
    if (dj_seen_tag.size() != 1 || dj_seen_tag[0] != read_tag(0, 14))
      fail("spare: a read with every context active did not become a decompress-only job");
    ctx_active = '0;
  endtask

  task automatic test_job();
    clear_seen();
    pol_en = 4'b0000;
    host(read_tag(1, 20), 45, 7);
    wait_cycles(8);
    if (dj_seen_tag.size() != 1 || dj_seen_tag[0] != read_tag(1, 20))
      fail("job: a read with promotion disabled did not become a decompress-only job");
    pol_en = 4'b0010;
  endtask

  // HIC-PG-04: while the far tier drains, a read of a compressed page is a
  // decompress-only job even with a frame at the head, and a write still
  // starts its promote.
  task automatic test_drain_job();
    int starts;
    clear_seen();
    entries[53] = make_entry(`HIC_ST_COMP, 37);
    fd_valid = 1'b1;
    fd_frame = 28'd610;
    far_draining = 1'b1;
    wait_cycles(2);
    starts = ps_seen;
    host(read_tag(1, 21), 53, 9);
    wait_cycles(8);
    if (dj_seen_tag.size() != 1 || dj_seen_tag[0] != read_tag(1, 21))
      fail("drain job: a read during a far drain did not become a decompress-only job");
    if (ps_seen != starts) fail("drain job: a read during a far drain started a promote");
    host(write_tag(1, 22), 53, 9);
    wait_cycles(8);
    if (ps_seen != starts + 1 || ps_seen_tag != write_tag(1, 22) || ps_seen_trig)
      fail("drain job: a write during a far drain did not start its promote");
    far_draining = 1'b0;
    fd_valid = 1'b0;
  endtask

  // HIC-PG-05: a write that cannot start waits, then times out
  task automatic test_alloc_timeout();
    clear_seen();
    fd_valid = 1'b0;
    host(write_tag(0, 7), 46, 1);
    wait_cycles(Timeout / 2);
    expect_none("timeout write held", write_tag(0, 7));
    wait_cycles(Timeout);
    expect_completion("timeout write", write_tag(0, 7), `HIC_RESP_SLVERR, 1'b0);
    if (err_seen.size() != 1 || err_seen[0][`HIC_ERR_CODE] != `HIC_EC_ALLOC_TO ||
        err_seen[0][`HIC_ERR_ID] != write_tag(
            0, 7
        ) || err_seen[0][`HIC_ERR_ADDR] != {28'd46, 6'd1, 6'd0})
      fail("timeout: no ALLOC_TO record for the write");
  endtask

  // HIC-PG-05 with a time-out longer than one deadline sweep
  task automatic test_alloc_timeout_long();
    clear_seen();
    cfg_alloc_timeout = 32'(LongTimeout);
    fd_valid = 1'b0;
    host(write_tag(1, 11), 46, 3);
    wait_cycles(LongTimeout - 20);
    expect_none("long timeout write held", write_tag(1, 11));
    wait_cycles(40);
    expect_completion("long timeout write", write_tag(1, 11), `HIC_RESP_SLVERR, 1'b0);
    cfg_alloc_timeout = 32'(Timeout);
  endtask

  // HIC-MIG-05: a demote with a host write aborts
  task automatic test_demote();
    clear_seen();
    operation(`HIC_OP_ACQUIRE, 43, 20, `HIC_MK_DEMOTE);
    wait_cycles(6);
    expect_status("demote acquire", `HIC_OS_OK);
    host(read_tag(0, 30), 43, 2);
    host(write_tag(0, 8), 43, 2);
    wait_cycles(6);
    expect_demand("demote read at frame", read_tag(0, 30), 901, 2);
    expect_none("demote write held until the release", write_tag(0, 8));
    operation(`HIC_OP_COMMIT, 43, 20, 0, make_entry(`HIC_ST_ZERO, 0));
    wait_cycles(12);
    expect_status("demote commit after write", `HIC_OS_ABORT);
    if (entry_of(43) != make_entry(`HIC_ST_NEAR, 901))
      fail("demote: aborted commit wrote the entry");
    expect_demand("demote write at frame after the abort", write_tag(0, 8), 901, 2);
  endtask

  // copy migration: a write marks its line dirty and cancels the commit
  task automatic test_copy();
    clear_seen();
    operation(`HIC_OP_ACQUIRE, 47, 21, `HIC_MK_FRAME_COMPACT, make_entry(`HIC_ST_NEAR, 950));
    wait_cycles(6);
    expect_status("copy acquire", `HIC_OS_OK);
    claim(21, 4);
    written(21, 4);
    host(write_tag(1, 9), 47, 4);
    wait_cycles(3);
    operation(`HIC_OP_COMMIT, 47, 21, 0, make_entry(`HIC_ST_NEAR, 950));
    wait_cycles(6);
    expect_demand("copy write at source", write_tag(1, 9), 902, 4);
    expect_status("copy commit with a write in flight", `HIC_OS_CANCEL);
    wait_cycles(20);
    operation(`HIC_OP_COMMIT, 47, 21, 0, make_entry(`HIC_ST_NEAR, 950));
    wait_cycles(6);
    expect_status("copy commit with a dirty line", `HIC_OS_CANCEL);
    lcr_seen_go.delete();
    claim(21, 4, 1'b1);
    claim(21, 5, 1'b1);
    wait_cycles(2);
    if (lcr_seen_go.size() != 2 || lcr_seen_go[0] != 1'b1 || lcr_seen_go[1] != 1'b0)
      fail("copy: re-copy claims of a dirty and a clean line did not answer go, skip");
    written(21, 4);
    // the final pass holds writes
    host(write_tag(1, 10), 47, 6);
    wait_cycles(6);
    expect_none("copy final pass holds writes", write_tag(1, 10));
    operation(`HIC_OP_COMMIT, 47, 21, 0, make_entry(`HIC_ST_NEAR, 950));
    wait_cycles(12);
    expect_status("copy final commit", `HIC_OS_OK);
    expect_demand("copy held write after commit", write_tag(1, 10), 950, 6);
  endtask

  // A host write that lands while its line is copied keeps the line dirty
  // through the copy write, also when the claim and the write dispatch in
  // one cycle. ACQUIRE tells a locked page from a page that is not a source.
  task automatic test_copy_dirty();
    clear_seen();
    operation(`HIC_OP_ACQUIRE, 40, 25, `HIC_MK_DEMOTE_FAR);
    wait_cycles(6);
    expect_status("dirty acquire", `HIC_OS_OK);
    operation(`HIC_OP_ACQUIRE, 40, 26, `HIC_MK_FRAME_COMPACT);
    operation(`HIC_OP_ACQUIRE, 44, 27, `HIC_MK_DEMOTE);
    wait_cycles(8);
    expect_status("acquire of a locked page", 3'd6);
    expect_status("acquire of a page that is not a source", `HIC_OS_CHANGED);

    // claim goes, a write to the line waits for its copy write, then lands
    claim(25, 9);
    host(write_tag(0, 11), 40, 9);
    wait_cycles(6);
    expect_none("write to a line in flight held", write_tag(0, 11));
    written(25, 9);
    wait_cycles(12);
    expect_demand("dirty write at source", write_tag(0, 11), 900, 9);
    wait_cycles(20);
    operation(`HIC_OP_COMMIT, 40, 25, 0, make_entry(`HIC_ST_NEAR, 970));
    wait_cycles(6);
    expect_status("commit after a write during the copy", `HIC_OS_CANCEL);

    // claim and write of line 12 dispatch in one cycle
    lcr_seen_go.delete();
    host(write_tag(0, 12), 40, 12);
    @(negedge clk);
    while (!(stage3_valid[0] && stage3[0].tag == write_tag(0, 12))) @(negedge clk);
    lc_valid = 1'b1;
    lc_ctx   = 5'd25;
    lc_line  = 6'd12;
    lc_redo  = 1'b0;
    @(negedge clk);
    lc_valid = 1'b0;
    wait_cycles(20);
    if (lcr_seen_go.size() != 1 || lcr_seen_go[0] != 1'b0)
      fail("dirty: a claim in the cycle of a write to its line did not skip it");

    // the re-copy pass takes both dirty lines and the commit goes through
    lcr_seen_go.delete();
    claim(25, 9, 1'b1);
    claim(25, 12, 1'b1);
    claim(25, 13, 1'b1);
    wait_cycles(2);
    if (lcr_seen_go.size() != 3 || lcr_seen_go[0] != 1'b1 || lcr_seen_go[1] != 1'b1 ||
        lcr_seen_go[2] != 1'b0)
      fail("dirty: re-copy claims of lines 9, 12 and 13 did not answer go, go, skip");
    written(25, 9);
    written(25, 12);
    operation(`HIC_OP_COMMIT, 40, 25, 0, make_entry(`HIC_ST_NEAR, 970));
    wait_cycles(8);
    expect_status("commit after the re-copy", `HIC_OS_OK);
    entries[40] = make_entry(`HIC_ST_NEAR, 900);
  endtask

  // A claim waits only for the source writes of its own line. The first pass
  // skips a line whose write is in flight and takes a clean one, and a
  // re-copy claim of a dirty line goes while a write to another line of the
  // page is still in flight.
  task automatic test_copy_line();
    clear_seen();
    lcr_seen_go.delete();
    operation(`HIC_OP_ACQUIRE, 40, 28, `HIC_MK_FRAME_COMPACT);
    wait_cycles(6);
    expect_status("line acquire", `HIC_OS_OK);
    host(write_tag(0, 14), 40, 3);
    while (dq_find(write_tag(0, 14)) < 0) @(posedge clk);
    claim(28, 3);
    claim(28, 5);
    host(write_tag(1, 15), 40, 7);
    wait_cycles(2);
    while (!(br_valid[0] && br_slot[`HIC_WSLOT_W-1:0] == `HIC_WSLOT_W'(14))) @(posedge clk);
    wait_cycles(2);
    if (dq_find(write_tag(1, 15)) < 0) fail("line: write to line 7 not served at the source");
    claim(28, 3, 1'b1);
    claim(28, 7, 1'b1);
    wait_cycles(2);
    if (lcr_seen_go.size() != 4 || lcr_seen_go[0] != 1'b0 || lcr_seen_go[1] != 1'b1 ||
        lcr_seen_go[2] != 1'b1 || lcr_seen_go[3] != 1'b0)
      fail("line: claims of lines 3, 5, 3 and 7 did not answer skip, go, go, skip");
    wait_cycles(30);
    lcr_seen_go.delete();
    claim(28, 7, 1'b1);
    wait_cycles(2);
    if (lcr_seen_go.size() != 1 || lcr_seen_go[0] != 1'b1)
      fail("line: re-copy claim of line 7 after its write did not go");
    operation(`HIC_OP_RELEASE, 40, 28);
    wait_cycles(8);
    expect_status("line release", `HIC_OS_OK);
  endtask

  // A parked request leaves the grace count, and a write parked for a frame
  // asks for one and starts its promote when the frame arrives. A read given
  // to a decompress-only job holds the period of every access but not the
  // period of the accesses that reach a frame.
  task automatic test_grace_held();
    logic [3:0] start_count;
    logic [3:0] start_frame;
    clear_seen();
    operation(`HIC_OP_ACQUIRE, 45, 28, `HIC_MK_EVACUATE);
    wait_cycles(6);
    expect_status("grace evacuate acquire", `HIC_OS_OK);
    host(read_tag(1, 42), 45, 2);
    wait_cycles(6);
    expect_none("grace read held", read_tag(1, 42));
    start_count = gp_count;
    @(negedge clk);
    gp_req = 1'b1;
    @(negedge clk);
    gp_req = 1'b0;
    wait_cycles(4);
    if (gp_count != start_count + 4'd1) fail("grace: a held read kept the period open");
    operation(`HIC_OP_RELEASE, 45, 28);
    pol_en = 4'b0000;
    wait_cycles(12);
    expect_status("grace evacuate release", `HIC_OS_OK);
    start_count = gp_count;
    start_frame = gp_frame_count;
    @(negedge clk);
    gp_req = 1'b1;
    gp_frame_req = 1'b1;
    @(negedge clk);
    gp_req = 1'b0;
    gp_frame_req = 1'b0;
    wait_cycles(3);
    if (gp_count != start_count) fail("grace: the replayed read was not counted");
    if (gp_frame_count != start_frame + 4'd1)
      fail("grace: the frame period waited for a decompress-only read");
    wait_cycles(30);
    if (gp_count != start_count + 4'd1) fail("grace: period did not end after the job");
    pol_en = 4'b0010;

    clear_seen();
    fd_valid = 1'b0;
    ps_seen  = 0;
    host(write_tag(1, 13), 46, 20);
    wait_cycles(8);
    expect_none("frame wait write held", write_tag(1, 13));
    if (!fd_want) fail("frame wait: no frame is wanted while a write waits for one");
    @(negedge clk);
    fd_valid = 1'b1;
    fd_frame = 28'd778;
    wait_cycles(12);
    fd_valid = 1'b0;
    if (ps_seen != 1 || ps_seen_trig || ps_seen_frame != 28'd778)
      fail("frame wait: the held write did not start its promote when the frame arrived");
    expect_demand("frame wait write redirected", write_tag(1, 13), 778, 20);
  endtask

  // evacuate holds every request; a failed promote answers its held reads
  task automatic test_hold_release();
    clear_seen();
    operation(`HIC_OP_ACQUIRE, 45, 22, `HIC_MK_EVACUATE);
    wait_cycles(6);
    expect_status("evacuate acquire", `HIC_OS_OK);
    host(read_tag(1, 40), 45, 1);
    wait_cycles(6);
    expect_none("evacuate holds reads", read_tag(1, 40));
    operation(`HIC_OP_RELEASE, 45, 22);
    pol_en = 4'b0000;
    wait_cycles(12);
    expect_status("evacuate release", `HIC_OS_OK);
    if (dj_seen_tag.size() != 1 || dj_seen_tag[0] != read_tag(1, 40))
      fail("evacuate: held read did not replay after the release");
    pol_en = 4'b0010;

    clear_seen();
    operation(`HIC_OP_ACQUIRE, 46, 23, `HIC_MK_PROMOTE, make_entry(`HIC_ST_NEAR, 960));
    wait_cycles(6);
    expect_status("walker promote acquire", `HIC_OS_OK);
    host(read_tag(1, 41), 46, 9);
    wait_cycles(6);
    expect_none("walker promote holds reads", read_tag(1, 41));
    // the failed copy commits the error state, and with no host write in the
    // frame the dispatch stage aborts it (HIC-MIG-08)
    operation(`HIC_OP_COMMIT, 46, 23, `HIC_MK_PROMOTE, make_entry(`HIC_ST_ERROR, 960));
    wait_cycles(12);
    expect_status("failed promote commit", `HIC_OS_ABORT);
    expect_completion("failed promote held read", read_tag(1, 41), `HIC_RESP_SLVERR, 1'b0);
  endtask

  // a grace period waits for the demand accesses dispatched start_count it
  task automatic test_grace();
    logic [3:0] start_count;
    clear_seen();
    start_count = gp_count;
    host(read_tag(0, 50), 40, 9);
    wait_cycles(5);
    @(negedge clk);
    gp_req = 1'b1;
    @(negedge clk);
    gp_req = 1'b0;
    wait_cycles(3);
    if (gp_count != start_count) fail("grace: period ended with a read in flight");
    wait_cycles(20);
    if (gp_count != start_count + 4'd1) fail("grace: period did not end after the read completed");
  endtask

  // A promote whose frame is fenced commits only if a host write reached
  // the frame, which a write after the last copy still does.
  task automatic test_fenced_promote();
    int ctx;
    clear_seen();
    start_promote(read_tag(1, 40), 45, 780, ctx);
    host(read_tag(1, 41), 45, 1);
    wait_cycles(4);
    operation(`HIC_OP_COMMIT, 45, ctx, `HIC_MK_FENCED_PROMOTE, make_entry(`HIC_ST_NEAR, 780));
    wait_cycles(12);
    expect_status("fenced promote without a write", `HIC_OS_ABORT);
    if (entry_of(45) != make_entry(`HIC_ST_COMP, 9))
      fail("fenced promote: the commit wrote the entry although no write reached the frame");
    if (dj_seen_tag.size() != 1 || dj_seen_tag[0] != read_tag(1, 41))
      fail("fenced promote: the held read did not replay on the compressed page");

    clear_seen();
    entries[48] = make_entry(`HIC_ST_COMP, 17);
    start_promote(read_tag(1, 42), 48, 781, ctx);
    claim(ctx, 2);
    written(ctx, 2);
    wait_cycles(2);
    host(write_tag(1, 9), 48, 2);
    wait_cycles(6);
    expect_demand("fenced promote write after the copy", write_tag(1, 9), 781, 2);
    operation(`HIC_OP_COMMIT, 48, ctx, `HIC_MK_FENCED_PROMOTE, make_entry(`HIC_ST_NEAR, 781));
    wait_cycles(12);
    expect_status("fenced promote after a write", `HIC_OS_OK);
    if (entry_of(48) != make_entry(`HIC_ST_NEAR, 781))
      fail("fenced promote: a write reached the frame and the commit did not write the entry");
  endtask

  // DR-51: the entry of a promote was evicted and every way of its set is
  // pinned, so its commit dispatches as PINNED. Once a host write has
  // reached the frame the lock stays and the page is served from the frame
  // until the commit is issued again. A failed promote answers its held
  // requests at once. A commit never replaces an entry in the error state.
  task automatic test_pinned_commit();
    int ctx;
    clear_seen();
    entries[49] = make_entry(`HIC_ST_COMP, 21);
    start_promote(read_tag(0, 13), 49, 783, ctx);
    host(write_tag(1, 11), 49, 4);
    wait_cycles(6);
    expect_demand("pinned commit full write redirected", write_tag(1, 11), 783, 4);
    operation(`HIC_OP_COMMIT, 49, ctx, 0, make_entry(`HIC_ST_NEAR, 783), `HIC_LK_PINNED);
    wait_cycles(8);
    expect_status("pinned commit after a redirected write", `HIC_OS_WAIT);
    if (entry_of(49) != make_entry(`HIC_ST_COMP, 21))
      fail("pinned commit: the entry was written although the set is pinned");
    host(read_tag(0, 14), 49, 4);
    host(write_tag(1, 12), 49, 4);
    wait_cycles(8);
    expect_demand("pinned commit read of the written line", read_tag(0, 14), 783, 4);
    expect_demand("pinned commit second write", write_tag(1, 12), 783, 4);
    operation(`HIC_OP_COMMIT, 49, ctx, 0, make_entry(`HIC_ST_NEAR, 783));
    wait_cycles(8);
    expect_status("pinned commit issued again", `HIC_OS_OK);
    if (entry_of(49) != make_entry(`HIC_ST_NEAR, 783))
      fail("pinned commit: the commit issued again did not write the entry");

    // failed promote with a redirected write
    clear_seen();
    entries[50] = make_entry(`HIC_ST_COMP, 25);
    start_promote(read_tag(0, 15), 50, 784, ctx);
    host(write_tag(1, 13), 50, 6);
    host(read_tag(0, 16), 50, 9);
    wait_cycles(8);
    expect_demand("pinned failed promote write redirected", write_tag(1, 13), 784, 6);
    expect_none("pinned failed promote read held", read_tag(0, 16));
    operation(`HIC_OP_COMMIT, 50, ctx, `HIC_MK_PROMOTE, make_entry(`HIC_ST_ERROR, 784),
              `HIC_LK_PINNED);
    wait_cycles(12);
    expect_status("pinned failed promote", `HIC_OS_WAIT);
    expect_completion("pinned failed promote held read", read_tag(0, 16), `HIC_RESP_SLVERR, 1'b0);
    if (entry_of(50) != make_entry(`HIC_ST_COMP, 25))
      fail("pinned failed promote: the entry was written although the set is pinned");
    operation(`HIC_OP_COMMIT, 50, ctx, `HIC_MK_PROMOTE, make_entry(`HIC_ST_ERROR, 784));
    wait_cycles(8);
    expect_status("pinned failed promote issued again", `HIC_OS_OK);
    if (entry_of(50) != make_entry(`HIC_ST_ERROR, 784))
      fail("pinned failed promote: the error entry was not written");

    // the page's own entry became a pinned error entry during the copy
    clear_seen();
    entries[51] = make_entry(`HIC_ST_COMP, 29);
    start_promote(read_tag(0, 17), 51, 785, ctx);
    host(write_tag(1, 14), 51, 1);
    wait_cycles(6);
    entries[51] = make_entry(`HIC_ST_ERROR, 0);
    operation(`HIC_OP_COMMIT, 51, ctx, 0, make_entry(`HIC_ST_NEAR, 785));
    wait_cycles(8);
    expect_status("commit on an error entry", `HIC_OS_CHANGED);
    if (entry_of(51) != make_entry(`HIC_ST_ERROR, 0))
      fail("commit on an error entry: the entry was replaced");
    operation(`HIC_OP_RELEASE, 51, ctx);
    wait_cycles(8);
    expect_status("release after a commit on an error entry", `HIC_OS_OK);
    host(read_tag(0, 18), 51, 1);
    wait_cycles(8);
    expect_completion("read of the error page", read_tag(0, 18), `HIC_RESP_SLVERR, 1'b0);

    // without a host write in the frame the promote is still released
    clear_seen();
    entries[52] = make_entry(`HIC_ST_COMP, 33);
    start_promote(read_tag(0, 19), 52, 786, ctx);
    operation(`HIC_OP_COMMIT, 52, ctx, 0, make_entry(`HIC_ST_NEAR, 786), `HIC_LK_PINNED);
    wait_cycles(8);
    expect_status("pinned commit without a write", `HIC_OS_PINNED);
    operation(`HIC_OP_RELEASE, 52, ctx);
    wait_cycles(8);
    expect_status("release after a pinned commit", `HIC_OS_OK);
    if (entry_of(52) != make_entry(`HIC_ST_COMP, 33))
      fail("pinned commit without a write: the entry was changed");
  endtask

  initial begin
    string name;
    lc_valid = 1'b0;
    lc_ctx = '0;
    lc_line = '0;
    lc_redo = 1'b0;
    ld_valid = 1'b0;
    ld_ctx = '0;
    ld_line = '0;
    ld_ok = 1'b0;
    gp_req = 1'b0;
    fd_valid = 1'b0;
    fd_frame = '0;
    dj_ready = 1'b1;
    dq_ready = '1;
    fh_ready = 1'b1;
    fb_valid = 1'b0;
    fb_tag = '0;
    fr_ready = 1'b1;
    pol_en = 4'b0010;
    pol_promote_th = 8'd0;
    far_draining = 1'b0;
    epoch = 32'd0;
    cfg_alloc_timeout = 32'(Timeout);
    dis_valid = '0;
    dis_first = '0;
    dis_count = '0;
    ini_valid = 1'b0;
    ini_first = '0;
    ini_count = '0;
    ctx_active = '0;
    if (!$value$plusargs("test=%s", name)) name = "all";
    load_pages();
    wait_cycles(4);
    rst_n = 1'b1;
    wait_cycles(2);
    test_plain();
    test_promote();
    test_spare_active();
    test_job();
    test_alloc_timeout();
    test_alloc_timeout_long();
    test_demote();
    test_copy();
    test_copy_dirty();
    test_copy_line();
    test_hold_release();
    test_grace();
    test_grace_held();
    test_fenced_promote();
    test_pinned_commit();
    test_drain_job();
    wait_cycles(40);
    if (errors == 0) $display("PASS lock %s", name);
    else $display("FAIL lock %s errors=%0d", name, errors);
    $finish;
  end

  initial begin
    #(5000 * 1000);
    $display("FAIL lock time-out");
    $finish;
  end

endmodule
