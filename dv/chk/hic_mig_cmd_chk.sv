// ============================================================================
// hic_mig_cmd_chk.sv : command block and walker handshake checks
// ============================================================================

`include "hic_defs.vh"

module hic_mig_cmd_chk #(
    parameter integer FAR_EN = 0
) (
    input wire clk,
    input wire rst_n,

    input wire                      cmd_valid,
    input wire                      cmd_ready,
    input wire                      cpl_valid,
    input wire                      cpl_ready,
    input wire [`HIC_CPL_REC_W-1:0] cpl_rec,
    input wire                      st_busy,
    input wire                      st_gap,
    input wire [               1:0] st_far,
    input wire                      cmd_idle,

    input wire                   mc_cmd_valid,
    input wire                   mc_cmd_ready,
    input wire                   mc_cmd_flush,
    input wire [`HIC_PAGE_W-1:0] mc_cmd_page,
    input wire [`HIC_PAGE_W-1:0] mc_cmd_count,

    input wire                   ab_valid,
    input wire                   ab_ready,
    input wire [`HIC_POOL_W-1:0] ab_pool,
    input wire [ `HIC_IDX_W-1:0] ab_bound,
    input wire [            1:0] al_op,
    input wire                   al_busy,

    input wire                  gp_req,
    input wire [`HIC_IDX_W-1:0] bnd_chunk,
    input wire [`HIC_IDX_W-1:0] bnd_frame
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ----------------------------------------------------------------------------
  // Command and completion lanes
  // ----------------------------------------------------------------------------
  one_command :
  assert property (cmd_ready |-> !st_busy && cmd_idle);
  busy_after_accept :
  assert property (cmd_valid && cmd_ready |=> st_busy);
  cpl_while_busy :
  assert property (cpl_valid |-> st_busy);
  cpl_held :
  assert property (cpl_valid && !cpl_ready |=> cpl_valid && $stable(cpl_rec));
  cpl_ends_command :
  assert property (cpl_valid && cpl_ready |=> !st_busy);
  bad_command_counts_zero :
  assert property (cpl_valid && cpl_rec[19:16] == `HIC_CPL_BAD_COMMAND |-> cpl_rec[63:32] == 0);
  status_defined :
  assert property (cpl_valid |-> cpl_rec[19:16] <= `HIC_CPL_BAD_COMMAND && cpl_rec[31:20] == 0);

  // ----------------------------------------------------------------------------
  // Requests to the cache and the allocator
  // ----------------------------------------------------------------------------
  mc_cmd_held :
  assert property (mc_cmd_valid && !mc_cmd_ready |=> mc_cmd_valid && $stable(
      {mc_cmd_flush, mc_cmd_page, mc_cmd_count}
  ));
  ab_held :
  assert property (ab_valid && !ab_ready |=> ab_valid && $stable({ab_pool, ab_bound}));
  ab_pool_defined :
  assert property (ab_valid |-> ab_pool <= `HIC_POOL_FAR);
  far_pool_only_in_f :
  assert property (ab_valid && ab_pool == `HIC_POOL_FAR |-> FAR_EN != 0);
  al_op_on_idle :
  assert property (al_op != 2'd0 |-> !al_busy && st_busy && al_op != 2'd3);
  ab_not_with_op :
  assert property (ab_valid |-> al_op == 2'd0);

  // ----------------------------------------------------------------------------
  // Bounds, grace periods and far state
  // ----------------------------------------------------------------------------
  bounds_ordered :
  assert property (bnd_chunk <= bnd_frame);
  gap_means_split :
  assert property (st_gap |-> bnd_chunk != bnd_frame);
  split_only_in_resize_or_gap :
  assert property (!st_busy && bnd_chunk != bnd_frame |-> st_gap);
  grace_in_command :
  assert property (gp_req |-> st_busy);
  far_offline_in_n :
  assert property (FAR_EN == 0 |-> st_far == `HIC_FAR_OFFLINE);
  draining_in_command :
  assert property (st_far == `HIC_FAR_DRAINING |-> st_busy);
  far_state_defined :
  assert property (st_far != 2'd3);

endmodule

module hic_mig_cmd_walk_chk #(
    parameter integer FAR_EN   = 0,
    parameter integer CONTEXTS = `HIC_LK_ENTRIES
) (
    input wire clk,
    input wire rst_n,

    input wire                   walk_start,
    input wire                   walk_busy,
    input wire [            1:0] walk_mode,
    input wire                   wm_valid,
    input wire                   wm_ready,
    input wire [`HIC_LINE_W-1:0] wm_addr,
    input wire [`HIC_DSRC_W-1:0] wm_src,
    input wire                   wmr_valid,
    input wire [`HIC_DSRC_W-1:0] wmr_src,
    input wire                   ms_valid,
    input wire                   ms_ready,
    input wire [  `HIC_MK_W-1:0] ms_kind,
    input wire [`HIC_PAGE_W-1:0] ms_page,
    input wire                   md_valid,
    input wire                   md_end,
    input wire                   fix_push,
    input wire                   fix_full,
    input wire                   fix_empty,
    input wire [            7:0] moves_out,
    input wire [            7:0] source_busy,
    input wire                   even_push,
    input wire                   even_full,
    input wire                   odd_push,
    input wire                   odd_full,
    input wire                   stop
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Reset history must be known before the first clock edge, so this
  // testbench flag starts from a declared value. A property that reads a
  // past value holds only once rst_n was high at the edge before, because
  // after a reset of one edge that value is from before the reset.
  /* verilator lint_off PROCASSINIT */
  logic running = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) running <= rst_n;

  // ----------------------------------------------------------------------------
  // Table reads
  // ----------------------------------------------------------------------------
  wm_held :
  assert property (wm_valid && !wm_ready |=> wm_valid && $stable({wm_addr, wm_src}));
  wm_source_range :
  assert property (wm_valid |-> wm_src >= `HIC_MSRC_WALK_LO && wm_src < `HIC_MSRC_HEAT_LO);
  wm_source_reserved :
  assert property (wm_valid |-> source_busy[wm_src[2:0]]);
  wmr_source_range :
  assert property (wmr_valid |-> wmr_src >= `HIC_MSRC_WALK_LO && wmr_src < `HIC_MSRC_HEAT_LO);
  wmr_expected :
  assert property (wmr_valid |-> source_busy[wmr_src[2:0]]);
  reads_only_in_walk :
  assert property (wm_valid |-> walk_busy);

  // ----------------------------------------------------------------------------
  // Move queues and starts
  // ----------------------------------------------------------------------------
  even_no_overflow :
  assert property (even_push |-> !even_full);
  odd_no_overflow :
  assert property (odd_push |-> !odd_full);
  ms_held :
  assert property (ms_valid && !ms_ready |=> ms_valid && $stable({ms_kind, ms_page}));
  ms_kind_of_mode :
  assert property (ms_valid |-> (walk_mode == 2'd0 && (ms_kind == `HIC_MK_EVACUATE ||
      ms_kind == `HIC_MK_FRAME_COMPACT)) || (walk_mode == 2'd1 && ms_kind == `HIC_MK_CHUNK_COMPACT) ||
      (walk_mode == 2'd2 && ms_kind == `HIC_MK_PROMOTE) ||
      (walk_mode == 2'd3 && ms_kind == `HIC_MK_PROMOTE_FAR && FAR_EN != 0));
  md_matches_start :
  assert property (md_valid && md_end |-> moves_out != 0 || (ms_valid && ms_ready));
  fix_no_overflow :
  assert property (fix_push |-> !fix_full);
  walk_ends_with_fixes_done :
  assert property (running && $fell(walk_busy) |-> $past(fix_empty));
  moves_bounded :
  assert property (moves_out <= CONTEXTS);
  start_only_when_idle :
  assert property (walk_start |-> !walk_busy && moves_out == 0 && source_busy == 0);
  no_start_after_stop :
  assert property (stop && !ms_valid |=> !ms_valid);

endmodule

bind hic_mig_cmd hic_mig_cmd_chk #(
    .FAR_EN(FAR_EN)
) u_hic_mig_cmd_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .cmd_valid   (cmd_valid),
    .cmd_ready   (cmd_ready),
    .cpl_valid   (cpl_valid),
    .cpl_ready   (cpl_ready),
    .cpl_rec     (cpl_rec),
    .st_busy     (st_busy),
    .st_gap      (st_gap),
    .st_far      (st_far),
    .cmd_idle    (cmd_idle),
    .mc_cmd_valid(mc_cmd_valid),
    .mc_cmd_ready(mc_cmd_ready),
    .mc_cmd_flush(mc_cmd_flush),
    .mc_cmd_page (mc_cmd_page),
    .mc_cmd_count(mc_cmd_count),
    .ab_valid    (ab_valid),
    .ab_ready    (ab_ready),
    .ab_pool     (ab_pool),
    .ab_bound    (ab_bound),
    .al_op       (al_op),
    .al_busy     (al_busy),
    .gp_req      (gp_req),
    .bnd_chunk   (bnd_chunk),
    .bnd_frame   (bnd_frame)
);

bind hic_mig_cmd_walk hic_mig_cmd_walk_chk #(
    .FAR_EN(FAR_EN)
) u_hic_mig_cmd_walk_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .walk_start (walk_start),
    .walk_busy  (walk_busy),
    .walk_mode  (walk_mode),
    .wm_valid   (wm_valid),
    .wm_ready   (wm_ready),
    .wm_addr    (wm_addr),
    .wm_src     (wm_src),
    .wmr_valid  (wmr_valid),
    .wmr_src    (wmr_src),
    .ms_valid   (ms_valid),
    .ms_ready   (ms_ready),
    .ms_kind    (ms_kind),
    .ms_page    (ms_page),
    .md_valid   (md_valid),
    .md_end     (md_end),
    .fix_push   (fix_push),
    .fix_full   (fix_full),
    .fix_empty  (fix_empty),
    .moves_out  (moves_out_reg),
    .source_busy(source_busy_reg),
    .even_push  (even_push),
    .even_full  (even_full),
    .odd_push   (odd_push),
    .odd_full   (odd_full),
    .stop       (stop_reg)
);
