// ============================================================================
// hic_mig_cmd.v : command sequencer, pool bounds and disabled ranges
// ============================================================================

`include "hic_defs.vh"

module hic_mig_cmd #(
    parameter integer FAR_EN   = 0,
    parameter integer CONTEXTS = `HIC_LK_ENTRIES
) (
    input wire clk,
    input wire rst_n,

    // commands from hic_cfg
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
    input  wire                      cfg_far_online,
    output wire                      cmd_idle,

    // range commands of the metadata cache
    output wire                   mc_cmd_valid,
    input  wire                   mc_cmd_ready,
    output wire                   mc_cmd_flush,
    output wire [`HIC_PAGE_W-1:0] mc_cmd_page,
    output wire [`HIC_PAGE_W-1:0] mc_cmd_count,
    input  wire                   mc_cmd_done,
    input  wire [            1:0] mc_cmd_status,
    input  wire [`HIC_PAGE_W-1:0] mc_cmd_result,

    // allocator bounds, exclusion and bulk operations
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
    output wire                   frame_recover,

    // page moves in the context block
    output wire                     ms_valid,
    input  wire                     ms_ready,
    output wire [    `HIC_MK_W-1:0] ms_kind,
    output wire [  `HIC_PAGE_W-1:0] ms_page,
    input  wire                     md_valid,
    input  wire [  `HIC_PAGE_W-1:0] md_page,
    input  wire [    `HIC_MD_W-1:0] md_status,
    input  wire                     md_end,
    input  wire                     md_requeue,
    input  wire [    `HIC_MK_W-1:0] md_kind,
    input  wire [     CONTEXTS-1:0] ctx_busy,
    input  wire [     CONTEXTS-1:0] ctx_far,
    output wire [              3:0] dis_valid,
    output wire [4*`HIC_PAGE_W-1:0] dis_first,
    output wire [4*`HIC_PAGE_W-1:0] dis_count,
    output wire [   `HIC_IDX_W-1:0] bnd_chunk,
    output wire [   `HIC_IDX_W-1:0] bnd_frame,
    output wire [              1:0] far_state,
    output wire                     ini_valid,
    output wire [  `HIC_PAGE_W-1:0] ini_first,
    output wire [  `HIC_PAGE_W-1:0] ini_count,

    // grace periods
    output wire       gp_req,
    input  wire [3:0] gp_count,

    // policy and geometry
    input wire [ `HIC_IDX_W-1:0] pol_frame_low_wm,
    input wire [ `HIC_IDX_W-1:0] pol_frame_high_wm,
    input wire                   epoch_tick,
    input wire [`HIC_PAGE_W-1:0] cfg_host_pages,
    input wire [`HIC_PAGE_W-1:0] cfg_tt_base,
    input wire [ `HIC_IDX_W-1:0] cfg_mgd_chunks,
    input wire [ `HIC_IDX_W-1:0] cfg_pool_limit,
    input wire [ `HIC_IDX_W-1:0] cfg_far_frames,

    // walker table reads
    output wire                   wm_valid,
    input  wire                   wm_ready,
    output wire [`HIC_LINE_W-1:0] wm_addr,
    output wire [`HIC_DSRC_W-1:0] wm_src,
    input  wire                   wmr_valid,
    input  wire [`HIC_DSRC_W-1:0] wmr_src,
    input  wire [`HIC_DATA_W-1:0] wmr_data,
    input  wire [            1:0] wmr_resp
);

  localparam integer PageW = `HIC_PAGE_W;
  localparam integer IdxW = `HIC_IDX_W;
  localparam integer ArgW = 32;
  localparam integer CountW = 32;
  localparam integer Ranges = 4;
  localparam integer Contexts = CONTEXTS;
  localparam integer GraceW = 4;
  localparam [GraceW-1:0] GraceSteps = 4'd2;
  localparam [11:0] PoolStepMask = 12'hFFF;
  localparam integer SettleW = 3;
  localparam [SettleW-1:0] SettleLast = 3'd4;

  // sequencer states
  localparam integer StateW = 5;
  localparam [StateW-1:0] StIdle = 5'd0;
  localparam [StateW-1:0] StDecode = 5'd1;
  localparam [StateW-1:0] StFence = 5'd2;
  localparam [StateW-1:0] StSettle = 5'd3;
  localparam [StateW-1:0] StAllocWait = 5'd4;
  localparam [StateW-1:0] StQuiesce = 5'd5;
  localparam [StateW-1:0] StFlush = 5'd6;
  localparam [StateW-1:0] StFlushWait = 5'd7;
  localparam [StateW-1:0] StInit = 5'd8;
  localparam [StateW-1:0] StInitWait = 5'd9;
  localparam [StateW-1:0] StAllocOp = 5'd10;
  localparam [StateW-1:0] StWalk = 5'd11;
  localparam [StateW-1:0] StGrace = 5'd12;
  localparam [StateW-1:0] StBoundChunk = 5'd13;
  localparam [StateW-1:0] StBoundFrame = 5'd14;
  localparam [StateW-1:0] StFarOpen = 5'd15;
  localparam [StateW-1:0] StDone = 5'd16;

  // walker modes
  localparam [1:0] ModeResize = 2'd0;
  localparam [1:0] ModeCompact = 2'd1;
  localparam [1:0] ModeDisable = 2'd2;
  localparam [1:0] ModeDrain = 2'd3;

  // allocator bulk operations
  localparam [1:0] AlNone = 2'd0;
  localparam [1:0] AlReturn = 2'd1;
  localparam [1:0] AlClear = 2'd2;

  // far pool bound values
  localparam [IdxW-1:0] FarClose = 28'd0;
  localparam [IdxW-1:0] FarOpen = 28'd1;

  // ----------------------------------------------------------------------------
  // Command record
  // ----------------------------------------------------------------------------
  reg  [    StateW-1:0] state_reg;
  reg  [    StateW-1:0] resume_reg;
  reg                   active_reg;
  reg  [           7:0] opcode_reg;
  reg  [           7:0] tag_reg;
  reg  [      ArgW-1:0] arg0_reg;
  reg  [      ArgW-1:0] arg1_reg;
  reg                   clear_reg;
  reg  [`HIC_CPL_W-1:0] status_reg;
  reg  [    CountW-1:0] count_reg;
  reg                   far_pending_reg;

  wire                  accept = cmd_valid && cmd_ready;

  assign cmd_ready = (state_reg == StIdle) && !far_pending_reg;

  wire is_init = (opcode_reg == `HIC_CMD_INIT);
  wire is_resize = (opcode_reg == `HIC_CMD_RESIZE);
  wire is_disable = (opcode_reg == `HIC_CMD_RANGE_DISABLE);
  wire is_enable = (opcode_reg == `HIC_CMD_RANGE_ENABLE);
  wire is_compact = (opcode_reg == `HIC_CMD_COMPACT);
  wire is_drain = (opcode_reg == `HIC_CMD_FAR_DRAIN) && (FAR_EN != 0);
  wire is_online = (opcode_reg == `HIC_CMD_FAR_ONLINE) && (FAR_EN != 0);
  wire is_flush = (opcode_reg == `HIC_CMD_FLUSH);

  // ----------------------------------------------------------------------------
  // Pool bounds
  // ----------------------------------------------------------------------------
  // Until the first RESIZE the bounds and the limit follow the programmed
  // POOL_LIMIT, which software may still change before geometry locks.
  reg resized_reg;
  reg [IdxW-1:0] chunk_bound_reg;
  reg [IdxW-1:0] frame_bound_reg;
  reg [IdxW-1:0] limit_reg;
  reg gap_reg;

  wire [IdxW-1:0] chunk_bound = resized_reg ? chunk_bound_reg : cfg_pool_limit;
  wire [IdxW-1:0] frame_bound = resized_reg ? frame_bound_reg : cfg_pool_limit;
  wire [IdxW-1:0] pool_limit = resized_reg ? limit_reg : cfg_pool_limit;
  wire [IdxW-1:0] target = arg0_reg[IdxW-1:0];

  // ----------------------------------------------------------------------------
  // Argument checks
  // ----------------------------------------------------------------------------
  wire [ArgW:0] range_end = {1'b0, arg0_reg} + {1'b0, arg1_reg};
  wire count_zero = (arg1_reg == {ArgW{1'b0}});
  wire range_ok = !count_zero && (range_end <= {{(ArgW + 1 - PageW) {1'b0}}, cfg_host_pages});
  wire whole_table = (arg0_reg == {ArgW{1'b0}}) &&
      (arg1_reg == {{(ArgW - PageW) {1'b0}}, cfg_host_pages});
  wire target_ok = ((arg0_reg[11:0] & PoolStepMask) == 12'd0) &&
      (arg0_reg <= {{(ArgW - IdxW) {1'b0}}, cfg_mgd_chunks});
  wire compact_ok = !count_zero && (range_end <= {{(ArgW + 1 - IdxW) {1'b0}}, pool_limit});

  reg [Ranges-1:0] range_valid_reg;
  reg [PageW-1:0] range_first_reg[0:Ranges-1];
  reg [PageW-1:0] range_count_reg[0:Ranges-1];
  wire [Ranges-1:0] range_match;
  wire [Ranges-1:0] free_prefix;
  wire [Ranges-1:0] match_prefix;
  wire [Ranges-1:0] free_pick = free_prefix & ~(free_prefix << 1);
  wire [Ranges-1:0] match_pick = match_prefix & ~(match_prefix << 1);

  genvar range;
  generate
    for (range = 0; range < Ranges; range = range + 1) begin : g_match
      assign range_match[range] = range_valid_reg[range] &&
          (range_first_reg[range] == arg0_reg[PageW-1:0]) &&
          (range_count_reg[range] == arg1_reg[PageW-1:0]);
    end
  endgenerate

  hic_prefix_or #(
      .N(Ranges)
  ) u_free_prefix (
      .in (~range_valid_reg),
      .out(free_prefix)
  );

  hic_prefix_or #(
      .N(Ranges)
  ) u_match_prefix (
      .in (range_match),
      .out(match_prefix)
  );

  reg command_ok;

  always @(*) begin
    case (opcode_reg)
      `HIC_CMD_INIT: command_ok = range_ok && (!clear_reg || whole_table);
      `HIC_CMD_RESIZE: command_ok = target_ok;
      `HIC_CMD_RANGE_DISABLE: command_ok = range_ok && !(&range_valid_reg);
      `HIC_CMD_RANGE_ENABLE: command_ok = range_ok && (|range_match);
      `HIC_CMD_COMPACT: command_ok = compact_ok;
      `HIC_CMD_FAR_DRAIN: command_ok = (FAR_EN != 0);
      `HIC_CMD_FAR_ONLINE: command_ok = (FAR_EN != 0);
      `HIC_CMD_FLUSH: command_ok = 1'b1;
      default: command_ok = 1'b0;
    endcase
  end

  // ----------------------------------------------------------------------------
  // Walker
  // ----------------------------------------------------------------------------
  reg walk_start_reg;
  reg fix_only_reg;
  reg [1:0] walk_mode_reg;
  wire walk_busy;
  wire walk_fix_pending;
  wire walk_error;
  wire walk_no_space;
  wire [CountW-1:0] walk_moved;

  wire [PageW-1:0] walk_first = is_disable ? arg0_reg[PageW-1:0] : {PageW{1'b0}};
  wire [PageW:0] walk_end = is_disable ? range_end[PageW:0] : {1'b0, cfg_host_pages};

  hic_mig_cmd_walk #(
      .FAR_EN(FAR_EN)
  ) u_walk (
      .clk             (clk),
      .rst_n           (rst_n),
      .walk_start      (walk_start_reg),
      .walk_mode       (walk_mode_reg),
      .walk_first      (walk_first),
      .walk_end        (walk_end),
      .walk_limit      (target),
      .walk_chunk_first(arg0_reg[IdxW-1:0]),
      .walk_chunk_end  (range_end[IdxW:0]),
      .walk_fix_only   (fix_only_reg),
      .walk_busy       (walk_busy),
      .walk_fix_pending(walk_fix_pending),
      .walk_error      (walk_error),
      .walk_no_space   (walk_no_space),
      .walk_moved      (walk_moved),
      .walk_frame_recover(frame_recover),
      .cfg_tt_base     (cfg_tt_base),
      .pol_frame_low_wm(pol_frame_low_wm),
      .pol_frame_high_wm(pol_frame_high_wm),
      .al_frames       (al_frames),
      .epoch_tick      (epoch_tick),
      .wm_valid        (wm_valid),
      .wm_ready        (wm_ready),
      .wm_addr         (wm_addr),
      .wm_src          (wm_src),
      .wmr_valid       (wmr_valid),
      .wmr_src         (wmr_src),
      .wmr_data        (wmr_data),
      .wmr_resp        (wmr_resp),
      .ms_valid        (ms_valid),
      .ms_ready        (ms_ready),
      .ms_kind         (ms_kind),
      .ms_page         (ms_page),
      .md_valid        (md_valid),
      .md_page         (md_page),
      .md_status       (md_status),
      .md_end          (md_end),
      .md_requeue      (md_requeue),
      .md_kind         (md_kind)
  );

  // ----------------------------------------------------------------------------
  // Sequencer
  // ----------------------------------------------------------------------------
  reg [`HIC_POOL_W-1:0] fence_pool_reg;
  reg [IdxW-1:0] fence_bound_reg;
  reg [Contexts-1:0] waiting_reg;
  reg [GraceW-1:0] grace_start_reg;
  reg compact_reg;
  reg init_fence_reg;
  reg [SettleW-1:0] settle_reg;
  reg [1:0] far_state_reg;

  wire [Contexts-1:0] quiesce_set = is_drain ? ctx_far : ctx_busy;
  wire [GraceW-1:0] grace_done = gp_count - grace_start_reg;
  wire far_online = (far_state_reg == `HIC_FAR_ONLINE);
  wire far_offline = (far_state_reg == `HIC_FAR_OFFLINE);
  wire [`HIC_CPL_W-1:0] mc_status = {2'b00, mc_cmd_status};
  wire walk_ok = !walk_error && !walk_no_space;
  wire [`HIC_CPL_W-1:0] walk_status = walk_error ? `HIC_CPL_ERROR :
      (walk_no_space ? `HIC_CPL_NO_SPACE : `HIC_CPL_OK);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg       <= StIdle;
      resume_reg      <= StIdle;
      active_reg      <= 1'b0;
      opcode_reg      <= 8'd0;
      tag_reg         <= 8'd0;
      arg0_reg        <= {ArgW{1'b0}};
      arg1_reg        <= {ArgW{1'b0}};
      clear_reg       <= 1'b0;
      status_reg      <= `HIC_CPL_OK;
      count_reg       <= {CountW{1'b0}};
      far_pending_reg <= 1'b0;
      fence_pool_reg  <= `HIC_POOL_CHUNK;
      fence_bound_reg <= {IdxW{1'b0}};
      waiting_reg     <= {Contexts{1'b0}};
      grace_start_reg <= {GraceW{1'b0}};
      compact_reg     <= 1'b0;
      init_fence_reg  <= 1'b0;
      settle_reg      <= {SettleW{1'b0}};
      far_state_reg   <= `HIC_FAR_OFFLINE;
      walk_start_reg  <= 1'b0;
      fix_only_reg    <= 1'b0;
      walk_mode_reg   <= ModeResize;
      resized_reg     <= 1'b0;
      chunk_bound_reg <= {IdxW{1'b0}};
      frame_bound_reg <= {IdxW{1'b0}};
      limit_reg       <= {IdxW{1'b0}};
      gap_reg         <= 1'b0;
      range_valid_reg <= {Ranges{1'b0}};
    end else begin
      walk_start_reg <= 1'b0;
      settle_reg     <= (state_reg == StSettle) ? settle_reg + 1'b1 : {SettleW{1'b0}};
      if ((FAR_EN != 0) && cfg_far_online) begin
        far_pending_reg <= 1'b1;
      end
      if (!resized_reg) begin
        chunk_bound_reg <= cfg_pool_limit;
        frame_bound_reg <= cfg_pool_limit;
        limit_reg       <= cfg_pool_limit;
      end

      case (state_reg)
        StIdle: begin
          if (far_pending_reg) begin
            far_pending_reg <= 1'b0;
            state_reg       <= far_offline ? StFarOpen : StIdle;
          end else if (accept) begin
            active_reg <= 1'b1;
            opcode_reg <= cmd_rec[7:0];
            tag_reg    <= cmd_rec[15:8];
            arg0_reg   <= cmd_rec[16+:ArgW];
            arg1_reg   <= cmd_rec[16+ArgW+:ArgW];
            clear_reg  <= cmd_rec[16+2*ArgW];
            status_reg <= `HIC_CPL_OK;
            count_reg  <= {CountW{1'b0}};
            state_reg  <= StDecode;
          end
        end

        // Every path out of decode either finishes at once or sets up the
        // fence, range or exclusion that the rest of the command relies on.
        StDecode: begin
          if (!command_ok) begin
            status_reg <= `HIC_CPL_BAD_COMMAND;
            state_reg  <= StDone;
          end else if (is_init) begin
            init_fence_reg <= 1'b1;
            resume_reg     <= StQuiesce;
            state_reg      <= StSettle;
          end else if (is_flush) begin
            state_reg <= StFlush;
          end else if (is_enable) begin
            range_valid_reg <= range_valid_reg & ~match_pick;
            state_reg       <= StDone;
          end else if (is_online) begin
            state_reg <= far_online ? StDone : StFarOpen;
          end else if (is_drain) begin
            if (far_offline) begin
              state_reg <= StDone;
            end else begin
              far_state_reg   <= `HIC_FAR_DRAINING;
              fence_pool_reg  <= `HIC_POOL_FAR;
              fence_bound_reg <= FarClose;
              walk_mode_reg   <= ModeDrain;
              state_reg       <= StFence;
            end
          end else if (is_disable) begin
            range_valid_reg <= range_valid_reg | free_pick;
            walk_mode_reg   <= ModeDisable;
            resume_reg      <= StQuiesce;
            state_reg       <= StSettle;
          end else if (is_compact) begin
            compact_reg   <= 1'b1;
            walk_mode_reg <= ModeCompact;
            resume_reg    <= StQuiesce;
            state_reg     <= StSettle;
          end else begin
            walk_mode_reg   <= ModeResize;
            resized_reg     <= 1'b1;
            chunk_bound_reg <= chunk_bound;
            frame_bound_reg <= frame_bound;
            limit_reg       <= pool_limit;
            if ((target == chunk_bound) && (target == frame_bound)) begin
              state_reg <= StDone;
            end else if (target < chunk_bound) begin
              chunk_bound_reg <= target;
              fence_pool_reg  <= `HIC_POOL_CHUNK;
              fence_bound_reg <= target;
              state_reg       <= StFence;
            end else if (target > frame_bound) begin
              frame_bound_reg <= target;
              fence_pool_reg  <= `HIC_POOL_FRAME;
              fence_bound_reg <= target;
              state_reg       <= StFence;
            end else begin
              resume_reg <= StQuiesce;
              state_reg  <= StSettle;
            end
          end
        end

        StFence: begin
          if (ab_ready) begin
            resume_reg <= StQuiesce;
            state_reg  <= StSettle;
          end
        end

        // A promote whose frame was popped just before the fence becomes
        // busy a few cycles later, and an allocation answered after the fence
        // lands once al_busy falls, so the busy contexts are sampled after
        // both. al_busy rises in the cycle after a bound move or an operation.
        StSettle: begin
          if (settle_reg == SettleLast) begin
            waiting_reg <= quiesce_set;
            state_reg   <= StAllocWait;
          end
        end

        StAllocWait: begin
          if (!al_busy) begin
            waiting_reg <= waiting_reg | quiesce_set;
            state_reg   <= resume_reg;
          end
        end

        StQuiesce: begin
          waiting_reg <= waiting_reg & quiesce_set;
          if ((waiting_reg & quiesce_set) == {Contexts{1'b0}}) begin
            state_reg <= is_init ? StInit : StFlush;
          end
        end

        StFlush: begin
          if (mc_cmd_ready) begin
            state_reg <= StFlushWait;
          end
        end

        StFlushWait: begin
          if (mc_cmd_done) begin
            if (is_flush) begin
              status_reg <= mc_status;
              count_reg  <= {{(CountW - PageW) {1'b0}}, mc_cmd_result};
              state_reg  <= StAllocOp;
            end else if (mc_status != `HIC_CPL_OK) begin
              status_reg <= `HIC_CPL_ERROR;
              gap_reg    <= chunk_bound_reg != frame_bound_reg;
              state_reg  <= is_drain ? StFarOpen : StDone;
            end else begin
              walk_start_reg <= 1'b1;
              fix_only_reg   <= 1'b0;
              state_reg      <= StWalk;
            end
          end
        end

        StInit: begin
          if (mc_cmd_ready) begin
            state_reg <= StInitWait;
          end
        end

        StInitWait: begin
          if (mc_cmd_done) begin
            status_reg <= mc_status;
            count_reg  <= {{(CountW - PageW) {1'b0}}, mc_cmd_result};
            if (clear_reg) begin
              state_reg <= StAllocOp;
            end else begin
              state_reg <= StDone;
            end
          end
        end

        // The operation is offered while the allocator is idle, which is when
        // it takes it.
        StAllocOp: begin
          if (!al_busy) begin
            resume_reg <= StDone;
            state_reg  <= StSettle;
          end
        end

        // A failed or short walk keeps what it moved. RESIZE then keeps its
        // fence and FAR_DRAIN brings the tier back online.
        StWalk: begin
          if (!walk_busy && !walk_start_reg) begin
            status_reg <= walk_status;
            count_reg  <= fix_only_reg ? count_reg + walk_moved : walk_moved;
            if (!walk_ok) begin
              gap_reg   <= chunk_bound_reg != frame_bound_reg;
              state_reg <= is_drain ? StFarOpen : StDone;
            end else if (is_resize || is_drain) begin
              grace_start_reg <= gp_count;
              state_reg       <= StGrace;
            end else begin
              state_reg <= StDone;
            end
          end
        end

        // Pages that came back to the walker after its walk ended are moved
        // before the space is handed over.
        StGrace: begin
          if (grace_done >= GraceSteps) begin
            if (walk_fix_pending) begin
              walk_start_reg <= 1'b1;
              fix_only_reg   <= 1'b1;
              state_reg      <= StWalk;
            end else if (is_drain) begin
              far_state_reg <= `HIC_FAR_OFFLINE;
              state_reg     <= StDone;
            end else begin
              state_reg <= StBoundChunk;
            end
          end
        end

        // STATUS.GAP falls in the cycle the two bounds meet, because it reads
        // 1 only while they differ.
        StBoundChunk: begin
          if ((chunk_bound_reg == target) || ab_ready) begin
            chunk_bound_reg <= target;
            gap_reg         <= gap_reg && (frame_bound_reg != target);
            state_reg       <= StBoundFrame;
          end
        end

        StBoundFrame: begin
          if ((frame_bound_reg == target) || ab_ready) begin
            frame_bound_reg <= target;
            limit_reg       <= target;
            gap_reg         <= 1'b0;
            resume_reg      <= StDone;
            state_reg       <= StSettle;
          end
        end

        StFarOpen: begin
          if (ab_ready) begin
            far_state_reg <= `HIC_FAR_ONLINE;
            state_reg     <= active_reg ? StDone : StIdle;
          end
        end

        StDone: begin
          if (cpl_ready) begin
            active_reg     <= 1'b0;
            compact_reg    <= 1'b0;
            init_fence_reg <= 1'b0;
            state_reg      <= StIdle;
          end
        end

        default: begin
          state_reg <= StIdle;
        end
      endcase
    end
  end

  // ----------------------------------------------------------------------------
  // Disabled ranges
  // ----------------------------------------------------------------------------
  integer slot_index;

  always @(posedge clk) begin
    for (slot_index = 0; slot_index < Ranges; slot_index = slot_index + 1) begin
      if (!rst_n) begin
        range_first_reg[slot_index] <= {PageW{1'b0}};
        range_count_reg[slot_index] <= {PageW{1'b0}};
      end else if ((state_reg == StDecode) && is_disable && command_ok && free_pick[slot_index]) begin
        range_first_reg[slot_index] <= arg0_reg[PageW-1:0];
        range_count_reg[slot_index] <= arg1_reg[PageW-1:0];
      end
    end
  end

  generate
    for (range = 0; range < Ranges; range = range + 1) begin : g_range_out
      assign dis_first[range*PageW+:PageW] = range_first_reg[range];
      assign dis_count[range*PageW+:PageW] = range_count_reg[range];
    end
  endgenerate

  assign dis_valid = range_valid_reg;

  // ----------------------------------------------------------------------------
  // Outputs
  // ----------------------------------------------------------------------------
  wire bound_chunk_move = (state_reg == StBoundChunk) && (chunk_bound_reg != target);
  wire bound_frame_move = (state_reg == StBoundFrame) && (frame_bound_reg != target);
  wire far_move = (state_reg == StFarOpen);

  assign ab_valid = (state_reg == StFence) || bound_chunk_move || bound_frame_move || far_move;
  assign ab_pool = bound_chunk_move ? `HIC_POOL_CHUNK : (bound_frame_move ? `HIC_POOL_FRAME :
      (far_move ? `HIC_POOL_FAR : fence_pool_reg));
  assign ab_bound = (bound_chunk_move || bound_frame_move) ? target :
      (far_move ? FarOpen : fence_bound_reg);

  assign ax_valid = compact_reg;
  assign ax_first = arg0_reg[IdxW-1:0];
  assign ax_count = arg1_reg[IdxW-1:0];
  assign al_op = ((state_reg == StAllocOp) && !al_busy) ? (is_flush ? AlReturn : AlClear) : AlNone;

  assign mc_cmd_valid = (state_reg == StFlush) || (state_reg == StInit);
  assign mc_cmd_flush = (state_reg == StFlush);
  assign mc_cmd_page = arg0_reg[PageW-1:0];
  assign mc_cmd_count = arg1_reg[PageW-1:0];

  assign gp_req = (state_reg == StGrace);

  assign bnd_chunk = chunk_bound;
  assign bnd_frame = frame_bound;
  assign far_state = far_state_reg;

  assign ini_valid = init_fence_reg;
  assign ini_first = arg0_reg[PageW-1:0];
  assign ini_count = arg1_reg[PageW-1:0];

  assign cpl_valid = (state_reg == StDone);
  assign cpl_rec = {count_reg, 12'd0, status_reg, tag_reg, opcode_reg};

  assign st_busy = active_reg;
  assign st_pool_limit = pool_limit;
  assign st_gap = gap_reg;
  assign st_far = far_state_reg;
  assign cmd_idle = (state_reg == StIdle) && !far_pending_reg;

endmodule
