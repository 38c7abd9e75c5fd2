// ============================================================================
// hic_mig.v : migration engine top
// ============================================================================

`include "hic_defs.vh"

module hic_mig #(
    parameter integer FAR_EN     = 0,
    parameter integer ERR_DROP_W = 3,
    parameter integer CONTEXTS   = `HIC_LK_ENTRIES,
    parameter integer RESERVE    = `HIC_LK_DEMAND_RESERVE,
    parameter integer TASKS      = 64,
    parameter integer SLOTS      = 64,
    parameter integer DJ_JOBS    = 32,
    parameter integer CTX_W      = $clog2(CONTEXTS),
    parameter integer TASK_W     = $clog2(TASKS)
) (
    input wire clk,
    input wire rst_n,

    // bank operations
    output wire [               `HIC_MC_BANKS-1:0] mo_valid,
    input  wire [               `HIC_MC_BANKS-1:0] mo_ready,
    output wire [     `HIC_MC_BANKS*`HIC_OP_W-1:0] mo_code,
    output wire [   `HIC_MC_BANKS*`HIC_PAGE_W-1:0] mo_page,
    output wire [         `HIC_MC_BANKS*CTX_W-1:0] mo_ctx,
    output wire [     `HIC_MC_BANKS*`HIC_MK_W-1:0] mo_kind,
    output wire [`HIC_MC_BANKS*`HIC_PAYLOAD_W-1:0] mo_entry,
    input  wire [               `HIC_MC_BANKS-1:0] mres_valid,
    input  wire [         `HIC_MC_BANKS*CTX_W-1:0] mres_ctx,
    input  wire [     `HIC_MC_BANKS*`HIC_OP_W-1:0] mres_code,
    input  wire [     `HIC_MC_BANKS*`HIC_OS_W-1:0] mres_status,
    input  wire [`HIC_MC_BANKS*`HIC_PAYLOAD_W-1:0] mres_entry,
    input  wire [               `HIC_MC_BANKS-1:0] fe_valid,
    input  wire [   `HIC_MC_BANKS*`HIC_PAGE_W-1:0] fe_page,
    input  wire [               `HIC_MC_BANKS-1:0] wf_valid,

    // demand promote starts
    input  wire                           ps_valid,
    input  wire [              CTX_W-1:0] ps_ctx,
    input  wire [          `HIC_MK_W-1:0] ps_kind,
    input  wire [        `HIC_PAGE_W-1:0] ps_page,
    input  wire [     `HIC_PAYLOAD_W-1:0] ps_entry,
    input  wire [         `HIC_IDX_W-1:0] ps_frame,
    input  wire                           ps_trig,
    input  wire [         `HIC_TAG_W-1:0] ps_tag,
    input  wire [`HIC_LINE_IN_PAGE_W-1:0] ps_line,
    output wire                           demand_open,
    output wire [           CONTEXTS-1:0] ctx_active,

    // decompress-only reads
    input  wire                           dj_valid,
    output wire                           dj_ready,
    input  wire [        `HIC_PAGE_W-1:0] dj_page,
    input  wire [     `HIC_PAYLOAD_W-1:0] dj_entry,
    input  wire [         `HIC_TAG_W-1:0] dj_tag,
    input  wire [`HIC_LINE_IN_PAGE_W-1:0] dj_line,

    // forwarded lines to hic_port
    output wire                   fr_valid,
    input  wire                   fr_ready,
    output wire [ `HIC_TAG_W-1:0] fr_tag,
    output wire [`HIC_DATA_W-1:0] fr_data,
    output wire [            1:0] fr_resp,

    // line claims with hic_lock
    output wire                           lc_valid,
    input  wire                           lc_ready,
    output wire [              CTX_W-1:0] lc_ctx,
    output wire [`HIC_LINE_IN_PAGE_W-1:0] lc_line,
    output wire                           lc_redo,
    input  wire                           lcr_valid,
    input  wire [              CTX_W-1:0] lcr_ctx,
    input  wire [`HIC_LINE_IN_PAGE_W-1:0] lcr_line,
    input  wire                           lcr_go,
    output wire                           ld_valid,
    output wire [              CTX_W-1:0] ld_ctx,
    output wire [`HIC_LINE_IN_PAGE_W-1:0] ld_line,
    output wire                           ld_ok,
    input  wire [           CONTEXTS-1:0] ctx_waited,

    // grace periods
    output wire       gp_req,
    input  wire [3:0] gp_count,
    output wire       gp_frame_req,
    input  wire [3:0] gp_frame_count,

    // migration class of hic_arb
    output wire                   gr_valid,
    input  wire                   gr_ready,
    output wire [`HIC_LINE_W-1:0] gr_addr,
    output wire [`HIC_SLOT_W-1:0] gr_slot,
    input  wire                   grr_valid,
    input  wire [`HIC_SLOT_W-1:0] grr_slot,
    input  wire [`HIC_DATA_W-1:0] grr_data,
    input  wire [            1:0] grr_resp,
    output wire                   gw_valid,
    input  wire                   gw_ready,
    output wire [`HIC_LINE_W-1:0] gw_addr,
    output wire [`HIC_SLOT_W-1:0] gw_slot,
    output wire [`HIC_DATA_W-1:0] gw_data,
    output wire [`HIC_STRB_W-1:0] gw_strb,
    input  wire                   gbr_valid,
    input  wire [`HIC_SLOT_W-1:0] gbr_slot,
    input  wire [            1:0] gbr_resp,

    // compressors
    output wire                        cj_valid,
    input  wire                        cj_ready,
    output wire [           CTX_W-1:0] cj_ctx,
    output wire                        ci_valid,
    input  wire                        ci_ready,
    output wire [           CTX_W-1:0] ci_ctx,
    output wire [     `HIC_DATA_W-1:0] ci_data,
    input  wire                        co_valid,
    output wire                        co_ready,
    input  wire [           CTX_W-1:0] co_ctx,
    input  wire [                 5:0] co_index,
    input  wire [     `HIC_DATA_W-1:0] co_data,
    input  wire                        cs_valid,
    input  wire [           CTX_W-1:0] cs_ctx,
    input  wire [       `HIC_CS_W-1:0] cs_status,
    input  wire [`HIC_BLOCK_LEN_W-1:0] cs_length,
    output wire                        cx_valid,
    output wire [           CTX_W-1:0] cx_ctx,

    // decompressors
    output wire                           xj_valid,
    input  wire                           xj_ready,
    output wire [             TASK_W-1:0] xj_job,
    output wire [   `HIC_BLOCK_LEN_W-1:0] xj_length,
    output wire                           xj_demand,
    input  wire                           xj_spare,
    output wire [              TASKS-1:0] xj_urgent,
    output wire                           xi_valid,
    input  wire                           xi_ready,
    output wire [             TASK_W-1:0] xi_job,
    output wire [        `HIC_DATA_W-1:0] xi_data,
    input  wire                           xo_valid,
    output wire                           xo_ready,
    input  wire [             TASK_W-1:0] xo_job,
    input  wire [`HIC_LINE_IN_PAGE_W-1:0] xo_line,
    input  wire [        `HIC_DATA_W-1:0] xo_data,
    input  wire                           xs_valid,
    input  wire [             TASK_W-1:0] xs_job,
    input  wire                           xs_ok,
    input  wire [         `HIC_MAL_W-1:0] xs_reason,

    // allocator
    output wire                   aq_valid,
    input  wire                   aq_ready,
    output wire [`HIC_POOL_W-1:0] aq_pool,
    output wire                   aq_walker,
    input  wire                   ar_valid,
    input  wire [`HIC_POOL_W-1:0] ar_pool,
    input  wire                   ar_ok,
    input  wire [ `HIC_IDX_W-1:0] ar_index,
    output wire                   af_valid,
    input  wire                   af_ready,
    output wire [`HIC_POOL_W-1:0] af_pool,
    output wire [ `HIC_IDX_W-1:0] af_index,
    output wire                   ab_valid,
    input  wire                   ab_ready,
    output wire [`HIC_POOL_W-1:0] ab_pool,
    output wire [ `HIC_IDX_W-1:0] ab_bound,
    output wire                   ax_valid,
    output wire [ `HIC_IDX_W-1:0] ax_first,
    output wire [ `HIC_IDX_W-1:0] ax_count,
    output wire [            1:0] al_op,
    input  wire                   al_busy,
    input  wire [ `HIC_IDX_W-1:0] al_frames,
    output wire [ `HIC_IDX_W-1:0] al_reserve,
    output wire                   frame_recover,

    // commands, completions and status
    input  wire                      cmd_valid,
    output wire                      cmd_ready,
    input  wire [`HIC_CMD_REC_W-1:0] cmd_rec,
    output wire                      cpl_valid,
    input  wire                      cpl_ready,
    output wire [`HIC_CPL_REC_W-1:0] cpl_rec,
    output wire                      st_busy,
    output wire [    `HIC_IDX_W-1:0] st_pool_limit,
    output wire                      st_gap,
    output wire [               1:0] st_far,
    output wire                      mig_idle,

    // disabled ranges, for the promote decision of the lock table
    output wire [              3:0] dis_valid,
    output wire [4*`HIC_PAGE_W-1:0] dis_first,
    output wire [4*`HIC_PAGE_W-1:0] dis_count,

    // page range of a running INIT, where no demand promote may start
    output wire                   ini_valid,
    output wire [`HIC_PAGE_W-1:0] ini_first,
    output wire [`HIC_PAGE_W-1:0] ini_count,

    // range commands of the cache
    output wire                   mc_cmd_valid,
    input  wire                   mc_cmd_ready,
    output wire                   mc_cmd_flush,
    output wire [`HIC_PAGE_W-1:0] mc_cmd_page,
    output wire [`HIC_PAGE_W-1:0] mc_cmd_count,
    input  wire                   mc_cmd_done,
    input  wire [            1:0] mc_cmd_status,
    input  wire [`HIC_PAGE_W-1:0] mc_cmd_result,

    // walker metadata reads
    output wire                   wm_valid,
    input  wire                   wm_ready,
    output wire [`HIC_LINE_W-1:0] wm_addr,
    output wire [`HIC_DSRC_W-1:0] wm_src,
    input  wire                   wmr_valid,
    input  wire [`HIC_DSRC_W-1:0] wmr_src,
    input  wire [`HIC_DATA_W-1:0] wmr_data,
    input  wire [            1:0] wmr_resp,

    // demote candidates
    input  wire                   hc_demote_valid,
    output wire                   hc_demote_ready,
    input  wire [`HIC_PAGE_W-1:0] hc_demote_page,

    // far promote candidates (variant F)
    input  wire                   hc_promote_valid,
    output wire                   hc_promote_ready,
    input  wire [`HIC_PAGE_W-1:0] hc_promote_page,

    // policy, epochs and geometry
    input wire [           15:0] pol_demote_budget,
    input wire [ `HIC_IDX_W-1:0] pol_frame_low_wm,
    input wire [ `HIC_IDX_W-1:0] pol_frame_high_wm,
    input wire [            3:0] pol_en,
    input wire [            7:0] pol_demote_th,
    input wire [            7:0] epoch_low,
    input wire                   epoch_tick,
    input wire                   cfg_enable,
    input wire [`HIC_PAGE_W-1:0] cfg_host_pages,
    input wire [`HIC_PAGE_W-1:0] cfg_tt_base,
    input wire [`HIC_PAGE_W-1:0] cfg_mgd_base,
    input wire [ `HIC_IDX_W-1:0] cfg_mgd_chunks,
    input wire [ `HIC_IDX_W-1:0] cfg_pool_limit,
    input wire [ `HIC_IDX_W-1:0] cfg_far_frames,
    input wire                   cfg_far_online,

    // far-tier line port (variant F)
    output wire                   fq_valid,
    input  wire                   fq_ready,
    output wire                   fq_write,
    output wire [`HIC_LINE_W-1:0] fq_addr,
    output wire [`HIC_SLOT_W-1:0] fq_slot,
    output wire [`HIC_DATA_W-1:0] fq_data,
    input  wire                   fqr_valid,
    output wire                   fqr_ready,
    input  wire [`HIC_SLOT_W-1:0] fqr_slot,
    input  wire [`HIC_DATA_W-1:0] fqr_data,
    input  wire [            1:0] fqr_resp,
    input  wire                   fqb_valid,
    input  wire [`HIC_SLOT_W-1:0] fqb_slot,
    input  wire [            1:0] fqb_resp,

    // error lane
    output wire                  err_valid,
    output wire [`HIC_ERR_W-1:0] err_rec,
    output wire [ERR_DROP_W-1:0] err_drop
);

  localparam integer ListW = `HIC_E_SLOTS * `HIC_IDX_W;

  // ----------------------------------------------------------------------------
  // Command and walker block
  // ----------------------------------------------------------------------------
  wire                   ms_valid;
  wire                   ms_ready;
  wire [  `HIC_MK_W-1:0] ms_kind;
  wire [`HIC_PAGE_W-1:0] ms_page;
  wire                   md_valid;
  wire [      CTX_W-1:0] md_ctx;
  wire [`HIC_PAGE_W-1:0] md_page;
  wire [  `HIC_MD_W-1:0] md_status;
  wire                   md_end;
  wire                   md_requeue;
  wire [  `HIC_MK_W-1:0] md_kind;
  wire [   CONTEXTS-1:0] ctx_busy;
  wire [   CONTEXTS-1:0] ctx_taken;
  wire [   CONTEXTS-1:0] ctx_far;
  wire [ `HIC_IDX_W-1:0] bnd_chunk;
  wire [ `HIC_IDX_W-1:0] bnd_frame;
  wire [            1:0] far_state;
  wire                   cmd_gp_req;
  wire                   cmd_idle;
  wire                   ctx_gp_req;
  wire                   ctx_ms_valid;
  wire                   ctx_ms_ready;
  wire [  `HIC_MK_W-1:0] ctx_ms_kind;
  wire [`HIC_PAGE_W-1:0] ctx_ms_page;
  wire [      CTX_W-1:0] ctx_ms_ctx;
  wire                   walk_md_valid;
  wire                   walk_md_end;

  hic_mig_cmd #(
      .FAR_EN  (FAR_EN),
      .CONTEXTS(CONTEXTS)
  ) u_cmd (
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
      .md_valid        (walk_md_valid),
      .md_page         (md_page),
      .md_status       (md_status),
      .md_end          (walk_md_end),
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
      .gp_req          (cmd_gp_req),
      .gp_count        (gp_count),
      .pol_frame_low_wm(pol_frame_low_wm),
      .pol_frame_high_wm(pol_frame_high_wm),
      .epoch_tick      (epoch_tick),
      .cfg_host_pages  (cfg_host_pages),
      .cfg_tt_base     (cfg_tt_base),
      .cfg_mgd_chunks  (cfg_mgd_chunks),
      .cfg_pool_limit  (cfg_pool_limit),
      .cfg_far_frames  (cfg_far_frames),
      .wm_valid        (wm_valid),
      .wm_ready        (wm_ready),
      .wm_addr         (wm_addr),
      .wm_src          (wm_src),
      .wmr_valid       (wmr_valid),
      .wmr_src         (wmr_src),
      .wmr_data        (wmr_data),
      .wmr_resp        (wmr_resp)
  );

  // ----------------------------------------------------------------------------
  // Candidate buffers
  // ----------------------------------------------------------------------------
  // Heat candidates wait in two-entry FIFOs, so hc_demote_ready and
  // hc_promote_ready come from flops and a candidate page never reaches them.
  // The buffers are emptied while CTRL.ENABLE is 0, as the heat queues are.
  wire                   cand_demote_valid;
  wire                   cand_demote_ready;
  wire [`HIC_PAGE_W-1:0] cand_demote_page;
  wire                   demote_buffer_full;
  wire                   demote_buffer_empty;
  wire [            1:0] demote_buffer_count;

  hic_fifo #(
      .WIDTH(`HIC_PAGE_W),
      .DEPTH(2)
  ) u_demote_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (hc_demote_valid && hc_demote_ready),
      .push_data(hc_demote_page),
      .full     (demote_buffer_full),
      .pop      (!demote_buffer_empty && (cand_demote_ready || !cfg_enable)),
      .pop_data (cand_demote_page),
      .empty    (demote_buffer_empty),
      .count    (demote_buffer_count)
  );

  assign hc_demote_ready   = !demote_buffer_full;
  assign cand_demote_valid = !demote_buffer_empty && cfg_enable;

  wire                   cand_promote_valid;
  wire                   cand_promote_ready;
  wire [`HIC_PAGE_W-1:0] cand_promote_page;

  generate
    if (FAR_EN != 0) begin : g_promote_buffer
      wire       promote_buffer_full;
      wire       promote_buffer_empty;
      wire [1:0] promote_buffer_count;

      hic_fifo #(
          .WIDTH(`HIC_PAGE_W),
          .DEPTH(2)
      ) u_promote_buffer (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (hc_promote_valid && hc_promote_ready),
          .push_data(hc_promote_page),
          .full     (promote_buffer_full),
          .pop      (!promote_buffer_empty && (cand_promote_ready || !cfg_enable)),
          .pop_data (cand_promote_page),
          .empty    (promote_buffer_empty),
          .count    (promote_buffer_count)
      );

      assign hc_promote_ready   = !promote_buffer_full;
      assign cand_promote_valid = !promote_buffer_empty && cfg_enable;
      wire unused_promote_count = ^promote_buffer_count;
    end else begin : g_no_promote_buffer
      // variant N has no far tier, so every candidate is dropped
      assign hc_promote_ready   = 1'b1;
      assign cand_promote_valid = 1'b0;
      assign cand_promote_page  = {`HIC_PAGE_W{1'b0}};
      wire unused_promote = ^{hc_promote_valid, hc_promote_page, cand_promote_ready};
    end
  endgenerate

  wire unused_demote_count = ^demote_buffer_count;

  // ----------------------------------------------------------------------------
  // Far promotes
  // ----------------------------------------------------------------------------
  // A hot far page is moved as a walker move of the context block, so it
  // takes a lock only while the lock reserve is kept, counts against the
  // walker's hold limit and allocates its frame above the reserve. Its move
  // events are kept from the walker, except a frame compact it must run
  // because the frame lies below the frame bound. An event is matched by
  // context, because a walker move of the same page can end in the same
  // window.
  localparam integer FarMoves = 2;

  reg  [            FarMoves-1:0] far_busy_reg;
  reg  [FarMoves*`HIC_PAGE_W-1:0] far_page_reg;
  reg  [      FarMoves*CTX_W-1:0] far_ctx_reg;
  wire [            FarMoves-1:0] far_free = ~far_busy_reg;
  wire [            FarMoves-1:0] far_slot = far_free & ~(far_free << 1);
  reg  [            FarMoves-1:0] far_event;
  reg  [            FarMoves-1:0] far_match;

  always @(*) begin : b_far_event
    integer index;
    for (index = 0; index < FarMoves; index = index + 1) begin
      far_event[index] = md_valid && md_end && far_busy_reg[index] &&
          (far_ctx_reg[index*CTX_W+:CTX_W] == md_ctx);
      far_match[index] = far_busy_reg[index] &&
          (far_page_reg[index*`HIC_PAGE_W+:`HIC_PAGE_W] == cand_promote_page);
    end
  end

  wire far_own = |far_event;

  // A candidate whose page is being promoted already is dropped, so the
  // move events name one move per page. Candidates still start while a
  // FAR_DRAIN runs, because a drain walk that finds the page locked waits for
  // the promote and moves the page itself if it stays far.
  wire far_in_init = ini_valid && (cand_promote_page >= ini_first) &&
      ({1'b0, cand_promote_page} < {1'b0, ini_first} + {1'b0, ini_count});
  wire far_drop = (FAR_EN == 0) || !pol_en[3] || (far_state == `HIC_FAR_OFFLINE) || far_in_init ||
      (|far_match);
  wire far_open = (al_frames > pol_frame_low_wm) && (|far_free) && !ms_valid;

  assign ctx_ms_valid       = ms_valid || (cand_promote_valid && !far_drop && far_open);
  assign ctx_ms_kind        = ms_valid ? ms_kind : `HIC_MK_PROMOTE_FAR;
  assign ctx_ms_page        = ms_valid ? ms_page : cand_promote_page;
  assign ms_ready           = ctx_ms_ready;
  assign cand_promote_ready = far_drop || (far_open && ctx_ms_ready);

  wire far_start = cand_promote_valid && !far_drop && far_open && ctx_ms_ready;

  always @(posedge clk) begin : b_far_moves
    integer index;
    if (!rst_n) begin
      far_busy_reg <= {FarMoves{1'b0}};
      far_page_reg <= {(FarMoves * `HIC_PAGE_W) {1'b0}};
      far_ctx_reg  <= {(FarMoves * CTX_W) {1'b0}};
    end else begin
      for (index = 0; index < FarMoves; index = index + 1) begin
        if (far_start && far_slot[index]) begin
          far_busy_reg[index] <= 1'b1;
          far_page_reg[index*`HIC_PAGE_W+:`HIC_PAGE_W] <= cand_promote_page;
          far_ctx_reg[index*CTX_W+:CTX_W] <= ctx_ms_ctx;
        end else if (far_event[index]) begin
          far_busy_reg[index] <= 1'b0;
        end
      end
    end
  end

  assign walk_md_valid = md_valid && (!far_own || (md_requeue && md_kind == `HIC_MK_FRAME_COMPACT));
  assign walk_md_end = md_end && !far_own;

  // ----------------------------------------------------------------------------
  // Contexts
  // ----------------------------------------------------------------------------
  // Frame recovery of a paused walk demotes whatever POLICY_EN.DEMOTE holds.
  wire [3:0] ctx_pol_en = pol_en | {3'b000, frame_recover};

  wire                           ctx_ts_valid;
  wire [             TASK_W-1:0] ctx_ts_task;
  wire [                    2:0] ctx_ts_mode;
  wire [                    6:0] ctx_ts_lines;
  wire [   `HIC_BLOCK_LEN_W-1:0] ctx_ts_length;
  wire [              ListW-1:0] ctx_ts_src;
  wire [              ListW-1:0] ctx_ts_dst;
  wire [        `HIC_PAGE_W-1:0] ctx_ts_page;
  wire                           ctx_ts_src_chunks;
  wire                           ctx_ts_dst_chunks;
  wire                           ctx_ts_src_far;
  wire                           ctx_ts_dst_far;
  wire                           ctx_ts_redo;
  wire                           ctx_ts_demand;
  wire                           ctx_ts_trig;
  wire [         `HIC_TAG_W-1:0] ctx_ts_tag;
  wire [`HIC_LINE_IN_PAGE_W-1:0] ctx_ts_line;
  wire                           td_valid;
  wire [             TASK_W-1:0] td_task;
  wire [                    2:0] td_status;
  wire [          `HIC_CS_W-1:0] td_cs_status;
  wire [   `HIC_BLOCK_LEN_W-1:0] td_cs_length;
  wire [            DJ_JOBS-1:0] task_bad;
  wire                           ca_valid;
  wire                           ca_ready;
  wire [              CTX_W-1:0] ca_task;
  wire                           cn_valid;
  wire                           cn_ok;
  wire [         `HIC_IDX_W-1:0] cn_index;
  wire                           ctx_idle;

  hic_mig_ctx #(
      .FAR_EN  (FAR_EN),
      .CONTEXTS(CONTEXTS),
      .RESERVE (RESERVE),
      .CTX_W   (CTX_W),
      .TASK_W  (TASK_W)
  ) u_ctx (
      .clk              (clk),
      .rst_n            (rst_n),
      .mo_valid         (mo_valid),
      .mo_ready         (mo_ready),
      .mo_code          (mo_code),
      .mo_page          (mo_page),
      .mo_ctx           (mo_ctx),
      .mo_kind          (mo_kind),
      .mo_entry         (mo_entry),
      .mres_valid       (mres_valid),
      .mres_ctx         (mres_ctx),
      .mres_code        (mres_code),
      .mres_status      (mres_status),
      .mres_entry       (mres_entry),
      .fe_valid         (fe_valid),
      .fe_page          (fe_page),
      .wf_valid         (wf_valid),
      .ps_valid         (ps_valid),
      .ps_ctx           (ps_ctx),
      .ps_kind          (ps_kind),
      .ps_page          (ps_page),
      .ps_entry         (ps_entry),
      .ps_frame         (ps_frame),
      .ps_trig          (ps_trig),
      .ps_tag           (ps_tag),
      .ps_line          (ps_line),
      .ms_valid         (ctx_ms_valid),
      .ms_ready         (ctx_ms_ready),
      .ms_kind          (ctx_ms_kind),
      .ms_page          (ctx_ms_page),
      .ms_ctx           (ctx_ms_ctx),
      .md_valid         (md_valid),
      .md_ctx           (md_ctx),
      .md_page          (md_page),
      .md_status        (md_status),
      .md_end           (md_end),
      .md_requeue       (md_requeue),
      .md_kind          (md_kind),
      .ctx_busy         (ctx_busy),
      .ctx_taken        (ctx_taken),
      .ctx_far          (ctx_far),
      .dis_valid        (dis_valid),
      .dis_first        (dis_first),
      .dis_count        (dis_count),
      .bnd_chunk        (bnd_chunk),
      .bnd_frame        (bnd_frame),
      .far_state        (far_state),
      .ini_valid        (ini_valid),
      .ini_first        (ini_first),
      .ini_count        (ini_count),
      .hc_demote_valid  (cand_demote_valid),
      .hc_demote_ready  (cand_demote_ready),
      .hc_demote_page   (cand_demote_page),
      .pol_demote_budget(pol_demote_budget),
      .pol_frame_low_wm (pol_frame_low_wm),
      .pol_frame_high_wm(pol_frame_high_wm),
      .pol_en           (ctx_pol_en),
      .pol_demote_th    (pol_demote_th),
      .epoch_low        (epoch_low),
      .epoch_tick       (epoch_tick),
      .al_frames        (al_frames),
      .gp_req           (ctx_gp_req),
      .gp_count         (gp_count),
      .gp_frame_req     (gp_frame_req),
      .gp_frame_count   (gp_frame_count),
      .aq_valid         (aq_valid),
      .aq_ready         (aq_ready),
      .aq_pool          (aq_pool),
      .aq_walker        (aq_walker),
      .ar_valid         (ar_valid),
      .ar_pool          (ar_pool),
      .ar_ok            (ar_ok),
      .ar_index         (ar_index),
      .af_valid         (af_valid),
      .af_ready         (af_ready),
      .af_pool          (af_pool),
      .af_index         (af_index),
      .ts_valid         (ctx_ts_valid),
      .ts_task          (ctx_ts_task),
      .ts_mode          (ctx_ts_mode),
      .ts_lines         (ctx_ts_lines),
      .ts_length        (ctx_ts_length),
      .ts_src           (ctx_ts_src),
      .ts_dst           (ctx_ts_dst),
      .ts_page          (ctx_ts_page),
      .ts_src_chunks    (ctx_ts_src_chunks),
      .ts_dst_chunks    (ctx_ts_dst_chunks),
      .ts_src_far       (ctx_ts_src_far),
      .ts_dst_far       (ctx_ts_dst_far),
      .ts_redo          (ctx_ts_redo),
      .ts_demand        (ctx_ts_demand),
      .ts_trig          (ctx_ts_trig),
      .ts_tag           (ctx_ts_tag),
      .ts_line          (ctx_ts_line),
      .td_valid         (td_valid && !td_task[TASK_W-1]),
      .td_ctx           (td_task[CTX_W-1:0]),
      .td_status        (td_status),
      .td_cs_status     (td_cs_status),
      .td_cs_length     (td_cs_length),
      .ca_valid         (ca_valid),
      .ca_ready         (ca_ready),
      .ca_task          (ca_task),
      .cn_valid         (cn_valid),
      .cn_ok            (cn_ok),
      .cn_index         (cn_index),
      .demand_open      (demand_open),
      .ctx_idle         (ctx_idle)
  );

  assign gp_req     = ctx_gp_req || cmd_gp_req;
  assign al_reserve = pol_frame_low_wm;
  assign ctx_active = ctx_taken;

  // ----------------------------------------------------------------------------
  // Decompress-only jobs
  // ----------------------------------------------------------------------------
  wire                        dj_ts_valid;
  wire                        dj_ts_ready;
  wire [          TASK_W-1:0] dj_ts_task;
  wire [                 6:0] dj_ts_lines;
  wire [`HIC_BLOCK_LEN_W-1:0] dj_ts_length;
  wire [           ListW-1:0] dj_ts_src;
  wire [     `HIC_PAGE_W-1:0] dj_ts_page;
  wire                        dj_xo_ready;
  wire                        fv_valid;
  wire                        fv_ready;
  wire [      `HIC_TAG_W-1:0] fv_tag;
  wire [     `HIC_DATA_W-1:0] fv_data;
  wire [                 1:0] fv_resp;
  wire                        dj_idle;

  hic_mig_dj #(
      .JOBS  (DJ_JOBS),
      .TASK_W(TASK_W)
  ) u_dj (
      .clk      (clk),
      .rst_n    (rst_n),
      .dj_valid (dj_valid),
      .dj_ready (dj_ready),
      .dj_page  (dj_page),
      .dj_entry (dj_entry),
      .dj_tag   (dj_tag),
      .dj_line  (dj_line),
      .ts_valid (dj_ts_valid),
      .ts_ready (dj_ts_ready),
      .ts_task  (dj_ts_task),
      .ts_lines (dj_ts_lines),
      .ts_length(dj_ts_length),
      .ts_src   (dj_ts_src),
      .ts_page  (dj_ts_page),
      .td_valid (td_valid && td_task[TASK_W-1]),
      .td_job   (td_task[TASK_W-2:0]),
      .job_bad  (task_bad),
      .xo_valid (xo_valid && xo_job[TASK_W-1]),
      .xo_ready (dj_xo_ready),
      .xo_job   (xo_job[TASK_W-2:0]),
      .xo_line  (xo_line),
      .xo_data  (xo_data),
      .xs_valid (xs_valid && xs_job[TASK_W-1]),
      .xs_job   (xs_job[TASK_W-2:0]),
      .xs_ok    (xs_ok),
      .fv_valid (fv_valid),
      .fv_ready (fv_ready),
      .fv_tag   (fv_tag),
      .fv_data  (fv_data),
      .fv_resp  (fv_resp),
      .dj_idle  (dj_idle)
  );

  // ----------------------------------------------------------------------------
  // Copier
  // ----------------------------------------------------------------------------
  // Context task starts are pulses, so a decompress-only start waits for them.
  localparam [2:0] ModeRead = 3'd5;

  wire ts_valid = ctx_ts_valid || dj_ts_valid;
  wire ts_ready;
  assign dj_ts_ready = ts_ready && !ctx_ts_valid;

  wire                   pf_valid;
  wire                   pf_ready;
  wire [ `HIC_TAG_W-1:0] pf_tag;
  wire [`HIC_DATA_W-1:0] pf_data;
  wire [            1:0] pf_resp;
  wire                   copy_xo_ready;
  wire                   copy_idle;

  hic_mig_copy #(
      .FAR_EN    (FAR_EN),
      .ERR_DROP_W(ERR_DROP_W),
      .CONTEXTS  (CONTEXTS),
      .TASKS     (TASKS),
      .SLOTS     (SLOTS),
      .DJ_JOBS   (DJ_JOBS),
      .CTX_W     (CTX_W),
      .TASK_W    (TASK_W)
  ) u_copy (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_mgd_base (cfg_mgd_base),
      .ts_valid     (ts_valid),
      .ts_ready     (ts_ready),
      .ts_task      (ctx_ts_valid ? ctx_ts_task : dj_ts_task),
      .ts_mode      (ctx_ts_valid ? ctx_ts_mode : ModeRead),
      .ts_lines     (ctx_ts_valid ? ctx_ts_lines : dj_ts_lines),
      .ts_length    (ctx_ts_valid ? ctx_ts_length : dj_ts_length),
      .ts_src       (ctx_ts_valid ? ctx_ts_src : dj_ts_src),
      .ts_dst       (ctx_ts_dst),
      .ts_page      (ctx_ts_valid ? ctx_ts_page : dj_ts_page),
      .ts_src_chunks(ctx_ts_valid ? ctx_ts_src_chunks : 1'b1),
      .ts_dst_chunks(ctx_ts_valid && ctx_ts_dst_chunks),
      .ts_src_far   (ctx_ts_valid && ctx_ts_src_far),
      .ts_dst_far   (ctx_ts_valid && ctx_ts_dst_far),
      .ts_redo      (ctx_ts_valid && ctx_ts_redo),
      .ts_demand    (ctx_ts_valid ? ctx_ts_demand : 1'b1),
      .ctx_waited   (ctx_waited),
      .ts_trig      (ctx_ts_valid && ctx_ts_trig),
      .ts_tag       (ctx_ts_tag),
      .ts_line      (ctx_ts_line),
      .td_valid     (td_valid),
      .td_task      (td_task),
      .td_status    (td_status),
      .td_cs_status (td_cs_status),
      .td_cs_length (td_cs_length),
      .task_bad     (task_bad),
      .ca_valid     (ca_valid),
      .ca_ready     (ca_ready),
      .ca_task      (ca_task),
      .cn_valid     (cn_valid),
      .cn_ok        (cn_ok),
      .cn_index     (cn_index),
      .gr_valid     (gr_valid),
      .gr_ready     (gr_ready),
      .gr_addr      (gr_addr),
      .gr_slot      (gr_slot),
      .grr_valid    (grr_valid),
      .grr_slot     (grr_slot),
      .grr_data     (grr_data),
      .grr_resp     (grr_resp),
      .gw_valid     (gw_valid),
      .gw_ready     (gw_ready),
      .gw_addr      (gw_addr),
      .gw_slot      (gw_slot),
      .gw_data      (gw_data),
      .gw_strb      (gw_strb),
      .gbr_valid    (gbr_valid),
      .gbr_slot     (gbr_slot),
      .gbr_resp     (gbr_resp),
      .fq_valid     (fq_valid),
      .fq_ready     (fq_ready),
      .fq_write     (fq_write),
      .fq_addr      (fq_addr),
      .fq_slot      (fq_slot),
      .fq_data      (fq_data),
      .fqr_valid    (fqr_valid),
      .fqr_ready    (fqr_ready),
      .fqr_slot     (fqr_slot),
      .fqr_data     (fqr_data),
      .fqr_resp     (fqr_resp),
      .fqb_valid    (fqb_valid),
      .fqb_slot     (fqb_slot),
      .fqb_resp     (fqb_resp),
      .cj_valid     (cj_valid),
      .cj_ready     (cj_ready),
      .cj_ctx       (cj_ctx),
      .ci_valid     (ci_valid),
      .ci_ready     (ci_ready),
      .ci_ctx       (ci_ctx),
      .ci_data      (ci_data),
      .co_valid     (co_valid),
      .co_ready     (co_ready),
      .co_ctx       (co_ctx),
      .co_index     (co_index),
      .co_data      (co_data),
      .cs_valid     (cs_valid),
      .cs_ctx       (cs_ctx),
      .cs_status    (cs_status),
      .cs_length    (cs_length),
      .cx_valid     (cx_valid),
      .cx_ctx       (cx_ctx),
      .xj_valid     (xj_valid),
      .xj_ready     (xj_ready),
      .xj_job       (xj_job),
      .xj_length    (xj_length),
      .xj_demand    (xj_demand),
      .xj_spare     (xj_spare),
      .xj_urgent    (xj_urgent),
      .xi_valid     (xi_valid),
      .xi_ready     (xi_ready),
      .xi_job       (xi_job),
      .xi_data      (xi_data),
      .xo_valid     (xo_valid && !xo_job[TASK_W-1]),
      .xo_ready     (copy_xo_ready),
      .xo_job       (xo_job),
      .xo_line      (xo_line),
      .xo_data      (xo_data),
      .xs_valid     (xs_valid),
      .xs_job       (xs_job),
      .xs_ok        (xs_ok),
      .xs_reason    (xs_reason),
      .lc_valid     (lc_valid),
      .lc_ready     (lc_ready),
      .lc_ctx       (lc_ctx),
      .lc_line      (lc_line),
      .lc_redo      (lc_redo),
      .lcr_valid    (lcr_valid),
      .lcr_ctx      (lcr_ctx),
      .lcr_line     (lcr_line),
      .lcr_go       (lcr_go),
      .ld_valid     (ld_valid),
      .ld_ctx       (ld_ctx),
      .ld_line      (ld_line),
      .ld_ok        (ld_ok),
      .pf_valid     (pf_valid),
      .pf_ready     (pf_ready),
      .pf_tag       (pf_tag),
      .pf_data      (pf_data),
      .pf_resp      (pf_resp),
      .err_valid    (err_valid),
      .err_rec      (err_rec),
      .err_drop     (err_drop),
      .copy_idle    (copy_idle)
  );

  assign xo_ready = xo_job[TASK_W-1] ? dj_xo_ready : copy_xo_ready;

  // ----------------------------------------------------------------------------
  // Forwarded lines: promote triggers and decompress-only reads alternate
  // ----------------------------------------------------------------------------
  // A line offered and not taken keeps its source until taken, whichever
  // source turns valid meanwhile.
  reg  fr_turn_reg;
  reg  fr_held_reg;
  reg  fr_held_dj_reg;
  wire fr_take_dj = fr_held_reg ? fr_held_dj_reg : (fv_valid && (!pf_valid || fr_turn_reg));

  assign fr_valid = pf_valid || fv_valid;
  assign fr_tag   = fr_take_dj ? fv_tag : pf_tag;
  assign fr_data  = fr_take_dj ? fv_data : pf_data;
  assign fr_resp  = fr_take_dj ? fv_resp : pf_resp;
  assign fv_ready = fr_take_dj && fr_ready;
  assign pf_ready = !fr_take_dj && fr_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      fr_turn_reg    <= 1'b0;
      fr_held_reg    <= 1'b0;
      fr_held_dj_reg <= 1'b0;
    end else begin
      if (fr_valid && fr_ready) begin
        fr_turn_reg <= !fr_take_dj;
      end
      fr_held_reg    <= fr_valid && !fr_ready;
      fr_held_dj_reg <= fr_take_dj;
    end
  end

  assign mig_idle = ctx_idle && copy_idle && dj_idle && cmd_idle;

endmodule
