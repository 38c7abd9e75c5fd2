// ============================================================================
// hic_mc_tb_lock.svh : operation sources and lock table stand-in
// ============================================================================

// ----------------------------------------------------------------------------
// Operation codes and records
// ----------------------------------------------------------------------------
localparam bit [2:0] OP_HOST = 3'd0;
localparam bit [2:0] OP_ACQUIRE = 3'd1;
localparam bit [2:0] OP_COMMIT = 3'd2;
localparam bit [2:0] OP_RELEASE = 3'd3;
localparam bit [2:0] OP_HEAT = 3'd4;

typedef enum int {
  OR_NONE    = 0,
  OR_OK      = 1,
  OR_MISS    = 2,
  OR_PINNED  = 3,
  OR_CHANGED = 4,
  OR_DROPPED = 5,
  OR_UNCORR  = 6,
  OR_LOCKED  = 7
} op_result_t;

typedef struct {
  int              id;
  bit [2:0]        code;
  int              page;
  bit [4:0]        ctx;
  bit [3:0]        kind;
  payload_t        entry;
  longint          accepted;
  int              follow_stream;
  bit [LINE_W-1:0] follow_line;
  bit              follow_full;
  bit              follow_heat;
} op_t;

typedef struct {
  bit [TAG_W-1:0]  tag;
  bit [LINE_W-1:0] line;
  bit              full;
} held_t;

op_t        mo_q             [LANES][$];
op_t        ho_q             [LANES][$];
op_t        op_inflight      [LANES][$];
bit         mo_present_valid [LANES];
op_t        mo_present       [LANES];
bit         ho_present_valid [LANES];
op_t        ho_present       [LANES];
int         next_op_id = 0;
op_result_t op_result        [int];
payload_t   op_entry_seen    [int];
int         op_dispatch_count[int];
longint     op_accept_cycle  [int];
longint     op_dispatch_cycle[int];
op_t        op_waiting       [int];
int         waiting_fe       [int][$];
int         fe_count         [int];
longint     ops_accepted = 0;
longint     ops_dispatched = 0;

// Lock table stand-in: locks, held requests and their replays
bit         hold_enable = 1'b0;
int         lock_ctx         [int];
held_t      held             [int][$];
held_t      replay_q         [LANES][$];
bit         lr_present_valid [LANES];
held_t      lr_present       [LANES];
longint     replays_accepted = 0;
longint     replay_bypassed = 0;

// Entry versions, so a write-back taken before a rewrite is still legal
payload_t   versions         [int][$];
bit         cq_prev_valid    [LANES];
int         cq_prev_page     [LANES];

// lookups granted to each bank this cycle, for the replay priority check
bit         lq_granted_bank  [LANES];

// ----------------------------------------------------------------------------
// Issue helpers
// ----------------------------------------------------------------------------
function automatic int issue_op(bit [2:0] code, int page, bit [4:0] ctx = 0, bit [3:0] kind = 0,
                                payload_t entry = '0);
  op_t op;
  op.id = next_op_id++;
  op.code = code;
  op.page = page;
  op.ctx = ctx;
  op.kind = kind;
  op.entry = entry;
  op.accepted = -1;
  op.follow_stream = -1;
  op.follow_line = '0;
  op.follow_full = 1'b0;
  op.follow_heat = 1'b0;
  op_result[op.id] = OR_NONE;
  op_dispatch_count[op.id] = 0;
  ensure_page(page);
  if (code == OP_HEAT) ho_q[page&3].push_back(op);
  else mo_q[page&3].push_back(op);
  return op.id;
endfunction

// The follow-up request enters the bank in the cycle after the operation
function automatic int issue_op_then(bit [2:0] code, int page, payload_t entry, int stream,
                                     bit [LINE_W-1:0] line, bit full, bit heat);
  int id;
  id = issue_op(code, page, 0, 0, entry);
  mo_q[page&3][$].follow_stream = stream;
  mo_q[page&3][$].follow_line = line;
  mo_q[page&3][$].follow_full = full;
  mo_q[page&3][$].follow_heat = heat;
  return id;
endfunction

// A lookup or an operation of the page is in the cache and may wait for its
// entry
function automatic bit awaits_entry(int page);
  foreach (sb_valid[tag])
  if (sb_valid[tag] && !sb_held[tag] && page_of_host_line(sb_line[tag]) == page) return 1'b1;
  if (waiting_fe.exists(page)) return 1'b1;
  foreach (op_inflight[lane, i]) if (op_inflight[lane][i].page == page) return 1'b1;
  return 1'b0;
endfunction

function automatic bit op_done(int id);
  return op_result.exists(id) && op_result[id] != OR_NONE && op_result[id] != OR_MISS;
endfunction

function automatic payload_t heat_bumped(payload_t payload);
  payload_t bumped;
  bumped = payload;
  bumped[`HIC_E_HEAT] = payload[`HIC_E_HEAT] + 8'd1;
  return bumped;
endfunction

function automatic void rewrite_reference(int page, payload_t payload);
  versions[page].push_back(ref_payload[page]);
  ref_payload[page] = payload;
  dirty[page] = 1'b1;
endfunction

function automatic bit is_version(int page, entry_t entry);
  if (!versions.exists(page)) return 1'b0;
  foreach (versions[page][i]) if (entry == entry_encode(versions[page][i])) return 1'b1;
  return 1'b0;
endfunction

// ----------------------------------------------------------------------------
// Lock stand-in decisions
// ----------------------------------------------------------------------------
function automatic void release_lock(int page);
  if (lock_ctx.exists(page)) lock_ctx.delete(page);
  if (held.exists(page)) begin
    foreach (held[page][i]) replay_q[page&3].push_back(held[page][i]);
    held.delete(page);
  end
endfunction

// Returns 1 when the host request is held instead of completing
function automatic bit hold_host(int page, bit [TAG_W-1:0] tag, bit [LINE_W-1:0] line,
                                 bit full);
  held_t request;
  if (!hold_enable || !lock_ctx.exists(page)) return 1'b0;
  request.tag  = tag;
  request.line = line;
  request.full = full;
  held[page].push_back(request);
  sb_held[tag] = 1'b1;
  return 1'b1;
endfunction

// One dispatched operation, and the entry write that follows it
function automatic void check_operation(int lane, output bit write, output payload_t written);
  bit [2:0] code;
  int page;
  int index;
  op_t op;
  payload_t entry;
  bit [1:0] kind;
  write = 1'b0;
  written = '0;
  code = dp_op[lane*CODE_W+:CODE_W];
  page = int'(dp_line[lane*LINE_W+6+:PAGE_W]);
  kind = dp_kind[lane*2+:2];
  entry = dp_entry[lane*PAYLOAD_W+:PAYLOAD_W];
  index = -1;
  foreach (op_inflight[lane][i]) begin
    if (index < 0 && op_inflight[lane][i].code == code && op_inflight[lane][i].page == page)
      index = i;
  end
  if (index < 0) begin
    fail($sformatf("lane %0d dispatched operation %0d of page %07x that is not in flight", lane,
                   code, page));
    return;
  end
  op = op_inflight[lane][index];
  op_inflight[lane].delete(index);
  ops_dispatched++;
  op_dispatch_count[op.id]++;
  op_dispatch_cycle[op.id] = cycle;
  op_entry_seen[op.id] = entry;
  if (dp_line[lane*LINE_W+:6] != 0) fail($sformatf("operation line %09x is not a page", dp_line));
  if (dp_full[lane]) fail("operation dispatched with dp_full");
  if ((code == OP_RELEASE || code == OP_HEAT) && cycle != op.accepted + 2)
    fail($sformatf("operation %0d dispatched %0d cycles after it entered, expected 2", code,
                   cycle - op.accepted));
  if (code == OP_COMMIT && dp_new[lane*PAYLOAD_W+:PAYLOAD_W] != op.entry)
    fail($sformatf("commit of page %07x carries another new entry", page));
  if (code == OP_ACQUIRE && (dp_ctx[lane*CTX_W+:CTX_W] != op.ctx ||
                             dp_mkind[lane*MK_W+:MK_W] != op.kind))
    fail($sformatf("acquire of page %07x carries another context or kind", page));
  if (dp_miss[lane]) begin
    op_result[op.id] = OR_MISS;
    op_waiting[op.id] = op;
    waiting_fe[page].push_back(op.id);
    return;
  end
  if (kind == KIND_PINNED) begin
    op_result[op.id] = OR_PINNED;
    return;
  end
  if (kind == KIND_UNCORR) begin
    op_result[op.id] = OR_UNCORR;
    return;
  end
  if (kind != KIND_OK) fail($sformatf("operation dispatched with kind %0d", kind));
  if (code != OP_RELEASE && entry != ref_payload[page])
    fail($sformatf("operation %0d of page %07x saw entry %057x, expected %057x", code, page,
                   entry, ref_payload[page]));
  case (code)
    OP_ACQUIRE: begin
      if (lock_ctx.exists(page)) begin
        op_result[op.id] = OR_CHANGED;
      end else begin
        lock_ctx[page] = op.ctx;
        op_result[op.id] = OR_OK;
      end
    end
    OP_COMMIT: begin
      write = 1'b1;
      written = op.entry;
      rewrite_reference(page, op.entry);
      release_lock(page);
      op_result[op.id] = OR_OK;
    end
    OP_RELEASE: begin
      release_lock(page);
      op_result[op.id] = OR_OK;
    end
    default: begin
      if (lock_ctx.exists(page)) begin
        op_result[op.id] = OR_LOCKED;
      end else begin
        write = 1'b1;
        written = heat_bumped(entry);
        rewrite_reference(page, written);
        op_result[op.id] = OR_OK;
      end
    end
  endcase
endfunction

// ----------------------------------------------------------------------------
// Lane monitors and drivers
// ----------------------------------------------------------------------------
function automatic void monitor_lanes();
  for (int b = 0; b < LANES; b++) begin
    // operation and heat handshakes
    if (mo_valid[b] && mo_ready[b]) begin
      op_t op;
      op = mo_present[b];
      op.accepted = cycle;
      op_accept_cycle[op.id] = cycle;
      op_inflight[b].push_back(op);
      mo_present_valid[b] = 1'b0;
      ops_accepted++;
      last_progress = cycle;
      if (!dp_ready[b]) fail($sformatf("operation admitted to bank %0d while dp_ready is low", b));
      if (op.follow_stream >= 0) begin
        request_t request;
        request.line = op.follow_line;
        request.id   = next_id++;
        request.full = op.follow_full;
        ensure_page(page_of_host_line(op.follow_line));
        stream_q[op.follow_stream].push_front(request);
        try_present(op.follow_stream, 1'b1);
      end
      if (op.follow_heat) begin
        op_t heat;
        heat = op;
        heat.id = next_op_id++;
        heat.code = OP_HEAT;
        heat.follow_stream = -1;
        heat.follow_heat = 1'b0;
        op_result[heat.id] = OR_NONE;
        op_dispatch_count[heat.id] = 0;
        ho_q[b].push_front(heat);
      end
    end
    if (ho_valid[b] && ho_ready[b]) begin
      op_t op;
      op = ho_present[b];
      op.accepted = cycle;
      op_accept_cycle[op.id] = cycle;
      op_inflight[b].push_back(op);
      ho_present_valid[b] = 1'b0;
      ops_accepted++;
      last_progress = cycle;
    end

    // heat updates that did not dispatch were dropped
    for (int i = op_inflight[b].size() - 1; i >= 0; i--) begin
      if (op_inflight[b][i].code == OP_HEAT && cycle > op_inflight[b][i].accepted + 2) begin
        op_result[op_inflight[b][i].id] = OR_DROPPED;
        op_inflight[b].delete(i);
      end
    end

    // replays of held requests, ahead of new lookups
    if (lr_valid[b] && lr_ready[b]) begin
      lr_present_valid[b] = 1'b0;
      replays_accepted++;
      accepted++;
      last_progress = cycle;
      if (!sb_valid[lr_present[b].tag]) fail("replay of a request that is not outstanding");
      sb_held[lr_present[b].tag] = 1'b0;
      sb_handshake[lr_present[b].tag] = cycle;
    end else if (lr_valid[b] && lq_granted_bank[b]) begin
      replay_bypassed++;
      fail($sformatf("bank %0d took a new lookup ahead of a held replay", b));
    end

    // fill events wake the operations that missed
    if (fe_valid[b]) begin
      int page;
      page = int'(fe_page[b*PAGE_W+:PAGE_W]);
      if ((page & 3) != b) fail($sformatf("fill event of page %07x on lane %0d", page, b));
      if (!fe_count.exists(page)) fe_count[page] = 0;
      fe_count[page]++;
      if (waiting_fe.exists(page)) begin
        foreach (waiting_fe[page][i]) begin
          op_t op;
          op = op_waiting[waiting_fe[page][i]];
          op.follow_stream = -1;
          op.follow_heat = 1'b0;
          op_result[op.id] = OR_NONE;
          mo_q[b].push_back(op);
        end
        waiting_fe.delete(page);
      end
    end
  end
endfunction

function automatic void remember_compare();
  for (int b = 0; b < LANES; b++) begin
    cq_prev_valid[b] = cq_valid[b];
    cq_prev_page[b]  = int'(cq_page[b*PAGE_W+:PAGE_W]);
  end
endfunction

function automatic void check_compare(int lane);
  int page;
  page = int'(dp_line[lane*LINE_W+6+:PAGE_W]);
  if (!cq_prev_valid[lane] || cq_prev_page[lane] != page)
    fail($sformatf("lane %0d dispatch of page %07x without its compare stage the cycle before",
                   lane, page));
endfunction

function automatic void drive_lanes(bit running);
  logic [LANES-1:0] mo_v;
  logic [LANES-1:0] ho_v;
  logic [LANES-1:0] lr_v;
  logic [LANES*CODE_W-1:0] codes;
  logic [LANES*PAGE_W-1:0] pages;
  logic [LANES*CTX_W-1:0] contexts;
  logic [LANES*MK_W-1:0] kinds;
  logic [LANES*PAYLOAD_W-1:0] entries;
  logic [LANES*PAGE_W-1:0] heat_pages;
  logic [LANES*LINE_W-1:0] lines;
  logic [LANES*TAG_W-1:0] tags;
  logic [LANES-1:0] fulls;
  codes = mo_code;
  pages = mo_page;
  contexts = mo_ctx;
  kinds = mo_kind;
  entries = mo_entry;
  heat_pages = ho_page;
  lines = lr_line;
  tags = lr_tag;
  fulls = lr_full;
  for (int b = 0; b < LANES; b++) begin
    if (running && !mo_present_valid[b] && mo_q[b].size() != 0) begin
      mo_present[b] = mo_q[b].pop_front();
      mo_present_valid[b] = 1'b1;
    end
    if (running && !ho_present_valid[b] && ho_q[b].size() != 0) begin
      ho_present[b] = ho_q[b].pop_front();
      ho_present_valid[b] = 1'b1;
    end
    if (running && !lr_present_valid[b] && replay_q[b].size() != 0) begin
      lr_present[b] = replay_q[b].pop_front();
      lr_present_valid[b] = 1'b1;
    end
    mo_v[b] = running && mo_present_valid[b];
    ho_v[b] = running && ho_present_valid[b];
    lr_v[b] = running && lr_present_valid[b];
    if (mo_present_valid[b]) begin
      codes[b*CODE_W+:CODE_W] = mo_present[b].code;
      pages[b*PAGE_W+:PAGE_W] = PAGE_W'(mo_present[b].page);
      contexts[b*CTX_W+:CTX_W] = mo_present[b].ctx;
      kinds[b*MK_W+:MK_W] = mo_present[b].kind;
      entries[b*PAYLOAD_W+:PAYLOAD_W] = mo_present[b].entry;
    end
    if (ho_present_valid[b]) heat_pages[b*PAGE_W+:PAGE_W] = PAGE_W'(ho_present[b].page);
    if (lr_present_valid[b]) begin
      lines[b*LINE_W+:LINE_W] = lr_present[b].line;
      tags[b*TAG_W+:TAG_W] = lr_present[b].tag;
      fulls[b] = lr_present[b].full;
    end
  end
  mo_valid <= mo_v;
  mo_code <= codes;
  mo_page <= pages;
  mo_ctx <= contexts;
  mo_kind <= kinds;
  mo_entry <= entries;
  ho_valid <= ho_v;
  ho_page <= heat_pages;
  lr_valid <= lr_v;
  lr_line <= lines;
  lr_tag <= tags;
  lr_full <= fulls;
endfunction

function automatic void reset_lanes();
  for (int b = 0; b < LANES; b++) begin
    mo_q[b].delete();
    ho_q[b].delete();
    op_inflight[b].delete();
    replay_q[b].delete();
    mo_present_valid[b] = 1'b0;
    ho_present_valid[b] = 1'b0;
    lr_present_valid[b] = 1'b0;
    cq_prev_valid[b] = 1'b0;
  end
  lock_ctx.delete();
  held.delete();
  waiting_fe.delete();
  mo_valid <= '0;
  ho_valid <= '0;
  lr_valid <= '0;
  dw_valid <= '0;
  mc_cmd_valid <= 1'b0;
endfunction

// ----------------------------------------------------------------------------
// Range commands
// ----------------------------------------------------------------------------
task automatic run_command(bit flush, int page, int count, output bit [1:0] status,
                           output int result, output int cycles, input int limit = 200000,
                           input bit alone = 1'b1);
  longint start;
  int waited;
  @(negedge clk);
  mc_cmd_flush = flush;
  mc_cmd_page  = PAGE_W'(page);
  mc_cmd_count = PAGE_W'(count);
  mc_cmd_valid = 1'b1;
  @(posedge clk);
  while (!mc_cmd_ready) @(posedge clk);
  start = cycle;
  @(negedge clk);
  mc_cmd_valid = 1'b0;
  waited = 0;
  while (!mc_cmd_done && waited < limit && !test_done) begin
    @(posedge clk);
    waited++;
  end
  if (!mc_cmd_done)
    fail($sformatf("%s did not finish in %0d cycles", flush ? "FLUSH" : "INIT", limit));
  status = mc_cmd_status;
  result = int'(mc_cmd_result);
  cycles = int'(cycle - start);
  if (writes_in_flight.size() != 0 && flush && alone)
    fail($sformatf("FLUSH done with %0d write-backs in flight", writes_in_flight.size()));
  @(negedge clk);
endtask
