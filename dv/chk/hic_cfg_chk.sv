// ============================================================================
// hic_cfg_chk.sv : APB, queue, interrupt, error log and geometry checks
// ============================================================================

`include "hic_defs.vh"

module hic_cfg_chk #(
    parameter integer FAR_EN = 0
) (
    input wire clk,
    input wire rst_n,

    input wire                       s_apb_psel,
    input wire                       s_apb_penable,
    input wire                       s_apb_pwrite,
    input wire [`HIC_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [`HIC_APB_DATA_W-1:0] s_apb_pwdata,
    input wire [                3:0] s_apb_pstrb,
    input wire [                2:0] s_apb_pprot,
    input wire                       s_apb_pready,
    input wire                       s_apb_pslverr,

    input wire                   cfg_enable,
    input wire [`HIC_PAGE_W-1:0] cfg_host_pages,
    input wire [`HIC_PAGE_W-1:0] cfg_tt_base,
    input wire [`HIC_PAGE_W-1:0] cfg_cbmp_base,
    input wire [`HIC_PAGE_W-1:0] cfg_fbmp_base,
    input wire [`HIC_PAGE_W-1:0] cfg_mgd_base,
    input wire [ `HIC_IDX_W-1:0] cfg_mgd_chunks,
    input wire [ `HIC_IDX_W-1:0] cfg_pool_limit,
    input wire [`HIC_PAGE_W-1:0] cfg_far_base,
    input wire [ `HIC_IDX_W-1:0] cfg_far_frames,

    // log internals
    input wire [4:0] lane_valid,
    input wire [4:0] hold_valid,
    input wire [4:0] grant,
    input wire [4:0] arrival_drop,
    input wire       grant_drop,
    input wire       elog_push,
    input wire       elog_pop,
    input wire       elog_full,
    input wire       elog_empty,
    input wire [4:0] elog_count,
    input wire       overflow,
    input wire [5:0] drop_sum,
    input wire       geometry_lock,

    // command and completion queues
    input wire                      cmd_valid,
    input wire                      cmd_ready,
    input wire [`HIC_CMD_REC_W-1:0] cmd_rec,
    input wire                      cpl_valid,
    input wire                      cpl_ready,
    input wire [`HIC_CPL_REC_W-1:0] cpl_rec,
    input wire                      cmd_push,
    input wire                      cmd_full,
    input wire [               3:0] cmd_count,
    input wire                      cpl_pop,
    input wire [               3:0] cpl_count,

    // interrupts and epochs
    input wire [ 3:0] irq_set,
    input wire [ 3:0] irq_status,
    input wire [ 3:0] irq_enable,
    input wire        irq,
    input wire        epoch_tick,
    input wire [31:0] epoch,
    input wire        policy_copied,
    input wire        cfg_far_online
);

  localparam int ElogDepth = 16;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Reset history must be known before the first clock edge, so these two
  // testbench flags start from a declared value.
  /* verilator lint_off PROCASSINIT */
  logic was_reset = 1'b0;
  logic running = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    was_reset <= !rst_n;
    running   <= rst_n;
  end

  wire setup_phase = s_apb_psel && !s_apb_penable;
  wire access_phase = s_apb_psel && s_apb_penable;

  // ----------------------------------------------------------------------------
  // APB requester
  // ----------------------------------------------------------------------------
  access_after_setup :
  assert property (running && access_phase |-> $past(setup_phase));
  setup_then_access :
  assert property (setup_phase |=> access_phase);
  access_stable :
  assert property (running && access_phase |-> $stable(
      s_apb_paddr
  ) && $stable(
      s_apb_pwrite
  ) && $stable(
      s_apb_pwdata
  ) && $stable(
      s_apb_pstrb
  ) && $stable(
      s_apb_pprot
  ));
  read_strobes_low :
  assert property (s_apb_psel && !s_apb_pwrite |-> s_apb_pstrb == 4'd0);

  // ----------------------------------------------------------------------------
  // APB completer
  // ----------------------------------------------------------------------------
  no_wait_states :
  assert property (access_phase |-> s_apb_pready);
  ready_in_access_only :
  assert property (s_apb_pready |-> access_phase);
  error_in_access_only :
  assert property (s_apb_pslverr |-> s_apb_pready);
  quiet_after_reset :
  assert property (disable iff (1'b0) was_reset |-> !s_apb_pready && !s_apb_pslverr);

  // ----------------------------------------------------------------------------
  // Error log
  // ----------------------------------------------------------------------------
  longint unsigned records_in;
  longint unsigned records_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      records_in  <= 0;
      records_out <= 0;
    end else begin
      records_in  <= records_in + $countones(lane_valid);
      records_out <= records_out + 64'(elog_push) + 64'(grant_drop) + $countones(arrival_drop);
    end
  end

  push_not_full :
  assert property (elog_push |-> !elog_full);
  pop_not_empty :
  assert property (elog_pop |-> !elog_empty);
  count_bounded :
  assert property (32'(elog_count) <= ElogDepth);
  grant_one_waiting :
  assert property ($onehot0(
      grant
  ) && (grant & ~hold_valid) == '0 && ((hold_valid != '0) == (grant != '0)));
  records_conserved :
  assert property (records_in - records_out == 64'($countones(hold_valid)));
  drop_sets_overflow :
  assert property (running && $past(drop_sum) != '0 |-> overflow);

  // ----------------------------------------------------------------------------
  // Command lane to the command block
  // ----------------------------------------------------------------------------
  localparam int QueueDepth = 8;

  cmd_held :
  assert property (cmd_valid && !cmd_ready |=> cmd_valid && $stable(cmd_rec));
  cmd_from_queue :
  assert property (cmd_valid == (cmd_count != 0));
  cmd_count_bounded :
  assert property (32'(cmd_count) <= QueueDepth);
  cmd_push_room :
  assert property (cmd_push |-> !cmd_full);
  cmd_count_step :
  assert property (cmd_push && !(cmd_valid && cmd_ready) |=> cmd_count == $past(cmd_count) + 1'b1);
  cmd_count_drop :
  assert property (!cmd_push && cmd_valid && cmd_ready |=> cmd_count == $past(cmd_count) - 1'b1);

  // ----------------------------------------------------------------------------
  // Completion lane from the command block
  // ----------------------------------------------------------------------------
  // The command block holds a completion until the queue takes it.
  cpl_held :
  assert property (cpl_valid && !cpl_ready |=> cpl_valid && $stable(cpl_rec));
  cpl_ready_room :
  assert property (cpl_ready == (32'(cpl_count) < QueueDepth));
  cpl_count_step :
  assert property (cpl_valid && cpl_ready && !cpl_pop |=> cpl_count == $past(cpl_count) + 1'b1);
  cpl_pop_not_empty :
  assert property (cpl_pop |-> cpl_count != 0);
  cpl_status_defined :
  assert property (cpl_valid |-> cpl_rec[19:16] <= `HIC_CPL_BAD_COMMAND);

  // ----------------------------------------------------------------------------
  // Interrupts, epochs and the far enable pulse
  // ----------------------------------------------------------------------------
  irq_done_on_push :
  assert property (cpl_valid && cpl_ready |-> irq_set[0]);
  irq_set_wins :
  assert property (irq_set != '0 |=> (irq_status & $past(irq_set)) == $past(irq_set));
  irq_level :
  assert property (irq == ((irq_status & irq_enable) != '0));
  irq_low_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !irq);
  epoch_advances_on_tick :
  assert property (running && $past(rst_n) && epoch_tick |-> epoch == $past(epoch) + 1);
  epoch_stable_between_ticks :
  assert property (running && $past(rst_n) && !epoch_tick |-> epoch == $past(epoch));
  tick_spacing :
  assert property (epoch_tick |=> !epoch_tick);
  copy_at_tick :
  assert property (policy_copied |-> epoch_tick);
  far_online_once :
  assert property (running && cfg_far_online |-> FAR_EN != 0 && geometry_lock &&
                   !$past(geometry_lock));

  // ----------------------------------------------------------------------------
  // Geometry
  // ----------------------------------------------------------------------------
  lock_on_enable :
  assert property (cfg_enable |-> geometry_lock);
  lock_sticky :
  assert property (geometry_lock |=> geometry_lock);
  geometry_frozen :
  assert property (geometry_lock |=> $stable(
      cfg_host_pages
  ) && $stable(
      cfg_tt_base
  ) && $stable(
      cfg_cbmp_base
  ) && $stable(
      cfg_fbmp_base
  ) && $stable(
      cfg_mgd_base
  ) && $stable(
      cfg_mgd_chunks
  ) && $stable(
      cfg_pool_limit
  ) && $stable(
      cfg_far_base
  ) && $stable(
      cfg_far_frames
  ));

endmodule

`ifndef HIC_GLS_CFG
bind hic_cfg hic_cfg_chk #(
    .FAR_EN(FAR_EN)
) u_hic_cfg_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_apb_psel    (s_apb_psel),
    .s_apb_penable (s_apb_penable),
    .s_apb_pwrite  (s_apb_pwrite),
    .s_apb_paddr   (s_apb_paddr),
    .s_apb_pwdata  (s_apb_pwdata),
    .s_apb_pstrb   (s_apb_pstrb),
    .s_apb_pprot   (s_apb_pprot),
    .s_apb_pready  (s_apb_pready),
    .s_apb_pslverr (s_apb_pslverr),
    .cfg_enable    (cfg_enable),
    .cfg_host_pages(cfg_host_pages),
    .cfg_tt_base   (cfg_tt_base),
    .cfg_cbmp_base (cfg_cbmp_base),
    .cfg_fbmp_base (cfg_fbmp_base),
    .cfg_mgd_base  (cfg_mgd_base),
    .cfg_mgd_chunks(cfg_mgd_chunks),
    .cfg_pool_limit(cfg_pool_limit),
    .cfg_far_base  (cfg_far_base),
    .cfg_far_frames(cfg_far_frames),
    .lane_valid    (lane_valid),
    .hold_valid    (hold_valid_reg),
    .grant         (grant),
    .arrival_drop  (arrival_drop),
    .grant_drop    (grant_drop),
    .elog_push     (elog_push),
    .elog_pop      (elog_pop),
    .elog_full     (elog_full),
    .elog_empty    (elog_empty),
    .elog_count    (elog_count),
    .overflow      (overflow_reg),
    .drop_sum      (drop_sum),
    .geometry_lock (geometry_lock_reg),
    .cmd_valid     (cmd_valid),
    .cmd_ready     (cmd_ready),
    .cmd_rec       (cmd_rec),
    .cpl_valid     (cpl_valid),
    .cpl_ready     (cpl_ready),
    .cpl_rec       (cpl_rec),
    .cmd_push      (cmd_push),
    .cmd_full      (cmd_full),
    .cmd_count     (cmd_count),
    .cpl_pop       (cpl_pop),
    .cpl_count     (cpl_count),
    .irq_set       (irq_set),
    .irq_status    (irq_status_reg),
    .irq_enable    (irq_enable_reg),
    .irq           (irq),
    .epoch_tick    (epoch_tick),
    .epoch         (epoch),
    .policy_copied (policy_copied),
    .cfg_far_online(cfg_far_online)
);
`endif
