// ============================================================================
// hic_mig_ctx.v : migration contexts, bank operations and frees
// ============================================================================

`include "hic_defs.vh"

module hic_mig_ctx #(
    parameter integer FAR_EN = 0,
    parameter integer CONTEXTS = `HIC_LK_ENTRIES,
    parameter integer RESERVE  = `HIC_LK_DEMAND_RESERVE,
    parameter integer CTX_W    = $clog2(CONTEXTS),
    parameter integer TASK_W   = `HIC_JOB_W
) (
    input wire clk,
    input wire rst_n,

    // bank operations and results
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
    input wire                           ps_valid,
    input wire [              CTX_W-1:0] ps_ctx,
    input wire [          `HIC_MK_W-1:0] ps_kind,
    input wire [        `HIC_PAGE_W-1:0] ps_page,
    input wire [     `HIC_PAYLOAD_W-1:0] ps_entry,
    input wire [         `HIC_IDX_W-1:0] ps_frame,
    input wire                           ps_trig,
    input wire [         `HIC_TAG_W-1:0] ps_tag,
    input wire [`HIC_LINE_IN_PAGE_W-1:0] ps_line,

    // walker starts
    input  wire                     ms_valid,
    output wire                     ms_ready,
    input  wire [    `HIC_MK_W-1:0] ms_kind,
    input  wire [  `HIC_PAGE_W-1:0] ms_page,
    output wire [        CTX_W-1:0] ms_ctx,
    output reg                      md_valid,
    output reg  [        CTX_W-1:0] md_ctx,
    output reg  [  `HIC_PAGE_W-1:0] md_page,
    output reg  [    `HIC_MD_W-1:0] md_status,
    output reg                      md_end,
    output reg                      md_requeue,
    output reg  [    `HIC_MK_W-1:0] md_kind,
    output wire [     CONTEXTS-1:0] ctx_busy,
    output wire [     CONTEXTS-1:0] ctx_taken,
    output wire [     CONTEXTS-1:0] ctx_far,
    input  wire [              3:0] dis_valid,
    input  wire [4*`HIC_PAGE_W-1:0] dis_first,
    input  wire [4*`HIC_PAGE_W-1:0] dis_count,
    input  wire [   `HIC_IDX_W-1:0] bnd_chunk,
    input  wire [   `HIC_IDX_W-1:0] bnd_frame,
    input  wire [              1:0] far_state,
    input  wire                     ini_valid,
    input  wire [  `HIC_PAGE_W-1:0] ini_first,
    input  wire [  `HIC_PAGE_W-1:0] ini_count,

    // demote candidates and policy
    input  wire                   hc_demote_valid,
    output wire                   hc_demote_ready,
    input  wire [`HIC_PAGE_W-1:0] hc_demote_page,
    input  wire [           15:0] pol_demote_budget,
    input  wire [ `HIC_IDX_W-1:0] pol_frame_low_wm,
    input  wire [ `HIC_IDX_W-1:0] pol_frame_high_wm,
    input  wire [            3:0] pol_en,
    input  wire [            7:0] pol_demote_th,
    input  wire [            7:0] epoch_low,
    input  wire                   epoch_tick,
    input  wire [ `HIC_IDX_W-1:0] al_frames,

    // grace periods, of every demand access and of those that reach a frame
    output wire       gp_req,
    input  wire [3:0] gp_count,
    output wire       gp_frame_req,
    input  wire [3:0] gp_frame_count,

    // allocator
    output reg                    aq_valid,
    input  wire                   aq_ready,
    output reg  [`HIC_POOL_W-1:0] aq_pool,
    output reg                    aq_walker,
    input  wire                   ar_valid,
    input  wire [`HIC_POOL_W-1:0] ar_pool,
    input  wire                   ar_ok,
    input  wire [ `HIC_IDX_W-1:0] ar_index,
    output wire                   af_valid,
    input  wire                   af_ready,
    output wire [`HIC_POOL_W-1:0] af_pool,
    output wire [ `HIC_IDX_W-1:0] af_index,

    // copier tasks
    output reg                                ts_valid,
    output reg  [                 TASK_W-1:0] ts_task,
    output reg  [                        2:0] ts_mode,
    output reg  [                        6:0] ts_lines,
    output reg  [       `HIC_BLOCK_LEN_W-1:0] ts_length,
    output reg  [`HIC_E_SLOTS*`HIC_IDX_W-1:0] ts_src,
    output reg  [`HIC_E_SLOTS*`HIC_IDX_W-1:0] ts_dst,
    output reg  [            `HIC_PAGE_W-1:0] ts_page,
    output reg                                ts_src_chunks,
    output reg                                ts_dst_chunks,
    output reg                                ts_src_far,
    output reg                                ts_dst_far,
    output reg                                ts_redo,
    output reg                                ts_demand,
    output reg                                ts_trig,
    output reg  [             `HIC_TAG_W-1:0] ts_tag,
    output reg  [    `HIC_LINE_IN_PAGE_W-1:0] ts_line,
    input  wire                               td_valid,
    input  wire [                  CTX_W-1:0] td_ctx,
    input  wire [                        2:0] td_status,
    input  wire [              `HIC_CS_W-1:0] td_cs_status,
    input  wire [       `HIC_BLOCK_LEN_W-1:0] td_cs_length,
    input  wire                               ca_valid,
    output wire                               ca_ready,
    input  wire [                  CTX_W-1:0] ca_task,
    output reg                                cn_valid,
    output reg                                cn_ok,
    output reg  [             `HIC_IDX_W-1:0] cn_index,

    output wire demand_open,
    output wire ctx_idle
);

  // ----------------------------------------------------------------------------
  // Sizes and codes
  // ----------------------------------------------------------------------------
  localparam integer Ctxs = CONTEXTS;
  localparam integer CtxW = CTX_W;
  localparam integer Reserve = RESERVE;
  localparam integer IdxW = `HIC_IDX_W;
  localparam integer PageW = `HIC_PAGE_W;
  localparam integer EntryW = `HIC_PAYLOAD_W;
  localparam integer ListW = `HIC_E_SLOTS * `HIC_IDX_W;
  localparam integer Lanes = `HIC_MC_BANKS;
  localparam integer WalkerHoldLimit = 4;

  localparam [3:0] PhIdle = 4'd0;
  localparam [3:0] PhAcquire = 4'd1;
  localparam [3:0] PhAcqWait = 4'd2;
  localparam [3:0] PhGrace = 4'd3;
  localparam [3:0] PhAlloc = 4'd4;
  localparam [3:0] PhAllocWait = 4'd5;
  localparam [3:0] PhStart = 4'd6;
  localparam [3:0] PhRun = 4'd7;
  localparam [3:0] PhCommit = 4'd8;
  localparam [3:0] PhOpWait = 4'd9;
  localparam [3:0] PhFillWait = 4'd10;
  localparam [3:0] PhLockWait = 4'd11;
  localparam [3:0] PhWayWait = 4'd12;

  // ACQUIRE found the page locked by another context
  localparam [`HIC_OS_W-1:0] OsLocked = 3'd6;

  localparam [2:0] ModePromote = 3'd0;
  localparam [2:0] ModeZero = 3'd1;
  localparam [2:0] ModeDemote = 3'd2;
  localparam [2:0] ModeCopy = 3'd3;
  localparam [2:0] ModeMove = 3'd4;

  localparam [2:0] StatusOk = 3'd0;
  localparam [2:0] StatusNoSpace = 3'd4;
  localparam [2:0] ModeCancel = 3'd6;

  // A commit that aborts reports a skipped move, except a failed promote,
  // which reports its error.
  function automatic [`HIC_MD_W-1:0] aborted_md;
    input [`HIC_OS_W-1:0] result;
    input [`HIC_MD_W-1:0] plan;
    begin
      aborted_md = ((result == `HIC_OS_ABORT) && (plan != `HIC_MD_ERROR)) ? `HIC_MD_SKIPPED : plan;
    end
  endfunction

  // free record: {grace, pool, count, list}
  localparam integer RecW = 1 + `HIC_POOL_W + 3 + ListW;
  // stored record, {pool, count, list}, the grace flag being kept per context
  localparam integer StoreW = RecW - 1;
  localparam integer GraceW = 4;

  // service actions
  localparam [1:0] ActAcquire = 2'd0;
  localparam [1:0] ActAlloc = 2'd1;
  localparam [1:0] ActStart = 2'd2;
  localparam [1:0] ActCommit = 2'd3;


  // ----------------------------------------------------------------------------
  // Context registers
  // ----------------------------------------------------------------------------
  reg  [                    3:0] phase         [0:Ctxs-1];
  reg  [          `HIC_MK_W-1:0] kind          [0:Ctxs-1];
  reg  [              PageW-1:0] page          [0:Ctxs-1];
  reg  [                    1:0] pass          [0:Ctxs-1];
  reg  [                    2:0] need          [0:Ctxs-1];
  reg  [                    2:0] have          [0:Ctxs-1];
  reg  [             GraceW-1:0] grace_stamp   [0:Ctxs-1];
  reg  [                    2:0] status        [0:Ctxs-1];
  reg  [          `HIC_CS_W-1:0] cs_result     [0:Ctxs-1];
  reg  [   `HIC_BLOCK_LEN_W-1:0] cs_len        [0:Ctxs-1];
  reg  [         `HIC_TAG_W-1:0] trig_tag      [0:Ctxs-1];
  reg  [`HIC_LINE_IN_PAGE_W-1:0] trig_line     [0:Ctxs-1];
  reg  [               Ctxs-1:0] walker;
  reg  [               Ctxs-1:0] demand;
  reg  [               Ctxs-1:0] trig;
  reg  [               Ctxs-1:0] far_route;
  reg  [               Ctxs-1:0] skip;
  reg  [               Ctxs-1:0] fill_commit;
  reg  [               Ctxs-1:0] refetch;
  reg  [               Ctxs-1:0] sent_release;
  reg  [               Ctxs-1:0] force_release;
  reg  [               Ctxs-1:0] free_pend;
  reg  [               Ctxs-1:0] free_abort;
  reg  [               Ctxs-1:0] free_grace;
  reg  [               Ctxs-1:0] free_ripe;
  reg  [             GraceW-1:0] free_stamp    [0:Ctxs-1];
  reg  [               Ctxs-1:0] grace_ok;
  reg  [               Ctxs-1:0] grace_abort;
  reg  [               Ctxs-1:0] frame_ok;
  reg  [               Ctxs-1:0] frame_abort;
  reg  [               Ctxs-1:0] free_frame;
  reg  [               Ctxs-1:0] free_due;
  reg  [               Ctxs-1:0] free_ready;
  reg  [               Ctxs-1:0] md_pend;
  reg  [          `HIC_MD_W-1:0] md_result     [0:Ctxs-1];
  reg  [          `HIC_MD_W-1:0] md_plan       [0:Ctxs-1];
  reg  [              PageW-1:0] md_pg         [0:Ctxs-1];
  reg  [               Ctxs-1:0] md_ends;
  reg  [               Ctxs-1:0] md_again;
  reg  [          `HIC_MK_W-1:0] md_knd        [0:Ctxs-1];
  reg  [               Ctxs-1:0] fenced;
  reg  [               Ctxs-1:0] abort_seen;
  reg  [               Ctxs-1:0] cancel_sent;
  reg  [               Ctxs-1:0] way_freed;
  reg  [               Ctxs-1:0] fill_seen;
  reg  [               Ctxs-1:0] release_seen;
  reg  [               Ctxs-1:0] final_place;
  reg  [               Ctxs-1:0] frame_short;
  reg  [              Lanes-1:0] acq_busy_reg;

  wire [               Ctxs-1:0] idle_vec;
  genvar gi;
  generate
    for (gi = 0; gi < Ctxs; gi = gi + 1) begin : g_vec
      assign idle_vec[gi] = (phase[gi] == PhIdle) && !md_pend[gi] && !free_pend[gi];
      assign ctx_busy[gi] = (phase[gi] != PhIdle);
      assign ctx_taken[gi] = (phase[gi] != PhIdle) || free_pend[gi];
      assign ctx_far[gi]  = (phase[gi] != PhIdle) &&
          ((kind[gi] == `HIC_MK_PROMOTE_FAR) || far_route[gi]);
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Result lanes, per context
  // ----------------------------------------------------------------------------
  reg [Ctxs-1:0] res_hit;
  reg [`HIC_OS_W-1:0] res_status[0:Ctxs-1];
  reg [Ctxs-1:0] fill_hit;
  reg [Ctxs-1:0] abort_hit;

  // A result with the host code reports a host write that aborted a demote.
  always @(*) begin : b_res_hit
    integer c;
    integer l;
    for (c = 0; c < Ctxs; c = c + 1) begin
      res_hit[c]    = 1'b0;
      res_status[c] = `HIC_OS_OK;
      fill_hit[c]   = 1'b0;
      abort_hit[c]  = 1'b0;
      for (l = 0; l < Lanes; l = l + 1) begin
        if (mres_valid[l] && (mres_ctx[l*CtxW+:CtxW] == c[CtxW-1:0])) begin
          if (mres_code[l*`HIC_OP_W+:`HIC_OP_W] == `HIC_OP_HOST) begin
            abort_hit[c] = 1'b1;
          end else begin
            res_hit[c]    = 1'b1;
            res_status[c] = mres_status[l*`HIC_OS_W+:`HIC_OS_W];
          end
        end
        if (fe_valid[l] && (fe_page[l*PageW+:PageW] == page[c])) begin
          fill_hit[c] = 1'b1;
        end
      end
    end
  end

  // One ACQUIRE in flight per bank, answered on the lane of that bank
  reg [Lanes-1:0] acq_res_ok;
  reg [Lanes-1:0] acq_res_any;
  always @(*) begin : b_acq_res
    integer lane;
    for (lane = 0; lane < Lanes; lane = lane + 1) begin
      acq_res_any[lane] = mres_valid[lane] &&
          (mres_code[lane*`HIC_OP_W+:`HIC_OP_W] == `HIC_OP_ACQUIRE);
      acq_res_ok[lane] = acq_res_any[lane] &&
          (mres_status[lane*`HIC_OS_W+:`HIC_OS_W] == `HIC_OS_OK);
    end
  end

  // A walker move that found its page locked issues again after a lock in
  // the same bank is released, or at the next epoch tick.
  reg [Lanes-1:0] lane_release;
  always @(*) begin : b_lane_release
    integer lane;
    for (lane = 0; lane < Lanes; lane = lane + 1) begin
      lane_release[lane] = mres_valid[lane] &&
          ((mres_code[lane*`HIC_OP_W+:`HIC_OP_W] == `HIC_OP_COMMIT) ||
           (mres_code[lane*`HIC_OP_W+:`HIC_OP_W] == `HIC_OP_RELEASE)) &&
          ((mres_status[lane*`HIC_OS_W+:`HIC_OS_W] == `HIC_OS_OK) ||
           (mres_status[lane*`HIC_OS_W+:`HIC_OS_W] == `HIC_OS_ABORT));
    end
  end

  // A fill, way or lock release that comes after the operation was sent and
  // no later than its result is not seen by that operation and would not be
  // seen by the wait either, so the operation is issued again at once.
  reg [Ctxs-1:0] fill_now;
  reg [Ctxs-1:0] way_now;
  reg [Ctxs-1:0] release_now;
  always @(*) begin : b_event_now
    integer c;
    for (c = 0; c < Ctxs; c = c + 1) begin
      fill_now[c]    = fill_seen[c] || fill_hit[c] || epoch_tick;
      way_now[c]     = way_freed[c] || wf_valid[page[c][`HIC_PG_BANK]] || epoch_tick;
      release_now[c] = release_seen[c] || lane_release[page[c][`HIC_PG_BANK]] || epoch_tick;
    end
  end

  // The sweep judges the DRAM copy of the entry, which may be older than the
  // cached one, so a demote whose page is no longer cold is released here.
  wire [  Lanes-1:0] acq_hot;
  wire [  Lanes-1:0] acq_incomp;
  wire [3*Lanes-1:0] acq_chunks;
  wire [  Lanes-1:0] acq_frame_low;
  wire [  Lanes-1:0] acq_chunk_high;

  genvar gl;
  genvar gk;
  generate
    for (gl = 0; gl < Lanes; gl = gl + 1) begin : g_acq
      wire [EntryW-1:0] lane_entry = mres_entry[gl*EntryW+:EntryW];
      wire [      11:0] lane_len = lane_entry[`HIC_E_LENGTH];
      wire [       7:0] lane_heat;

      hic_heat_decay u_decay (
          .heat   (lane_entry[`HIC_E_HEAT]),
          .stamp  (lane_entry[`HIC_E_STAMP]),
          .epoch  (epoch_low),
          .decayed(lane_heat)
      );

      assign acq_hot[gl] = (lane_heat > pol_demote_th);
      assign acq_incomp[gl] = lane_entry[`HIC_E_INCOMP];
      assign acq_chunks[gl*3+:3] = lane_len[11:9] + {2'b00, (lane_len[8:0] != 9'd0)};

      // A page committed into fenced frames is queued by its commit and may
      // be found again by the table walk, so a frame compact whose page has
      // already left the fenced frames is dropped instead of taking another
      // frame.
      assign acq_frame_low[gl] = ({lane_entry[`HIC_E_SLOT0], 3'b000} < {3'b000, bnd_frame});

      // The walk reads the DRAM copy of the table, so a page can reach it
      // with chunks above the bound that it has since left. Such an evacuate
      // is dropped at the lock instead of taking chunks for a second move.
      wire [`HIC_E_SLOTS-1:0] slot_high;

      for (gk = 0; gk < `HIC_E_SLOTS; gk = gk + 1) begin : g_slot
        localparam [2:0] SlotIndex = gk;
        wire [IdxW-1:0] slot_index = lane_entry[`HIC_E_SLOT_LSB+gk*IdxW+:IdxW];

        assign slot_high[gk] = (SlotIndex < acq_chunks[gl*3+:3]) && (slot_index >= bnd_chunk);
      end

      assign acq_chunk_high[gl] = |slot_high;
    end
  endgenerate

  wire far_demote_ok = (FAR_EN != 0) && (far_state == `HIC_FAR_ONLINE) && pol_en[2];

  // ----------------------------------------------------------------------------
  // Entry RAM: {destination frame of a demand promote, entry}
  // ----------------------------------------------------------------------------
  // Acquired entries wait in one holding register per lane while a promote
  // start or an older entry takes the write port.
  reg [Lanes-1:0] hold_valid_reg;
  reg [Lanes*CtxW-1:0] hold_ctx_reg;
  reg [Lanes*EntryW-1:0] hold_entry_reg;
  wire svc_fire;
  wire [CtxW-1:0] svc_ctx;
  wire [IdxW+EntryW-1:0] entry_rdata;

  reg [`HIC_MC_BANK_W-1:0] hold_pick;
  always @(*) begin : b_hold_pick
    integer lane;
    hold_pick = {`HIC_MC_BANK_W{1'b0}};
    for (lane = Lanes - 1; lane >= 0; lane = lane - 1) begin
      if (hold_valid_reg[lane]) begin
        hold_pick = lane[`HIC_MC_BANK_W-1:0];
      end
    end
  end

  wire hold_write = (|hold_valid_reg) && !ps_valid;
  wire entry_wen = ps_valid || hold_write;
  wire [CtxW-1:0] entry_waddr = ps_valid ? ps_ctx : hold_ctx_reg[hold_pick*CtxW+:CtxW];
  wire [IdxW+EntryW-1:0] entry_wdata = ps_valid ? {ps_frame, ps_entry} :
      {{IdxW{1'b0}}, hold_entry_reg[hold_pick*EntryW+:EntryW]};

  // contexts whose acquired entry is not yet in the RAM
  reg [Ctxs-1:0] hold_match;
  always @(*) begin : b_hold_match
    integer c;
    integer lane;
    for (c = 0; c < Ctxs; c = c + 1) begin
      hold_match[c] = 1'b0;
      for (lane = 0; lane < Lanes; lane = lane + 1) begin
        if (hold_valid_reg[lane] && (hold_ctx_reg[lane*CtxW+:CtxW] == c[CtxW-1:0])) begin
          hold_match[c] = 1'b1;
        end
      end
    end
  end

  hic_ram_1r1w #(
      .WIDTH(IdxW + EntryW),
      .DEPTH(Ctxs)
  ) u_entry_ram (
      .clk  (clk),
      .wen  (entry_wen),
      .waddr(entry_waddr),
      .wdata(entry_wdata),
      .ren  (svc_fire),
      .raddr(svc_ctx),
      .rdata(entry_rdata)
  );

  // ----------------------------------------------------------------------------
  // Destination RAMs, one per slot
  // ----------------------------------------------------------------------------
  localparam integer RouteW = CtxW + 3 + 1;
  wire              route_empty;
  wire              route_full;
  wire [RouteW-1:0] route_head;
  wire [       3:0] route_count;
  wire [  CtxW-1:0] route_ctx = route_head[RouteW-1-:CtxW];
  wire [       2:0] route_slot = route_head[3:1];
  wire              route_copy = route_head[0];
  wire [ ListW-1:0] dst_rdata;

  genvar gs;
  generate
    for (gs = 0; gs < `HIC_E_SLOTS; gs = gs + 1) begin : g_dst
      hic_ram_1r1w #(
          .WIDTH(IdxW),
          .DEPTH(Ctxs)
      ) u_dst_ram (
          .clk  (clk),
          .wen  (ar_valid && ar_ok && (route_slot == gs)),
          .waddr(route_ctx),
          .wdata(ar_index),
          .ren  (svc_fire),
          .raddr(svc_ctx),
          .rdata(dst_rdata[gs*IdxW+:IdxW])
      );
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Service pipeline, stage 0
  // ----------------------------------------------------------------------------
  reg              s1_valid_reg;
  reg  [ CtxW-1:0] s1_ctx_reg;
  reg  [      1:0] s1_act_reg;
  reg  [Lanes-1:0] mo_busy_reg;
  wire             aq_free = !aq_valid;
  wire             copy_alloc = ca_valid && aq_free;

  // A walker frame compact or far promote holds host writes in its final
  // pass, so the commit that can start that pass first takes one of the
  // walker's hold places, ahead of new walker moves that would hold requests.
  // The places go round robin among the waiting commits, which bounds each
  // wait.
  reg  [ Ctxs-1:0] place_need;
  reg  [ Ctxs-1:0] place_turn_reg;
  reg  [      2:0] hold_count_reg;
  wire             place_open = (hold_count_reg < WalkerHoldLimit[2:0]);
  wire [ Ctxs-1:0] place_grant;
  wire             place_take;

  reg  [ Ctxs-1:0] source_copy;

  always @(*) begin : b_place_need
    integer c;
    for (c = 0; c < Ctxs; c = c + 1) begin
      source_copy[c] = (kind[c] == `HIC_MK_FRAME_COMPACT) || (kind[c] == `HIC_MK_PROMOTE_FAR);
      place_need[c] = (phase[c] == PhCommit) && walker[c] && source_copy[c] &&
          (pass[c] == 2'd1) && !final_place[c] &&
          !skip[c] && !force_release[c] && (status[c] == StatusOk);
    end
  end

  reg [Ctxs-1:0] svc_want;
  always @(*) begin : b_svc_want
    integer c;
    reg [`HIC_MC_BANK_W-1:0] bank;
    for (c = 0; c < Ctxs; c = c + 1) begin
      bank = page[c][`HIC_PG_BANK];
      case (phase[c])
        PhAcquire: svc_want[c] = !mo_busy_reg[bank] && !acq_busy_reg[bank] && !hold_valid_reg[bank];
        PhAlloc: svc_want[c] = aq_free && !ca_valid;
        PhStart: svc_want[c] = !hold_match[c];
        PhCommit:
        svc_want[c] = !mo_busy_reg[bank] && !md_pend[c] && !hold_match[c] &&
            !(place_need[c] && !(place_open && place_turn_reg[c]));
        default: svc_want[c] = 1'b0;
      endcase
      // an aborted demote goes to its release instead
      if (abort_seen[c] && (phase[c] != PhCommit)) begin
        svc_want[c] = 1'b0;
      end
    end
  end

  wire [Ctxs-1:0] svc_grant;
  reg  [CtxW-1:0] svc_pick;
  always @(*) begin : b_svc_pick
    integer c;
    svc_pick = {CtxW{1'b0}};
    for (c = 0; c < Ctxs; c = c + 1) begin
      if (svc_grant[c]) begin
        svc_pick = c[CtxW-1:0];
      end
    end
  end

  assign svc_fire = (|svc_want) && !s1_valid_reg;
  assign svc_ctx  = svc_pick;

  hic_rr_arb #(
      .N(Ctxs)
  ) u_svc_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (svc_want),
      .advance(svc_fire),
      .grant  (svc_grant)
  );

  wire [1:0] svc_act = (phase[svc_pick] == PhAcquire) ? ActAcquire :
      (phase[svc_pick] == PhAlloc) ? ActAlloc :
      (phase[svc_pick] == PhStart) ? ActStart : ActCommit;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_valid_reg <= 1'b0;
      s1_ctx_reg   <= {CtxW{1'b0}};
      s1_act_reg   <= ActAcquire;
    end else begin
      s1_valid_reg <= svc_fire;
      if (svc_fire) begin
        s1_ctx_reg <= svc_pick;
        s1_act_reg <= svc_act;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Service pipeline, stage 1: decode the context
  // ----------------------------------------------------------------------------
  wire [     CtxW-1:0] x = s1_ctx_reg;
  wire [   EntryW-1:0] e = entry_rdata[EntryW-1:0];
  wire [     IdxW-1:0] ps_dst = entry_rdata[IdxW+EntryW-1:EntryW];
  wire [`HIC_MK_W-1:0] xk = kind[x];
  wire                 x_demand = demand[x];
  wire [     IdxW-1:0] d0 = x_demand ? ps_dst : dst_rdata[IdxW-1:0];
  wire [    ListW-1:0] dlist = {dst_rdata[ListW-1:IdxW], d0};
  wire [    ListW-1:0] slist = e[`HIC_E_SLOT_LSB+:ListW];
  wire [     IdxW-1:0] s0 = e[`HIC_E_SLOT0];
  wire [         11:0] e_len = e[`HIC_E_LENGTH];
  wire [          2:0] e_chunks = e_len[11:9] + {2'b00, (e_len[8:0] != 9'd0)};
  wire [          6:0] e_lines = {1'b0, e_len[11:6]} + {6'd0, (e_len[5:0] != 6'd0)};
  wire [         15:0] keep = e[31:16];
  wire [          2:0] x_status = status[x];
  wire                 x_failed = (x_status != StatusOk);
  wire [          2:0] n_dst = have[x];

  // destination masks by slot count
  reg  [    ListW-1:0] dmask;
  reg  [    ListW-1:0] smask;
  reg                  dst_chunk_out;
  always @(*) begin : b_dst_chunk_out
    integer c;
    dst_chunk_out = 1'b0;
    for (c = 0; c < `HIC_E_SLOTS; c = c + 1) begin
      dmask[c*IdxW+:IdxW] = (c[2:0] < n_dst) ? {IdxW{1'b1}} : {IdxW{1'b0}};
      smask[c*IdxW+:IdxW] = (c[2:0] < e_chunks) ? {IdxW{1'b1}} : {IdxW{1'b0}};
      if ((c[2:0] < n_dst) && (dlist[c*IdxW+:IdxW] >= bnd_chunk)) begin
        dst_chunk_out = 1'b1;
      end
    end
  end

  wire dst_frame_out = ({d0, 3'b000} < {3'b000, bnd_frame});

  // A demote whose chunk allocation failed still ends with the compressor's
  // status, and an incompressible page is then flagged as usual.
  wire demote_failed = x_failed &&
      !((x_status == StatusNoSpace) && (cs_result[x] == `HIC_CS_INCOMP));

  // A promote into a fenced frame commits only if a host write reached the
  // frame, which the dispatch stage decides because a write can be redirected
  // after the copy task has ended. A page committed there is moved by the
  // command block before the space is handed over.
  wire commit_fenced = !skip[x] && !force_release[x] &&
      ((xk == `HIC_MK_PROMOTE) || (xk == `HIC_MK_PROMOTE_ZERO)) && dst_frame_out &&
      (status[x] != StatusNoSpace);
  wire fenced_promote = commit_fenced && (status[x] == StatusOk);

  // disabled ranges
  reg in_disabled;
  always @(*) begin : b_in_disabled
    integer c;
    in_disabled = 1'b0;
    for (c = 0; c < 4; c = c + 1) begin
      if (dis_valid[c] && (page[x] >= dis_first[c*PageW+:PageW]) &&
          ({1'b0, page[x]} < {1'b0, dis_first[c*PageW+:PageW]} + {1'b0, dis_count[c*PageW+:PageW]})) begin
        in_disabled = 1'b1;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Stage 1: commit or release
  // ----------------------------------------------------------------------------
  wire                 kind_promote = (xk == `HIC_MK_PROMOTE) || (xk == `HIC_MK_PROMOTE_ZERO);
  wire                 kind_copy = (xk == `HIC_MK_PROMOTE_FAR) || (xk == `HIC_MK_FRAME_COMPACT);
  wire                 kind_move = (xk == `HIC_MK_EVACUATE) || (xk == `HIC_MK_CHUNK_COMPACT);
  wire                 kind_demote = (xk == `HIC_MK_DEMOTE) || (xk == `HIC_MK_DEMOTE_FAR);

  reg                  op_release;
  reg  [   EntryW-1:0] op_entry;
  reg  [     RecW-1:0] rec_ok;
  reg  [     RecW-1:0] rec_abort;
  reg  [`HIC_MD_W-1:0] op_md;

  localparam [RecW-1:0] RecNone = {RecW{1'b0}};

  always @(*) begin
    op_release      = 1'b1;
    op_entry        = {EntryW{1'b0}};
    rec_ok          = RecNone;
    rec_abort       = RecNone;
    op_md           = `HIC_MD_SKIPPED;
    op_entry[31:16] = keep;
    if (skip[x] || force_release[x]) begin
      op_release = 1'b1;
      op_md      = force_release[x] ? `HIC_MD_ERROR : `HIC_MD_SKIPPED;
      // A commit refused for a pinned set or a broken entry comes after the
      // copy, when host reads may already be redirected to the destination,
      // so its free waits for a grace period.
      if (n_dst != 3'd0) begin
        rec_ok = {
          force_release[x],
          far_route[x] ? `HIC_POOL_FAR : kind_move || kind_demote ? `HIC_POOL_CHUNK : `HIC_POOL_FRAME,
          n_dst,
          dlist & dmask
        };
      end
    end else if (kind_promote) begin
      // A failed copy commits the error state, which the dispatch stage turns
      // into an abort (page unchanged, frame freed) when no host write has
      // reached the frame. Only it sees every redirected write in order.
      if (x_failed && (x_status != StatusNoSpace)) begin
        op_release = 1'b0;
        op_entry = {EntryW{1'b0}};
        op_entry[`HIC_E_STATE] = `HIC_ST_ERROR;
        op_entry[`HIC_E_SLOT0] = d0;
        op_md = `HIC_MD_ERROR;
        if (xk == `HIC_MK_PROMOTE) begin
          rec_ok = {1'b1, `HIC_POOL_CHUNK, e_chunks, slist & smask};
        end
        rec_abort = {1'b1, `HIC_POOL_FRAME, 3'd1, {(ListW - IdxW) {1'b0}}, d0};
      end else if (x_failed) begin
        op_release = 1'b1;
        op_md = `HIC_MD_NO_SPACE;
        rec_ok = {1'b1, `HIC_POOL_FRAME, n_dst, {(ListW - IdxW) {1'b0}}, d0};
      end else begin
        op_release = 1'b0;
        op_entry[`HIC_E_STATE] = `HIC_ST_NEAR;
        op_entry[`HIC_E_SLOT0] = d0;
        op_md = `HIC_MD_MOVED;
        if (xk == `HIC_MK_PROMOTE) begin
          rec_ok = {1'b1, `HIC_POOL_CHUNK, e_chunks, slist & smask};
        end
        rec_abort = {1'b1, `HIC_POOL_FRAME, 3'd1, {(ListW - IdxW) {1'b0}}, d0};
      end
    end else if (kind_copy) begin
      if (x_failed || dst_frame_out) begin
        op_release = 1'b1;
        op_md = x_failed ? ((x_status == StatusNoSpace) ? `HIC_MD_NO_SPACE : `HIC_MD_ERROR) :
            `HIC_MD_SKIPPED;
        rec_ok = {1'b0, `HIC_POOL_FRAME, n_dst, {(ListW - IdxW) {1'b0}}, d0};
      end else begin
        op_release = 1'b0;
        op_entry[`HIC_E_STATE] = `HIC_ST_NEAR;
        op_entry[`HIC_E_INCOMP] = e[`HIC_E_INCOMP];
        op_entry[`HIC_E_SLOT0] = d0;
        op_md = `HIC_MD_MOVED;
        rec_ok = {
          1'b1,
          (xk == `HIC_MK_PROMOTE_FAR) ? `HIC_POOL_FAR : `HIC_POOL_FRAME,
          3'd1,
          {(ListW - IdxW) {1'b0}},
          s0
        };
      end
    end else if (kind_move) begin
      if (x_failed || dst_chunk_out) begin
        op_release = 1'b1;
        op_md = x_failed ? ((x_status == StatusNoSpace) ? `HIC_MD_NO_SPACE : `HIC_MD_ERROR) :
            `HIC_MD_SKIPPED;
        rec_ok = {1'b0, `HIC_POOL_CHUNK, n_dst, dlist & dmask};
      end else begin
        op_release = 1'b0;
        op_entry[`HIC_E_STATE] = `HIC_ST_COMP;
        op_entry[`HIC_E_LENGTH] = e_len;
        op_entry[`HIC_E_SLOT_LSB+:ListW] = dlist & dmask;
        op_md = `HIC_MD_MOVED;
        rec_ok = {1'b1, `HIC_POOL_CHUNK, e_chunks, slist & smask};
      end
    end else if (far_route[x]) begin
      rec_abort = {1'b0, `HIC_POOL_FAR, n_dst, {(ListW - IdxW) {1'b0}}, d0};
      if (x_failed || in_disabled || (far_state != `HIC_FAR_ONLINE)) begin
        op_release = 1'b1;
        rec_ok = rec_abort;
      end else begin
        op_release = 1'b0;
        op_entry[`HIC_E_STATE] = `HIC_ST_FAR;
        op_entry[`HIC_E_INCOMP] = 1'b1;
        op_entry[`HIC_E_SLOT0] = d0;
        rec_ok = {1'b1, `HIC_POOL_FRAME, 3'd1, {(ListW - IdxW) {1'b0}}, s0};
      end
    end else begin
      // demote to chunks, to zero, or kept near as incompressible
      rec_abort = {1'b0, `HIC_POOL_CHUNK, n_dst, dlist & dmask};
      if (demote_failed || in_disabled || ((cs_result[x] == `HIC_CS_BLOCK) && dst_chunk_out)) begin
        op_release = 1'b1;
        rec_ok = rec_abort;
      end else if (cs_result[x] == `HIC_CS_BLOCK) begin
        op_release = 1'b0;
        op_entry[`HIC_E_STATE] = `HIC_ST_COMP;
        op_entry[`HIC_E_LENGTH] = cs_len[x];
        op_entry[`HIC_E_SLOT_LSB+:ListW] = dlist & dmask;
        rec_ok = {1'b1, `HIC_POOL_FRAME, 3'd1, {(ListW - IdxW) {1'b0}}, s0};
      end else if (cs_result[x] == `HIC_CS_ZERO) begin
        op_release = 1'b0;
        op_entry[`HIC_E_STATE] = `HIC_ST_ZERO;
        rec_ok = {1'b1, `HIC_POOL_FRAME, 3'd1, {(ListW - IdxW) {1'b0}}, s0};
      end else begin
        op_release = 1'b0;
        op_entry[`HIC_E_STATE] = `HIC_ST_NEAR;
        op_entry[`HIC_E_INCOMP] = 1'b1;
        op_entry[`HIC_E_SLOT0] = s0;
        rec_ok = rec_abort;
      end
    end
    if (op_release) begin
      rec_abort = rec_ok;
    end
  end

  // A demand promote may take the context between its pick and this stage,
  // so the ACQUIRE is dropped here rather than issued for a locked context.
  wire acq_live = (phase[x] == PhAcqWait) && !(ps_valid && (ps_ctx == x));

  // ----------------------------------------------------------------------------
  // Stage 1: operation registers, one per bank
  // ----------------------------------------------------------------------------
  reg [Lanes*`HIC_OP_W-1:0] mo_code_reg;
  reg [Lanes*PageW-1:0] mo_page_reg;
  reg [Lanes*CtxW-1:0] mo_ctx_reg;
  reg [Lanes*`HIC_MK_W-1:0] mo_kind_reg;
  reg [Lanes*EntryW-1:0] mo_entry_reg;

  wire s1_acquire = s1_valid_reg && (s1_act_reg == ActAcquire) && acq_live;
  wire s1_commit = s1_valid_reg && (s1_act_reg == ActCommit);
  wire s1_alloc = s1_valid_reg && (s1_act_reg == ActAlloc);
  wire s1_start = s1_valid_reg && (s1_act_reg == ActStart);
  wire [`HIC_MC_BANK_W-1:0] s1_bank = page[x][`HIC_PG_BANK];
  wire [            `HIC_OP_W-1:0] s1_code = s1_acquire ? `HIC_OP_ACQUIRE :
      op_release ? `HIC_OP_RELEASE : `HIC_OP_COMMIT;

  always @(posedge clk) begin : b_mo
    integer lane;
    if (!rst_n) begin
      mo_busy_reg  <= {Lanes{1'b0}};
      mo_code_reg  <= {Lanes{`HIC_OP_ACQUIRE}};
      mo_page_reg  <= {(Lanes * PageW) {1'b0}};
      mo_ctx_reg   <= {(Lanes * CtxW) {1'b0}};
      mo_kind_reg  <= {Lanes{`HIC_MK_PROMOTE}};
      mo_entry_reg <= {(Lanes * EntryW) {1'b0}};
    end else begin
      for (lane = 0; lane < Lanes; lane = lane + 1) begin
        if ((s1_acquire || s1_commit) && (s1_bank == lane[`HIC_MC_BANK_W-1:0])) begin
          mo_busy_reg[lane] <= 1'b1;
          mo_code_reg[lane*`HIC_OP_W+:`HIC_OP_W] <= s1_code;
          mo_page_reg[lane*PageW+:PageW] <= page[x];
          mo_ctx_reg[lane*CtxW+:CtxW] <= x;
          mo_kind_reg[lane*`HIC_MK_W+:`HIC_MK_W] <=
              (s1_commit && fenced_promote) ? `HIC_MK_FENCED_PROMOTE : xk;
          mo_entry_reg[lane*EntryW+:EntryW] <= op_entry;
        end else if (mo_ready[lane]) begin
          mo_busy_reg[lane] <= 1'b0;
        end
      end
    end
  end

  assign mo_valid = mo_busy_reg;
  assign mo_code  = mo_code_reg;
  assign mo_page  = mo_page_reg;
  assign mo_ctx   = mo_ctx_reg;
  assign mo_kind  = mo_kind_reg;
  assign mo_entry = mo_entry_reg;

  // free records written with the operation that publishes them
  wire [2*StoreW-1:0] rec_rdata;
  wire                fp_fire;
  wire [    CtxW-1:0] fp_ctx;

  hic_ram_1r1w #(
      .WIDTH(2 * StoreW),
      .DEPTH(Ctxs)
  ) u_record_ram (
      .clk  (clk),
      .wen  (s1_commit),
      .waddr(x),
      .wdata({rec_abort[StoreW-1:0], rec_ok[StoreW-1:0]}),
      .ren  (fp_fire),
      .raddr(fp_ctx),
      .rdata(rec_rdata)
  );

  // ----------------------------------------------------------------------------
  // Stage 1: allocation and task start
  // ----------------------------------------------------------------------------
  wire [`HIC_POOL_W-1:0] alloc_pool = kind_move ? `HIC_POOL_CHUNK :
      far_route[x] ? `HIC_POOL_FAR : `HIC_POOL_FRAME;

  wire route_push = aq_valid && aq_ready;
  reg [RouteW-1:0] aq_route_reg;

  hic_fifo #(
      .WIDTH(RouteW),
      .DEPTH(8)
  ) u_route (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (route_push),
      .push_data(aq_route_reg),
      .full     (route_full),
      .pop      (ar_valid),
      .pop_data (route_head),
      .empty    (route_empty),
      .count    (route_count)
  );

  reg [2:0] dchunks[0:Ctxs-1];
  assign ca_ready = copy_alloc && !s1_alloc;

  always @(posedge clk) begin
    if (!rst_n) begin
      aq_valid     <= 1'b0;
      aq_pool      <= `HIC_POOL_CHUNK;
      aq_walker    <= 1'b0;
      aq_route_reg <= {RouteW{1'b0}};
      cn_valid     <= 1'b0;
      cn_ok        <= 1'b0;
      cn_index     <= {IdxW{1'b0}};
    end else begin
      if (s1_alloc) begin
        aq_valid     <= 1'b1;
        aq_pool      <= alloc_pool;
        aq_walker    <= walker[x];
        aq_route_reg <= {x, have[x], 1'b0};
      end else if (ca_ready) begin
        aq_valid     <= 1'b1;
        aq_pool      <= `HIC_POOL_CHUNK;
        aq_walker    <= 1'b0;
        aq_route_reg <= {ca_task, dchunks[ca_task], 1'b1};
      end else if (aq_ready) begin
        aq_valid <= 1'b0;
      end
      cn_valid <= ar_valid && route_copy;
      cn_ok    <= ar_ok;
      cn_index <= ar_index;
    end
  end

  // cancel of a demote task whose compressor job has not started
  reg [Ctxs-1:0] cancel_want;
  reg [CtxW-1:0] cancel_pick;
  always @(*) begin : b_cancel_pick
    integer c;
    cancel_pick = {CtxW{1'b0}};
    for (c = Ctxs - 1; c >= 0; c = c - 1) begin
      cancel_want[c] = abort_seen[c] && !cancel_sent[c] && (phase[c] == PhRun);
      if (cancel_want[c]) begin
        cancel_pick = c[CtxW-1:0];
      end
    end
  end
  wire cancel_fire = (|cancel_want) && !s1_start;

  always @(posedge clk) begin
    if (!rst_n) begin
      ts_valid <= 1'b0;
    end else begin
      ts_valid <= s1_start || cancel_fire;
    end
    if (cancel_fire) begin
      ts_task <= {{(TASK_W - CtxW) {1'b0}}, cancel_pick};
      ts_mode <= ModeCancel;
    end
    if (s1_start) begin
      ts_task <= {{(TASK_W - CtxW) {1'b0}}, x};
      ts_page <= page[x];
      ts_src <= kind_move || kind_promote ? slist : {{(ListW - IdxW) {1'b0}}, s0};
      ts_dst <= dlist;
      ts_length <= e_len;
      ts_trig <= trig[x];
      ts_tag <= trig_tag[x];
      ts_line <= trig_line[x];
      ts_redo <= (pass[x] != 2'd0);
      ts_src_chunks <= kind_move || (xk == `HIC_MK_PROMOTE);
      ts_dst_chunks <= kind_move;
      ts_src_far <= (xk == `HIC_MK_PROMOTE_FAR);
      ts_dst_far <= far_route[x];
      ts_demand <= demand[x];
      if (xk == `HIC_MK_PROMOTE) begin
        ts_mode  <= ModePromote;
        ts_lines <= e_lines;
      end else if (xk == `HIC_MK_PROMOTE_ZERO) begin
        ts_mode  <= ModeZero;
        ts_lines <= 7'd64;
      end else if (kind_copy) begin
        ts_mode  <= ModeCopy;
        ts_lines <= 7'd64;
      end else if (kind_move) begin
        ts_mode  <= ModeMove;
        ts_lines <= e_lines;
      end else if (far_route[x]) begin
        ts_mode  <= ModeMove;
        ts_lines <= 7'd64;
      end else begin
        ts_mode  <= ModeDemote;
        ts_lines <= 7'd64;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Starts: walker moves and demote candidates
  // ----------------------------------------------------------------------------
  wire [Ctxs-1:0] idle_prefix;
  hic_prefix_or #(
      .N(Ctxs)
  ) u_idle_prefix (
      .in (idle_vec),
      .out(idle_prefix)
  );
  wire [Ctxs-1:0] idle_onehot = idle_prefix & ~(idle_prefix << 1);
  reg  [CtxW-1:0] new_ctx;
  reg  [  CtxW:0] idle_count;
  reg  [  CtxW:0] idle_count_reg;
  reg  [  CtxW:0] background_count;
  reg  [  CtxW:0] background_count_reg;
  reg  [  CtxW:0] demand_count;
  reg             demote_active;
  reg  [     2:0] hold_count;

  always @(*) begin : b_new_ctx
    integer c;
    new_ctx          = {CtxW{1'b0}};
    idle_count       = {(CtxW + 1) {1'b0}};
    background_count = {(CtxW + 1) {1'b0}};
    demand_count     = {(CtxW + 1) {1'b0}};
    demote_active    = 1'b0;
    hold_count       = 3'd0;
    for (c = 0; c < Ctxs; c = c + 1) begin
      if (idle_onehot[c]) begin
        new_ctx = c[CtxW-1:0];
      end
      idle_count = idle_count + {{CtxW{1'b0}}, idle_vec[c]};
      if (phase[c] != PhIdle) begin
        background_count = background_count + {{CtxW{1'b0}}, !demand[c]};
        demand_count     = demand_count + {{CtxW{1'b0}}, demand[c]};
        demote_active    = demote_active || (!demand[c] && !walker[c]);
      end
      if ((phase[c] != PhIdle) && walker[c] && (!source_copy[c] || final_place[c])) begin
        hold_count = hold_count + 3'd1;
      end
    end
  end

  // Background starts keep RESERVE lock entries for demand promotes, and one
  // start a cycle keeps the registered counts exact enough. While background
  // work waits, demand promotes in turn leave RESERVE entries to it, so that
  // a steady stream of demand promotes cannot starve a command walk or
  // demotion. Below the reserve the idle count lags a promote that took the
  // last idle context, so the start looks at the idle contexts themselves.
  wire starts_open = ((idle_count_reg > Reserve[CtxW:0]) ||
      ((background_count_reg < Reserve[CtxW:0]) && (|idle_vec))) && !ps_valid;
  localparam integer DemandShare = Ctxs - Reserve;

  // Demotion keeps one entry of its own beside the walker's moves. While a
  // candidate waits and no demote is in flight, the demote starts ahead of
  // the walker on any idle context that leaves the demand reserve intact.
  reg demote_turn_reg;
  wire demote_entry_open = demote_turn_reg && (|idle_vec) && !ps_valid &&
      (background_count_reg < DemandShare[CtxW:0]);
  // Frame compacts and far promotes serve host requests at their source, so
  // they hold none until a final pass and take a place only for it.
  wire ms_holding = (ms_kind != `HIC_MK_FRAME_COMPACT) && (ms_kind != `HIC_MK_PROMOTE_FAR);
  wire ms_place_ok = !ms_holding || (place_open && !(|place_need));
  reg demote_pass_reg;
  assign ms_ready = starts_open && ms_place_ok && !demote_turn_reg && !demote_pass_reg;
  wire ms_fire = ms_valid && ms_ready;
  assign place_take = svc_fire && place_need[svc_pick];

  hic_rr_arb #(
      .N(Ctxs)
  ) u_place_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (place_need),
      .advance(place_take),
      .grant  (place_grant)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      place_turn_reg <= {Ctxs{1'b0}};
    end else begin
      place_turn_reg <= place_grant;
    end
  end

  assign ms_ctx = new_ctx;

  // demote candidates in a disabled range or in the range of a running INIT
  // are dropped before they take a context
  reg cand_drop;
  always @(*) begin : b_cand_drop
    integer r;
    cand_drop = ini_valid && (hc_demote_page >= ini_first) &&
        ({1'b0, hc_demote_page} < {1'b0, ini_first} + {1'b0, ini_count});
    for (r = 0; r < 4; r = r + 1) begin
      if (dis_valid[r] && (hc_demote_page >= dis_first[r*PageW+:PageW]) &&
          ({1'b0, hc_demote_page} < {1'b0, dis_first[r*PageW+:PageW]} +
           {1'b0, dis_count[r*PageW+:PageW]})) begin
        cand_drop = 1'b1;
      end
    end
  end

  reg [15:0] budget_used_reg;
  // Demotion ignores its budget below the high watermark and at or below the
  // frame reserve, where the walker pauses.
  wire budget_free = (al_frames < pol_frame_high_wm) || (al_frames <= pol_frame_low_wm) ||
      (budget_used_reg < pol_demote_budget);
  wire demote_open = (starts_open && (!ms_valid || demote_turn_reg || demote_pass_reg)) ||
      demote_entry_open;
  assign hc_demote_ready = (demote_open && pol_en[0] && budget_free) || cand_drop;
  wire hc_fire = hc_demote_valid && hc_demote_ready && !cand_drop;

  // background work waiting for a lock entry
  wire demote_waits = hc_demote_valid && pol_en[0] && budget_free && !cand_drop;
  wire background_waits = ms_valid || demote_waits;
  wire demote_short = demote_waits && !demote_active;
  reg  demand_open_reg;

  // A demote waiting for its own entry lowers the demand share by one, so the
  // next entry to come free goes to it. A walker move that waits for a hold
  // place lets demotes start ahead of it, one cycle behind the wait.
  always @(posedge clk) begin
    if (!rst_n) begin
      demand_open_reg <= 1'b1;
      demote_turn_reg <= 1'b0;
      demote_pass_reg <= 1'b0;
    end else begin
      demote_pass_reg <= demote_waits && ms_valid && !ms_place_ok;
      demand_open_reg <= !background_waits ||
          ((demand_count + {{CtxW{1'b0}}, ps_valid} + {{CtxW{1'b0}}, demote_short}) <
           DemandShare[CtxW:0]);
      demote_turn_reg <= demote_short && !hc_fire;
    end
  end

  assign demand_open = demand_open_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      idle_count_reg <= {(CtxW + 1) {1'b0}};
      background_count_reg <= {(CtxW + 1) {1'b0}};
      hold_count_reg <= 3'd0;
      budget_used_reg <= 16'd0;
    end else begin
      idle_count_reg <= idle_count - {{CtxW{1'b0}}, ms_fire || hc_fire};
      background_count_reg <= background_count + {{CtxW{1'b0}}, ms_fire || hc_fire};
      hold_count_reg <= hold_count + {2'd0, ms_fire && ms_holding} + {2'd0, place_take};
      if (epoch_tick) begin
        budget_used_reg <= 16'd0;
      end else if (hc_fire && (budget_used_reg != 16'hFFFF)) begin
        budget_used_reg <= budget_used_reg + 16'd1;
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Grace counts
  // ----------------------------------------------------------------------------
  // Stamps take the counts as they arrive, and every wait compares them with
  // the counts one cycle late. A record or copy stamped in a cycle therefore
  // sees a difference of zero in the next one, and a wait ends one cycle after
  // its second period at the latest, which keeps the count inputs out of the
  // free picks.
  reg [GraceW-1:0] gp_count_reg;
  reg [GraceW-1:0] gp_frame_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      gp_count_reg       <= {GraceW{1'b0}};
      gp_frame_count_reg <= {GraceW{1'b0}};
    end else begin
      gp_count_reg       <= gp_count;
      gp_frame_count_reg <= gp_frame_count;
    end
  end

  // ----------------------------------------------------------------------------
  // Context state update
  // ----------------------------------------------------------------------------
  wire grace_wait_any;
  reg [Ctxs-1:0] grace_wait;

  always @(*) begin : b_grace_wait
    integer c;
    for (c = 0; c < Ctxs; c = c + 1) begin
      grace_wait[c] = (phase[c] == PhGrace);
    end
  end
  assign grace_wait_any = |grace_wait;

  wire [Ctxs-1:0] md_grant;
  wire            md_fire = |md_pend;
  reg  [CtxW-1:0] md_pick;
  always @(*) begin : b_md_pick
    integer c;
    md_pick = {CtxW{1'b0}};
    for (c = 0; c < Ctxs; c = c + 1) begin
      if (md_grant[c]) begin
        md_pick = c[CtxW-1:0];
      end
    end
  end

  hic_rr_arb #(
      .N(Ctxs)
  ) u_md_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (md_pend),
      .advance(md_fire),
      .grant  (md_grant)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      md_valid   <= 1'b0;
      md_ctx     <= {CtxW{1'b0}};
      md_page    <= {PageW{1'b0}};
      md_status  <= `HIC_MD_MOVED;
      md_end     <= 1'b0;
      md_requeue <= 1'b0;
      md_kind    <= `HIC_MK_FRAME_COMPACT;
    end else begin
      md_valid <= md_fire;
      if (md_fire) begin
        md_ctx     <= md_pick;
        md_page    <= md_pg[md_pick];
        md_status  <= md_result[md_pick];
        md_end     <= md_ends[md_pick];
        md_requeue <= md_again[md_pick];
        md_kind    <= md_knd[md_pick];
      end
    end
  end

  always @(posedge clk) begin : b_contexts
    integer c;
    integer lane;
    if (!rst_n) begin
      acq_busy_reg   <= {Lanes{1'b0}};
      hold_valid_reg <= {Lanes{1'b0}};
      hold_ctx_reg   <= {(Lanes * CtxW) {1'b0}};
      walker         <= {Ctxs{1'b0}};
      demand         <= {Ctxs{1'b0}};
      trig           <= {Ctxs{1'b0}};
      far_route      <= {Ctxs{1'b0}};
      skip           <= {Ctxs{1'b0}};
      fill_commit    <= {Ctxs{1'b0}};
      refetch        <= {Ctxs{1'b0}};
      sent_release   <= {Ctxs{1'b0}};
      force_release  <= {Ctxs{1'b0}};
      free_pend      <= {Ctxs{1'b0}};
      free_abort     <= {Ctxs{1'b0}};
      free_grace     <= {Ctxs{1'b0}};
      free_ripe      <= {Ctxs{1'b0}};
      grace_ok       <= {Ctxs{1'b0}};
      grace_abort    <= {Ctxs{1'b0}};
      frame_ok       <= {Ctxs{1'b0}};
      frame_abort    <= {Ctxs{1'b0}};
      free_frame     <= {Ctxs{1'b0}};
      md_pend        <= {Ctxs{1'b0}};
      md_ends        <= {Ctxs{1'b0}};
      md_again       <= {Ctxs{1'b0}};
      fenced         <= {Ctxs{1'b0}};
      abort_seen     <= {Ctxs{1'b0}};
      cancel_sent    <= {Ctxs{1'b0}};
      way_freed      <= {Ctxs{1'b0}};
      fill_seen      <= {Ctxs{1'b0}};
      release_seen   <= {Ctxs{1'b0}};
      final_place    <= {Ctxs{1'b0}};
      frame_short    <= {Ctxs{1'b0}};
      for (c = 0; c < Ctxs; c = c + 1) begin
        phase[c]   <= PhIdle;
        kind[c]    <= `HIC_MK_PROMOTE;
        pass[c]    <= 2'd0;
        need[c]    <= 3'd0;
        have[c]    <= 3'd0;
        status[c]  <= StatusOk;
        dchunks[c] <= 3'd0;
        free_stamp[c] <= {GraceW{1'b0}};
      end
    end else begin
      // acquired entries, one holding register and one ACQUIRE per lane
      for (lane = 0; lane < Lanes; lane = lane + 1) begin
        if (acq_res_ok[lane]) begin
          hold_valid_reg[lane]                <= 1'b1;
          hold_ctx_reg[lane*CtxW+:CtxW]       <= mres_ctx[lane*CtxW+:CtxW];
          hold_entry_reg[lane*EntryW+:EntryW] <= mres_entry[lane*EntryW+:EntryW];
        end else if (hold_write && (hold_pick == lane[`HIC_MC_BANK_W-1:0])) begin
          hold_valid_reg[lane] <= 1'b0;
        end
        if (s1_acquire && (s1_bank == lane[`HIC_MC_BANK_W-1:0])) begin
          acq_busy_reg[lane] <= 1'b1;
        end else if (acq_res_any[lane]) begin
          acq_busy_reg[lane] <= 1'b0;
        end
      end

      if (md_fire) begin
        md_pend[md_pick] <= 1'b0;
      end
      if (fp_fire) begin
        free_pend[fp_ctx] <= 1'b0;
      end
      free_ripe <= free_ripe | (free_pend & free_due);

      for (c = 0; c < Ctxs; c = c + 1) begin
        // new lives; a demand promote picked in the cycle a walker move took
        // the same idle context wins, and the walker is told to start that
        // move again
        if (ps_valid && (ps_ctx == c[CtxW-1:0])) begin
          if ((phase[c] != PhIdle) && walker[c]) begin
            md_pend[c]   <= 1'b1;
            md_result[c] <= `HIC_MD_SKIPPED;
            md_pg[c]     <= page[c];
            md_ends[c]   <= 1'b1;
            md_again[c]  <= 1'b1;
            md_knd[c]    <= kind[c];
          end
          phase[c]         <= PhStart;
          abort_seen[c]    <= 1'b0;
          cancel_sent[c]   <= 1'b0;
          final_place[c]   <= 1'b0;
          frame_short[c]   <= 1'b0;
          kind[c]          <= ps_kind;
          page[c]          <= ps_page;
          walker[c]        <= 1'b0;
          demand[c]        <= 1'b1;
          trig[c]          <= ps_trig;
          trig_tag[c]      <= ps_tag;
          trig_line[c]     <= ps_line;
          far_route[c]     <= 1'b0;
          skip[c]          <= 1'b0;
          force_release[c] <= 1'b0;
          refetch[c]       <= 1'b0;
          pass[c]          <= 2'd0;
          need[c]          <= 3'd1;
          have[c]          <= 3'd1;
          status[c]        <= StatusOk;
          dchunks[c]       <= 3'd0;
        end else if ((ms_fire || hc_fire) && (new_ctx == c[CtxW-1:0])) begin
          phase[c]         <= PhAcquire;
          abort_seen[c]    <= 1'b0;
          cancel_sent[c]   <= 1'b0;
          final_place[c]   <= 1'b0;
          frame_short[c]   <= 1'b0;
          kind[c]          <= ms_fire ? ms_kind : `HIC_MK_DEMOTE;
          page[c]          <= ms_fire ? ms_page : hc_demote_page;
          walker[c]        <= ms_fire;
          demand[c]        <= 1'b0;
          trig[c]          <= 1'b0;
          far_route[c]     <= 1'b0;
          skip[c]          <= 1'b0;
          force_release[c] <= 1'b0;
          refetch[c]       <= 1'b0;
          pass[c]          <= 2'd0;
          need[c]          <= 3'd0;
          have[c]          <= 3'd0;
          status[c]        <= StatusOk;
          dchunks[c]       <= 3'd0;
        end else begin
          // service actions
          if (svc_fire && (svc_pick == c[CtxW-1:0])) begin
            case (phase[c])
              PhAcquire: phase[c] <= PhAcqWait;
              PhAlloc:   phase[c] <= PhAllocWait;
              PhStart:   phase[c] <= PhRun;
              PhCommit:  phase[c] <= PhOpWait;
              default:   phase[c] <= phase[c];
            endcase
          end
          if (place_take && (svc_pick == c[CtxW-1:0])) begin
            final_place[c] <= 1'b1;
          end
          if (s1_commit && (x == c[CtxW-1:0])) begin
            sent_release[c] <= op_release;
            md_plan[c]      <= op_md;
            fenced[c]       <= commit_fenced;
            grace_ok[c]     <= rec_ok[RecW-1];
            grace_abort[c]  <= rec_abort[RecW-1];
            frame_ok[c]     <= (rec_ok[RecW-2-:`HIC_POOL_W] != `HIC_POOL_CHUNK);
            frame_abort[c]  <= (rec_abort[RecW-2-:`HIC_POOL_W] != `HIC_POOL_CHUNK);
          end

          // operation results
          if (res_hit[c] && (phase[c] == PhAcqWait)) begin
            if (res_status[c] == `HIC_OS_OK) begin
              if (kind[c] == `HIC_MK_DEMOTE) begin
                if (acq_hot[page[c][`HIC_PG_BANK]]) begin
                  skip[c]  <= 1'b1;
                  phase[c] <= PhCommit;
                end else if (acq_incomp[page[c][`HIC_PG_BANK]] && far_demote_ok) begin
                  far_route[c]   <= 1'b1;
                  need[c]        <= 3'd1;
                  phase[c]       <= PhGrace;
                  grace_stamp[c] <= gp_frame_count;
                end else if (acq_incomp[page[c][`HIC_PG_BANK]]) begin
                  skip[c]  <= 1'b1;
                  phase[c] <= PhCommit;
                end else begin
                  phase[c]       <= PhGrace;
                  grace_stamp[c] <= gp_frame_count;
                end
              end else if ((kind[c] == `HIC_MK_EVACUATE) &&
                           !acq_chunk_high[page[c][`HIC_PG_BANK]]) begin
                skip[c]  <= 1'b1;
                phase[c] <= PhCommit;
              end else if ((kind[c] == `HIC_MK_EVACUATE) ||
                           (kind[c] == `HIC_MK_CHUNK_COMPACT)) begin
                need[c]  <= acq_chunks[page[c][`HIC_PG_BANK]*3+:3];
                phase[c] <= PhAlloc;
              end else if (kind[c] == `HIC_MK_PROMOTE) begin
                need[c]  <= 3'd1;
                phase[c] <= PhAlloc;
              end else if ((kind[c] == `HIC_MK_FRAME_COMPACT) &&
                           !acq_frame_low[page[c][`HIC_PG_BANK]]) begin
                skip[c]  <= 1'b1;
                phase[c] <= PhCommit;
              end else begin
                need[c]        <= 3'd1;
                phase[c]       <= PhGrace;
                grace_stamp[c] <= gp_frame_count;
              end
            end else if ((res_status[c] == `HIC_OS_MISS) &&
                         (walker[c] || ((kind[c] == `HIC_MK_DEMOTE) && !refetch[c]))) begin
              // A cold page is rarely cached, so a demote waits for the fill
              // it started and tries once more instead of waiting a sweep.
              fill_commit[c] <= 1'b0;
              refetch[c]     <= 1'b1;
              phase[c]       <= fill_now[c] ? PhAcquire : PhFillWait;
            end else if ((res_status[c] == OsLocked) && walker[c]) begin
              phase[c] <= release_now[c] ? PhAcquire : PhLockWait;
            end else begin
              phase[c] <= PhIdle;
              if (walker[c]) begin
                md_pend[c] <= 1'b1;
                md_result[c] <= (res_status[c] == `HIC_OS_PINNED) ? `HIC_MD_ERROR : `HIC_MD_SKIPPED;
                md_pg[c] <= page[c];
                md_ends[c] <= 1'b1;
                md_again[c] <= 1'b0;
              end
            end
          end
          if (res_hit[c] && (phase[c] == PhOpWait)) begin
            case (res_status[c])
              `HIC_OS_MISS: begin
                fill_commit[c] <= 1'b1;
                phase[c]       <= fill_now[c] ? PhCommit : PhFillWait;
              end
              `HIC_OS_WAIT: begin
                phase[c] <= way_now[c] ? PhCommit : PhWayWait;
              end
              `HIC_OS_CANCEL: begin
                pass[c]        <= (pass[c] == 2'd2) ? 2'd2 : pass[c] + 2'd1;
                phase[c]       <= PhGrace;
                grace_stamp[c] <= gp_frame_count;
              end
              `HIC_OS_OK, `HIC_OS_ABORT: begin
                phase[c]      <= PhIdle;
                free_pend[c]  <= 1'b1;
                free_abort[c] <= (res_status[c] == `HIC_OS_ABORT);
                free_grace[c] <= (res_status[c] == `HIC_OS_ABORT) ? grace_abort[c] : grace_ok[c];
                free_ripe[c]  <= 1'b0;
                free_frame[c] <= (res_status[c] == `HIC_OS_ABORT) ? frame_abort[c] : frame_ok[c];
                free_stamp[c] <= ((res_status[c] == `HIC_OS_ABORT) ? frame_abort[c] : frame_ok[c]) ?
                    gp_frame_count : gp_count;
                if (walker[c] || (fenced[c] && (res_status[c] == `HIC_OS_OK))) begin
                  md_pend[c]   <= 1'b1;
                  md_result[c] <= frame_short[c] ? `HIC_MD_SKIPPED :
                      aborted_md(res_status[c], md_plan[c]);
                  md_pg[c]     <= page[c];
                  md_ends[c]   <= walker[c];
                  md_again[c]  <= frame_short[c] || (fenced[c] && (res_status[c] == `HIC_OS_OK));
                  md_knd[c]    <= frame_short[c] ? kind[c] : `HIC_MK_FRAME_COMPACT;
                end
              end
              default: begin
                // a pinned or changed commit falls back to a release
                force_release[c] <= 1'b1;
                phase[c]         <= sent_release[c] ? PhIdle : PhCommit;
                if (sent_release[c]) begin
                  free_pend[c]  <= 1'b1;
                  free_abort[c] <= 1'b0;
                  free_grace[c] <= grace_ok[c];
                  free_ripe[c]  <= 1'b0;
                  free_frame[c] <= frame_ok[c];
                  free_stamp[c] <= frame_ok[c] ? gp_frame_count : gp_count;
                  if (walker[c]) begin
                    md_pend[c]   <= 1'b1;
                    md_result[c] <= `HIC_MD_ERROR;
                    md_pg[c]     <= page[c];
                    md_ends[c]   <= 1'b1;
                    md_again[c]  <= 1'b0;
                  end
                end
              end
            endcase
          end
          // A fill that fails never names its page, so the tick retries.
          if ((fill_hit[c] || epoch_tick) && (phase[c] == PhFillWait)) begin
            phase[c] <= fill_commit[c] ? PhCommit : PhAcquire;
          end
          if ((phase[c] == PhLockWait) && (lane_release[page[c][`HIC_PG_BANK]] || epoch_tick)) begin
            phase[c] <= PhAcquire;
          end
          if ((phase[c] == PhWayWait) && (wf_valid[page[c][`HIC_PG_BANK]] || epoch_tick)) begin
            phase[c] <= PhCommit;
          end

          // events seen while an operation is in flight
          if (svc_fire && (svc_pick == c[CtxW-1:0])) begin
            way_freed[c]    <= 1'b0;
            fill_seen[c]    <= 1'b0;
            release_seen[c] <= 1'b0;
          end else begin
            if ((phase[c] == PhOpWait) && wf_valid[page[c][`HIC_PG_BANK]]) begin
              way_freed[c] <= 1'b1;
            end
            if (((phase[c] == PhOpWait) || (phase[c] == PhAcqWait)) && fill_hit[c]) begin
              fill_seen[c] <= 1'b1;
            end
            if ((phase[c] == PhAcqWait) && lane_release[page[c][`HIC_PG_BANK]]) begin
              release_seen[c] <= 1'b1;
            end
          end

          // grace wait, then allocate or start
          if ((phase[c] == PhGrace) && ((gp_frame_count_reg - grace_stamp[c]) >= 4'd2)) begin
            phase[c] <= (have[c] < need[c]) ? PhAlloc : PhStart;
          end

          // Allocation answers, one request at a time per context. A walker
          // move refused a frame at the reserve is released and goes back to
          // the walker, which pauses on it instead of ending the walk.
          if (ar_valid && !route_copy && (route_ctx == c[CtxW-1:0])) begin
            if (ar_ok) begin
              have[c]  <= have[c] + 3'd1;
              phase[c] <= (have[c] + 3'd1 < need[c]) ? PhAlloc : PhStart;
            end else begin
              status[c]      <= StatusNoSpace;
              frame_short[c] <= walker[c] && (ar_pool == `HIC_POOL_FRAME);
              phase[c]       <= PhCommit;
            end
          end
          if (ar_valid && route_copy && ar_ok && (route_ctx == c[CtxW-1:0])) begin
            dchunks[c] <= dchunks[c] + 3'd1;
            have[c]    <= dchunks[c] + 3'd1;
          end

          // task end
          if (td_valid && (td_ctx == c[CtxW-1:0]) && (phase[c] == PhRun)) begin
            status[c]    <= td_status;
            cs_result[c] <= td_cs_status;
            cs_len[c]    <= td_cs_length;
            phase[c]     <= PhCommit;
          end

          // A host write aborted the demote. It is released at once while it
          // holds no copy work, and its task is asked to stop before the
          // compressor job starts.
          if (abort_hit[c] && (phase[c] != PhIdle)) begin
            abort_seen[c] <= 1'b1;
          end
          if (abort_seen[c] && ((phase[c] == PhGrace) || (phase[c] == PhAlloc) ||
                                (phase[c] == PhStart))) begin
            skip[c]  <= 1'b1;
            phase[c] <= PhCommit;
          end
          if (cancel_fire && (cancel_pick == c[CtxW-1:0])) begin
            cancel_sent[c] <= 1'b1;
          end
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Free records: leave the context, wait for grace, then return
  // ----------------------------------------------------------------------------
  // A record leaves its context once its migration has ended, either to the
  // return queue when its grace period is over or to the grace queue of its
  // period with its stamp, so a later life of the context never waits for
  // it. A context whose grace queue is full keeps its record and is not
  // offered to a new migration until the record has left.
  // A record of frames counts the periods of the accesses that reach frames,
  // so decompressor reads, which read only chunks, never delay it.
  localparam integer GraceDepth = Ctxs;
  localparam integer GraceCountW = $clog2(GraceDepth + 1);
  localparam integer QueueW = GraceW + StoreW;

  localparam [1:0] RouteReturn = 2'd0;
  localparam [1:0] RouteFrame = 2'd1;
  localparam [1:0] RouteChunk = 2'd2;

  wire                   fq_full;
  wire                   fq_empty;
  wire [GraceCountW-1:0] fq_count;
  wire [     QueueW-1:0] fq_head;
  wire                   fq_pop;
  wire                   cq_full;
  wire                   cq_empty;
  wire [GraceCountW-1:0] cq_count;
  wire [     QueueW-1:0] cq_head;
  wire                   cq_pop;
  wire                   ff_full;
  wire                   ff_empty;
  wire [            3:0] ff_count;
  wire [     StoreW-1:0] ff_head;
  wire                   ff_pop;
  wire                   ff_room = (ff_count < 4'd7);

  reg  [       Ctxs-1:0] free_leave;

  always @(*) begin : b_free_ready
    integer c;
    for (c = 0; c < Ctxs; c = c + 1) begin
      free_due[c] = (((free_frame[c] ? gp_frame_count_reg : gp_count_reg) - free_stamp[c]) >= 4'd2);
      free_ready[c] = free_pend[c] && (!free_grace[c] || free_ripe[c] || free_due[c]);
      free_leave[c] = free_pend[c] &&
          (free_ready[c] ? ff_room : free_frame[c] ? !fq_full : !cq_full);
    end
  end

  wire [  Ctxs-1:0] fp_grant;
  reg  [  CtxW-1:0] fp_pick;
  reg               fp_valid_reg;
  reg               fp_abort_reg;
  reg  [       1:0] fp_route_reg;
  reg  [GraceW-1:0] fp_stamp_reg;

  always @(*) begin : b_fp_pick
    integer c;
    fp_pick = {CtxW{1'b0}};
    for (c = 0; c < Ctxs; c = c + 1) begin
      if (fp_grant[c]) begin
        fp_pick = c[CtxW-1:0];
      end
    end
  end

  assign fp_fire = (|free_leave) && !fp_valid_reg;
  assign fp_ctx  = fp_pick;

  hic_rr_arb #(
      .N(Ctxs)
  ) u_free_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (free_leave),
      .advance(fp_fire),
      .grant  (fp_grant)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      fp_valid_reg <= 1'b0;
      fp_abort_reg <= 1'b0;
      fp_route_reg <= RouteReturn;
      fp_stamp_reg <= {GraceW{1'b0}};
    end else begin
      fp_valid_reg <= fp_fire;
      if (fp_fire) begin
        fp_abort_reg <= free_abort[fp_pick];
        fp_route_reg <= free_ready[fp_pick] ? RouteReturn :
            free_frame[fp_pick] ? RouteFrame : RouteChunk;
        fp_stamp_reg <= free_stamp[fp_pick];
      end
    end
  end

  wire [StoreW-1:0] fp_rec = fp_abort_reg ? rec_rdata[2*StoreW-1:StoreW] : rec_rdata[StoreW-1:0];
  wire [       2:0] fp_count = fp_rec[ListW+:3];
  wire              fp_push = fp_valid_reg && (fp_count != 3'd0);

  // grace queues, one per period
  hic_fifo_ram #(
      .WIDTH(QueueW),
      .DEPTH(GraceDepth)
  ) u_frame_grace (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fp_push && (fp_route_reg == RouteFrame)),
      .push_data({fp_stamp_reg, fp_rec}),
      .full     (fq_full),
      .pop      (fq_pop),
      .pop_data (fq_head),
      .empty    (fq_empty),
      .count    (fq_count)
  );

  hic_fifo_ram #(
      .WIDTH(QueueW),
      .DEPTH(GraceDepth)
  ) u_chunk_grace (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fp_push && (fp_route_reg == RouteChunk)),
      .push_data({fp_stamp_reg, fp_rec}),
      .full     (cq_full),
      .pop      (cq_pop),
      .pop_data (cq_head),
      .empty    (cq_empty),
      .count    (cq_count)
  );

  // Records enter a queue in the order they leave their contexts, not in
  // stamp order, so a head that is not yet due can hold back a record behind
  // it by at most one period.
  wire fq_due = !fq_empty && ((gp_frame_count_reg - fq_head[QueueW-1-:GraceW]) >= 4'd2);
  wire cq_due = !cq_empty && ((gp_count_reg - cq_head[QueueW-1-:GraceW]) >= 4'd2);

  // due heads take turns into the return queue, behind a record read from a
  // context
  reg  grace_turn_reg;
  wire grace_slot = !(fp_push && (fp_route_reg == RouteReturn)) && ff_room;
  assign fq_pop = grace_slot && fq_due && (!cq_due || !grace_turn_reg);
  assign cq_pop = grace_slot && cq_due && !fq_pop;

  always @(posedge clk) begin
    if (!rst_n) begin
      grace_turn_reg <= 1'b0;
    end else if (fq_pop || cq_pop) begin
      grace_turn_reg <= fq_pop;
    end
  end

  wire ff_push = (fp_push && (fp_route_reg == RouteReturn)) || fq_pop || cq_pop;
  wire [StoreW-1:0] ff_push_data = fq_pop ? fq_head[StoreW-1:0] :
      cq_pop ? cq_head[StoreW-1:0] : fp_rec;

  hic_fifo #(
      .WIDTH(StoreW),
      .DEPTH(8)
  ) u_free_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (ff_push),
      .push_data(ff_push_data),
      .full     (ff_full),
      .pop      (ff_pop),
      .pop_data (ff_head),
      .empty    (ff_empty),
      .count    (ff_count)
  );

  wire [`HIC_POOL_W-1:0] ff_pool = ff_head[ListW+3+:`HIC_POOL_W];
  wire [            2:0] ff_total = ff_head[ListW+:3];
  reg  [            2:0] ff_index_reg;

  assign af_valid = !ff_empty;
  assign af_pool  = ff_pool;
  assign af_index = ff_head[ff_index_reg*IdxW+:IdxW];
  assign ff_pop   = af_valid && af_ready && (ff_index_reg + 3'd1 == ff_total);

  always @(posedge clk) begin
    if (!rst_n) begin
      ff_index_reg <= 3'd0;
    end else if (ff_pop) begin
      ff_index_reg <= 3'd0;
    end else if (af_valid && af_ready) begin
      ff_index_reg <= ff_index_reg + 3'd1;
    end
  end

  assign gp_req = (|(free_pend & ~free_ready & ~free_frame)) || (!cq_empty && !cq_due);
  assign gp_frame_req = grace_wait_any || (|(free_pend & ~free_ready & free_frame)) ||
      (!fq_empty && !fq_due);

  assign ctx_idle = (&idle_vec) && !(|free_pend) && ff_empty && fq_empty && cq_empty &&
      !aq_valid && route_empty &&
      !(|mo_busy_reg) && !(|acq_busy_reg) && !(|hold_valid_reg) && !s1_valid_reg && !ts_valid;

endmodule
