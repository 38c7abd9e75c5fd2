// ============================================================================
// hic_mcache_bank.v : metadata cache bank pipeline
// ============================================================================

`include "hic_defs.vh"

module hic_mcache_bank #(
    parameter integer BANK  = 0,
    parameter integer SETS  = `HIC_MC_SETS,
    parameter integer MSHRS = `HIC_MC_MSHRS,
    parameter integer WBUF  = `HIC_MC_WBUF,
    parameter integer CTX_W = `HIC_CTX_W
) (
    input wire clk,
    input wire rst_n,

    // lookup streams
    input  wire [              3:0] s_lq_valid,
    input  wire [4*`HIC_LINE_W-1:0] s_lq_line,
    input  wire [ 4*`HIC_TAG_W-1:0] s_lq_tag,
    input  wire [              3:0] s_lq_full,
    output wire [              3:0] s_lq_grant,

    // replay from the park buffer
    input  wire                   s_rp_valid,
    input  wire [`HIC_LINE_W-1:0] s_rp_line,
    input  wire [ `HIC_TAG_W-1:0] s_rp_tag,
    input  wire [  `HIC_LK_W-1:0] s_rp_kind,
    input  wire                   s_rp_full,
    output wire                   s_rp_grant,

    // replay of a held request from the lock table
    input  wire                   s_lr_valid,
    input  wire [`HIC_LINE_W-1:0] s_lr_line,
    input  wire [ `HIC_TAG_W-1:0] s_lr_tag,
    input  wire                   s_lr_full,
    output wire                   s_lr_grant,

    // migration operation
    input  wire                      s_mo_valid,
    input  wire [     `HIC_OP_W-1:0] s_mo_code,
    input  wire [   `HIC_PAGE_W-1:0] s_mo_page,
    input  wire [         CTX_W-1:0] s_mo_ctx,
    input  wire [     `HIC_MK_W-1:0] s_mo_kind,
    input  wire [`HIC_PAYLOAD_W-1:0] s_mo_entry,
    output wire                      s_mo_grant,

    // heat update
    input  wire                   s_ho_valid,
    input  wire [`HIC_PAGE_W-1:0] s_ho_page,
    output wire                   s_ho_grant,

    // range command step
    input  wire                     s_cmd_valid,
    input  wire [    `HIC_OP_W-1:0] s_cmd_code,
    input  wire [  `HIC_LINE_W-1:0] s_cmd_line,
    input  wire [`HIC_MC_WAY_W-1:0] s_cmd_way,
    output wire                     s_cmd_grant,

    // way state rows for the flush walker
    input  wire [`HIC_MC_SET_W-1:0] s_walk_set,
    output wire [ `HIC_MC_WAYS-1:0] m_walk_valid,
    output wire [ `HIC_MC_WAYS-1:0] m_walk_dirty,
    output wire [ `HIC_MC_WAYS-1:0] m_walk_pinned,

    // fill from a miss handler
    input  wire                     s_fill_valid,
    input  wire [$clog2(MSHRS)-1:0] s_fill_handler,
    input  wire [  `HIC_PAGE_W-1:0] s_fill_page,
    input  wire [`HIC_MC_WAY_W-1:0] s_fill_way,
    input  wire                     s_fill_dirty,
    input  wire                     s_fill_cancel,
    output wire                     s_fill_grant,
    input  wire [ `HIC_ENTRY_W-1:0] s_fill_data,

    // error entry pinned by the write-back buffer
    input  wire                      s_pin_valid,
    input  wire [  $clog2(SETS)-1:0] s_pin_set,
    input  wire [ `HIC_MC_WAY_W-1:0] s_pin_way,
    input  wire [`HIC_PAYLOAD_W-1:0] s_pin_payload,
    output wire                      s_pin_ready,

    // write-back completed
    input wire                     s_clean_valid,
    input wire [ $clog2(SETS)-1:0] s_clean_set,
    input wire [`HIC_MC_WAY_W-1:0] s_clean_way,

    // miss handler table
    input wire [              MSHRS-1:0] s_handler_active,
    input wire [  MSHRS*`HIC_PAGE_W-1:0] s_handler_page,
    input wire [MSHRS*`HIC_MC_WAY_W-1:0] s_handler_way,
    input wire                           s_handler_free_valid,
    input wire [      $clog2(MSHRS)-1:0] s_handler_free,

    // write-back buffer table
    input wire [              WBUF-1:0] s_wbuf_active,
    input wire [              WBUF-1:0] s_wbuf_has_way,
    input wire [              WBUF-1:0] s_wbuf_pinned,
    input wire [  WBUF*`HIC_PAGE_W-1:0] s_wbuf_page,
    input wire [WBUF*`HIC_MC_WAY_W-1:0] s_wbuf_way,
    input wire                          s_wbuf_free_valid,
    input wire                          s_wbuf_stuck,

    // operation retry wake-up and fill protection age
    input wire s_wake,
    input wire s_age_tick,

    // lock compare stage
    output wire                           cq_valid,
    output wire [        `HIC_PAGE_W-1:0] cq_page,
    output wire [`HIC_LINE_IN_PAGE_W-1:0] cq_line,
    output wire [         `HIC_TAG_W-1:0] cq_tag,

    // dispatch lane
    output wire                      dp_valid,
    output wire [    `HIC_TAG_W-1:0] dp_tag,
    output wire [   `HIC_LINE_W-1:0] dp_line,
    output wire [     `HIC_LK_W-1:0] dp_kind,
    output wire [`HIC_PAYLOAD_W-1:0] dp_entry,
    output wire [     `HIC_OP_W-1:0] dp_op,
    output wire [         CTX_W-1:0] dp_ctx,
    output wire [     `HIC_MK_W-1:0] dp_mkind,
    output wire [`HIC_PAYLOAD_W-1:0] dp_new,
    output wire                      dp_miss,
    output wire                      dp_full,
    input  wire                      dp_ready,

    // entry write of the last dispatch
    input wire                      dw_valid,
    input wire [`HIC_PAYLOAD_W-1:0] dw_entry,

    // fill written
    output wire                   m_fe_valid,
    output wire [`HIC_PAGE_W-1:0] m_fe_page,

    // park request
    output wire                     m_park_valid,
    output wire [              1:0] m_park_mode,
    output wire [$clog2(MSHRS)-1:0] m_park_handler,
    output wire [  `HIC_LINE_W-1:0] m_park_line,
    output wire [   `HIC_TAG_W-1:0] m_park_tag,
    output wire                     m_park_full,

    // miss handler allocation and release
    output wire                     m_alloc_valid,
    output wire [  `HIC_PAGE_W-1:0] m_alloc_page,
    output wire [`HIC_MC_WAY_W-1:0] m_alloc_way,
    output wire                     m_alloc_wait,
    output wire                     m_release_valid,
    output wire [$clog2(MSHRS)-1:0] m_release_handler,

    // write-back buffer allocation and rewrites
    output wire                      m_wb_valid,
    output wire [   `HIC_PAGE_W-1:0] m_wb_page,
    output wire [ `HIC_MC_WAY_W-1:0] m_wb_way,
    output wire [`HIC_PAYLOAD_W-1:0] m_wb_payload,
    output wire                      m_wb_pinned,
    output wire                      m_wb_command,
    output wire                      m_wb_no_way,
    output wire                      m_rewrite_valid,
    output wire [  $clog2(SETS)-1:0] m_rewrite_set,
    output wire [ `HIC_MC_WAY_W-1:0] m_rewrite_way,

    // events
    output wire                  m_hit,
    output wire                  m_miss,
    output wire                  m_corr,
    output wire                  m_uncorr,
    output wire                  m_err_valid,
    output wire [`HIC_ERR_W-1:0] m_err_rec,
    output wire                  m_err_host,
    output wire                  m_host_dispatch,
    output wire                  m_command_busy,
    output wire                  m_command_error,
    output wire                  m_fresh_used,

    // observation
    output wire                    m_busy,
    output wire [`HIC_MC_WAYS-1:0] m_hit_ways,
    output wire                    m_fill_in_s2,
    output wire                    m_lookup_admit,
    output wire                    m_fill_overwrite,
    output wire                    m_fresh_held
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam integer Ways = `HIC_MC_WAYS;
  localparam integer WayW = `HIC_MC_WAY_W;
  localparam integer Sets = SETS;
  localparam integer SetW = $clog2(SETS);
  localparam integer LineW = `HIC_LINE_W;
  localparam integer PageW = `HIC_PAGE_W;
  localparam integer TagW = PageW - `HIC_MC_BANK_W - SetW;
  localparam integer PayloadW = `HIC_PAYLOAD_W;
  localparam integer EntryW = `HIC_ENTRY_W;
  localparam integer Handlers = MSHRS;
  localparam integer HandlerW = $clog2(MSHRS);
  localparam integer Buffers = WBUF;
  localparam integer CodeW = `HIC_OP_W;
  localparam integer CtxW = CTX_W;
  localparam integer KindW = `HIC_MK_W;
  localparam integer RowW = Ways * TagW;
  localparam integer Sources = 7;

  // line address fields
  localparam integer LineSetLsb = `HIC_LINE_IN_PAGE_W + 2;
  localparam integer LineTagLsb = LineSetLsb + SetW;

  // slot owners
  localparam [2:0] OpNone = 3'd0;
  localparam [2:0] OpLookup = 3'd1;
  localparam [2:0] OpFill = 3'd2;
  localparam [2:0] OpWrite = 3'd3;
  localparam [2:0] OpData = 3'd4;

  // request codes beyond the HIC_OP_* set, never dispatched
  localparam [CodeW-1:0] CodeHost = `HIC_OP_HOST;
  localparam [CodeW-1:0] CodeAcquire = `HIC_OP_ACQUIRE;
  localparam [CodeW-1:0] CodeCommit = `HIC_OP_COMMIT;
  localparam [CodeW-1:0] CodeRelease = `HIC_OP_RELEASE;
  localparam [CodeW-1:0] CodeHeat = `HIC_OP_HEAT;
  localparam [CodeW-1:0] CodeInit = 3'd5;
  localparam [CodeW-1:0] CodeFlush = 3'd6;

  localparam [1:0] ParkWait = 2'd0;
  localparam [1:0] ParkRetry = 2'd1;
  localparam [1:0] ParkReady = 2'd2;

  // miss outcomes
  localparam [2:0] MissJoin = 3'd0;
  localparam [2:0] MissPinned = 3'd1;
  localparam [2:0] MissWait = 3'd2;
  localparam [2:0] MissAgain = 3'd3;
  localparam [2:0] MissWriteBack = 3'd4;
  localparam [2:0] MissMark = 3'd5;
  localparam [2:0] MissFill = 3'd6;
  localparam [2:0] MissBroken = 3'd7;

  localparam [`HIC_MC_BANK_W-1:0] BankId = BANK[`HIC_MC_BANK_W-1:0];
  localparam [`HIC_STATE_W-1:0] ErrorState = `HIC_ST_ERROR;


  // --------------------------------------------------------------------------
  // Way state flops
  // --------------------------------------------------------------------------
  reg [Sets*Ways-1:0] valid_reg;
  reg [Sets*Ways-1:0] dirty_reg;
  reg [Sets*Ways-1:0] pinned_reg;
  reg [Sets*Ways-1:0] recent_reg;

  // A written fill stays out of the victim choice until a host line or an
  // operation of its page hits it, so a waiter always finds the entry it
  // fetched. Sets with no fill for two age ticks release their ways, which
  // bounds the hold when a waiter never comes back.
  reg [Sets*Ways-1:0] fresh_reg;
  reg [     Sets-1:0] aged_reg;

  // write queue
  wire wq_room;
  wire wq_head_valid;
  wire [SetW-1:0] wq_head_set;
  wire [WayW-1:0] wq_head_way;
  wire [EntryW-1:0] wq_codeword;
  wire wq_fwd_hit;
  wire [PayloadW-1:0] wq_fwd_payload;
  wire wq_busy;

  // target of the last dispatch, written by dw_*
  reg [SetW-1:0] target_set_reg;
  reg [WayW-1:0] target_way_reg;
  reg [PayloadW-1:0] data_payload_reg;

  // operation retry slot
  reg retry_valid_reg;
  reg retry_ready_reg;
  reg [CodeW-1:0] retry_code_reg;
  reg [LineW-1:0] retry_line_reg;
  reg [CtxW-1:0] retry_ctx_reg;
  reg [KindW-1:0] retry_kind_reg;
  reg [PayloadW-1:0] retry_new_reg;
  reg [WayW-1:0] retry_way_reg;

  // --------------------------------------------------------------------------
  // Stage 1 : arbitration and tag read
  // --------------------------------------------------------------------------
  reg bubble_reg;

  reg [2:0] s2_op_reg;
  reg [CodeW-1:0] s2_code_reg;
  reg [LineW-1:0] s2_line_reg;
  reg [`HIC_TAG_W-1:0] s2_tag_reg;
  reg [`HIC_LK_W-1:0] s2_kind_reg;
  reg s2_full_reg;
  reg s2_first_reg;
  reg [WayW-1:0] s2_way_reg;
  reg s2_dirty_reg;
  reg s2_cancel_reg;
  reg [HandlerW-1:0] s2_handler_reg;
  reg [CtxW-1:0] s2_ctx_reg;
  reg [KindW-1:0] s2_mkind_reg;
  reg [PayloadW-1:0] s2_new_reg;

  reg [2:0] s3_op_reg;
  reg [CodeW-1:0] s3_code_reg;

  // Operations that may wait in the retry slot enter one at a time, so the
  // slot never needs a second entry.
  wire s2_slotted = (s2_op_reg == OpLookup) && slotted(s2_code_reg);
  wire s3_slotted = (s3_op_reg == OpLookup) && slotted(s3_code_reg);
  wire op_busy = retry_valid_reg || s2_slotted || s3_slotted;

  // A data write owns the stage 2 data port of the next cycle, so nothing
  // else enters in the cycle it arrives.
  wire free_slot = !bubble_reg && !dw_valid;
  wire wq_issue = wq_head_valid && free_slot;
  wire fill_go = s_fill_valid && free_slot && !wq_issue;
  wire request_slot = free_slot && !wq_issue && !s_fill_valid && dp_ready;
  wire retry_go = request_slot && retry_valid_reg && retry_ready_reg;
  wire replay_go = request_slot && !retry_go && s_lr_valid;
  wire shared_slot = request_slot && !retry_go && !s_lr_valid;

  wire [Sources-1:0] arb_request = {
    s_cmd_valid && !op_busy, s_mo_valid && !op_busy, s_lq_valid, s_rp_valid
  };
  wire [Sources-1:0] arb_grant;

  hic_rr_arb #(
      .N(Sources)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (arb_request),
      .advance(shared_slot),
      .grant  (arb_grant)
  );

  wire [Sources-1:0] shared_grant = arb_grant & {Sources{shared_slot}};
  wire heat_go = shared_slot && !(|arb_request) && s_ho_valid;

  assign s_rp_grant   = shared_grant[0];
  assign s_lq_grant   = shared_grant[4:1];
  assign s_mo_grant   = shared_grant[5];
  assign s_cmd_grant  = shared_grant[6];
  assign s_lr_grant   = replay_go;
  assign s_ho_grant   = heat_go;
  assign s_fill_grant = fill_go;

  reg [     CodeW-1:0] s1_code;
  reg [     LineW-1:0] s1_line;
  reg [`HIC_TAG_W-1:0] s1_tag;
  reg [ `HIC_LK_W-1:0] s1_kind;
  reg                  s1_full;
  reg                  s1_first;
  reg [      CtxW-1:0] s1_ctx;
  reg [     KindW-1:0] s1_mkind;
  reg [  PayloadW-1:0] s1_new;
  reg [      WayW-1:0] s1_way;

  // selected request
  always @(*) begin : request_select
    integer stream;
    s1_code  = CodeHost;
    s1_line  = s_rp_line;
    s1_tag   = s_rp_tag;
    s1_kind  = s_rp_kind;
    s1_full  = s_rp_full;
    s1_first = 1'b0;
    s1_ctx   = s_mo_ctx;
    s1_mkind = s_mo_kind;
    s1_new   = s_mo_entry;
    s1_way   = s_cmd_way;
    for (stream = 0; stream < 4; stream = stream + 1) begin
      if (shared_grant[stream+1]) begin
        s1_line  = s_lq_line[stream*LineW+:LineW];
        s1_tag   = s_lq_tag[stream*`HIC_TAG_W+:`HIC_TAG_W];
        s1_kind  = `HIC_LK_OK;
        s1_full  = s_lq_full[stream];
        s1_first = 1'b1;
      end
    end
    if (shared_grant[5]) begin
      s1_code = s_mo_code;
      s1_line = {s_mo_page, {`HIC_LINE_IN_PAGE_W{1'b0}}};
      s1_tag  = {`HIC_TAG_W{1'b0}};
      s1_kind = `HIC_LK_OK;
      s1_full = 1'b0;
    end
    if (shared_grant[6]) begin
      s1_code = s_cmd_code;
      s1_line = s_cmd_line;
      s1_tag  = {`HIC_TAG_W{1'b0}};
      s1_kind = `HIC_LK_OK;
      s1_full = 1'b0;
    end
    if (heat_go) begin
      s1_code = CodeHeat;
      s1_line = {s_ho_page, {`HIC_LINE_IN_PAGE_W{1'b0}}};
      s1_tag  = {`HIC_TAG_W{1'b0}};
      s1_kind = `HIC_LK_OK;
      s1_full = 1'b0;
    end
    if (replay_go) begin
      s1_line = s_lr_line;
      s1_tag  = s_lr_tag;
      s1_kind = `HIC_LK_OK;
      s1_full = s_lr_full;
    end
    if (retry_go) begin
      s1_code  = retry_code_reg;
      s1_line  = retry_line_reg;
      s1_tag   = {`HIC_TAG_W{1'b0}};
      s1_kind  = `HIC_LK_OK;
      s1_full  = 1'b0;
      s1_ctx   = retry_ctx_reg;
      s1_mkind = retry_kind_reg;
      s1_new   = retry_new_reg;
      s1_way   = retry_way_reg;
    end
  end

  wire s1_request = retry_go || replay_go || (|shared_grant) || heat_go;
  wire [2:0] s1_op = dw_valid ? OpData : wq_issue ? OpWrite : fill_go ? OpFill :
      s1_request ? OpLookup : OpNone;

  wire [LineW-1:0] s1_fill_line = {s_fill_page, {`HIC_LINE_IN_PAGE_W{1'b0}}};
  wire [SetW-1:0] s1_set = fill_go ? s_fill_page[`HIC_MC_BANK_W+:SetW] : s1_line[LineSetLsb+:SetW];

  // tag RAM, read in stage 1 and written by a fill in stage 2
  wire tag_write = (s2_op_reg == OpFill) && !s2_cancel_reg;
  wire tag_enable = tag_write || (s1_op == OpLookup) || (s1_op == OpFill);
  wire [SetW-1:0] s2_set = s2_line_reg[LineSetLsb+:SetW];
  wire [TagW-1:0] s2_page_tag = s2_line_reg[LineTagLsb+:TagW];
  wire [RowW-1:0] tag_rdata;
  reg [RowW-1:0] tag_wdata;

  always @(*) begin
    tag_wdata = tag_rdata;
    tag_wdata[s2_way_reg*TagW+:TagW] = s2_page_tag;
  end

  hic_ram_sp #(
      .WIDTH(RowW),
      .DEPTH(Sets)
  ) u_tag_ram (
      .clk  (clk),
      .en   (tag_enable),
      .we   (tag_write),
      .addr (tag_write ? s2_set : s1_set),
      .wdata(tag_wdata),
      .rdata(tag_rdata)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      bubble_reg     <= 1'b0;
      s2_op_reg      <= OpNone;
      s2_code_reg    <= CodeHost;
      s2_line_reg    <= {LineW{1'b0}};
      s2_tag_reg     <= {`HIC_TAG_W{1'b0}};
      s2_kind_reg    <= `HIC_LK_OK;
      s2_full_reg    <= 1'b0;
      s2_first_reg   <= 1'b0;
      s2_way_reg     <= {WayW{1'b0}};
      s2_dirty_reg   <= 1'b0;
      s2_cancel_reg  <= 1'b0;
      s2_handler_reg <= {HandlerW{1'b0}};
      s2_ctx_reg     <= {CtxW{1'b0}};
      s2_mkind_reg   <= {KindW{1'b0}};
    end else begin
      bubble_reg     <= fill_go;
      s2_op_reg      <= s1_op;
      s2_code_reg    <= s1_code;
      s2_line_reg    <= fill_go ? s1_fill_line : s1_line;
      s2_tag_reg     <= s1_tag;
      s2_kind_reg    <= s1_kind;
      s2_full_reg    <= s1_full;
      s2_first_reg   <= s1_first && (s1_op == OpLookup);
      s2_way_reg     <= (s1_op == OpLookup) ? s1_way : s_fill_way;
      s2_dirty_reg   <= s_fill_dirty;
      s2_cancel_reg  <= fill_go && s_fill_cancel;
      s2_handler_reg <= s_fill_handler;
      s2_ctx_reg     <= s1_ctx;
      s2_mkind_reg   <= s1_mkind;
      if (wq_issue) begin
        s2_line_reg <= {{(LineW - SetW - LineSetLsb) {1'b0}}, wq_head_set, {LineSetLsb{1'b0}}};
        s2_way_reg  <= wq_head_way;
      end
      if (dw_valid) begin
        s2_line_reg <= {{(LineW - SetW - LineSetLsb) {1'b0}}, target_set_reg, {LineSetLsb{1'b0}}};
        s2_way_reg  <= target_way_reg;
      end
    end
  end

  // entry of a commit, no reset needed
  always @(posedge clk) begin
    s2_new_reg <= s1_new;
    if (dw_valid) data_payload_reg <= dw_entry;
  end

  // --------------------------------------------------------------------------
  // Stage 2 : tag compare, victim choice and data read
  // --------------------------------------------------------------------------
  wire [Ways-1:0] s2_valid = valid_reg[s2_set*Ways+:Ways];
  wire [Ways-1:0] s2_pinned = pinned_reg[s2_set*Ways+:Ways];
  wire [Ways-1:0] s2_recent = recent_reg[s2_set*Ways+:Ways];
  wire [Ways-1:0] s2_dirty = dirty_reg[s2_set*Ways+:Ways];
  wire [Ways-1:0] s2_fresh = fresh_reg[s2_set*Ways+:Ways];
  reg  [Ways-1:0] s2_hit_ways;
  reg  [Ways-1:0] s2_pending;

  always @(*) begin : hit_compare
    integer way_number;
    for (way_number = 0; way_number < Ways; way_number = way_number + 1) begin
      s2_hit_ways[way_number] = s2_valid[way_number] &&
          (tag_rdata[way_number*TagW+:TagW] == s2_page_tag);
    end
  end

  // ways awaiting a fill
  always @(*) begin : fill_pending
    integer handler;
    s2_pending = {Ways{1'b0}};
    for (handler = 0; handler < Handlers; handler = handler + 1) begin
      if (s_handler_active[handler] &&
          (s_handler_page[handler*PageW+:`HIC_MC_BANK_W] == BankId) &&
          (s_handler_page[handler*PageW+2+:SetW] == s2_set)) begin
        s2_pending[s_handler_way[handler*WayW+:WayW]] = 1'b1;
      end
    end
  end

  wire            s2_hit;
  wire [WayW-1:0] s2_hit_way;
  wire [Ways-1:0] s2_candidates = ~s2_pinned & ~s2_pending & ~s2_fresh;
  wire [Ways-1:0] s2_victim_ways = victim_ways(s2_candidates, s2_valid, s2_dirty, s2_recent);
  wire            s2_victim_found;
  wire [WayW-1:0] s2_victim;

  // at most one way holds the page
  hic_prio_enc #(
      .N      (Ways),
      .W      (WayW),
      .ONE_HOT(1)
  ) u_hit_way (
      .in   (s2_hit_ways),
      .found(s2_hit),
      .index(s2_hit_way)
  );

  hic_prio_enc #(
      .N(Ways),
      .W(WayW)
  ) u_victim_way (
      .in   (s2_victim_ways),
      .found(s2_victim_found),
      .index(s2_victim)
  );

  wire            unused_victim_found = s2_victim_found;
  wire            s2_fixed_way = (s2_op_reg != OpLookup) || (s2_code_reg == CodeFlush);
  wire [WayW-1:0] s2_data_way = s2_fixed_way ? s2_way_reg : s2_hit ? s2_hit_way : s2_victim;

  assign cq_valid = (s2_op_reg == OpLookup) && (s2_code_reg <= CodeHeat);
  assign cq_page  = s2_line_reg[LineW-1:`HIC_LINE_IN_PAGE_W];
  assign cq_line  = s2_line_reg[`HIC_LINE_IN_PAGE_W-1:0];
  assign cq_tag   = s2_tag_reg;

  wire [EntryW-1:0] data_codeword;

  hic_entry_enc u_data_enc (
      .payload(data_payload_reg),
      .entry  (data_codeword)
  );

  wire data_enable = (s2_op_reg != OpNone);
  wire data_write = tag_write || (s2_op_reg == OpWrite) || (s2_op_reg == OpData);
  wire [EntryW-1:0] data_wdata = (s2_op_reg == OpFill) ? s_fill_data :
      (s2_op_reg == OpWrite) ? wq_codeword : data_codeword;
  wire [EntryW-1:0] data_rdata;

  hic_ram_sp #(
      .WIDTH(EntryW),
      .DEPTH(Sets * Ways)
  ) u_data_ram (
      .clk  (clk),
      .en   (data_enable),
      .we   (data_write),
      .addr ({s2_set, s2_data_way}),
      .wdata(data_wdata),
      .rdata(data_rdata)
  );

  wire                  wq_pop = (s2_op_reg == OpWrite);

  reg  [     LineW-1:0] s3_line_reg;
  reg  [`HIC_TAG_W-1:0] s3_tag_reg;
  reg  [ `HIC_LK_W-1:0] s3_kind_reg;
  reg                   s3_full_reg;
  reg                   s3_first_reg;
  reg                   s3_hit_reg;
  reg  [      WayW-1:0] s3_way_reg;
  reg                   s3_dirty_reg;
  reg                   s3_cancel_reg;
  reg  [  HandlerW-1:0] s3_handler_reg;
  reg  [      CtxW-1:0] s3_ctx_reg;
  reg  [     KindW-1:0] s3_mkind_reg;
  reg  [  PayloadW-1:0] s3_new_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_op_reg      <= OpNone;
      s3_code_reg    <= CodeHost;
      s3_line_reg    <= {LineW{1'b0}};
      s3_tag_reg     <= {`HIC_TAG_W{1'b0}};
      s3_kind_reg    <= `HIC_LK_OK;
      s3_full_reg    <= 1'b0;
      s3_first_reg   <= 1'b0;
      s3_hit_reg     <= 1'b0;
      s3_way_reg     <= {WayW{1'b0}};
      s3_dirty_reg   <= 1'b0;
      s3_cancel_reg  <= 1'b0;
      s3_handler_reg <= {HandlerW{1'b0}};
      s3_ctx_reg     <= {CtxW{1'b0}};
      s3_mkind_reg   <= {KindW{1'b0}};
    end else begin
      s3_op_reg      <= s2_op_reg;
      s3_code_reg    <= s2_code_reg;
      s3_line_reg    <= s2_line_reg;
      s3_tag_reg     <= s2_tag_reg;
      s3_kind_reg    <= s2_kind_reg;
      s3_full_reg    <= s2_full_reg;
      s3_first_reg   <= s2_first_reg;
      s3_hit_reg     <= s2_hit;
      s3_way_reg     <= s2_data_way;
      s3_dirty_reg   <= s2_dirty_reg;
      s3_cancel_reg  <= s2_cancel_reg;
      s3_handler_reg <= s2_handler_reg;
      s3_ctx_reg     <= s2_ctx_reg;
      s3_mkind_reg   <= s2_mkind_reg;
    end
  end

  always @(posedge clk) begin
    s3_new_reg <= s2_new_reg;
  end

  // --------------------------------------------------------------------------
  // Victim page of a write-back
  // --------------------------------------------------------------------------
  // The victim way holds another page, so the buffer page is rebuilt from
  // the tag RAM row that stage 2 read.
  reg [TagW-1:0] s3_victim_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_victim_tag_reg <= {TagW{1'b0}};
    end else begin
      s3_victim_tag_reg <= tag_rdata[s2_data_way*TagW+:TagW];
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3 : check, state decode and dispatch
  // --------------------------------------------------------------------------
  wire [SetW-1:0] s3_set = s3_line_reg[LineSetLsb+:SetW];
  wire [PageW-1:0] s3_victim_page = {s3_victim_tag_reg, s3_set, BankId};
  wire [PageW-1:0] s3_page = s3_line_reg[LineW-1:`HIC_LINE_IN_PAGE_W];
  // way state rows of stage 3, carried from stage 2 (see Way state update)
  reg [Ways-1:0] s3_valid_row_reg;
  reg [Ways-1:0] s3_pinned_row_reg;
  reg [Ways-1:0] s3_recent_row_reg;
  reg [Ways-1:0] s3_dirty_row_reg;
  reg [Ways-1:0] s3_fresh_row_reg;
  wire [Ways-1:0] s3_valid = s3_valid_row_reg;
  wire [Ways-1:0] s3_fresh = s3_fresh_row_reg;
  wire [Ways-1:0] s3_pinned = s3_pinned_row_reg;
  wire [Ways-1:0] s3_recent = s3_recent_row_reg;
  wire [WayW-1:0] way = s3_way_reg;

  // A way written by dw_* in this cycle is dirty already for the victim
  // choice, so its new entry is written back instead of dropped.
  wire target_set_match = dw_valid && (target_set_reg == s3_set);
  wire [    Ways-1:0] s3_dirty = s3_dirty_row_reg |
      ({{(Ways - 1) {1'b0}}, target_set_match} << target_way_reg);

  wire [PayloadW-1:0] s3_payload;
  wire [PayloadW-1:0] s3_raw_payload;
  wire s3_any_error;
  wire s3_single_error;
  wire s3_double_error;

  hic_entry_dec u_dec (
      .entry       (data_rdata),
      .payload     (s3_payload),
      .raw_payload (s3_raw_payload),
      .any_error   (s3_any_error),
      .single_error(s3_single_error),
      .double_error(s3_double_error)
  );

  // entry writes newer than the RAM read, youngest first
  wire dw_match = target_set_match && (target_way_reg == way);
  wire data_match = (s2_op_reg == OpData) && (s2_set == s3_set) && (s2_way_reg == way);
  wire fwd_hit = dw_match || data_match || wq_fwd_hit;
  wire [PayloadW-1:0] fwd_payload = dw_match ? dw_entry : data_match ? data_payload_reg :
      wq_fwd_payload;

  // handler and write-back views of this set
  reg [Ways-1:0] s3_pending;
  reg [Ways-1:0] s3_in_buffer;
  reg merge_hit;
  reg [HandlerW-1:0] merge_handler;
  reg buffer_page_hit;
  reg buffer_own_pinned;

  always @(*) begin : handler_match
    integer handler;
    s3_pending    = {Ways{1'b0}};
    merge_hit     = 1'b0;
    merge_handler = {HandlerW{1'b0}};
    for (handler = 0; handler < Handlers; handler = handler + 1) begin
      if (s_handler_active[handler] &&
          (s_handler_page[handler*PageW+:`HIC_MC_BANK_W] == BankId) &&
          (s_handler_page[handler*PageW+2+:SetW] == s3_set)) begin
        s3_pending[s_handler_way[handler*WayW+:WayW]] = 1'b1;
      end
      if (s_handler_active[handler] && (s_handler_page[handler*PageW+:PageW] == s3_page)) begin
        merge_hit     = 1'b1;
        merge_handler = handler[HandlerW-1:0];
      end
    end
  end

  always @(*) begin : buffer_match
    integer buffer;
    s3_in_buffer      = {Ways{1'b0}};
    buffer_page_hit   = 1'b0;
    buffer_own_pinned = 1'b0;
    for (buffer = 0; buffer < Buffers; buffer = buffer + 1) begin
      if (s_wbuf_active[buffer] && s_wbuf_has_way[buffer] &&
          (s_wbuf_page[buffer*PageW+:`HIC_MC_BANK_W] == BankId) &&
          (s_wbuf_page[buffer*PageW+2+:SetW] == s3_set)) begin
        s3_in_buffer[s_wbuf_way[buffer*WayW+:WayW]] = 1'b1;
      end
      // Both entries of a table line share one DRAM line, so a fill waits for
      // either one, except for a pinned neighbour that may never complete.
      if (s_wbuf_active[buffer] &&
          (s_wbuf_page[buffer*PageW+1+:PageW-1] == s3_page[PageW-1:1]) &&
          (!s_wbuf_pinned[buffer] || (s_wbuf_page[buffer*PageW] == s3_page[0]))) begin
        buffer_page_hit = 1'b1;
      end
      if (s_wbuf_active[buffer] && s_wbuf_pinned[buffer] &&
          (s_wbuf_page[buffer*PageW+:PageW] == s3_page)) begin
        buffer_own_pinned = 1'b1;
      end
    end
  end

  wire is_request = (s3_op_reg == OpLookup);
  wire is_fill = (s3_op_reg == OpFill);
  // A fill whose way was pinned by its victim's failed write-back is dropped.
  wire install = is_fill && !s3_cancel_reg;
  wire is_host = is_request && (s3_code_reg == CodeHost);
  wire is_migration = is_request && ((s3_code_reg == CodeAcquire) || (s3_code_reg == CodeCommit));
  wire is_release = is_request && (s3_code_reg == CodeRelease);
  wire is_heat = is_request && (s3_code_reg == CodeHeat);
  wire is_init = is_request && (s3_code_reg == CodeInit);
  wire is_flush = is_request && (s3_code_reg == CodeFlush);
  wire normal = is_host && (s3_kind_reg == `HIC_LK_OK);
  wire hit_now = s3_hit_reg && s3_valid[way];
  wire clean_data = fwd_hit || !s3_any_error;
  wire [PayloadW-1:0] good_payload = fwd_hit ? fwd_payload : s3_payload;
  // Nothing of a broken entry can be trusted, so only the error state is kept.
  wire [PayloadW-1:0] raw_error_payload = {{(PayloadW - `HIC_STATE_W) {1'b0}}, ErrorState};
  wire broken = !fwd_hit && s3_double_error;
  wire repairable = !fwd_hit && s3_single_error;
  wire [Ways-1:0] s3_candidates = ~s3_pinned & ~s3_pending & ~s3_fresh;
  wire victim_legal = s3_candidates[way] && !s3_in_buffer[way];
  wire can_mark = !s3_pinned[way] && !s3_in_buffer[way] && wq_room && s_wbuf_free_valid;
  // Every buffer entry is pinned, so only a DRAM recovery frees one.
  wire buffer_stuck = s_wbuf_stuck;
  wire clean_choice = |(s3_candidates & ~s3_in_buffer & ~(s3_valid & s3_dirty));
  // An operation waiting in the retry slot holds back the operations whose
  // fills it would wait for, so it does not wait on a set that only they or
  // a write-back success can free.
  wire op_blocked = (&(s3_pinned | s3_fresh)) && (|s3_pinned);

  // miss outcome shared by lookups and operations
  reg [2:0] miss_outcome;

  always @(*) begin
    if (merge_hit) begin
      miss_outcome = MissJoin;
    end else if (buffer_own_pinned) begin
      miss_outcome = MissBroken;
    end else if (&s3_pinned) begin
      miss_outcome = MissPinned;
    end else if (buffer_page_hit || (s3_candidates == {Ways{1'b0}})) begin
      miss_outcome = MissWait;
    end else if (!victim_legal) begin
      miss_outcome = s3_in_buffer[way] ? MissWait : MissAgain;
    end else if (s3_valid[way] && s3_dirty[way]) begin
      // Only pinned or buffered ways have a wake-up event, and the victim is
      // neither, so a missing write queue or buffer slot is retried at once.
      if (buffer_stuck) begin
        miss_outcome = clean_choice ? MissAgain : MissPinned;
      end else if (broken) begin
        miss_outcome = can_mark ? MissMark : MissAgain;
      end else if (!s_wbuf_free_valid) begin
        miss_outcome = MissAgain;
      end else begin
        miss_outcome = s_handler_free_valid ? MissWriteBack : MissWait;
      end
    end else if (s_handler_free_valid) begin
      miss_outcome = MissFill;
    end else begin
      miss_outcome = MissWait;
    end
  end

  wire [2:0] op_outcome = ((miss_outcome == MissWait) && op_blocked) ? MissPinned : miss_outcome;

  // stage 3 outcome
  reg out_dispatch;
  reg [`HIC_LK_W-1:0] out_kind;
  reg out_miss;
  reg out_park;
  reg [1:0] out_park_mode;
  reg [HandlerW-1:0] out_park_handler;
  reg out_retry;
  reg out_retry_ready;
  reg out_alloc;
  reg out_wb;
  reg out_wb_pinned;
  reg out_wb_command;
  reg out_wb_own;
  reg [PayloadW-1:0] out_wb_payload;
  reg out_wq_push;
  reg [PayloadW-1:0] out_wq_payload;
  reg out_invalidate;
  reg out_pin;
  reg out_touch;
  reg out_corr;
  reg out_uncorr;
  reg out_err;
  reg [7:0] out_err_code;
  reg out_command_error;

  // marks a dirty broken entry as a pinned error entry
  task automatic mark_error;
    begin
      out_wq_push    = 1'b1;
      out_wq_payload = raw_error_payload;
      out_wb         = 1'b1;
      out_wb_pinned  = 1'b1;
      out_wb_payload = raw_error_payload;
      out_pin        = 1'b1;
      out_uncorr     = 1'b1;
      out_err        = 1'b1;
    end
  endtask

  always @(*) begin
    out_dispatch      = 1'b0;
    out_kind          = `HIC_LK_OK;
    out_miss          = 1'b0;
    out_park          = 1'b0;
    out_park_mode     = ParkReady;
    out_park_handler  = merge_handler;
    out_retry         = 1'b0;
    out_retry_ready   = 1'b0;
    out_alloc         = 1'b0;
    out_wb            = 1'b0;
    out_wb_pinned     = 1'b0;
    out_wb_command    = 1'b0;
    out_wb_own        = 1'b0;
    out_wb_payload    = good_payload;
    out_wq_push       = 1'b0;
    out_wq_payload    = good_payload;
    out_invalidate    = 1'b0;
    out_pin           = 1'b0;
    out_touch         = 1'b0;
    out_corr          = 1'b0;
    out_uncorr        = 1'b0;
    out_err           = 1'b0;
    out_err_code      = `HIC_EC_META_UNC;
    out_command_error = 1'b0;

    // host lookups and replays
    if (is_host && !normal) begin
      // replay of a failed fill
      out_dispatch = 1'b1;
      out_kind     = s3_kind_reg;
    end else if (normal && hit_now) begin
      if (clean_data) begin
        out_dispatch = 1'b1;
        out_touch    = 1'b1;
      end else if (repairable) begin
        out_park = 1'b1;
        if (wq_room) begin
          out_wq_push = 1'b1;
          out_corr    = 1'b1;
        end
      end else if (!s3_dirty[way]) begin
        // clean copy lost, fetch it again
        out_park       = 1'b1;
        out_invalidate = 1'b1;
        out_uncorr     = 1'b1;
      end else if (can_mark) begin
        // A dirty copy cannot be refetched, so the page answers as broken
        // and the entry turns into a pinned error entry.
        out_dispatch = 1'b1;
        out_kind     = `HIC_LK_UNCORR;
        mark_error();
      end else if (buffer_stuck) begin
        // No buffer entry can take the error entry, so the copy is left as
        // it is and the line answers as broken.
        out_dispatch = 1'b1;
        out_kind     = `HIC_LK_UNCORR;
        out_uncorr   = 1'b1;
        out_err      = 1'b1;
      end else begin
        // The write-back buffer takes this bank in one cycle of four, so the
        // line replays until the entry can be marked and its record written.
        out_park = 1'b1;
      end
    end else if (normal) begin
      out_park      = 1'b1;
      out_park_mode = ParkRetry;
      case (miss_outcome)
        MissJoin:  out_park_mode = ParkWait;
        MissPinned: begin
          out_park     = 1'b0;
          out_dispatch = 1'b1;
          out_kind     = `HIC_LK_PINNED;
          out_err      = 1'b1;
          out_err_code = `HIC_EC_PINNED;
        end
        MissAgain: out_park_mode = ParkReady;
        MissWriteBack: begin
          // The fill starts with the victim's write-back and is written
          // into the way once that write-back has answered.
          out_park_mode    = ParkWait;
          out_park_handler = s_handler_free;
          out_alloc        = 1'b1;
          out_invalidate   = 1'b1;
          out_wb           = 1'b1;
        end
        MissBroken: begin
          // a pinned entry that lives only in the write-back buffer
          out_park     = 1'b0;
          out_dispatch = 1'b1;
        end
        MissMark: begin
          out_park_mode = ParkReady;
          mark_error();
        end
        MissFill: begin
          out_park_mode    = ParkWait;
          out_park_handler = s_handler_free;
          out_alloc        = 1'b1;
          out_invalidate   = 1'b1;
        end
        default:   out_park_mode = ParkRetry;
      endcase
    end

    // lock acquisitions and commits
    if (is_migration && hit_now) begin
      if (clean_data || repairable) begin
        out_dispatch = 1'b1;
        out_touch    = 1'b1;
        if (repairable && wq_room) begin
          out_wq_push = 1'b1;
          out_corr    = 1'b1;
        end
      end else if (!s3_dirty[way]) begin
        out_invalidate  = 1'b1;
        out_uncorr      = 1'b1;
        out_retry       = 1'b1;
        out_retry_ready = 1'b1;
      end else if (can_mark) begin
        out_dispatch = 1'b1;
        out_kind     = `HIC_LK_UNCORR;
        mark_error();
      end else if (buffer_stuck) begin
        out_dispatch = 1'b1;
        out_kind     = `HIC_LK_UNCORR;
        out_uncorr   = 1'b1;
        out_err      = 1'b1;
      end else begin
        out_retry       = 1'b1;
        out_retry_ready = 1'b1;
      end
    end else if (is_migration) begin
      out_retry = 1'b1;
      case (op_outcome)
        MissJoin: begin
          out_retry    = 1'b0;
          out_dispatch = 1'b1;
          out_miss     = 1'b1;
        end
        MissPinned: begin
          out_retry    = 1'b0;
          out_dispatch = 1'b1;
          out_kind     = `HIC_LK_PINNED;
        end
        MissAgain: out_retry_ready = 1'b1;
        MissWriteBack: begin
          out_retry      = 1'b0;
          out_dispatch   = 1'b1;
          out_miss       = 1'b1;
          out_alloc      = 1'b1;
          out_invalidate = 1'b1;
          out_wb         = 1'b1;
        end
        MissBroken: begin
          out_retry    = 1'b0;
          out_dispatch = 1'b1;
        end
        MissMark: begin
          out_retry_ready = 1'b1;
          mark_error();
        end
        MissFill: begin
          out_retry      = 1'b0;
          out_dispatch   = 1'b1;
          out_miss       = 1'b1;
          out_alloc      = 1'b1;
          out_invalidate = 1'b1;
        end
        default:   out_retry_ready = 1'b0;
      endcase
    end

    // releases never need the entry
    if (is_release) begin
      out_dispatch = 1'b1;
    end

    // heat updates are dropped unless the entry is here and readable
    if (is_heat && hit_now && (clean_data || repairable)) begin
      out_dispatch = 1'b1;
      if (repairable && wq_room) begin
        out_wq_push = 1'b1;
        out_corr    = 1'b1;
      end
    end

    // INIT of one page: drop the cached copy, write zeros behind older copies
    if (is_init) begin
      if ((hit_now && s3_pinned[way]) || buffer_own_pinned) begin
        out_command_error = 1'b1;
      end else if (merge_hit || buffer_page_hit) begin
        out_retry = 1'b1;
      end else if (buffer_stuck) begin
        out_command_error = 1'b1;
      end else if (!s_wbuf_free_valid) begin
        out_retry       = 1'b1;
        out_retry_ready = 1'b1;
      end else begin
        out_wb         = 1'b1;
        out_wb_command = 1'b1;
        out_wb_own     = 1'b1;
        out_wb_payload = {PayloadW{1'b0}};
        out_invalidate = hit_now;
      end
    end

    // FLUSH of one way, which stays cached
    if (is_flush && s3_valid[way] && s3_dirty[way] && !s3_in_buffer[way]) begin
      if (s3_pinned[way]) begin
        out_command_error = 1'b1;
      end else if (broken) begin
        out_command_error = 1'b1;
        if (can_mark) begin
          mark_error();
        end else if (!buffer_stuck) begin
          out_retry = 1'b1;
        end
      end else if (s_wbuf_free_valid) begin
        out_wb         = 1'b1;
        out_wb_command = 1'b1;
        if (repairable && wq_room) begin
          out_wq_push = 1'b1;
          out_corr    = 1'b1;
        end
      end else if (buffer_stuck) begin
        out_command_error = 1'b1;
      end else begin
        out_retry       = 1'b1;
        out_retry_ready = 1'b1;
      end
    end
  end

  wire fresh_use = out_touch && s3_fresh[way];

  assign dp_valid = out_dispatch;
  assign dp_tag = s3_tag_reg;
  assign dp_line = s3_line_reg;
  assign dp_kind = out_kind;
  // Host requests take the raw entry for timing, operations the corrected one.
  assign dp_entry = (!hit_now && buffer_own_pinned) ? raw_error_payload : fwd_hit ? fwd_payload :
      is_host ? s3_raw_payload : s3_payload;
  assign dp_op = is_host ? CodeHost : s3_code_reg;
  assign dp_ctx = s3_ctx_reg;
  assign dp_mkind = s3_mkind_reg;
  assign dp_new = s3_new_reg;
  assign dp_miss = out_miss;
  assign dp_full = s3_full_reg;

  assign m_park_valid = out_park;
  assign m_park_mode = out_park_mode;
  assign m_park_handler = out_park_handler;
  assign m_park_line = s3_line_reg;
  assign m_park_tag = s3_tag_reg;
  assign m_park_full = s3_full_reg;

  assign m_alloc_valid = out_alloc;
  assign m_alloc_page = s3_page;
  assign m_alloc_way = way;
  assign m_alloc_wait = out_alloc && out_wb;
  assign m_release_valid = is_fill;
  assign m_release_handler = s3_handler_reg;

  assign m_fe_valid = is_fill;
  assign m_fe_page = s3_page;

  assign m_wb_valid = out_wb;
  assign m_wb_page = out_wb_own ? s3_page : s3_victim_page;
  assign m_wb_way = way;
  assign m_wb_payload = out_wb_payload;
  assign m_wb_pinned = out_wb_pinned;
  assign m_wb_command = out_wb_command;
  assign m_wb_no_way = out_wb_own;

  assign m_rewrite_valid = dw_valid;
  assign m_rewrite_set = target_set_reg;
  assign m_rewrite_way = target_way_reg;

  assign m_hit = s3_first_reg && normal && hit_now;
  assign m_miss = s3_first_reg && normal && !hit_now;
  assign m_corr = out_corr;
  assign m_uncorr = out_uncorr;
  // A record found by a migration or a FLUSH step has no host fields, and a
  // FLUSH step carries only its set, so its page comes from the tag row.
  wire [`HIC_TAG_W-1:0] err_tag = is_host ? s3_tag_reg : {`HIC_TAG_W{1'b0}};
  wire [PageW-1:0] err_page = is_flush ? s3_victim_page : s3_page;
  wire [LineW-1:0] err_line = is_host ? s3_line_reg : {err_page, {`HIC_LINE_IN_PAGE_W{1'b0}}};

  assign m_err_valid = out_err;
  assign m_err_rec = {
    out_err_code,
    err_tag,
    err_tag[`HIC_TAG_PORT],
    err_tag[`HIC_TAG_WRITE],
    is_host ? `HIC_RESP_SLVERR : `HIC_RESP_OKAY,
    err_line,
    {`HIC_LINE_IN_PAGE_W{1'b0}},
    23'd0,
    out_err_code == `HIC_EC_META_UNC
  };
  assign m_err_host = is_host;
  assign m_host_dispatch = out_dispatch && is_host;
  assign m_command_error = out_command_error;
  assign m_fresh_used = fresh_use;
  assign m_command_busy = (retry_valid_reg && command_code(
      retry_code_reg
  )) || ((s2_op_reg == OpLookup) && command_code(
      s2_code_reg
  )) || (is_request && command_code(
      s3_code_reg
  ));

  // --------------------------------------------------------------------------
  // Dispatch target and retry slot
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      target_set_reg <= {SetW{1'b0}};
      target_way_reg <= {WayW{1'b0}};
    end else if (out_dispatch) begin
      target_set_reg <= s3_set;
      target_way_reg <= way;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      retry_valid_reg <= 1'b0;
      retry_ready_reg <= 1'b0;
      retry_code_reg  <= CodeHost;
      retry_line_reg  <= {LineW{1'b0}};
      retry_ctx_reg   <= {CtxW{1'b0}};
      retry_kind_reg  <= {KindW{1'b0}};
      retry_way_reg   <= {WayW{1'b0}};
    end else begin
      if (retry_go) begin
        retry_valid_reg <= 1'b0;
      end else if (retry_valid_reg && s_wake) begin
        retry_ready_reg <= 1'b1;
      end
      if (out_retry) begin
        retry_valid_reg <= 1'b1;
        retry_ready_reg <= out_retry_ready || s_wake;
        retry_code_reg  <= s3_code_reg;
        retry_line_reg  <= s3_line_reg;
        retry_ctx_reg   <= s3_ctx_reg;
        retry_kind_reg  <= s3_mkind_reg;
        retry_way_reg   <= way;
      end
    end
  end

  always @(posedge clk) begin
    if (out_retry) retry_new_reg <= s3_new_reg;
  end

  // --------------------------------------------------------------------------
  // Write queue
  // --------------------------------------------------------------------------
  hic_mcache_wq #(
      .SETS(SETS)
  ) u_wq (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_push_valid    (out_wq_push),
      .s_push_set      (s3_set),
      .s_push_way      (way),
      .s_push_payload  (out_wq_payload),
      .s_pin_valid     (s_pin_valid),
      .s_pin_set       (s_pin_set),
      .s_pin_way       (s_pin_way),
      .s_pin_payload   (s_pin_payload),
      .s_pin_ready     (s_pin_ready),
      .s_update_valid  (dw_valid),
      .s_update_set    (target_set_reg),
      .s_update_way    (target_way_reg),
      .s_update_payload(dw_entry),
      .m_room          (wq_room),
      .m_head_valid    (wq_head_valid),
      .m_head_set      (wq_head_set),
      .m_head_way      (wq_head_way),
      .m_head_codeword (wq_codeword),
      .s_issue         (wq_issue),
      .s_pop           (wq_pop),
      .s_lookup_set    (s3_set),
      .s_lookup_way    (way),
      .m_fwd_hit       (wq_fwd_hit),
      .m_fwd_payload   (wq_fwd_payload),
      .m_busy          (wq_busy)
  );

  // --------------------------------------------------------------------------
  // Way state update
  // --------------------------------------------------------------------------
  // A completed write-back is applied before the stage 3 update, so a pin
  // made by stage 3 in the same cycle wins, and an entry write of the same
  // cycle leaves the way dirty.
  always @(posedge clk) begin : way_state
    integer set_index;
    if (!rst_n) begin
      valid_reg  <= {(Sets * Ways) {1'b0}};
      dirty_reg  <= {(Sets * Ways) {1'b0}};
      pinned_reg <= {(Sets * Ways) {1'b0}};
      recent_reg <= {(Sets * Ways) {1'b0}};
      fresh_reg  <= {(Sets * Ways) {1'b0}};
      aged_reg   <= {Sets{1'b0}};
    end else begin
      if (s_age_tick) begin
        for (set_index = 0; set_index < Sets; set_index = set_index + 1) begin
          if (aged_reg[set_index]) fresh_reg[set_index*Ways+:Ways] <= {Ways{1'b0}};
        end
        aged_reg <= {Sets{1'b1}};
      end
      if (s_clean_valid) begin
        dirty_reg[{s_clean_set, s_clean_way}]  <= 1'b0;
        pinned_reg[{s_clean_set, s_clean_way}] <= 1'b0;
      end
      if (dw_valid) begin
        dirty_reg[{target_set_reg, target_way_reg}] <= 1'b1;
      end
      // A victim whose write-back failed twice is cached again, pinned.
      if (s_pin_ready) begin
        valid_reg[{s_pin_set, s_pin_way}]  <= 1'b1;
        pinned_reg[{s_pin_set, s_pin_way}] <= 1'b1;
        fresh_reg[{s_pin_set, s_pin_way}]  <= 1'b0;
      end
      if (out_invalidate || fresh_use) begin
        fresh_reg[{s3_set, way}] <= 1'b0;
      end
      if (out_invalidate) begin
        valid_reg[{s3_set, way}] <= 1'b0;
      end
      if (out_pin) begin
        pinned_reg[{s3_set, way}] <= 1'b1;
      end
      if (install) begin
        valid_reg[{s3_set, way}]  <= 1'b1;
        dirty_reg[{s3_set, way}]  <= s3_dirty_reg;
        pinned_reg[{s3_set, way}] <= 1'b0;
        fresh_reg[{s3_set, way}]  <= 1'b1;
        aged_reg[s3_set]          <= 1'b0;
      end
      if (out_touch || install) begin
        recent_reg[s3_set*Ways+:Ways] <= touch(s3_recent, way);
      end
    end
  end

  // The stage 2 rows enter stage 3 with this cycle's updates of their set
  // applied in the order above, so stage 3 needs no read port of its own.
  reg [Ways-1:0] s2_valid_next;
  reg [Ways-1:0] s2_dirty_next;
  reg [Ways-1:0] s2_pinned_next;
  reg [Ways-1:0] s2_recent_next;
  reg [Ways-1:0] s2_fresh_next;

  always @(*) begin
    s2_valid_next  = s2_valid;
    s2_dirty_next  = s2_dirty;
    s2_pinned_next = s2_pinned;
    s2_recent_next = s2_recent;
    s2_fresh_next  = s2_fresh;
    if (s_age_tick && aged_reg[s2_set]) begin
      s2_fresh_next = {Ways{1'b0}};
    end
    if (s_clean_valid && (s_clean_set == s2_set)) begin
      s2_dirty_next[s_clean_way]  = 1'b0;
      s2_pinned_next[s_clean_way] = 1'b0;
    end
    if (dw_valid && (target_set_reg == s2_set)) begin
      s2_dirty_next[target_way_reg] = 1'b1;
    end
    if (s_pin_ready && (s_pin_set == s2_set)) begin
      s2_valid_next[s_pin_way]  = 1'b1;
      s2_pinned_next[s_pin_way] = 1'b1;
      s2_fresh_next[s_pin_way]  = 1'b0;
    end
    if (s3_set == s2_set) begin
      if (out_invalidate || fresh_use) begin
        s2_fresh_next[way] = 1'b0;
      end
      if (out_invalidate) begin
        s2_valid_next[way] = 1'b0;
      end
      if (out_pin) begin
        s2_pinned_next[way] = 1'b1;
      end
      if (install) begin
        s2_valid_next[way]  = 1'b1;
        s2_dirty_next[way]  = s3_dirty_reg;
        s2_pinned_next[way] = 1'b0;
        s2_fresh_next[way]  = 1'b1;
      end
      if (out_touch || install) begin
        s2_recent_next = touch(s3_recent, way);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_row_reg  <= {Ways{1'b0}};
      s3_dirty_row_reg  <= {Ways{1'b0}};
      s3_pinned_row_reg <= {Ways{1'b0}};
      s3_recent_row_reg <= {Ways{1'b0}};
      s3_fresh_row_reg  <= {Ways{1'b0}};
    end else begin
      s3_valid_row_reg  <= s2_valid_next;
      s3_dirty_row_reg  <= s2_dirty_next;
      s3_pinned_row_reg <= s2_pinned_next;
      s3_recent_row_reg <= s2_recent_next;
      s3_fresh_row_reg  <= s2_fresh_next;
    end
  end

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------
  // The flush walker counts every set of the full cache. A set beyond this
  // bank's count reads as empty, so the walker passes it in one cycle. An
  // INIT step names its page's set, whose high bits are tag bits here.
  wire [SetW-1:0] walk_set = s_walk_set[SetW-1:0];
  wire walk_absent = (s_cmd_code == CodeFlush) && ({1'b0, s_walk_set} >= Sets[`HIC_MC_SET_W:0]);
  wire [Ways-1:0] walk_mask = walk_absent ? {Ways{1'b0}} : {Ways{1'b1}};

  assign m_walk_valid = valid_reg[walk_set*Ways+:Ways] & walk_mask;
  assign m_walk_dirty = dirty_reg[walk_set*Ways+:Ways] & walk_mask;
  assign m_walk_pinned = pinned_reg[walk_set*Ways+:Ways] & walk_mask;

  assign m_busy = (s2_op_reg != OpNone) || (s3_op_reg != OpNone) || wq_busy || retry_valid_reg;
  assign m_hit_ways = (s2_op_reg == OpLookup) ? s2_hit_ways : {Ways{1'b0}};
  assign m_fill_in_s2 = tag_write;
  assign m_lookup_admit = (s1_op == OpLookup);
  assign m_fill_overwrite = install && s3_valid[way];
  assign m_fresh_held = |fresh_reg;

  // --------------------------------------------------------------------------
  // Functions
  // --------------------------------------------------------------------------
  function automatic slotted;
    input [CodeW-1:0] code;
    begin
      slotted = (code == CodeAcquire) || (code == CodeCommit) || (code == CodeInit) ||
          (code == CodeFlush);
    end
  endfunction

  function automatic command_code;
    input [CodeW-1:0] code;
    begin
      command_code = (code == CodeInit) || (code == CodeFlush);
    end
  endfunction

  // An invalid way goes first, then a clean way not recently used, so a
  // replacement rarely waits for a write-back.
  function automatic [Ways-1:0] victim_ways;
    input [Ways-1:0] candidates;
    input [Ways-1:0] valid;
    input [Ways-1:0] dirty;
    input [Ways-1:0] recent;
    reg [Ways-1:0] empty;
    reg [Ways-1:0] clean;
    reg [Ways-1:0] clean_old;
    reg [Ways-1:0] old;
    begin
      empty     = candidates & ~valid;
      clean     = candidates & ~dirty;
      clean_old = clean & ~recent;
      old       = candidates & ~recent;
      if (|empty) begin
        victim_ways = empty;
      end else if (|clean_old) begin
        victim_ways = clean_old;
      end else if (|clean) begin
        victim_ways = clean;
      end else if (|old) begin
        victim_ways = old;
      end else begin
        victim_ways = candidates;
      end
    end
  endfunction

  function automatic [Ways-1:0] touch;
    input [Ways-1:0] recent;
    input [WayW-1:0] used;
    reg [Ways-1:0] marked;
    begin
      marked = recent | ({{(Ways - 1) {1'b0}}, 1'b1} << used);
      touch  = (&marked) ? ({{(Ways - 1) {1'b0}}, 1'b1} << used) : marked;
    end
  endfunction

endmodule
