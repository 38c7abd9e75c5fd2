// ============================================================================
// hic_mcache_bank.v : metadata cache bank pipeline
// ============================================================================

`include "hic_defs.vh"

module hic_mcache_bank #(
    parameter integer BANK = 0
) (
    input wire clk,
    input wire rst_n,

    // lookup streams
    input  wire [              3:0] s_lq_valid,
    input  wire [4*`HIC_LINE_W-1:0] s_lq_line,
    input  wire [ 4*`HIC_TAG_W-1:0] s_lq_tag,
    output wire [              3:0] s_lq_grant,

    // replay from the park buffer
    input  wire                   s_rp_valid,
    input  wire [`HIC_LINE_W-1:0] s_rp_line,
    input  wire [ `HIC_TAG_W-1:0] s_rp_tag,
    input  wire [  `HIC_LK_W-1:0] s_rp_kind,
    output wire                   s_rp_grant,

    // fill from a miss handler
    input  wire                      s_fill_valid,
    input  wire [`HIC_MC_MSHR_W-1:0] s_fill_handler,
    input  wire [   `HIC_PAGE_W-1:0] s_fill_page,
    input  wire [ `HIC_MC_WAY_W-1:0] s_fill_way,
    input  wire                      s_fill_dirty,
    output wire                      s_fill_grant,
    input  wire [  `HIC_ENTRY_W-1:0] s_fill_data,

    // error entry pinned by the write-back buffer
    input  wire                      s_pin_valid,
    input  wire [ `HIC_MC_SET_W-1:0] s_pin_set,
    input  wire [ `HIC_MC_WAY_W-1:0] s_pin_way,
    input  wire [`HIC_PAYLOAD_W-1:0] s_pin_payload,
    output wire                      s_pin_ready,

    // write-back completed
    input wire                     s_clean_valid,
    input wire [`HIC_MC_SET_W-1:0] s_clean_set,
    input wire [`HIC_MC_WAY_W-1:0] s_clean_way,

    // miss handler table
    input wire [              `HIC_MC_MSHRS-1:0] s_handler_active,
    input wire [  `HIC_MC_MSHRS*`HIC_PAGE_W-1:0] s_handler_page,
    input wire [`HIC_MC_MSHRS*`HIC_MC_WAY_W-1:0] s_handler_way,
    input wire                                   s_handler_free_valid,
    input wire [             `HIC_MC_MSHR_W-1:0] s_handler_free,

    // write-back buffer table
    input wire [              `HIC_MC_WBUF-1:0] s_wbuf_active,
    input wire [  `HIC_MC_WBUF*`HIC_PAGE_W-1:0] s_wbuf_page,
    input wire [`HIC_MC_WBUF*`HIC_MC_WAY_W-1:0] s_wbuf_way,
    input wire                                  s_wbuf_free_valid,

    // dispatch lane
    output wire                      dp_valid,
    output wire [    `HIC_TAG_W-1:0] dp_tag,
    output wire [   `HIC_LINE_W-1:0] dp_line,
    output wire [     `HIC_LK_W-1:0] dp_kind,
    output wire [`HIC_PAYLOAD_W-1:0] dp_entry,
    input  wire                      dp_ready,

    // park request
    output wire                      m_park_valid,
    output wire [               1:0] m_park_mode,
    output wire [`HIC_MC_MSHR_W-1:0] m_park_handler,
    output wire [   `HIC_LINE_W-1:0] m_park_line,
    output wire [    `HIC_TAG_W-1:0] m_park_tag,

    // miss handler allocation and release
    output wire                      m_alloc_valid,
    output wire [   `HIC_PAGE_W-1:0] m_alloc_page,
    output wire [ `HIC_MC_WAY_W-1:0] m_alloc_way,
    output wire                      m_release_valid,
    output wire [`HIC_MC_MSHR_W-1:0] m_release_handler,

    // write-back buffer allocation
    output wire                      m_wb_valid,
    output wire [   `HIC_PAGE_W-1:0] m_wb_page,
    output wire [ `HIC_MC_WAY_W-1:0] m_wb_way,
    output wire [`HIC_PAYLOAD_W-1:0] m_wb_payload,
    output wire                      m_wb_pinned,

    // events
    output wire                  m_hit,
    output wire                  m_miss,
    output wire                  m_corr,
    output wire                  m_uncorr,
    output wire                  m_err_valid,
    output wire [`HIC_ERR_W-1:0] m_err_rec,

    // observation
    output wire                    m_busy,
    output wire [`HIC_MC_WAYS-1:0] m_hit_ways,
    output wire                    m_fill_in_s2,
    output wire                    m_lookup_admit,
    output wire                    m_fill_overwrite
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam integer Ways = `HIC_MC_WAYS;
  localparam integer WayW = `HIC_MC_WAY_W;
  localparam integer Sets = `HIC_MC_SETS;
  localparam integer SetW = `HIC_MC_SET_W;
  localparam integer TagW = `HIC_MC_TAG_W;
  localparam integer LineW = `HIC_LINE_W;
  localparam integer PageW = `HIC_PAGE_W;
  localparam integer PayloadW = `HIC_PAYLOAD_W;
  localparam integer EntryW = `HIC_ENTRY_W;
  localparam integer Handlers = `HIC_MC_MSHRS;
  localparam integer HandlerW = `HIC_MC_MSHR_W;
  localparam integer Buffers = `HIC_MC_WBUF;
  localparam integer RowW = Ways * TagW;

  // line address fields
  localparam integer LineSetLsb = `HIC_LINE_IN_PAGE_W + 2;
  localparam integer LineTagLsb = `HIC_LINE_IN_PAGE_W + 9;

  localparam [1:0] OpNone = 2'd0;
  localparam [1:0] OpLookup = 2'd1;
  localparam [1:0] OpFill = 2'd2;
  localparam [1:0] OpWrite = 2'd3;

  localparam [1:0] ParkWait = 2'd0;
  localparam [1:0] ParkRetry = 2'd1;
  localparam [1:0] ParkReady = 2'd2;

  localparam [`HIC_MC_BANK_W-1:0] BankId = BANK[`HIC_MC_BANK_W-1:0];
  localparam [`HIC_STATE_W-1:0] ErrorState = `HIC_ST_ERROR;

  integer                  stream;
  integer                  way_number;
  integer                  handler;
  integer                  buffer;

  // --------------------------------------------------------------------------
  // Way state flops
  // --------------------------------------------------------------------------
  reg     [ Sets*Ways-1:0] valid_reg;
  reg     [ Sets*Ways-1:0] dirty_reg;
  reg     [ Sets*Ways-1:0] pinned_reg;
  reg     [ Sets*Ways-1:0] recent_reg;

  // write queue
  wire                     wq_room;
  wire                     wq_head_valid;
  wire    [      SetW-1:0] wq_head_set;
  wire    [      WayW-1:0] wq_head_way;
  wire    [    EntryW-1:0] wq_codeword;
  wire                     fwd_hit;
  wire    [  PayloadW-1:0] fwd_payload;
  wire                     wq_busy;

  // --------------------------------------------------------------------------
  // Stage 1 : arbitration and tag read
  // --------------------------------------------------------------------------
  reg                      bubble_reg;

  reg     [           1:0] s2_op_reg;
  reg     [     LineW-1:0] s2_line_reg;
  reg     [`HIC_TAG_W-1:0] s2_tag_reg;
  reg     [ `HIC_LK_W-1:0] s2_kind_reg;
  reg                      s2_first_reg;
  reg     [      WayW-1:0] s2_way_reg;
  reg                      s2_dirty_reg;
  reg     [  HandlerW-1:0] s2_handler_reg;

  wire                     wq_issue = wq_head_valid && !bubble_reg;
  wire                     fill_go = s_fill_valid && !bubble_reg && !wq_issue;
  wire                     lookup_slot = !bubble_reg && !wq_issue && !s_fill_valid && dp_ready;

  wire    [           4:0] arb_request = {s_lq_valid, s_rp_valid};
  wire    [           4:0] arb_grant;

  hic_rr_arb #(
      .N(5)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (arb_request),
      .advance(lookup_slot),
      .grant  (arb_grant)
  );

  wire [4:0] lookup_grant = arb_grant & {5{lookup_slot}};

  assign s_rp_grant   = lookup_grant[0];
  assign s_lq_grant   = lookup_grant[4:1];
  assign s_fill_grant = fill_go;

  reg [     LineW-1:0] s1_line;
  reg [`HIC_TAG_W-1:0] s1_tag;
  reg [ `HIC_LK_W-1:0] s1_kind;
  reg                  s1_first;

  // selected lookup
  always @(*) begin
    s1_line  = s_rp_line;
    s1_tag   = s_rp_tag;
    s1_kind  = s_rp_kind;
    s1_first = 1'b0;
    for (stream = 0; stream < 4; stream = stream + 1) begin
      if (lookup_grant[stream+1]) begin
        s1_line  = s_lq_line[stream*LineW+:LineW];
        s1_tag   = s_lq_tag[stream*`HIC_TAG_W+:`HIC_TAG_W];
        s1_kind  = `HIC_LK_OK;
        s1_first = 1'b1;
      end
    end
  end

  wire [1:0] s1_op = wq_issue ? OpWrite : fill_go ? OpFill : (|lookup_grant) ? OpLookup : OpNone;

  wire [LineW-1:0] s1_fill_line = {s_fill_page, {`HIC_LINE_IN_PAGE_W{1'b0}}};
  wire [SetW-1:0] s1_set = fill_go ? s_fill_page[8:2] : s1_line[LineSetLsb+:SetW];

  // tag RAM, read in stage 1 and written by a fill in stage 2
  wire tag_write = (s2_op_reg == OpFill);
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
      s2_line_reg    <= {LineW{1'b0}};
      s2_tag_reg     <= {`HIC_TAG_W{1'b0}};
      s2_kind_reg    <= `HIC_LK_OK;
      s2_first_reg   <= 1'b0;
      s2_way_reg     <= {WayW{1'b0}};
      s2_dirty_reg   <= 1'b0;
      s2_handler_reg <= {HandlerW{1'b0}};
    end else begin
      bubble_reg   <= fill_go;
      s2_op_reg    <= s1_op;
      s2_line_reg  <= fill_go ? s1_fill_line : s1_line;
      s2_tag_reg   <= s1_tag;
      s2_kind_reg  <= s1_kind;
      s2_first_reg <= s1_first && (s1_op == OpLookup);
      s2_way_reg   <= wq_issue ? wq_head_way : s_fill_way;
      s2_dirty_reg <= s_fill_dirty;
      s2_handler_reg <= s_fill_handler;
      if (wq_issue) begin
        s2_line_reg <= {{(LineW - SetW - LineSetLsb) {1'b0}}, wq_head_set, {LineSetLsb{1'b0}}};
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2 : tag compare, victim choice and data read
  // --------------------------------------------------------------------------
  wire [Ways-1:0] s2_valid = valid_reg[s2_set*Ways+:Ways];
  wire [Ways-1:0] s2_pinned = pinned_reg[s2_set*Ways+:Ways];
  wire [Ways-1:0] s2_recent = recent_reg[s2_set*Ways+:Ways];
  wire [Ways-1:0] s2_dirty = dirty_reg[s2_set*Ways+:Ways];
  reg  [Ways-1:0] s2_hit_ways;
  reg  [Ways-1:0] s2_pending;

  always @(*) begin
    for (way_number = 0; way_number < Ways; way_number = way_number + 1) begin
      s2_hit_ways[way_number] = s2_valid[way_number] &&
          (tag_rdata[way_number*TagW+:TagW] == s2_page_tag);
    end
  end

  // ways awaiting a fill
  always @(*) begin
    s2_pending = {Ways{1'b0}};
    for (handler = 0; handler < Handlers; handler = handler + 1) begin
      if (s_handler_active[handler] &&
          (s_handler_page[handler*PageW+:`HIC_MC_BANK_W] == BankId) &&
          (s_handler_page[handler*PageW+2+:SetW] == s2_set)) begin
        s2_pending[s_handler_way[handler*WayW+:WayW]] = 1'b1;
      end
    end
  end

  wire            s2_hit = |s2_hit_ways;
  wire [WayW-1:0] s2_hit_way = way_index(s2_hit_ways);
  wire [Ways-1:0] s2_candidates = ~s2_pinned & ~s2_pending;
  wire [WayW-1:0] s2_victim = choose_victim(s2_candidates, s2_valid, s2_dirty, s2_recent);

  reg  [WayW-1:0] s2_data_way;

  always @(*) begin
    case (s2_op_reg)
      OpFill:  s2_data_way = s2_way_reg;
      OpWrite: s2_data_way = s2_way_reg;
      default: s2_data_way = s2_hit ? s2_hit_way : s2_victim;
    endcase
  end

  wire data_enable = (s2_op_reg != OpNone);
  wire data_write = (s2_op_reg == OpFill) || (s2_op_reg == OpWrite);
  wire [EntryW-1:0] data_rdata;

  hic_ram_sp #(
      .WIDTH(EntryW),
      .DEPTH(Sets * Ways)
  ) u_data_ram (
      .clk  (clk),
      .en   (data_enable),
      .we   (data_write),
      .addr ({s2_set, s2_data_way}),
      .wdata((s2_op_reg == OpFill) ? s_fill_data : wq_codeword),
      .rdata(data_rdata)
  );

  wire                  wq_pop = (s2_op_reg == OpWrite);

  reg  [           1:0] s3_op_reg;
  reg  [     LineW-1:0] s3_line_reg;
  reg  [`HIC_TAG_W-1:0] s3_tag_reg;
  reg  [ `HIC_LK_W-1:0] s3_kind_reg;
  reg                   s3_first_reg;
  reg                   s3_hit_reg;
  reg  [      WayW-1:0] s3_way_reg;
  reg                   s3_dirty_reg;
  reg  [  HandlerW-1:0] s3_handler_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_op_reg      <= OpNone;
      s3_line_reg    <= {LineW{1'b0}};
      s3_tag_reg     <= {`HIC_TAG_W{1'b0}};
      s3_kind_reg    <= `HIC_LK_OK;
      s3_first_reg   <= 1'b0;
      s3_hit_reg     <= 1'b0;
      s3_way_reg     <= {WayW{1'b0}};
      s3_dirty_reg   <= 1'b0;
      s3_handler_reg <= {HandlerW{1'b0}};
    end else begin
      s3_op_reg      <= s2_op_reg;
      s3_line_reg    <= s2_line_reg;
      s3_tag_reg     <= s2_tag_reg;
      s3_kind_reg    <= s2_kind_reg;
      s3_first_reg   <= s2_first_reg;
      s3_hit_reg     <= s2_hit;
      s3_way_reg     <= s2_data_way;
      s3_dirty_reg   <= s2_dirty_reg;
      s3_handler_reg <= s2_handler_reg;
    end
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
  wire [    SetW-1:0] s3_set = s3_line_reg[LineSetLsb+:SetW];
  wire [   PageW-1:0] s3_victim_page = {s3_victim_tag_reg, s3_set, BankId};
  wire [   PageW-1:0] s3_page = s3_line_reg[LineW-1:`HIC_LINE_IN_PAGE_W];
  wire [    Ways-1:0] s3_valid = valid_reg[s3_set*Ways+:Ways];
  wire [    Ways-1:0] s3_dirty = dirty_reg[s3_set*Ways+:Ways];
  wire [    Ways-1:0] s3_pinned = pinned_reg[s3_set*Ways+:Ways];
  wire [    Ways-1:0] s3_recent = recent_reg[s3_set*Ways+:Ways];
  wire [    WayW-1:0] way = s3_way_reg;

  wire [PayloadW-1:0] s3_payload;
  wire [PayloadW-1:0] s3_raw_payload;
  wire                s3_any_error;
  wire                s3_single_error;
  wire                s3_double_error;

  hic_entry_dec u_dec (
      .entry       (data_rdata),
      .payload     (s3_payload),
      .raw_payload (s3_raw_payload),
      .any_error   (s3_any_error),
      .single_error(s3_single_error),
      .double_error(s3_double_error)
  );

  // handler and write-back views of this set
  reg [    Ways-1:0] s3_pending;
  reg [    Ways-1:0] s3_in_buffer;
  reg                merge_hit;
  reg [HandlerW-1:0] merge_handler;

  always @(*) begin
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

  always @(*) begin
    s3_in_buffer = {Ways{1'b0}};
    for (buffer = 0; buffer < Buffers; buffer = buffer + 1) begin
      if (s_wbuf_active[buffer] &&
          (s_wbuf_page[buffer*PageW+:`HIC_MC_BANK_W] == BankId) &&
          (s_wbuf_page[buffer*PageW+2+:SetW] == s3_set)) begin
        s3_in_buffer[s_wbuf_way[buffer*WayW+:WayW]] = 1'b1;
      end
    end
  end

  wire is_lookup = (s3_op_reg == OpLookup);
  wire is_fill = (s3_op_reg == OpFill);
  wire normal = is_lookup && (s3_kind_reg == `HIC_LK_OK);
  wire hit_now = s3_hit_reg && s3_valid[way];
  wire clean_data = fwd_hit || !s3_any_error;
  wire [PayloadW-1:0] good_payload = fwd_hit ? fwd_payload : s3_payload;
  // Nothing of a broken entry can be trusted, so only the error state is kept.
  wire [PayloadW-1:0] raw_error_payload = {{(PayloadW - `HIC_STATE_W) {1'b0}}, ErrorState};
  wire broken = !fwd_hit && s3_double_error;
  wire repairable = !fwd_hit && s3_single_error;
  wire [Ways-1:0] s3_candidates = ~s3_pinned & ~s3_pending;
  wire victim_legal = s3_candidates[way] && !s3_in_buffer[way];
  wire can_mark = !s3_pinned[way] && !s3_in_buffer[way] && wq_room && s_wbuf_free_valid;

  // stage 3 outcome
  reg out_dispatch;
  reg [`HIC_LK_W-1:0] out_kind;
  reg out_park;
  reg [1:0] out_park_mode;
  reg [HandlerW-1:0] out_park_handler;
  reg out_alloc;
  reg out_wb;
  reg out_wb_pinned;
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

  always @(*) begin
    out_dispatch     = 1'b0;
    out_kind         = `HIC_LK_OK;
    out_park         = 1'b0;
    out_park_mode    = ParkReady;
    out_park_handler = merge_handler;
    out_alloc        = 1'b0;
    out_wb           = 1'b0;
    out_wb_pinned    = 1'b0;
    out_wb_payload   = good_payload;
    out_wq_push      = 1'b0;
    out_wq_payload   = good_payload;
    out_invalidate   = 1'b0;
    out_pin          = 1'b0;
    out_touch        = 1'b0;
    out_corr         = 1'b0;
    out_uncorr       = 1'b0;
    out_err          = 1'b0;
    out_err_code     = `HIC_EC_META_UNC;

    if (is_lookup && !normal) begin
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
      end else begin
        // A dirty copy cannot be refetched, so the page answers as broken
        // and the entry turns into a pinned error entry when room allows.
        out_dispatch = 1'b1;
        out_kind     = `HIC_LK_UNCORR;
        if (can_mark) begin
          out_wq_push    = 1'b1;
          out_wq_payload = raw_error_payload;
          out_wb         = 1'b1;
          out_wb_pinned  = 1'b1;
          out_wb_payload = raw_error_payload;
          out_pin        = 1'b1;
          out_uncorr     = 1'b1;
          out_err        = 1'b1;
        end
      end
    end else if (normal) begin
      if (merge_hit) begin
        out_park      = 1'b1;
        out_park_mode = ParkWait;
      end else if (&s3_pinned) begin
        out_dispatch = 1'b1;
        out_kind     = `HIC_LK_PINNED;
        out_err      = 1'b1;
        out_err_code = `HIC_EC_PINNED;
      end else if (s3_candidates == {Ways{1'b0}}) begin
        out_park      = 1'b1;
        out_park_mode = ParkRetry;
      end else if (!victim_legal) begin
        out_park = 1'b1;
        out_park_mode = s3_in_buffer[way] ? ParkRetry : ParkReady;
      end else if (s3_valid[way] && s3_dirty[way]) begin
        // write the dirty victim back before it can be replaced
        out_park      = 1'b1;
        out_park_mode = ParkRetry;
        if (broken) begin
          if (can_mark) begin
            out_park_mode  = ParkReady;
            out_wq_push    = 1'b1;
            out_wq_payload = raw_error_payload;
            out_wb         = 1'b1;
            out_wb_pinned  = 1'b1;
            out_wb_payload = raw_error_payload;
            out_pin        = 1'b1;
            out_uncorr     = 1'b1;
            out_err        = 1'b1;
          end
        end else if (s_wbuf_free_valid) begin
          out_wb = 1'b1;
        end else begin
          out_park_mode = ParkReady;
        end
      end else if (s_handler_free_valid) begin
        out_park         = 1'b1;
        out_park_mode    = ParkWait;
        out_park_handler = s_handler_free;
        out_alloc        = 1'b1;
        out_invalidate   = 1'b1;
      end else begin
        out_park      = 1'b1;
        out_park_mode = ParkRetry;
      end
    end
  end

  assign dp_valid = out_dispatch;
  assign dp_tag = s3_tag_reg;
  assign dp_line = s3_line_reg;
  assign dp_kind = out_kind;
  assign dp_entry = fwd_hit ? fwd_payload : s3_raw_payload;

  assign m_park_valid = out_park;
  assign m_park_mode = out_park_mode;
  assign m_park_handler = out_park_handler;
  assign m_park_line = s3_line_reg;
  assign m_park_tag = s3_tag_reg;

  assign m_alloc_valid = out_alloc;
  assign m_alloc_page = s3_page;
  assign m_alloc_way = way;
  assign m_release_valid = is_fill;
  assign m_release_handler = s3_handler_reg;

  assign m_wb_valid = out_wb;
  assign m_wb_page = s3_victim_page;
  assign m_wb_way = way;
  assign m_wb_payload = out_wb_payload;
  assign m_wb_pinned = out_wb_pinned;

  assign m_hit = s3_first_reg && normal && hit_now;
  assign m_miss = s3_first_reg && normal && !hit_now;
  assign m_corr = out_corr;
  assign m_uncorr = out_uncorr;
  assign m_err_valid = out_err;
  assign m_err_rec = {
    out_err_code,
    {`HIC_ID_W{1'b0}},
    s3_tag_reg[`HIC_TAG_PORT],
    s3_tag_reg[`HIC_TAG_WRITE],
    `HIC_RESP_SLVERR,
    s3_line_reg,
    {`HIC_LINE_IN_PAGE_W{1'b0}},
    23'd0,
    out_err_code == `HIC_EC_META_UNC
  };

  // --------------------------------------------------------------------------
  // Write queue
  // --------------------------------------------------------------------------
  hic_mcache_wq u_wq (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_push_valid   (out_wq_push),
      .s_push_set     (s3_set),
      .s_push_way     (way),
      .s_push_payload (out_wq_payload),
      .s_pin_valid    (s_pin_valid),
      .s_pin_set      (s_pin_set),
      .s_pin_way      (s_pin_way),
      .s_pin_payload  (s_pin_payload),
      .s_pin_ready    (s_pin_ready),
      .m_room         (wq_room),
      .m_head_valid   (wq_head_valid),
      .m_head_set     (wq_head_set),
      .m_head_way     (wq_head_way),
      .m_head_codeword(wq_codeword),
      .s_issue        (wq_issue),
      .s_pop          (wq_pop),
      .s_lookup_set   (s3_set),
      .s_lookup_way   (way),
      .m_fwd_hit      (fwd_hit),
      .m_fwd_payload  (fwd_payload),
      .m_busy         (wq_busy)
  );

  // --------------------------------------------------------------------------
  // Way state update
  // --------------------------------------------------------------------------
  // A completed write-back is applied before the stage 3 update, so a pin
  // made by stage 3 in the same cycle wins.
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg  <= {(Sets * Ways) {1'b0}};
      dirty_reg  <= {(Sets * Ways) {1'b0}};
      pinned_reg <= {(Sets * Ways) {1'b0}};
      recent_reg <= {(Sets * Ways) {1'b0}};
    end else begin
      if (s_clean_valid) begin
        dirty_reg[{s_clean_set, s_clean_way}]  <= 1'b0;
        pinned_reg[{s_clean_set, s_clean_way}] <= 1'b0;
      end
      if (s_pin_ready) begin
        pinned_reg[{s_pin_set, s_pin_way}] <= 1'b1;
      end
      if (out_invalidate) begin
        valid_reg[{s3_set, way}] <= 1'b0;
      end
      if (out_pin) begin
        pinned_reg[{s3_set, way}] <= 1'b1;
      end
      if (is_fill) begin
        valid_reg[{s3_set, way}]  <= 1'b1;
        dirty_reg[{s3_set, way}]  <= s3_dirty_reg;
        pinned_reg[{s3_set, way}] <= 1'b0;
      end
      if (out_touch || is_fill) begin
        recent_reg[s3_set*Ways+:Ways] <= touch(s3_recent, way);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------
  assign m_busy           = (s2_op_reg != OpNone) || (s3_op_reg != OpNone) || wq_busy;
  assign m_hit_ways       = (s2_op_reg == OpLookup) ? s2_hit_ways : {Ways{1'b0}};
  assign m_fill_in_s2     = tag_write;
  assign m_lookup_admit   = (s1_op == OpLookup);
  assign m_fill_overwrite = is_fill && s3_valid[way];

  // --------------------------------------------------------------------------
  // Functions
  // --------------------------------------------------------------------------
  function automatic [WayW-1:0] way_index;
    input [Ways-1:0] ways;
    integer position;
    begin
      way_index = {WayW{1'b0}};
      for (position = Ways - 1; position >= 0; position = position - 1) begin
        if (ways[position]) way_index = position[WayW-1:0];
      end
    end
  endfunction

  // An invalid way goes first, then a clean way not recently used, so a
  // replacement rarely waits for a write-back.
  function automatic [WayW-1:0] choose_victim;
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
        choose_victim = way_index(empty);
      end else if (|clean_old) begin
        choose_victim = way_index(clean_old);
      end else if (|clean) begin
        choose_victim = way_index(clean);
      end else if (|old) begin
        choose_victim = way_index(old);
      end else begin
        choose_victim = way_index(candidates);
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
