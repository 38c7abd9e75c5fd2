// ============================================================================
// hic_mcache.v : metadata cache, four banks with shared miss handling
// ============================================================================

`include "hic_defs.vh"

module hic_mcache #(
    parameter integer PARK_DEPTH = 32,
    parameter integer SETS       = `HIC_MC_SETS,
    parameter integer MSHRS      = `HIC_MC_MSHRS,
    parameter integer WBUF       = `HIC_MC_WBUF,
    parameter integer CTX_W      = `HIC_CTX_W
) (
    input wire clk,
    input wire rst_n,

    // lookup requests
    input  wire [              3:0] lq_valid,
    output wire [              3:0] lq_ready,
    input  wire [4*`HIC_LINE_W-1:0] lq_line,
    input  wire [ 4*`HIC_TAG_W-1:0] lq_tag,
    input  wire [              3:0] lq_full,

    // replays of held requests
    input  wire [            `HIC_MC_BANKS-1:0] lr_valid,
    output wire [            `HIC_MC_BANKS-1:0] lr_ready,
    input  wire [`HIC_MC_BANKS*`HIC_LINE_W-1:0] lr_line,
    input  wire [ `HIC_MC_BANKS*`HIC_TAG_W-1:0] lr_tag,
    input  wire [            `HIC_MC_BANKS-1:0] lr_full,

    // migration operations
    input  wire [               `HIC_MC_BANKS-1:0] mo_valid,
    output wire [               `HIC_MC_BANKS-1:0] mo_ready,
    input  wire [     `HIC_MC_BANKS*`HIC_OP_W-1:0] mo_code,
    input  wire [   `HIC_MC_BANKS*`HIC_PAGE_W-1:0] mo_page,
    input  wire [         `HIC_MC_BANKS*CTX_W-1:0] mo_ctx,
    input  wire [     `HIC_MC_BANKS*`HIC_MK_W-1:0] mo_kind,
    input  wire [`HIC_MC_BANKS*`HIC_PAYLOAD_W-1:0] mo_entry,

    // heat updates
    input  wire [            `HIC_MC_BANKS-1:0] ho_valid,
    output wire [            `HIC_MC_BANKS-1:0] ho_ready,
    input  wire [`HIC_MC_BANKS*`HIC_PAGE_W-1:0] ho_page,

    // lock compare stage
    output wire [                    `HIC_MC_BANKS-1:0] cq_valid,
    output wire [        `HIC_MC_BANKS*`HIC_PAGE_W-1:0] cq_page,
    output wire [`HIC_MC_BANKS*`HIC_LINE_IN_PAGE_W-1:0] cq_line,
    output wire [         `HIC_MC_BANKS*`HIC_TAG_W-1:0] cq_tag,

    // dispatch
    output wire [               `HIC_MC_BANKS-1:0] dp_valid,
    output wire [    `HIC_MC_BANKS*`HIC_TAG_W-1:0] dp_tag,
    output wire [   `HIC_MC_BANKS*`HIC_LINE_W-1:0] dp_line,
    output wire [     `HIC_MC_BANKS*`HIC_LK_W-1:0] dp_kind,
    output wire [`HIC_MC_BANKS*`HIC_PAYLOAD_W-1:0] dp_entry,
    output wire [     `HIC_MC_BANKS*`HIC_OP_W-1:0] dp_op,
    output wire [         `HIC_MC_BANKS*CTX_W-1:0] dp_ctx,
    output wire [     `HIC_MC_BANKS*`HIC_MK_W-1:0] dp_mkind,
    output wire [`HIC_MC_BANKS*`HIC_PAYLOAD_W-1:0] dp_new,
    output wire [               `HIC_MC_BANKS-1:0] dp_miss,
    output wire [               `HIC_MC_BANKS-1:0] dp_full,
    input  wire [               `HIC_MC_BANKS-1:0] dp_ready,

    // entry writes of the lock table
    input wire [               `HIC_MC_BANKS-1:0] dw_valid,
    input wire [`HIC_MC_BANKS*`HIC_PAYLOAD_W-1:0] dw_entry,

    // fill events and ways made clean by a write-back
    output wire [            `HIC_MC_BANKS-1:0] fe_valid,
    output wire [`HIC_MC_BANKS*`HIC_PAGE_W-1:0] fe_page,
    output wire [            `HIC_MC_BANKS-1:0] wf_valid,

    // range commands
    input  wire                   mc_cmd_valid,
    output wire                   mc_cmd_ready,
    input  wire                   mc_cmd_flush,
    input  wire [`HIC_PAGE_W-1:0] mc_cmd_page,
    input  wire [`HIC_PAGE_W-1:0] mc_cmd_count,
    output wire                   mc_cmd_done,
    output wire [            1:0] mc_cmd_status,
    output wire [`HIC_PAGE_W-1:0] mc_cmd_result,

    // metadata requests
    output wire                   mr_valid,
    input  wire                   mr_ready,
    output wire [`HIC_LINE_W-1:0] mr_addr,
    output wire [`HIC_DSRC_W-1:0] mr_src,
    output wire                   mw_valid,
    input  wire                   mw_ready,
    output wire [`HIC_LINE_W-1:0] mw_addr,
    output wire [`HIC_DSRC_W-1:0] mw_src,
    output wire [`HIC_DATA_W-1:0] mw_data,
    output wire [`HIC_STRB_W-1:0] mw_strb,

    // metadata responses
    input wire                   mrr_valid,
    input wire [`HIC_DSRC_W-1:0] mrr_src,
    input wire [`HIC_DATA_W-1:0] mrr_data,
    input wire [            1:0] mrr_resp,
    input wire                   mbr_valid,
    input wire [`HIC_DSRC_W-1:0] mbr_src,
    input wire [            1:0] mbr_resp,

    // configuration
    input wire [`HIC_PAGE_W-1:0] cfg_tt_base,

    // errors and events
    output wire                  err_valid,
    output wire [`HIC_ERR_W-1:0] err_rec,
    output wire                  err_host,
    output wire                  err_drop,
    output wire [           2:0] ev_meta_hit,
    output wire [           2:0] ev_meta_miss,
    output wire                  ev_meta_wb,
    output wire                  ev_ecc_corr,
    output wire                  ev_ecc_uncorr,
    output wire                  mc_idle
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam integer Banks = `HIC_MC_BANKS;
  localparam integer Streams = 4;
  localparam integer LineW = `HIC_LINE_W;
  localparam integer TagW = `HIC_TAG_W;
  localparam integer PageW = `HIC_PAGE_W;
  localparam integer WayW = `HIC_MC_WAY_W;
  localparam integer SetW = $clog2(SETS);
  localparam integer PayloadW = `HIC_PAYLOAD_W;
  localparam integer EntryW = `HIC_ENTRY_W;
  localparam integer HandlerW = $clog2(MSHRS);
  localparam integer Handlers = MSHRS;
  localparam integer Buffers = WBUF;
  localparam integer ErrW = `HIC_ERR_W;
  localparam integer ErrCodeLsb = ErrW - 8;
  localparam integer CountW = $clog2(PARK_DEPTH + 1);
  localparam integer LineBankLsb = `HIC_LINE_IN_PAGE_W;
  localparam integer WalkSetW = `HIC_MC_SET_W;
  localparam integer Ways = `HIC_MC_WAYS;
  localparam integer CodeW = `HIC_OP_W;

  // Admission closes eight below the park depth. Up to four requests enter in
  // the last open cycle, so at most PARK_DEPTH - 4 requests are inside and
  // every bank finds its own free park slot in any cycle.
  localparam integer AdmitLimit = PARK_DEPTH - 2 * Banks;

  // A written fill is protected for at least one age period.
  localparam integer AgeW = 10;


  // --------------------------------------------------------------------------
  // Interconnect
  // --------------------------------------------------------------------------
  wire [Banks*Streams-1:0] bank_lq_valid;
  wire [Banks*Streams-1:0] bank_lq_grant;

  wire [Banks-1:0] rp_valid;
  wire [Banks*LineW-1:0] rp_line;
  wire [Banks*TagW-1:0] rp_tag;
  wire [Banks*`HIC_LK_W-1:0] rp_kind;
  wire [Banks-1:0] rp_full;
  wire [Banks-1:0] rp_grant;

  wire [Banks-1:0] bank_lr_valid;

  wire [Banks-1:0] step_valid;
  wire [Banks*CodeW-1:0] step_code;
  wire [Banks*LineW-1:0] step_line;
  wire [Banks*WayW-1:0] step_way;
  wire [Banks-1:0] step_grant;
  wire [Banks*WalkSetW-1:0] walk_set;
  wire [Banks*Ways-1:0] walk_valid;
  wire [Banks*Ways-1:0] walk_dirty;
  wire [Banks*Ways-1:0] walk_pinned;
  wire [Banks-1:0] bank_command_busy;
  wire [Banks-1:0] bank_command_error;
  wire wbuf_command_busy;
  wire wbuf_command_ok;
  wire wbuf_command_fail;
  wire command_busy;

  wire [Banks-1:0] bank_fe_valid;
  wire [Banks*PageW-1:0] bank_fe_page;
  wire [Banks-1:0] bank_host_dispatch;

  wire [Banks-1:0] fill_valid;
  wire [HandlerW-1:0] fill_handler;
  wire [PageW-1:0] fill_page;
  wire [WayW-1:0] fill_way;
  wire fill_dirty;
  wire fill_cancel;
  wire [Banks-1:0] fill_grant;
  wire [EntryW-1:0] fill_data;

  wire [Banks-1:0] pin_valid;
  wire [SetW-1:0] pin_set;
  wire [WayW-1:0] pin_way;
  wire [PayloadW-1:0] pin_payload;
  wire [Banks-1:0] pin_ready;

  wire [Banks-1:0] victim_done_valid;
  wire [Banks-1:0] clean_valid;
  wire [SetW-1:0] clean_set;
  wire [WayW-1:0] clean_way;

  wire [Handlers-1:0] handler_active;
  wire [Handlers*PageW-1:0] handler_page;
  wire [Handlers*WayW-1:0] handler_way;
  wire [Banks-1:0] handler_free_valid;
  wire [Banks*HandlerW-1:0] handler_free;

  wire [Buffers-1:0] wbuf_active;
  wire [Buffers-1:0] wbuf_has_way;
  wire [Buffers-1:0] wbuf_pinned;
  wire [Buffers*PageW-1:0] wbuf_page;
  wire [Buffers*WayW-1:0] wbuf_way;
  wire wbuf_free_valid;

  wire [Banks-1:0] park_valid;
  wire [2*Banks-1:0] park_mode;
  wire [Banks*HandlerW-1:0] park_handler;
  wire [Banks*LineW-1:0] park_line;
  wire [Banks*TagW-1:0] park_tag;
  wire [Banks-1:0] park_full;
  // status for the bound checker
  wire [Banks-1:0] park_slot_valid;
  wire [PARK_DEPTH-1:0] park_occupied;
  wire [PARK_DEPTH-1:0] park_waiting;

  wire [Banks-1:0] alloc_valid;
  wire [Banks*PageW-1:0] alloc_page;
  wire [Banks*WayW-1:0] alloc_way;
  wire [Banks-1:0] alloc_wait;
  wire [Banks-1:0] release_valid;
  wire [Banks*HandlerW-1:0] release_handler;

  wire [Banks-1:0] wb_valid;
  wire [Banks*PageW-1:0] wb_page;
  wire [Banks*WayW-1:0] wb_way;
  wire [Banks*PayloadW-1:0] wb_payload;
  wire [Banks-1:0] wb_pinned;
  wire [Banks-1:0] wb_command;
  wire [Banks-1:0] wb_no_way;
  wire [Banks-1:0] rewrite_valid;
  wire [Banks*SetW-1:0] rewrite_set;
  wire [Banks*WayW-1:0] rewrite_way;

  wire [Banks-1:0] bank_hit;
  wire [Banks-1:0] bank_miss;
  wire [Banks-1:0] bank_corr;
  wire [Banks-1:0] bank_uncorr;
  wire [Banks-1:0] bank_err_valid;
  wire [Banks*ErrW-1:0] bank_err_rec;
  wire [Banks-1:0] bank_err_host;
  wire [Banks-1:0] bank_busy;
  // status for the bound checker
  wire [Banks*`HIC_MC_WAYS-1:0] bank_hit_ways;
  wire [Banks-1:0] bank_fill_in_s2;
  wire [Banks-1:0] bank_lookup_admit;
  wire [Banks-1:0] bank_fill_overwrite;

  wire [Banks-1:0] bank_dp_valid;
  wire mshr_mr_valid;
  wire wbuf_mw_valid;

  wire error_release_valid;
  wire [HandlerW-1:0] error_release_handler;
  wire [`HIC_LK_W-1:0] error_release_kind;

  wire mshr_corr;
  wire mshr_uncorr;
  wire mshr_err_valid;
  wire [ErrW-1:0] mshr_err_rec;
  wire mshr_busy;

  wire wbuf_wake;
  wire wbuf_err_valid;
  wire [ErrW-1:0] wbuf_err_rec;
  wire wbuf_busy;

  wire wake;
  wire wbuf_stuck;
  wire age_tick;
  wire [Banks-1:0] bank_fresh_used;
  // status for the bound checker
  wire [Banks-1:0] bank_fresh_held;

  // --------------------------------------------------------------------------
  // Input crossbar
  // --------------------------------------------------------------------------
  reg [CountW-1:0] inside_reg;
  wire admit_open = inside_reg <= AdmitLimit[CountW-1:0];

  genvar bank_index;
  genvar stream_index;
  generate
    for (bank_index = 0; bank_index < Banks; bank_index = bank_index + 1) begin : g_route
      for (
          stream_index = 0; stream_index < Streams; stream_index = stream_index + 1
      ) begin : g_stream
        assign bank_lq_valid[bank_index*Streams+stream_index] = lq_valid[stream_index] &&
            admit_open &&
            (lq_line[stream_index*LineW+LineBankLsb+:`HIC_MC_BANK_W] ==
             bank_index[`HIC_MC_BANK_W-1:0]);
      end
    end
    for (bank_index = 0; bank_index < Banks; bank_index = bank_index + 1) begin : g_replay
      assign bank_lr_valid[bank_index] = lr_valid[bank_index] && admit_open;
    end
    for (stream_index = 0; stream_index < Streams; stream_index = stream_index + 1) begin : g_ready
      assign lq_ready[stream_index] = bank_lq_grant[0*Streams+stream_index] ||
          bank_lq_grant[1*Streams+stream_index] || bank_lq_grant[2*Streams+stream_index] ||
          bank_lq_grant[3*Streams+stream_index];
    end
  endgenerate

  // host requests inside the cache, operations never park
  reg [3:0] accepted;
  reg [3:0] dispatched;

  always @(*) begin : stream_counts
    integer stream;
    integer lane;
    accepted   = 4'd0;
    dispatched = 4'd0;
    for (stream = 0; stream < Streams; stream = stream + 1) begin
      accepted = accepted + {3'b000, lq_valid[stream] && lq_ready[stream]};
    end
    for (lane = 0; lane < Banks; lane = lane + 1) begin
      accepted   = accepted + {3'b000, lr_valid[lane] && lr_ready[lane]};
      dispatched = dispatched + {3'b000, bank_host_dispatch[lane]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      inside_reg <= {CountW{1'b0}};
    end else begin
      inside_reg <= inside_reg + {{(CountW - 4) {1'b0}}, accepted} -
          {{(CountW - 4) {1'b0}}, dispatched};
    end
  end

  // write-back allocation turn
  reg [`HIC_MC_BANK_W-1:0] wbuf_turn_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wbuf_turn_reg <= {`HIC_MC_BANK_W{1'b0}};
    end else begin
      wbuf_turn_reg <= wbuf_turn_reg + 1'b1;
    end
  end

  // fill protection age tick
  reg [AgeW-1:0] age_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      age_reg <= {AgeW{1'b0}};
    end else begin
      age_reg <= age_reg + 1'b1;
    end
  end

  assign age_tick = (age_reg == {AgeW{1'b1}});
  assign wbuf_stuck = &(wbuf_active & wbuf_pinned);

  // --------------------------------------------------------------------------
  // Banks
  // --------------------------------------------------------------------------
  generate
    for (bank_index = 0; bank_index < Banks; bank_index = bank_index + 1) begin : g_bank
      hic_mcache_bank #(
          .BANK (bank_index),
          .SETS (SETS),
          .MSHRS(MSHRS),
          .WBUF (WBUF),
          .CTX_W(CTX_W)
      ) u_bank (
          .clk                 (clk),
          .rst_n               (rst_n),
          .s_lq_valid          (bank_lq_valid[bank_index*Streams+:Streams]),
          .s_lq_line           (lq_line),
          .s_lq_tag            (lq_tag),
          .s_lq_full           (lq_full),
          .s_lq_grant          (bank_lq_grant[bank_index*Streams+:Streams]),
          .s_rp_valid          (rp_valid[bank_index]),
          .s_rp_line           (rp_line[bank_index*LineW+:LineW]),
          .s_rp_tag            (rp_tag[bank_index*TagW+:TagW]),
          .s_rp_kind           (rp_kind[bank_index*`HIC_LK_W+:`HIC_LK_W]),
          .s_rp_full           (rp_full[bank_index]),
          .s_rp_grant          (rp_grant[bank_index]),
          .s_lr_valid          (bank_lr_valid[bank_index]),
          .s_lr_line           (lr_line[bank_index*LineW+:LineW]),
          .s_lr_tag            (lr_tag[bank_index*TagW+:TagW]),
          .s_lr_full           (lr_full[bank_index]),
          .s_lr_grant          (lr_ready[bank_index]),
          .s_mo_valid          (mo_valid[bank_index]),
          .s_mo_code           (mo_code[bank_index*CodeW+:CodeW]),
          .s_mo_page           (mo_page[bank_index*PageW+:PageW]),
          .s_mo_ctx            (mo_ctx[bank_index*CTX_W+:CTX_W]),
          .s_mo_kind           (mo_kind[bank_index*`HIC_MK_W+:`HIC_MK_W]),
          .s_mo_entry          (mo_entry[bank_index*PayloadW+:PayloadW]),
          .s_mo_grant          (mo_ready[bank_index]),
          .s_ho_valid          (ho_valid[bank_index]),
          .s_ho_page           (ho_page[bank_index*PageW+:PageW]),
          .s_ho_grant          (ho_ready[bank_index]),
          .s_cmd_valid         (step_valid[bank_index]),
          .s_cmd_code          (step_code[bank_index*CodeW+:CodeW]),
          .s_cmd_line          (step_line[bank_index*LineW+:LineW]),
          .s_cmd_way           (step_way[bank_index*WayW+:WayW]),
          .s_cmd_grant         (step_grant[bank_index]),
          .s_walk_set          (walk_set[bank_index*WalkSetW+:WalkSetW]),
          .m_walk_valid        (walk_valid[bank_index*Ways+:Ways]),
          .m_walk_dirty        (walk_dirty[bank_index*Ways+:Ways]),
          .m_walk_pinned       (walk_pinned[bank_index*Ways+:Ways]),
          .s_fill_valid        (fill_valid[bank_index]),
          .s_fill_handler      (fill_handler),
          .s_fill_page         (fill_page),
          .s_fill_way          (fill_way),
          .s_fill_dirty        (fill_dirty),
          .s_fill_cancel       (fill_cancel),
          .s_fill_grant        (fill_grant[bank_index]),
          .s_fill_data         (fill_data),
          .s_pin_valid         (pin_valid[bank_index]),
          .s_pin_set           (pin_set),
          .s_pin_way           (pin_way),
          .s_pin_payload       (pin_payload),
          .s_pin_ready         (pin_ready[bank_index]),
          .s_clean_valid       (clean_valid[bank_index]),
          .s_clean_set         (clean_set),
          .s_clean_way         (clean_way),
          .s_handler_active    (handler_active),
          .s_handler_page      (handler_page),
          .s_handler_way       (handler_way),
          .s_handler_free_valid(handler_free_valid[bank_index]),
          .s_handler_free      (handler_free[bank_index*HandlerW+:HandlerW]),
          .s_wbuf_active       (wbuf_active),
          .s_wbuf_has_way      (wbuf_has_way),
          .s_wbuf_pinned       (wbuf_pinned),
          .s_wbuf_page         (wbuf_page),
          .s_wbuf_way          (wbuf_way),
          .s_wbuf_free_valid   (wbuf_free_valid && (wbuf_turn_reg == bank_index)),
          .s_wbuf_stuck        (wbuf_stuck),
          .s_wake              (wake),
          .s_age_tick          (age_tick),
          .cq_valid            (cq_valid[bank_index]),
          .cq_page             (cq_page[bank_index*PageW+:PageW]),
          .cq_line             (cq_line[bank_index*`HIC_LINE_IN_PAGE_W+:`HIC_LINE_IN_PAGE_W]),
          .cq_tag              (cq_tag[bank_index*TagW+:TagW]),
          .dp_valid            (bank_dp_valid[bank_index]),
          .dp_tag              (dp_tag[bank_index*TagW+:TagW]),
          .dp_line             (dp_line[bank_index*LineW+:LineW]),
          .dp_kind             (dp_kind[bank_index*`HIC_LK_W+:`HIC_LK_W]),
          .dp_entry            (dp_entry[bank_index*PayloadW+:PayloadW]),
          .dp_op               (dp_op[bank_index*CodeW+:CodeW]),
          .dp_ctx              (dp_ctx[bank_index*CTX_W+:CTX_W]),
          .dp_mkind            (dp_mkind[bank_index*`HIC_MK_W+:`HIC_MK_W]),
          .dp_new              (dp_new[bank_index*PayloadW+:PayloadW]),
          .dp_miss             (dp_miss[bank_index]),
          .dp_full             (dp_full[bank_index]),
          .dp_ready            (dp_ready[bank_index]),
          .dw_valid            (dw_valid[bank_index]),
          .dw_entry            (dw_entry[bank_index*PayloadW+:PayloadW]),
          .m_fe_valid          (bank_fe_valid[bank_index]),
          .m_fe_page           (bank_fe_page[bank_index*PageW+:PageW]),
          .m_park_valid        (park_valid[bank_index]),
          .m_park_mode         (park_mode[bank_index*2+:2]),
          .m_park_handler      (park_handler[bank_index*HandlerW+:HandlerW]),
          .m_park_line         (park_line[bank_index*LineW+:LineW]),
          .m_park_tag          (park_tag[bank_index*TagW+:TagW]),
          .m_park_full         (park_full[bank_index]),
          .m_alloc_valid       (alloc_valid[bank_index]),
          .m_alloc_page        (alloc_page[bank_index*PageW+:PageW]),
          .m_alloc_way         (alloc_way[bank_index*WayW+:WayW]),
          .m_alloc_wait        (alloc_wait[bank_index]),
          .m_release_valid     (release_valid[bank_index]),
          .m_release_handler   (release_handler[bank_index*HandlerW+:HandlerW]),
          .m_wb_valid          (wb_valid[bank_index]),
          .m_wb_page           (wb_page[bank_index*PageW+:PageW]),
          .m_wb_way            (wb_way[bank_index*WayW+:WayW]),
          .m_wb_payload        (wb_payload[bank_index*PayloadW+:PayloadW]),
          .m_wb_pinned         (wb_pinned[bank_index]),
          .m_wb_command        (wb_command[bank_index]),
          .m_wb_no_way         (wb_no_way[bank_index]),
          .m_rewrite_valid     (rewrite_valid[bank_index]),
          .m_rewrite_set       (rewrite_set[bank_index*SetW+:SetW]),
          .m_rewrite_way       (rewrite_way[bank_index*WayW+:WayW]),
          .m_hit               (bank_hit[bank_index]),
          .m_miss              (bank_miss[bank_index]),
          .m_corr              (bank_corr[bank_index]),
          .m_uncorr            (bank_uncorr[bank_index]),
          .m_err_valid         (bank_err_valid[bank_index]),
          .m_err_rec           (bank_err_rec[bank_index*ErrW+:ErrW]),
          .m_err_host          (bank_err_host[bank_index]),
          .m_host_dispatch     (bank_host_dispatch[bank_index]),
          .m_command_busy      (bank_command_busy[bank_index]),
          .m_command_error     (bank_command_error[bank_index]),
          .m_fresh_used        (bank_fresh_used[bank_index]),
          .m_busy              (bank_busy[bank_index]),
          .m_hit_ways          (bank_hit_ways[bank_index*`HIC_MC_WAYS+:`HIC_MC_WAYS]),
          .m_fill_in_s2        (bank_fill_in_s2[bank_index]),
          .m_lookup_admit      (bank_lookup_admit[bank_index]),
          .m_fill_overwrite    (bank_fill_overwrite[bank_index]),
          .m_fresh_held        (bank_fresh_held[bank_index])
      );
    end
  endgenerate

  // --------------------------------------------------------------------------
  // Park buffer
  // --------------------------------------------------------------------------

  // at most one fill reaches stage 3 in a cycle
  reg [HandlerW-1:0] released_handler;

  always @(*) begin : release_pick
    integer lane;
    released_handler = {HandlerW{1'b0}};
    for (lane = 0; lane < Banks; lane = lane + 1) begin
      if (release_valid[lane]) released_handler = release_handler[lane*HandlerW+:HandlerW];
    end
  end

  // A retry waits on a fill, a failed fill, a write-back buffer entry or a
  // protected fill, and each of them ends with one of these events.
  assign wake = wbuf_wake || (|release_valid) || error_release_valid || (|bank_fresh_used) ||
      age_tick;

  hic_mcache_park #(
      .DEPTH(PARK_DEPTH),
      .MSHRS(MSHRS)
  ) u_park (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .m_slot_valid           (park_slot_valid),
      .s_park_valid           (park_valid),
      .s_park_mode            (park_mode),
      .s_park_handler         (park_handler),
      .s_park_line            (park_line),
      .s_park_tag             (park_tag),
      .s_park_full            (park_full),
      .s_fill_release_valid   (|release_valid),
      .s_fill_release_handler (released_handler),
      .s_error_release_valid  (error_release_valid),
      .s_error_release_handler(error_release_handler),
      .s_error_release_kind   (error_release_kind),
      .s_wake                 (wake),
      .m_rp_valid             (rp_valid),
      .m_rp_line              (rp_line),
      .m_rp_tag               (rp_tag),
      .m_rp_kind              (rp_kind),
      .m_rp_full              (rp_full),
      .s_rp_grant             (rp_grant),
      .m_occupied             (park_occupied),
      .m_waiting              (park_waiting)
  );


  // --------------------------------------------------------------------------
  // Miss handlers
  // --------------------------------------------------------------------------
  hic_mcache_mshr #(
      .SETS (SETS),
      .MSHRS(MSHRS)
  ) u_mshr (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .cfg_tt_base            (cfg_tt_base),
      .m_free_valid           (handler_free_valid),
      .m_free_handler         (handler_free),
      .s_alloc_valid          (alloc_valid),
      .s_alloc_page           (alloc_page),
      .s_alloc_way            (alloc_way),
      .s_alloc_wait           (alloc_wait),
      .s_victim_done_valid    (victim_done_valid),
      .s_victim_done_set      (clean_set),
      .s_victim_done_way      (clean_way),
      .s_victim_pin_valid     (pin_valid & pin_ready),
      .s_victim_pin_set       (pin_set),
      .s_victim_pin_way       (pin_way),
      .s_release_valid        (release_valid),
      .s_release_handler      (release_handler),
      .m_active               (handler_active),
      .m_page                 (handler_page),
      .m_way                  (handler_way),
      .mr_valid               (mshr_mr_valid),
      .mr_ready               (mr_ready),
      .mr_addr                (mr_addr),
      .mr_src                 (mr_src),
      .mrr_valid              (mrr_valid),
      .mrr_src                (mrr_src),
      .mrr_data               (mrr_data),
      .mrr_resp               (mrr_resp),
      .m_fill_valid           (fill_valid),
      .m_fill_handler         (fill_handler),
      .m_fill_page            (fill_page),
      .m_fill_way             (fill_way),
      .m_fill_dirty           (fill_dirty),
      .m_fill_cancel          (fill_cancel),
      .s_fill_grant           (fill_grant),
      .m_fill_data            (fill_data),
      .m_error_release_valid  (error_release_valid),
      .m_error_release_handler(error_release_handler),
      .m_error_release_kind   (error_release_kind),
      .m_corr                 (mshr_corr),
      .m_uncorr               (mshr_uncorr),
      .m_err_valid            (mshr_err_valid),
      .m_err_rec              (mshr_err_rec),
      .m_busy                 (mshr_busy)
  );

  // --------------------------------------------------------------------------
  // Write-back buffer
  // --------------------------------------------------------------------------
  wire [PageW-1:0] wb_page_selected = wb_page[wbuf_turn_reg*PageW+:PageW];
  wire [WayW-1:0] wb_way_selected = wb_way[wbuf_turn_reg*WayW+:WayW];
  wire [PayloadW-1:0] wb_payload_selected = wb_payload[wbuf_turn_reg*PayloadW+:PayloadW];

  hic_mcache_wbuf #(
      .SETS(SETS),
      .WBUF(WBUF)
  ) u_wbuf (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_tt_base    (cfg_tt_base),
      .m_free_valid   (wbuf_free_valid),
      .s_alloc_valid  (wb_valid[wbuf_turn_reg]),
      .s_alloc_page   (wb_page_selected),
      .s_alloc_way    (wb_way_selected),
      .s_alloc_payload(wb_payload_selected),
      .s_alloc_pinned (wb_pinned[wbuf_turn_reg]),
      .s_alloc_command(wb_command[wbuf_turn_reg]),
      .s_alloc_no_way (wb_no_way[wbuf_turn_reg]),
      .s_rewrite_valid(rewrite_valid),
      .s_rewrite_set  (rewrite_set),
      .s_rewrite_way  (rewrite_way),
      .m_active       (wbuf_active),
      .m_has_way      (wbuf_has_way),
      .m_pinned       (wbuf_pinned),
      .m_page         (wbuf_page),
      .m_way          (wbuf_way),
      .mw_valid       (wbuf_mw_valid),
      .mw_ready       (mw_ready),
      .mw_addr        (mw_addr),
      .mw_src         (mw_src),
      .mw_data        (mw_data),
      .mw_strb        (mw_strb),
      .mbr_valid      (mbr_valid),
      .mbr_src        (mbr_src),
      .mbr_resp       (mbr_resp),
      .m_pin_valid    (pin_valid),
      .m_pin_set      (pin_set),
      .m_pin_way      (pin_way),
      .m_pin_payload  (pin_payload),
      .s_pin_ready    (pin_ready),
      .m_done_valid   (victim_done_valid),
      .m_clean_valid  (clean_valid),
      .m_clean_set    (clean_set),
      .m_clean_way    (clean_way),
      .m_wake         (wbuf_wake),
      .m_wb           (ev_meta_wb),
      .m_err_valid    (wbuf_err_valid),
      .m_err_rec      (wbuf_err_rec),
      .m_busy         (wbuf_busy),
      .m_command_busy (wbuf_command_busy),
      .m_command_ok   (wbuf_command_ok),
      .m_command_fail (wbuf_command_fail)
  );

  // --------------------------------------------------------------------------
  // Range commands
  // --------------------------------------------------------------------------
  hic_mcache_cmd u_cmd (
      .clk          (clk),
      .rst_n        (rst_n),
      .mc_cmd_valid (mc_cmd_valid),
      .mc_cmd_ready (mc_cmd_ready),
      .mc_cmd_flush (mc_cmd_flush),
      .mc_cmd_page  (mc_cmd_page),
      .mc_cmd_count (mc_cmd_count),
      .mc_cmd_done  (mc_cmd_done),
      .mc_cmd_status(mc_cmd_status),
      .mc_cmd_result(mc_cmd_result),
      .m_step_valid (step_valid),
      .m_step_code  (step_code),
      .m_step_line  (step_line),
      .m_step_way   (step_way),
      .s_step_grant (step_grant),
      .m_walk_set   (walk_set),
      .s_walk_valid (walk_valid),
      .s_walk_dirty (walk_dirty),
      .s_walk_pinned(walk_pinned),
      .s_bank_busy  (bank_command_busy),
      .s_bank_error (bank_command_error),
      .s_wbuf_busy  (wbuf_command_busy),
      .s_wbuf_ok    (wbuf_command_ok),
      .s_wbuf_fail  (wbuf_command_fail),
      .m_busy       (command_busy)
  );

  // --------------------------------------------------------------------------
  // Fill events
  // --------------------------------------------------------------------------
  // A failed fill also ends the wait of the operations that joined it. Its
  // event waits one cycle when a fill of the same bank is written, which
  // never happens twice in a row because a fill leaves a bubble.
  reg [Banks-1:0] failed_valid_reg;
  reg [PageW-1:0] failed_page_reg[0:Banks-1];
  wire [PageW-1:0] error_release_page = handler_page[error_release_handler*PageW+:PageW];

  always @(posedge clk) begin : failed_state
    integer lane;
    if (!rst_n) begin
      failed_valid_reg <= {Banks{1'b0}};
    end else begin
      for (lane = 0; lane < Banks; lane = lane + 1) begin
        if (error_release_valid &&
            (error_release_page[`HIC_MC_BANK_W-1:0] == lane[`HIC_MC_BANK_W-1:0])) begin
          failed_valid_reg[lane] <= 1'b1;
        end else if (!bank_fe_valid[lane]) begin
          failed_valid_reg[lane] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin : failed_page
    integer lane;
    for (lane = 0; lane < Banks; lane = lane + 1) begin
      if (error_release_valid &&
          (error_release_page[`HIC_MC_BANK_W-1:0] == lane[`HIC_MC_BANK_W-1:0])) begin
        failed_page_reg[lane] <= error_release_page;
      end
    end
  end

  genvar event_lane;
  generate
    for (event_lane = 0; event_lane < Banks; event_lane = event_lane + 1) begin : g_event
      assign fe_valid[event_lane] = bank_fe_valid[event_lane] || failed_valid_reg[event_lane];
      assign fe_page[event_lane*PageW+:PageW] = bank_fe_valid[event_lane] ?
          bank_fe_page[event_lane*PageW+:PageW] : failed_page_reg[event_lane];
    end
  endgenerate

  // A clean way is the only kind that leaves a pinned set, so a commit that
  // waits for a way of such a set is issued again on this event.
  reg [Banks-1:0] wf_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      wf_valid_reg <= {Banks{1'b0}};
    end else begin
      wf_valid_reg <= clean_valid;
    end
  end

  assign wf_valid = wf_valid_reg;

  // --------------------------------------------------------------------------
  // Error records
  // --------------------------------------------------------------------------
  wire [5:0] err_sources = {wbuf_err_valid, mshr_err_valid, bank_err_valid};
  wire [6*ErrW-1:0] err_records = {wbuf_err_rec, mshr_err_rec, bank_err_rec};
  // fill and write-back records never name a host line
  wire [5:0] err_hosts = {2'b00, bank_err_host};

  // The interrupt logic sees only the record passed on, so a record whose
  // code raises ERROR goes ahead of the others of its cycle.
  reg [5:0] err_urgent;
  reg [ErrW-1:0] err_pick;
  reg err_pick_host;
  reg [2:0] err_count;

  always @(*) begin : err_select
    integer lane;
    reg [7:0] code;
    for (lane = 0; lane < 6; lane = lane + 1) begin
      code = err_records[lane*ErrW+ErrCodeLsb+:8];
      err_urgent[lane] = err_sources[lane] && ((code == `HIC_EC_META_UNC) ||
          (code == `HIC_EC_META_FILL) || (code == `HIC_EC_META_WB));
    end
    err_pick      = {ErrW{1'b0}};
    err_pick_host = 1'b0;
    err_count     = 3'd0;
    for (lane = 5; lane >= 0; lane = lane - 1) begin
      if (err_urgent[lane] || (err_sources[lane] && !(|err_urgent))) begin
        err_pick      = err_records[lane*ErrW+:ErrW];
        err_pick_host = err_hosts[lane];
      end
    end
    for (lane = 0; lane < 6; lane = lane + 1) begin
      err_count = err_count + {2'b00, err_sources[lane]};
    end
  end

  // Records lost in one cycle are kept as a count and reported one pulse a
  // cycle, so the drop counter stays exact.
  localparam integer DropW = 8;

  reg err_valid_reg;
  reg [ErrW-1:0] err_rec_reg;
  reg err_host_reg;
  reg [DropW-1:0] drop_backlog_reg;
  reg err_drop_reg;

  wire [DropW-1:0] drop_new = (|err_sources) ? {{(DropW - 3) {1'b0}}, err_count - 3'd1} :
      {DropW{1'b0}};
  wire [DropW-1:0] drop_total = drop_backlog_reg + drop_new;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg    <= 1'b0;
      err_rec_reg      <= {ErrW{1'b0}};
      err_host_reg     <= 1'b0;
      drop_backlog_reg <= {DropW{1'b0}};
      err_drop_reg     <= 1'b0;
    end else begin
      err_valid_reg    <= |err_sources;
      err_rec_reg      <= err_pick;
      err_host_reg     <= err_pick_host;
      drop_backlog_reg <= drop_total - {{(DropW - 1) {1'b0}}, |drop_total};
      err_drop_reg     <= |drop_total;
    end
  end

  assign err_valid = err_valid_reg;
  assign err_rec   = err_rec_reg;
  assign err_host  = err_host_reg;
  assign err_drop  = err_drop_reg;

  // --------------------------------------------------------------------------
  // Event counts
  // --------------------------------------------------------------------------
  // ECC events can arrive from five places in one cycle, so they are summed
  // into a backlog that drains one per cycle onto the one-bit event lines.
  localparam integer BacklogW = 8;

  reg [2:0] hit_sum;
  reg [2:0] miss_sum;
  reg [2:0] corr_sum;
  reg [2:0] uncorr_sum;

  always @(*) begin : event_sums
    integer lane;
    hit_sum    = 3'd0;
    miss_sum   = 3'd0;
    corr_sum   = {2'b00, mshr_corr};
    uncorr_sum = {2'b00, mshr_uncorr};
    for (lane = 0; lane < Banks; lane = lane + 1) begin
      hit_sum    = hit_sum + {2'b00, bank_hit[lane]};
      miss_sum   = miss_sum + {2'b00, bank_miss[lane]};
      corr_sum   = corr_sum + {2'b00, bank_corr[lane]};
      uncorr_sum = uncorr_sum + {2'b00, bank_uncorr[lane]};
    end
  end

  reg [2:0] hit_reg;
  reg [2:0] miss_reg;
  reg [BacklogW-1:0] corr_backlog_reg;
  reg [BacklogW-1:0] uncorr_backlog_reg;

  wire [BacklogW-1:0] corr_total = corr_backlog_reg + {{(BacklogW - 3) {1'b0}}, corr_sum};
  wire [BacklogW-1:0] uncorr_total = uncorr_backlog_reg + {{(BacklogW - 3) {1'b0}}, uncorr_sum};

  always @(posedge clk) begin
    if (!rst_n) begin
      hit_reg            <= 3'd0;
      miss_reg           <= 3'd0;
      corr_backlog_reg   <= {BacklogW{1'b0}};
      uncorr_backlog_reg <= {BacklogW{1'b0}};
    end else begin
      hit_reg            <= hit_sum;
      miss_reg           <= miss_sum;
      corr_backlog_reg   <= corr_total - {{(BacklogW - 1) {1'b0}}, |corr_total};
      uncorr_backlog_reg <= uncorr_total - {{(BacklogW - 1) {1'b0}}, |uncorr_total};
    end
  end

  reg corr_pulse_reg;
  reg uncorr_pulse_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      corr_pulse_reg   <= 1'b0;
      uncorr_pulse_reg <= 1'b0;
    end else begin
      corr_pulse_reg   <= |corr_total;
      uncorr_pulse_reg <= |uncorr_total;
    end
  end

  assign ev_meta_hit = hit_reg;
  assign ev_meta_miss = miss_reg;
  assign ev_ecc_corr = corr_pulse_reg;
  assign ev_ecc_uncorr = uncorr_pulse_reg;

  // --------------------------------------------------------------------------
  // Request outputs
  // --------------------------------------------------------------------------
  // These valids are not gated by reset and can still be high in the first
  // cycle of reset. Every receiver takes the same reset at that edge.
  assign dp_valid = bank_dp_valid;
  assign mr_valid = mshr_mr_valid;
  assign mw_valid = wbuf_mw_valid;

  // --------------------------------------------------------------------------
  // Idle
  // --------------------------------------------------------------------------
  assign mc_idle = (inside_reg == {CountW{1'b0}}) && !mshr_busy && !wbuf_busy &&
      !(|bank_busy) && !(|park_occupied) && !command_busy &&
      !(|failed_valid_reg);

endmodule
