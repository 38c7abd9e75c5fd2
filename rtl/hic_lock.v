// ============================================================================
// hic_lock.v : page lock table and post-lookup dispatch
// ============================================================================

`include "hic_defs.vh"

module hic_lock #(
    parameter integer ERR_DROP_W = 3,
    parameter integer FAR_EN     = 1,
    parameter integer ENTRIES    = `HIC_LK_ENTRIES,
    parameter integer CTX_W      = $clog2(ENTRIES)
) (
    input wire clk,
    input wire rst_n,

    // compare stage of the bank pipelines
    input wire [                    `HIC_MC_BANKS-1:0] cq_valid,
    input wire [        `HIC_MC_BANKS*`HIC_PAGE_W-1:0] cq_page,
    input wire [         `HIC_MC_BANKS*`HIC_TAG_W-1:0] cq_tag,
    input wire [`HIC_MC_BANKS*`HIC_LINE_IN_PAGE_W-1:0] cq_line,

    // dispatch from the bank pipelines
    input  wire [               `HIC_MC_BANKS-1:0] dp_valid,
    input  wire [    `HIC_MC_BANKS*`HIC_TAG_W-1:0] dp_tag,
    input  wire [   `HIC_MC_BANKS*`HIC_LINE_W-1:0] dp_line,
    input  wire [     `HIC_MC_BANKS*`HIC_LK_W-1:0] dp_kind,
    input  wire [`HIC_MC_BANKS*`HIC_PAYLOAD_W-1:0] dp_entry,
    input  wire [     `HIC_MC_BANKS*`HIC_OP_W-1:0] dp_op,
    input  wire [         `HIC_MC_BANKS*CTX_W-1:0] dp_ctx,
    input  wire [     `HIC_MC_BANKS*`HIC_MK_W-1:0] dp_mkind,
    input  wire [`HIC_MC_BANKS*`HIC_PAYLOAD_W-1:0] dp_new,
    input  wire [               `HIC_MC_BANKS-1:0] dp_miss,
    input  wire [               `HIC_MC_BANKS-1:0] dp_full,
    output wire [               `HIC_MC_BANKS-1:0] dp_ready,

    // entry writes and replays into the bank pipelines
    output wire [               `HIC_MC_BANKS-1:0] dw_valid,
    output wire [`HIC_MC_BANKS*`HIC_PAYLOAD_W-1:0] dw_entry,
    output wire [               `HIC_MC_BANKS-1:0] lr_valid,
    input  wire [               `HIC_MC_BANKS-1:0] lr_ready,
    output wire [   `HIC_MC_BANKS*`HIC_LINE_W-1:0] lr_line,
    output wire [    `HIC_MC_BANKS*`HIC_TAG_W-1:0] lr_tag,
    output wire [               `HIC_MC_BANKS-1:0] lr_full,

    // operation results to hic_mig
    output wire [               `HIC_MC_BANKS-1:0] mres_valid,
    output wire [         `HIC_MC_BANKS*CTX_W-1:0] mres_ctx,
    output wire [     `HIC_MC_BANKS*`HIC_OP_W-1:0] mres_code,
    output wire [     `HIC_MC_BANKS*`HIC_OS_W-1:0] mres_status,
    output wire [`HIC_MC_BANKS*`HIC_PAYLOAD_W-1:0] mres_entry,

    // demand promotes
    input  wire                           fd_valid,
    input  wire [         `HIC_IDX_W-1:0] fd_frame,
    input  wire                           fd_free,
    output wire                           fd_pop,
    output wire                           ps_valid,
    output wire [              CTX_W-1:0] ps_ctx,
    output wire [          `HIC_MK_W-1:0] ps_kind,
    output wire [        `HIC_PAGE_W-1:0] ps_page,
    output wire [     `HIC_PAYLOAD_W-1:0] ps_entry,
    output wire [         `HIC_IDX_W-1:0] ps_frame,
    output wire                           ps_trig,
    output wire [         `HIC_TAG_W-1:0] ps_tag,
    output wire [`HIC_LINE_IN_PAGE_W-1:0] ps_line,
    input  wire                           demand_open,
    input  wire [            ENTRIES-1:0] ctx_active,

    // decompress-only reads
    output wire                           dj_valid,
    input  wire                           dj_ready,
    output wire [        `HIC_PAGE_W-1:0] dj_page,
    output wire [     `HIC_PAYLOAD_W-1:0] dj_entry,
    output wire [         `HIC_TAG_W-1:0] dj_tag,
    output wire [`HIC_LINE_IN_PAGE_W-1:0] dj_line,

    // copy line claims and writes
    input  wire                           lc_valid,
    output wire                           lc_ready,
    input  wire [              CTX_W-1:0] lc_ctx,
    input  wire [`HIC_LINE_IN_PAGE_W-1:0] lc_line,
    input  wire                           lc_redo,
    output wire                           lcr_valid,
    output wire [              CTX_W-1:0] lcr_ctx,
    output wire [`HIC_LINE_IN_PAGE_W-1:0] lcr_line,
    output wire                           lcr_go,
    input  wire                           ld_valid,
    input  wire [              CTX_W-1:0] ld_ctx,
    input  wire [`HIC_LINE_IN_PAGE_W-1:0] ld_line,
    input  wire                           ld_ok,

    // frame wanted by a demand promote
    output wire fd_want,

    // contexts that host requests are held on
    output wire [ENTRIES-1:0] ctx_waited,

    // grace periods, of every demand access and of those that reach a frame
    input  wire       gp_req,
    output wire [3:0] gp_count,
    input  wire       gp_frame_req,
    output wire [3:0] gp_frame_count,

    // heat samples
    output wire [            `HIC_MC_BANKS-1:0] hs_valid,
    output wire [`HIC_MC_BANKS*`HIC_PAGE_W-1:0] hs_page,

    // far pages made hot by a heat update
    output wire [            `HIC_MC_BANKS-1:0] hot_valid,
    output wire [`HIC_MC_BANKS*`HIC_PAGE_W-1:0] hot_page,

    // completions observed
    input wire                      fr_valid,
    input wire                      fr_ready,
    input wire [    `HIC_TAG_W-1:0] fr_tag,
    input wire [               1:0] rr_valid,
    input wire [ 2*`HIC_SLOT_W-1:0] rr_slot,
    input wire [               1:0] br_valid,
    input wire [2*`HIC_WSLOT_W-1:0] br_slot,
    input wire                      fb_valid,
    input wire [    `HIC_TAG_W-1:0] fb_tag,

    // demand queue to hic_arb
    output wire [            `HIC_MC_BANKS-1:0] dq_valid,
    output wire [            `HIC_MC_BANKS-1:0] dq_write,
    output wire [`HIC_MC_BANKS*`HIC_LINE_W-1:0] dq_addr,
    output wire [ `HIC_MC_BANKS*`HIC_TAG_W-1:0] dq_tag,
    input  wire [            `HIC_MC_BANKS-1:0] dq_ready,

    // demand far lines to hic_far
    output wire                   fh_valid,
    input  wire                   fh_ready,
    output wire                   fh_write,
    output wire [`HIC_LINE_W-1:0] fh_addr,
    output wire [`HIC_LINE_W-1:0] fh_line,
    output wire [ `HIC_TAG_W-1:0] fh_tag,

    // completions to hic_port
    output wire [           `HIC_MC_BANKS-1:0] pc_valid,
    output wire [`HIC_MC_BANKS*`HIC_TAG_W-1:0] pc_tag,
    output wire [         2*`HIC_MC_BANKS-1:0] pc_resp,
    output wire [           `HIC_MC_BANKS-1:0] pc_zero,

    // policy, ranges and configuration
    input wire [              3:0] pol_en,
    input wire [              7:0] pol_promote_th,
    input wire                     far_draining,
    input wire [             31:0] epoch,
    input wire [             31:0] cfg_alloc_timeout,
    input wire [              3:0] dis_valid,
    input wire [4*`HIC_PAGE_W-1:0] dis_first,
    input wire [4*`HIC_PAGE_W-1:0] dis_count,
    input wire                     ini_valid,
    input wire [  `HIC_PAGE_W-1:0] ini_first,
    input wire [  `HIC_PAGE_W-1:0] ini_count,
    input wire [  `HIC_PAGE_W-1:0] cfg_mgd_base,

    // error log lane and events
    output wire                    err_valid,
    output wire [  `HIC_ERR_W-1:0] err_rec,
    output wire [  ERR_DROP_W-1:0] err_drop,
    output wire [`HIC_MC_BANK_W:0] ev_zero_rd,
    output wire [`HIC_MC_BANK_W:0] ev_err_page
);

  localparam integer Lanes = `HIC_MC_BANKS;
  localparam integer CountW = `HIC_MC_BANK_W + 1;
  localparam integer Entries = ENTRIES;
  localparam integer CtxW = CTX_W;
  localparam integer LineW = `HIC_LINE_IN_PAGE_W;
  localparam integer KindW = `HIC_MK_W;
  localparam integer PageW = `HIC_PAGE_W;
  localparam integer StateW = 2;
  localparam integer Tags = 2 * (`HIC_RD_SLOTS + `HIC_WR_SLOTS);
  localparam integer IndexW = 8;
  localparam integer PortTags = `HIC_RD_SLOTS + `HIC_WR_SLOTS;
  localparam integer WriteTags = 2 * `HIC_WR_SLOTS;
  localparam integer WTagW = `HIC_WSLOT_W + 1;
  localparam integer Ranges = 4;
  localparam integer FarAddrW = Lanes * `HIC_LINE_W;
  localparam [1:0] WaitAlloc = 2'd2;

  // ----------------------------------------------------------------------------
  // Tag index over the 192 host line slots
  // ----------------------------------------------------------------------------
  function automatic [IndexW-1:0] tag_index;
    input [`HIC_TAG_W-1:0] tag;
    begin
      tag_index = (tag[`HIC_TAG_PORT] ? PortTags[IndexW-1:0] : {IndexW{1'b0}}) +
          (tag[`HIC_TAG_WRITE] ? {2'b01, 1'b0, tag[`HIC_WSLOT_W-1:0]} : {2'b00, tag[`HIC_TAG_SLOT]});
    end
  endfunction

  // ----------------------------------------------------------------------------
  // Shared wiring
  // ----------------------------------------------------------------------------
  wire [   Lanes*Entries-1:0] hit;
  wire [     Lanes*KindW-1:0] view_kind;
  wire [           Lanes-1:0] view_final;
  wire [           Lanes-1:0] view_direct;
  wire [     Lanes*PageW-1:0] view_dest;
  wire [    Lanes*StateW-1:0] view_state;
  wire [           Lanes-1:0] op_busy;
  wire [     Lanes*KindW-1:0] op_kind;
  wire [           Lanes-1:0] op_abort;
  wire [           Lanes-1:0] op_dirty;
  wire [           Lanes-1:0] op_writes;
  wire [           Lanes-1:0] op_wrote;
  wire [         Entries-1:0] busy;

  wire [           Lanes-1:0] act_install;
  wire [           Lanes-1:0] act_release;
  wire [           Lanes-1:0] act_redirect;
  wire [           Lanes-1:0] act_dirty;
  wire [           Lanes-1:0] act_abort;
  wire [           Lanes-1:0] act_count;
  wire [           Lanes-1:0] act_cancel;
  wire [           Lanes-1:0] act_fail;
  wire [           Lanes-1:0] act_wrote;
  wire [           Lanes-1:0] act_direct;
  wire [      Lanes*CtxW-1:0] act_ctx;
  wire [     Lanes*LineW-1:0] act_line;
  wire [     Lanes*PageW-1:0] act_page;
  wire [     Lanes*KindW-1:0] act_kind;
  wire [     Lanes*PageW-1:0] act_dest;
  wire [     Lanes*WTagW-1:0] act_wtag;

  wire [           Lanes-1:0] hold_valid;
  wire [    Lanes*IndexW-1:0] hold_index;
  wire [         Lanes*2-1:0] hold_wait;
  wire [      Lanes*CtxW-1:0] hold_ctx;
  wire [           Lanes-1:0] disp_valid;
  wire [    Lanes*IndexW-1:0] disp_index;
  wire [    Lanes*IndexW-1:0] look_index;
  wire [           Lanes-1:0] disp_keep;
  wire [           Lanes-1:0] flag_failed;
  wire [           Lanes-1:0] flag_expired;

  wire [           Lanes-1:0] count_valid;
  wire [           Lanes-1:0] count_frame;
  wire [           Lanes-1:0] job_push;
  wire [           Lanes-1:0] job_room;
  wire [           Lanes-1:0] far_push;
  wire [        FarAddrW-1:0] far_addr;
  wire [           Lanes-1:0] far_room;
  wire [           Lanes-1:0] far_write;
  wire [                 3:0] done_valid;
  wire [  4*`HIC_WSLOT_W-1:0] done_slot;

  wire [           Lanes-1:0] start_request;
  wire [           Lanes-1:0] start_grant;
  wire [           Lanes-1:0] start_lane;
  wire [           Lanes-1:0] lane_can_start;
  wire [           Lanes-1:0] frame_late;
  wire [         Lanes*2-1:0] park_wait;
  wire                        frame_coming;
  wire                        frame_retry;
  wire                        write_wait;
  reg                         write_wait_reg;

  wire [           Lanes-1:0] frame_wanted;
  wire [           Lanes-1:0] record_hit;
  wire [Lanes*`HIC_ERR_W-1:0] lane_rec;
  wire [           Lanes-1:0] zero_hit;
  wire [           Lanes-1:0] page_error_hit;

  wire [         Entries-1:0] spare_onehot;
  reg  [            CtxW-1:0] spare_ctx;

  // ----------------------------------------------------------------------------
  // Spare entry for a demand promote
  // ----------------------------------------------------------------------------
  // An entry whose context is in use is not spare, even while it holds no
  // lock, because an ACQUIRE of that context may still be waiting for its
  // bank and would install a lock for the promote's context. A context that
  // still keeps a free record is in use too.
  //
  // The context states are registered here to take the spare search off the
  // input path. A context taken by a walker move or demote one cycle before
  // can then still look idle, so the migration engine drops an ACQUIRE whose
  // context a promote start names in the same cycle.
  reg  [         Entries-1:0] ctx_active_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_active_reg <= {Entries{1'b1}};
    end else begin
      ctx_active_reg <= ctx_active;
    end
  end

  wire [Entries-1:0] spare_free = ~(busy | ctx_active_reg);
  wire               spare_valid = |spare_free;
  wire [Entries-1:0] free_prefix;

  hic_prefix_or #(
      .N(Entries)
  ) u_spare_prefix (
      .in (spare_free),
      .out(free_prefix)
  );

  assign spare_onehot = free_prefix & ~(free_prefix << 1);

  always @(*) begin : b_spare
    integer index;
    spare_ctx = {CtxW{1'b0}};
    for (index = 0; index < Entries; index = index + 1) begin
      if (spare_onehot[index]) begin
        spare_ctx = spare_ctx | index[CtxW-1:0];
      end
    end
  end

  // one promote start a cycle over the four banks, each with the head frame
  wire [Lanes-1:0] start_ready = start_request & {Lanes{fd_valid}};

  hic_rr_arb #(
      .N(Lanes)
  ) u_start_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (start_ready),
      .advance(1'b1),
      .grant  (start_grant)
  );

  // The arbiter grants exactly one lane whenever one asks, so the pop is
  // taken from the requests and skips the grant.
  assign start_lane = start_ready & start_grant;
  assign fd_pop     = |start_ready;

  // ----------------------------------------------------------------------------
  // Disabled ranges, decided in the compare stage
  // ----------------------------------------------------------------------------
  reg [Lanes-1:0] disabled_reg;
  reg [Lanes-1:0] initing_reg;

  genvar lane;
  generate
    for (lane = 0; lane < Lanes; lane = lane + 1) begin : g_range
      reg in_range;
      wire [PageW:0] init_offset = {1'b0, cq_page[lane*PageW+:PageW]} - {1'b0, ini_first};
      wire in_init = ini_valid && !init_offset[PageW] && (init_offset[PageW-1:0] < ini_count);

      always @(*) begin : b_range
        integer index;
        reg [PageW:0] offset;
        in_range = 1'b0;
        for (index = 0; index < Ranges; index = index + 1) begin
          offset = {1'b0, cq_page[lane*PageW+:PageW]} - {1'b0, dis_first[index*PageW+:PageW]};
          if (dis_valid[index] && !offset[PageW] &&
              offset[PageW-1:0] < dis_count[index*PageW+:PageW]) begin
            in_range = 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          disabled_reg[lane] <= 1'b0;
          initing_reg[lane]  <= 1'b0;
        end else begin
          disabled_reg[lane] <= in_range;
          initing_reg[lane]  <= in_init;
        end
      end
    end
  endgenerate

  // A read may start with the head empty while the pool holds a frame, and
  // then parks until the frame arrives. A write starts only with a frame at
  // the head, because its own time-out decides when it stops waiting. Writes
  // waiting for a frame or entry go first, and a read meanwhile becomes a
  // decompress-only job.
  generate
    for (lane = 0; lane < Lanes; lane = lane + 1) begin : g_can_start
      assign lane_can_start[lane] = spare_valid && demand_open && !initing_reg[lane] &&
          (dp_tag[lane*`HIC_TAG_W+`HIC_TAG_WRITE] ? fd_valid :
          ((frame_coming && !flag_expired[lane]) || (fd_valid && !write_wait_reg)));
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Line and page of each dispatch lane
  // ----------------------------------------------------------------------------
  localparam integer JobW = PageW + `HIC_PAYLOAD_W + `HIC_TAG_W + LineW;
  localparam integer FarReqW = 1 + 2 * `HIC_LINE_W + `HIC_TAG_W;

  wire [Lanes*LineW-1:0] dp_lines;
  wire [Lanes*PageW-1:0] dp_pages;
  wire [Lanes*JobW-1:0] job_data;
  wire [Lanes*FarReqW-1:0] far_data;

  generate
    for (lane = 0; lane < Lanes; lane = lane + 1) begin : g_split
      assign dp_lines[lane*LineW+:LineW] = dp_line[lane*`HIC_LINE_W+:LineW];
      assign dp_pages[lane*PageW+:PageW] = dp_line[lane*`HIC_LINE_W+LineW+:PageW];
      assign far_write[lane]             = dp_tag[lane*`HIC_TAG_W+`HIC_TAG_WRITE];
    end
  endgenerate

  // queue entries of the job and far line lanes
  generate
    for (lane = 0; lane < Lanes; lane = lane + 1) begin : g_pack
      assign job_data[lane*JobW+:JobW] = {
        dp_pages[lane*PageW+:PageW],
        dp_entry[lane*`HIC_PAYLOAD_W+:`HIC_PAYLOAD_W],
        dp_tag[lane*`HIC_TAG_W+:`HIC_TAG_W],
        dp_lines[lane*LineW+:LineW]
      };
      assign far_data[lane*FarReqW+:FarReqW] = {
        far_write[lane],
        far_addr[lane*`HIC_LINE_W+:`HIC_LINE_W],
        dp_line[lane*`HIC_LINE_W+:`HIC_LINE_W],
        dp_tag[lane*`HIC_TAG_W+:`HIC_TAG_W]
      };
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // DRAM pages of each lane's frames
  // ----------------------------------------------------------------------------
  // Summed here so that the lane only selects one, after its decision.
  wire [Lanes*PageW-1:0] entry_pages;
  wire [Lanes*PageW-1:0] dest_pages;

  generate
    for (lane = 0; lane < Lanes; lane = lane + 1) begin : g_pages
      wire [PageW-1:0] slot0 = dp_entry[lane*`HIC_PAYLOAD_W+`HIC_E_SLOT_LSB+:PageW];

      assign entry_pages[lane*PageW+:PageW] = cfg_mgd_base + slot0;
      assign dest_pages[lane*PageW+:PageW]  = cfg_mgd_base + view_dest[lane*PageW+:PageW];
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Read promotes
  // ----------------------------------------------------------------------------
  // A far drain needs a frame for every far page it moves, and writes to
  // compressed or zero pages need theirs, so reads of compressed pages are
  // served by decompress-only jobs while the tier drains.
  wire read_promote_enable = pol_en[1] && !((FAR_EN != 0) && far_draining);

  // ----------------------------------------------------------------------------
  // Per-lane dispatch
  // ----------------------------------------------------------------------------
  generate
    for (lane = 0; lane < Lanes; lane = lane + 1) begin : g_lane
      wire [IndexW-1:0] slot_index = tag_index(dp_tag[lane*`HIC_TAG_W+:`HIC_TAG_W]);

      assign hold_index[lane*IndexW+:IndexW] = slot_index;
      assign disp_index[lane*IndexW+:IndexW] = slot_index;
      assign look_index[lane*IndexW+:IndexW] = tag_index(cq_tag[lane*`HIC_TAG_W+:`HIC_TAG_W]);

      hic_lock_lane #(
          .FAR_EN (FAR_EN),
          .ENTRIES(Entries),
          .CTX_W  (CtxW)
      ) u_lane (
          .clk           (clk),
          .rst_n         (rst_n),
          .dp_valid      (dp_valid[lane]),
          .dp_tag        (dp_tag[lane*`HIC_TAG_W+:`HIC_TAG_W]),
          .dp_line       (dp_line[lane*`HIC_LINE_W+:`HIC_LINE_W]),
          .dp_kind       (dp_kind[lane*`HIC_LK_W+:`HIC_LK_W]),
          .dp_entry      (dp_entry[lane*`HIC_PAYLOAD_W+:`HIC_PAYLOAD_W]),
          .dp_op         (dp_op[lane*`HIC_OP_W+:`HIC_OP_W]),
          .dp_ctx        (dp_ctx[lane*CtxW+:CtxW]),
          .dp_mkind      (dp_mkind[lane*KindW+:KindW]),
          .dp_new        (dp_new[lane*`HIC_PAYLOAD_W+:`HIC_PAYLOAD_W]),
          .dp_miss       (dp_miss[lane]),
          .dp_full       (dp_full[lane]),
          .dp_ready      (dp_ready[lane]),
          .hit           (hit[lane*Entries+:Entries]),
          .view_kind     (view_kind[lane*KindW+:KindW]),
          .view_final    (view_final[lane]),
          .view_direct   (view_direct[lane]),
          .view_state    (view_state[lane*StateW+:StateW]),
          .op_busy       (op_busy[lane]),
          .op_kind       (op_kind[lane*KindW+:KindW]),
          .op_abort      (op_abort[lane]),
          .op_dirty      (op_dirty[lane]),
          .op_writes     (op_writes[lane]),
          .op_wrote      (op_wrote[lane]),
          .flag_failed   (flag_failed[lane]),
          .flag_expired  (flag_expired[lane]),
          .disabled      (disabled_reg[lane]),
          .can_start     (lane_can_start[lane]),
          .start_lane    (start_lane[lane]),
          .spare_ctx     (spare_ctx),
          .fd_frame      (fd_frame),
          .start_request (start_request[lane]),
          .act_install   (act_install[lane]),
          .act_release   (act_release[lane]),
          .act_redirect  (act_redirect[lane]),
          .act_dirty     (act_dirty[lane]),
          .act_abort     (act_abort[lane]),
          .act_count     (act_count[lane]),
          .act_cancel    (act_cancel[lane]),
          .act_fail      (act_fail[lane]),
          .act_wrote     (act_wrote[lane]),
          .act_direct    (act_direct[lane]),
          .act_ctx       (act_ctx[lane*CtxW+:CtxW]),
          .act_line      (act_line[lane*LineW+:LineW]),
          .act_page      (act_page[lane*PageW+:PageW]),
          .act_kind      (act_kind[lane*KindW+:KindW]),
          .act_dest      (act_dest[lane*PageW+:PageW]),
          .act_wtag      (act_wtag[lane*WTagW+:WTagW]),
          .hold_valid    (hold_valid[lane]),
          .hold_wait     (hold_wait[lane*2+:2]),
          .hold_ctx      (hold_ctx[lane*CtxW+:CtxW]),
          .disp_valid    (disp_valid[lane]),
          .disp_keep     (disp_keep[lane]),
          .job_push      (job_push[lane]),
          .count_valid   (count_valid[lane]),
          .count_frame   (count_frame[lane]),
          .promote_enable(read_promote_enable),
          .pol_promote_th(pol_promote_th),
          .epoch_low     (epoch[7:0]),
          .entry_page    (entry_pages[lane*PageW+:PageW]),
          .dest_page     (dest_pages[lane*PageW+:PageW]),
          .dq_ready      (dq_ready[lane]),
          .job_room      (job_room[lane]),
          .far_room      (far_room[lane]),
          .dq_valid      (dq_valid[lane]),
          .dq_write      (dq_write[lane]),
          .dq_addr       (dq_addr[lane*`HIC_LINE_W+:`HIC_LINE_W]),
          .dq_tag        (dq_tag[lane*`HIC_TAG_W+:`HIC_TAG_W]),
          .pc_valid      (pc_valid[lane]),
          .pc_tag        (pc_tag[lane*`HIC_TAG_W+:`HIC_TAG_W]),
          .pc_resp       (pc_resp[lane*2+:2]),
          .pc_zero       (pc_zero[lane]),
          .hs_valid      (hs_valid[lane]),
          .hs_page       (hs_page[lane*PageW+:PageW]),
          .hot_valid     (hot_valid[lane]),
          .hot_page      (hot_page[lane*PageW+:PageW]),
          .mres_valid    (mres_valid[lane]),
          .mres_ctx      (mres_ctx[lane*CtxW+:CtxW]),
          .mres_code     (mres_code[lane*`HIC_OP_W+:`HIC_OP_W]),
          .mres_status   (mres_status[lane*`HIC_OS_W+:`HIC_OS_W]),
          .mres_entry    (mres_entry[lane*`HIC_PAYLOAD_W+:`HIC_PAYLOAD_W]),
          .dw_valid      (dw_valid[lane]),
          .dw_entry      (dw_entry[lane*`HIC_PAYLOAD_W+:`HIC_PAYLOAD_W]),
          .far_push      (far_push[lane]),
          .far_addr      (far_addr[lane*`HIC_LINE_W+:`HIC_LINE_W]),
          .frame_wanted  (frame_wanted[lane]),
          .record_hit    (record_hit[lane]),
          .lane_rec      (lane_rec[lane*`HIC_ERR_W+:`HIC_ERR_W]),
          .zero_hit      (zero_hit[lane]),
          .page_error_hit(page_error_hit[lane])
      );
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Frame wanted by a demand promote
  // ----------------------------------------------------------------------------
  // Raised for a line that would start a promote and for as long as a write
  // is parked for a frame or lock entry, so the frame refill stays armed.
  wire alloc_wait;
  reg  fd_want_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      fd_want_reg    <= 1'b0;
      write_wait_reg <= 1'b0;
    end else begin
      fd_want_reg    <= (|frame_wanted) || alloc_wait;
      write_wait_reg <= write_wait;
    end
  end

  assign fd_want = fd_want_reg;

  // ----------------------------------------------------------------------------
  // Reads waiting for a frame
  // ----------------------------------------------------------------------------
  // A frame is coming while the pool holds one and no write waits for a
  // frame or entry. When that ends, the parked reads replay and become
  // decompress-only jobs. Each read also ends its own wait at its deadline in
  // hic_lock_hold.
  reg frame_coming_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_coming_reg <= 1'b0;
    end else begin
      frame_coming_reg <= frame_coming;
    end
  end

  assign frame_coming = fd_free && !write_wait_reg;
  assign frame_retry  = frame_coming_reg && !frame_coming;

  // A read whose start finds the head empty parks for the frame.
  assign frame_late   = start_request & {Lanes{!fd_valid}};

  generate
    for (lane = 0; lane < Lanes; lane = lane + 1) begin : g_park
      assign park_wait[lane*2+:2] = frame_late[lane] ? WaitAlloc : hold_wait[lane*2+:2];
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Promote start register
  // ----------------------------------------------------------------------------
  reg ps_valid_reg;
  reg [CtxW-1:0] ps_ctx_reg;
  reg [KindW-1:0] ps_kind_reg;
  reg [PageW-1:0] ps_page_reg;
  reg [`HIC_PAYLOAD_W-1:0] ps_entry_reg;
  reg [`HIC_IDX_W-1:0] ps_frame_reg;
  reg ps_trig_reg;
  reg [`HIC_TAG_W-1:0] ps_tag_reg;
  reg [LineW-1:0] ps_line_reg;

  reg [`HIC_PAYLOAD_W-1:0] start_entry;
  reg [`HIC_TAG_W-1:0] start_tag;
  reg [`HIC_LINE_W-1:0] start_line;

  always @(*) begin : b_start_select
    integer index;
    start_entry = {`HIC_PAYLOAD_W{1'b0}};
    start_tag   = {`HIC_TAG_W{1'b0}};
    start_line  = {`HIC_LINE_W{1'b0}};
    for (index = 0; index < Lanes; index = index + 1) begin
      start_entry = start_entry |
          (dp_entry[index*`HIC_PAYLOAD_W+:`HIC_PAYLOAD_W] & {`HIC_PAYLOAD_W{start_lane[index]}});
      start_tag = start_tag | (dp_tag[index*`HIC_TAG_W+:`HIC_TAG_W] & {`HIC_TAG_W{start_lane[index]}});
      start_line = start_line |
          (dp_line[index*`HIC_LINE_W+:`HIC_LINE_W] & {`HIC_LINE_W{start_lane[index]}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ps_valid_reg <= 1'b0;
      ps_ctx_reg   <= {CtxW{1'b0}};
      ps_kind_reg  <= `HIC_MK_PROMOTE;
      ps_page_reg  <= {PageW{1'b0}};
      ps_entry_reg <= {`HIC_PAYLOAD_W{1'b0}};
      ps_frame_reg <= {`HIC_IDX_W{1'b0}};
      ps_trig_reg  <= 1'b0;
      ps_tag_reg   <= {`HIC_TAG_W{1'b0}};
      ps_line_reg  <= {LineW{1'b0}};
    end else begin
      ps_valid_reg <= fd_pop;
      if (fd_pop) begin
        ps_ctx_reg <= spare_ctx;
        ps_kind_reg  <= (start_entry[`HIC_E_STATE] == `HIC_ST_ZERO) ?
            `HIC_MK_PROMOTE_ZERO : `HIC_MK_PROMOTE;
        ps_page_reg <= start_line[`HIC_LINE_W-1:LineW];
        ps_entry_reg <= start_entry;
        ps_frame_reg <= fd_frame;
        ps_trig_reg <= !start_tag[`HIC_TAG_WRITE];
        ps_tag_reg <= start_tag;
        ps_line_reg <= start_line[LineW-1:0];
      end
    end
  end

  assign ps_valid = ps_valid_reg;
  assign ps_ctx   = ps_ctx_reg;
  assign ps_kind  = ps_kind_reg;
  assign ps_page  = ps_page_reg;
  assign ps_entry = ps_entry_reg;
  assign ps_frame = ps_frame_reg;
  assign ps_trig  = ps_trig_reg;
  assign ps_tag   = ps_tag_reg;
  assign ps_line  = ps_line_reg;

  // ----------------------------------------------------------------------------
  // Lock table
  // ----------------------------------------------------------------------------
  hic_lock_table #(
      .ENTRIES (Entries),
      .CTX_W   (CtxW),
      .LINES   (`HIC_LINES_PER_PAGE),
      .LINE_W  (LineW),
      .LANES   (Lanes),
      .PAGE_W  (PageW),
      .WTAGS   (WriteTags),
      .WTAG_W  (WTagW),
      .LSTATE_W(StateW),
      .DONES   (4)
  ) u_table (
      .clk         (clk),
      .rst_n       (rst_n),
      .cq_valid    (cq_valid),
      .cq_page     (cq_page),
      .cq_line     (cq_line),
      .hit         (hit),
      .view_kind   (view_kind),
      .view_final  (view_final),
      .view_direct (view_direct),
      .view_dest   (view_dest),
      .view_state  (view_state),
      .op_ctx      (dp_ctx),
      .op_busy     (op_busy),
      .op_kind     (op_kind),
      .op_abort    (op_abort),
      .op_dirty    (op_dirty),
      .op_writes   (op_writes),
      .op_wrote    (op_wrote),
      .act_install (act_install),
      .act_release (act_release),
      .act_redirect(act_redirect),
      .act_dirty   (act_dirty),
      .act_abort   (act_abort),
      .act_count   (act_count),
      .act_cancel  (act_cancel),
      .act_wrote   (act_wrote),
      .act_direct  (act_direct),
      .act_ctx     (act_ctx),
      .act_line    (act_line),
      .act_page    (act_page),
      .act_kind    (act_kind),
      .act_dest    (act_dest),
      .act_wtag    (act_wtag),
      .lc_valid    (lc_valid),
      .lc_ready    (lc_ready),
      .lc_ctx      (lc_ctx),
      .lc_line     (lc_line),
      .lc_redo     (lc_redo),
      .lcr_valid   (lcr_valid),
      .lcr_ctx     (lcr_ctx),
      .lcr_line    (lcr_line),
      .lcr_go      (lcr_go),
      .ld_valid    (ld_valid),
      .ld_ctx      (ld_ctx),
      .ld_line     (ld_line),
      .ld_ok       (ld_ok),
      .br_valid    (done_valid),
      .br_slot     (done_slot),
      .busy        (busy)
  );

  // ----------------------------------------------------------------------------
  // Held requests
  // ----------------------------------------------------------------------------
  hic_lock_hold #(
      .TAGS       (Tags),
      .INDEX_W    (IndexW),
      .PORT_TAGS  (PortTags),
      .WRITE_FIRST(`HIC_RD_SLOTS),
      .ENTRIES    (Entries),
      .CTX_W      (CtxW),
      .LINE_W     (LineW),
      .LANES      (Lanes)
  ) u_hold (
      .clk              (clk),
      .rst_n            (rst_n),
      .hold_valid       (hold_valid),
      .hold_index       (hold_index),
      .hold_tag         (dp_tag),
      .hold_line        (dp_line),
      .hold_full        (dp_full),
      .hold_wait        (park_wait),
      .hold_ctx         (hold_ctx),
      .look_index       (look_index),
      .disp_valid       (disp_valid),
      .disp_index       (disp_index),
      .disp_keep        (disp_keep),
      .flag_failed      (flag_failed),
      .flag_expired     (flag_expired),
      .ev_release       (act_release),
      .ev_fail          (act_fail),
      .ev_ctx           (dp_ctx),
      .ld_valid         (ld_valid),
      .ld_ok            (ld_ok),
      .ld_ctx           (ld_ctx),
      .ld_line          (ld_line),
      .fd_valid         (fd_valid),
      .alloc_retry      (frame_retry),
      .alloc_wait       (alloc_wait),
      .write_wait       (write_wait),
      .cfg_alloc_timeout(cfg_alloc_timeout),
      .ctx_waited       (ctx_waited),
      .admit            (dp_ready),
      .lr_valid         (lr_valid),
      .lr_ready         (lr_ready),
      .lr_line          (lr_line),
      .lr_tag           (lr_tag),
      .lr_full          (lr_full)
  );

  // ----------------------------------------------------------------------------
  // Decompress-only jobs
  // ----------------------------------------------------------------------------
  wire [JobW-1:0] job_out;

  hic_lock_merge #(
      .LANES(Lanes),
      .DEPTH(8),
      .WIDTH(JobW)
  ) u_jobs (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (job_push),
      .push_data(job_data),
      .room     (job_room),
      .m_valid  (dj_valid),
      .m_ready  (dj_ready),
      .m_data   (job_out)
  );

  assign {dj_page, dj_entry, dj_tag, dj_line} = job_out;

  // ----------------------------------------------------------------------------
  // Demand far lines
  // ----------------------------------------------------------------------------
  generate
    if (FAR_EN != 0) begin : g_far
      wire [FarReqW-1:0] far_out;

      hic_lock_merge #(
          .LANES(Lanes),
          .DEPTH(8),
          .WIDTH(FarReqW)
      ) u_far_queue (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (far_push),
          .push_data(far_data),
          .room     (far_room),
          .m_valid  (fh_valid),
          .m_ready  (fh_ready),
          .m_data   (far_out)
      );

      assign {fh_write, fh_addr, fh_line, fh_tag} = far_out;
    end else begin : g_near
      assign far_room = {Lanes{1'b1}};
      assign fh_valid = 1'b0;
      assign fh_write = 1'b0;
      assign fh_addr  = {`HIC_LINE_W{1'b0}};
      assign fh_line  = {`HIC_LINE_W{1'b0}};
      assign fh_tag   = {`HIC_TAG_W{1'b0}};
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Write completions, downstream and far
  // ----------------------------------------------------------------------------
  // A far write completion is counted beside the downstream response of its
  // port, in the cycle hic_port frees its slot, so a reuse of the slot cannot
  // be taken for it. Lanes 0 and 1 are downstream, lanes 2 and 3 far.
  wire fb_done = fb_valid && (fb_tag[`HIC_TAG_WRITE:`HIC_WSLOT_W] == 2'b10);

  genvar port;
  generate
    for (port = 0; port < 2; port = port + 1) begin : g_done
      assign done_valid[port] = br_valid[port];
      assign done_slot[port*`HIC_WSLOT_W+:`HIC_WSLOT_W] = br_slot[port*`HIC_WSLOT_W+:`HIC_WSLOT_W];
      assign done_valid[2+port] = fb_done && (fb_tag[`HIC_TAG_PORT] == port);
      assign done_slot[(2+port)*`HIC_WSLOT_W+:`HIC_WSLOT_W] = fb_tag[`HIC_WSLOT_W-1:0];
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Grace periods
  // ----------------------------------------------------------------------------
  hic_lock_grace #(
      .TAGS       (Tags),
      .INDEX_W    (IndexW),
      .PORT_TAGS  (PortTags),
      .WRITE_FIRST(`HIC_RD_SLOTS),
      .LANES      (Lanes),
      .DONES      (4)
  ) u_grace (
      .clk        (clk),
      .rst_n      (rst_n),
      .count_valid(count_valid),
      .count_index(disp_index),
      .rr_valid   (rr_valid),
      .rr_slot    (rr_slot),
      .br_valid   (done_valid),
      .br_slot    (done_slot),
      .fr_valid   (fr_valid),
      .fr_ready   (fr_ready),
      .fr_index   (tag_index(fr_tag)),
      .gp_req     (gp_req),
      .gp_count   (gp_count)
  );

  // Reads served by the decompressors wait for an engine, and only chunks
  // are read for them, so the frees of frames and the copies from frames
  // wait for a period that leaves them out.
  hic_lock_grace #(
      .TAGS       (Tags),
      .INDEX_W    (IndexW),
      .PORT_TAGS  (PortTags),
      .WRITE_FIRST(`HIC_RD_SLOTS),
      .LANES      (Lanes),
      .DONES      (4)
  ) u_grace_frame (
      .clk        (clk),
      .rst_n      (rst_n),
      .count_valid(count_valid & count_frame),
      .count_index(disp_index),
      .rr_valid   (rr_valid),
      .rr_slot    (rr_slot),
      .br_valid   (done_valid),
      .br_slot    (done_slot),
      .fr_valid   (fr_valid),
      .fr_ready   (fr_ready),
      .fr_index   (tag_index(fr_tag)),
      .gp_req     (gp_frame_req),
      .gp_count   (gp_frame_count)
  );

  // ----------------------------------------------------------------------------
  // Error record and event counts
  // ----------------------------------------------------------------------------
  reg  [`HIC_ERR_W-1:0] record_next;
  reg  [    CountW-1:0] drop_count;
  reg  [    CountW-1:0] zero_count;
  reg  [    CountW-1:0] page_error_count;

  // The lowest lane wins the record and the others count as dropped.
  wire [     Lanes-1:0] extra_hit = record_hit & (record_hit - 1'b1);

  always @(*) begin : b_records
    integer index;
    record_next      = {`HIC_ERR_W{1'b0}};
    drop_count       = {CountW{1'b0}};
    zero_count       = {CountW{1'b0}};
    page_error_count = {CountW{1'b0}};
    for (index = Lanes - 1; index >= 0; index = index - 1) begin
      if (record_hit[index]) begin
        record_next = lane_rec[index*`HIC_ERR_W+:`HIC_ERR_W];
      end
      drop_count       = drop_count + {{(CountW - 1) {1'b0}}, extra_hit[index]};
      zero_count       = zero_count + {{(CountW - 1) {1'b0}}, zero_hit[index]};
      page_error_count = page_error_count + {{(CountW - 1) {1'b0}}, page_error_hit[index]};
    end
  end

  // A drop lane narrower than the count saturates, so a one-bit lane is a
  // pulse for one or more dropped records.
  localparam integer WideW = ERR_DROP_W + CountW;
  localparam [WideW-1:0] DropMax = (1 << ERR_DROP_W) - 1;

  wire [WideW-1:0] drop_wide = {{ERR_DROP_W{1'b0}}, drop_count};
  wire [ERR_DROP_W-1:0] drop_saturated = (drop_wide > DropMax) ?
      {ERR_DROP_W{1'b1}} : drop_wide[ERR_DROP_W-1:0];

  reg err_valid_reg;
  reg [`HIC_ERR_W-1:0] err_rec_reg;
  reg [ERR_DROP_W-1:0] err_drop_reg;
  reg [CountW-1:0] ev_zero_rd_reg;
  reg [CountW-1:0] ev_err_page_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg   <= 1'b0;
      err_rec_reg     <= {`HIC_ERR_W{1'b0}};
      err_drop_reg    <= {ERR_DROP_W{1'b0}};
      ev_zero_rd_reg  <= {CountW{1'b0}};
      ev_err_page_reg <= {CountW{1'b0}};
    end else begin
      err_valid_reg   <= |record_hit;
      err_rec_reg     <= record_next;
      err_drop_reg    <= drop_saturated;
      ev_zero_rd_reg  <= zero_count;
      ev_err_page_reg <= page_error_count;
    end
  end

  assign err_valid   = err_valid_reg;
  assign err_rec     = err_rec_reg;
  assign err_drop    = err_drop_reg;
  assign ev_zero_rd  = ev_zero_rd_reg;
  assign ev_err_page = ev_err_page_reg;

endmodule
