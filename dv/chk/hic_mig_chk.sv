// ============================================================================
// hic_mig_chk.sv : migration handshakes, slots, contexts and frees
// ============================================================================

`include "hic_defs.vh"

module hic_mig_chk #(
    parameter integer FAR_EN   = 0,
    parameter integer CONTEXTS = `HIC_LK_ENTRIES,
    parameter integer SLOTS    = 64,
    parameter integer CTX_W    = `HIC_CTX_W,
    parameter integer TASK_W   = `HIC_JOB_W,
    // Lock hold bounds of HIC-MIG-14, Interface Specification, Section 6.4,
    // with the terms at the limits of HIC-PRF-04: one pass, a copy migration
    // of three passes, a promote of a compressed page with its decompressor
    // start wait (the urgent figure, because the checker does not see whether
    // a host request reached the page before the job started), a demote, and
    // a walker frame compact or far promote with its wait for a hold place.
    parameter longint BOUND_ONE_PASS    = 29206,
    parameter longint BOUND_PROMOTE     = 545388,
    parameter longint BOUND_COPY        = 87300,
    parameter longint BOUND_DEMOTE      = 153600,
    parameter longint BOUND_WALKER_COPY = FAR_EN ? 203806 : 116506
) (
    input wire clk,
    input wire rst_n,

    input wire [               `HIC_MC_BANKS-1:0] mo_valid,
    input wire [               `HIC_MC_BANKS-1:0] mo_ready,
    input wire [     `HIC_MC_BANKS*`HIC_OP_W-1:0] mo_code,
    input wire [    `HIC_MC_BANKS*CTX_W-1:0] mo_ctx,
    input wire [   `HIC_MC_BANKS*`HIC_PAGE_W-1:0] mo_page,
    input wire [     `HIC_MC_BANKS*`HIC_MK_W-1:0] mo_kind,
    input wire [`HIC_MC_BANKS*`HIC_PAYLOAD_W-1:0] mo_entry,
    input wire [               `HIC_MC_BANKS-1:0] mres_valid,
    input wire [    `HIC_MC_BANKS*CTX_W-1:0] mres_ctx,
    input wire [     `HIC_MC_BANKS*`HIC_OP_W-1:0] mres_code,
    input wire [     `HIC_MC_BANKS*`HIC_OS_W-1:0] mres_status,

    input wire                  ps_valid,
    input wire                  ps_trig,
    input wire                  frame_recover,
    input wire [CTX_W-1:0] ps_ctx,
    input wire [`HIC_MK_W-1:0] ps_kind,
    input wire [`HIC_PAGE_W-1:0] ps_page,
    input wire [`HIC_IDX_W-1:0] ps_frame,

    input wire                   gr_valid,
    input wire                   gr_ready,
    input wire [`HIC_LINE_W-1:0] gr_addr,
    input wire [`HIC_SLOT_W-1:0] gr_slot,
    input wire                   grr_valid,
    input wire [`HIC_SLOT_W-1:0] grr_slot,
    input wire                   gw_valid,
    input wire                   gw_ready,
    input wire [`HIC_LINE_W-1:0] gw_addr,
    input wire [`HIC_SLOT_W-1:0] gw_slot,
    input wire                   gbr_valid,
    input wire [`HIC_SLOT_W-1:0] gbr_slot,
    input wire                   fq_valid,
    input wire                   fq_ready,
    input wire                   fq_write,
    input wire [`HIC_SLOT_W-1:0] fq_slot,
    input wire                   fqr_valid,
    input wire                   fqr_ready,
    input wire [`HIC_SLOT_W-1:0] fqr_slot,
    input wire                   fqb_valid,
    input wire [`HIC_SLOT_W-1:0] fqb_slot,

    input wire                           lc_valid,
    input wire                           lc_ready,
    input wire [         CTX_W-1:0] lc_ctx,
    input wire [`HIC_LINE_IN_PAGE_W-1:0] lc_line,
    input wire                           lcr_valid,
    input wire [         CTX_W-1:0] lcr_ctx,
    input wire [`HIC_LINE_IN_PAGE_W-1:0] lcr_line,

    input wire                   aq_valid,
    input wire                   aq_ready,
    input wire [`HIC_POOL_W-1:0] aq_pool,
    input wire                   ar_valid,
    input wire [`HIC_POOL_W-1:0] ar_pool,
    input wire                   ar_ok,
    input wire [ `HIC_IDX_W-1:0] ar_index,
    input wire                   af_valid,
    input wire                   af_ready,
    input wire [`HIC_POOL_W-1:0] af_pool,
    input wire [ `HIC_IDX_W-1:0] af_index,

    input wire                  fr_valid,
    input wire                  fr_ready,
    input wire [`HIC_TAG_W-1:0] fr_tag,
    input wire [           1:0] fr_resp,
    input wire                  xj_valid,
    input wire                  xj_ready,
    input wire [TASK_W-1:0] xj_job,
    input wire                  xi_valid,
    input wire                  xi_ready,
    input wire [TASK_W-1:0] xi_job,
    input wire                  cj_valid,
    input wire                  cj_ready,
    input wire [CTX_W-1:0] cj_ctx,
    input wire                  ctx_ts_valid,
    input wire [           2:0] ctx_ts_mode,
    input wire [TASK_W-1:0] ctx_ts_task,
    input wire                  ci_valid,
    input wire                  ci_ready,
    input wire [CTX_W-1:0] ci_ctx,
    input wire                  hc_demote_valid,
    input wire                  hc_demote_ready,
    input wire                  md_valid,
    input wire                  md_end,
    input wire                  md_requeue,
    input wire [ `HIC_MK_W-1:0] md_kind,
    input wire                  ini_valid,
    input wire                  st_busy,
    input wire                  mig_idle,

    input wire                 ms_valid,
    input wire                 ms_ready,
    input wire                 far_start,
    input wire [`HIC_MK_W-1:0] ms_kind,
    input wire [    CTX_W-1:0] ms_ctx
);

  localparam int Lanes = `HIC_MC_BANKS;
  localparam int Ctxs = CONTEXTS;
  localparam int Slots = SLOTS;
  localparam int AllocDepth = 8;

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
  // Handshakes: a request stays up with its payload until taken
  // ----------------------------------------------------------------------------
  genvar lane;
  generate
    for (lane = 0; lane < Lanes; lane = lane + 1) begin : g_mo
      mo_hold :
      assert property (mo_valid[lane] && !mo_ready[lane] |=> mo_valid[lane] && $stable(
          mo_code[lane*`HIC_OP_W+:`HIC_OP_W]
      ) && $stable(
          mo_ctx[lane*CTX_W+:CTX_W]
      ) && $stable(
          mo_page[lane*`HIC_PAGE_W+:`HIC_PAGE_W]
      ) && $stable(
          mo_entry[lane*`HIC_PAYLOAD_W+:`HIC_PAYLOAD_W]
      ));
      mo_bank :
      assert property (mo_valid[lane] |-> mo_page[lane*`HIC_PAGE_W+:2] == lane[1:0]);
    end
  endgenerate

  gr_hold :
  assert property (gr_valid && !gr_ready |=> gr_valid && $stable(gr_addr) && $stable(gr_slot));
  gw_hold :
  assert property (gw_valid && !gw_ready |=> gw_valid && $stable(gw_addr) && $stable(gw_slot));
  fq_hold :
  assert property (fq_valid && !fq_ready |=> fq_valid && $stable(fq_write) && $stable(fq_slot));
  lc_hold :
  assert property (lc_valid && !lc_ready |=> lc_valid && $stable(lc_ctx) && $stable(lc_line));
  aq_hold :
  assert property (aq_valid && !aq_ready |=> aq_valid && $stable(aq_pool));
  af_hold :
  assert property (af_valid && !af_ready |=> af_valid && $stable(af_pool) && $stable(af_index));
  fr_hold :
  assert property (fr_valid && !fr_ready |=> fr_valid && $stable(fr_tag) && $stable(fr_resp));
  xj_hold :
  assert property (xj_valid && !xj_ready |=> xj_valid && $stable(xj_job));
  xi_hold :
  assert property (xi_valid && !xi_ready |=> xi_valid && $stable(xi_job));
  // A job offer is withdrawn only by the cancel of its own demote task.
  wire cj_cancel = ctx_ts_valid && (ctx_ts_mode == 3'd6) && (ctx_ts_task == {1'b0, cj_ctx});
  cj_hold :
  assert property (cj_valid && !cj_ready && !cj_cancel |=> cj_valid && $stable(cj_ctx));
  cj_withdraw :
  assert property (cj_valid && !cj_ready && cj_cancel |=> !cj_valid);
  ci_hold :
  assert property (ci_valid && !ci_ready |=> ci_valid && $stable(ci_ctx));

  // ----------------------------------------------------------------------------
  // One read in flight per migration slot, one write per write tag
  // ----------------------------------------------------------------------------
  // Reads and writes name their own IDs. A far write completion is taken only
  // in a cycle without a DRAM write response.
  logic [Slots-1:0] read_out;
  logic [Slots-1:0] write_out;
  wire rd_issue = gr_valid && gr_ready;
  wire wr_issue = gw_valid && gw_ready;
  wire far_issue = fq_valid && fq_ready;
  wire far_rd_issue = far_issue && !fq_write;
  wire far_wr_issue = far_issue && fq_write;
  wire far_b_take = fqb_valid && !gbr_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_out  <= '0;
      write_out <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        if ((rd_issue && gr_slot == s) || (far_rd_issue && fq_slot == s)) begin
          read_out[s] <= 1'b1;
        end
        if ((grr_valid && grr_slot == s) || (fqr_valid && fqr_ready && fqr_slot == s)) begin
          read_out[s] <= 1'b0;
        end
        if ((wr_issue && gw_slot == s) || (far_wr_issue && fq_slot == s)) begin
          write_out[s] <= 1'b1;
        end
        if ((gbr_valid && gbr_slot == s) || (far_b_take && fqb_slot == s)) begin
          write_out[s] <= 1'b0;
        end
      end
    end
  end

  slot_in_range :
  assert property (!(rd_issue && gr_slot >= Slots) && !(wr_issue && gw_slot >= Slots) &&
                   !(far_issue && fq_slot >= Slots));
  slot_read_free :
  assert property (rd_issue |-> !read_out[gr_slot]);
  slot_write_free :
  assert property (wr_issue |-> !write_out[gw_slot]);
  slot_far_free :
  assert property (far_issue |-> !(fq_write ? write_out[fq_slot] : read_out[fq_slot]));
  slot_read_return :
  assert property (grr_valid |-> read_out[grr_slot]);
  slot_far_read_return :
  assert property (fqr_valid && fqr_ready |-> read_out[fqr_slot]);
  slot_write_return :
  assert property (gbr_valid |-> write_out[gbr_slot]);
  slot_far_write_return :
  assert property (far_b_take |-> write_out[fqb_slot]);

  // ----------------------------------------------------------------------------
  // Contexts: every lock taken ends in a commit or a release
  // ----------------------------------------------------------------------------
  logic [Ctxs-1:0] locked;
  logic [Ctxs-1:0] acquiring;
  logic [Ctxs-1:0] lock_set;
  logic [Ctxs-1:0] lock_clear;

  always_comb begin
    lock_set   = '0;
    lock_clear = '0;
    if (ps_valid) begin
      lock_set[ps_ctx] = 1'b1;
    end
    for (int l = 0; l < Lanes; l++) begin
      if (mres_valid[l]) begin
        automatic logic [CTX_W-1:0] ctx = mres_ctx[l*CTX_W+:CTX_W];
        automatic logic [ `HIC_OP_W-1:0] code = mres_code[l*`HIC_OP_W+:`HIC_OP_W];
        automatic logic [ `HIC_OS_W-1:0] status = mres_status[l*`HIC_OS_W+:`HIC_OS_W];
        if (code == `HIC_OP_ACQUIRE && status == `HIC_OS_OK) begin
          lock_set[ctx] = 1'b1;
        end
        if ((code == `HIC_OP_COMMIT && (status == `HIC_OS_OK || status == `HIC_OS_ABORT)) ||
            (code == `HIC_OP_RELEASE && status == `HIC_OS_OK)) begin
          lock_clear[ctx] = 1'b1;
        end
      end
    end
  end

  // one ACQUIRE in flight per bank
  logic [Lanes-1:0] bank_acquiring;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked         <= '0;
      acquiring      <= '0;
      bank_acquiring <= '0;
    end else begin
      locked <= (locked & ~lock_clear) | lock_set;
      for (int l = 0; l < Lanes; l++) begin
        if (mo_valid[l] && mo_ready[l] && mo_code[l*`HIC_OP_W+:`HIC_OP_W] == `HIC_OP_ACQUIRE) begin
          acquire_one_per_bank : assert (!bank_acquiring[l]);
          acquiring[mo_ctx[l*CTX_W+:CTX_W]] <= 1'b1;
          bank_acquiring[l] <= 1'b1;
        end
        if (mres_valid[l] && mres_code[l*`HIC_OP_W+:`HIC_OP_W] == `HIC_OP_ACQUIRE) begin
          acquire_answered : assert (acquiring[mres_ctx[l*CTX_W+:CTX_W]]);
          acquire_same_bank : assert (bank_acquiring[l]);
          acquiring[mres_ctx[l*CTX_W+:CTX_W]] <= 1'b0;
          bank_acquiring[l] <= 1'b0;
        end
      end
    end
  end

  // A commit answered WAIT keeps the lock of a frame that holds host writes,
  // so its context never falls back to a release.
  logic [Ctxs-1:0] commit_waiting;
  logic [Ctxs-1:0] commit_waiting_set;

  always_comb begin
    commit_waiting_set = '0;
    for (int l = 0; l < Lanes; l++) begin
      if (mres_valid[l] && mres_code[l*`HIC_OP_W+:`HIC_OP_W] == `HIC_OP_COMMIT &&
          mres_status[l*`HIC_OS_W+:`HIC_OS_W] == `HIC_OS_WAIT) begin
        commit_waiting_set[mres_ctx[l*`HIC_CTX_W+:`HIC_CTX_W]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_waiting <= '0;
    end else begin
      commit_waiting <= (commit_waiting | commit_waiting_set) & ~lock_clear;
    end
  end

  // A promote never takes the context of an ACQUIRE that is presented or in
  // flight, which would install its lock for the promote's context.
  logic [Ctxs-1:0] acquire_presented;

  always_comb begin
    acquire_presented = '0;
    for (int l = 0; l < Lanes; l++) begin
      if (mo_valid[l] && mo_code[l*`HIC_OP_W+:`HIC_OP_W] == `HIC_OP_ACQUIRE) begin
        acquire_presented[mo_ctx[l*CTX_W+:CTX_W]] = 1'b1;
      end
    end
  end

  promote_free_ctx :
  assert property (ps_valid |-> !locked[ps_ctx]);
  promote_not_acquiring :
  assert property (ps_valid |-> !acquiring[ps_ctx] && !acquire_presented[ps_ctx])
  else $error("demand promote given context %0d with an ACQUIRE outstanding", ps_ctx);
  // Read promotes during frame recovery (HIC-PG-04, HIC-MIG-12). A read
  // decided in the cycles before recovery started may still reach its start,
  // so the rule holds once recovery has run for RecoverSettle cycles.
  localparam int RecoverSettle = 16;
  int recover_cycles;
  always_ff @(posedge clk) begin
    if (!rst_n || !frame_recover) recover_cycles <= 0;
    else if (recover_cycles < RecoverSettle) recover_cycles <= recover_cycles + 1;
  end

  no_read_promote_in_recovery :
  assert property (ps_valid && ps_trig |-> recover_cycles < RecoverSettle)
  else $error("read promote of page %0d started while a walk recovers frames", ps_page);

  no_double_lock :
  assert property ((lock_set & locked) == '0);
  no_stray_release :
  assert property ((lock_clear & ~locked) == '0);
  idle_no_lock :
  assert property (mig_idle |-> locked == '0);

  // ----------------------------------------------------------------------------
  // Walker migrations that hold host requests
  // ----------------------------------------------------------------------------
  // A walker move holds requests for as long as it is locked, except a frame
  // compact or far promote, which holds writes only after its second
  // cancelled commit.
  localparam int WalkerHoldLimit = 4;

  logic [Ctxs-1:0] walker_move;
  logic [Ctxs-1:0] walker_copy;
  logic [     1:0] cancels        [Ctxs];
  logic [Ctxs-1:0] walker_holding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walker_move <= '0;
      walker_copy <= '0;
      for (int c = 0; c < Ctxs; c++) cancels[c] <= 2'd0;
    end else begin
      if (ps_valid) begin
        walker_move[ps_ctx] <= 1'b0;
      end
      // a heat demote takes the context that a walker start would take
      if (hc_demote_valid && hc_demote_ready) begin
        walker_move[ms_ctx] <= 1'b0;
      end
      // so does a far promote started from a heat candidate
      if (far_start) begin
        walker_move[ms_ctx] <= 1'b0;
      end
      if (ms_valid && ms_ready) begin
        walker_move[ms_ctx] <= 1'b1;
        walker_copy[ms_ctx] <= (ms_kind == `HIC_MK_FRAME_COMPACT) ||
            (ms_kind == `HIC_MK_PROMOTE_FAR);
      end
      for (int c = 0; c < Ctxs; c++) begin
        if (lock_set[c]) begin
          cancels[c] <= 2'd0;
        end
      end
      for (int l = 0; l < Lanes; l++) begin
        if (mres_valid[l] && mres_code[l*`HIC_OP_W+:`HIC_OP_W] == `HIC_OP_COMMIT &&
            mres_status[l*`HIC_OS_W+:`HIC_OS_W] == `HIC_OS_CANCEL &&
            cancels[mres_ctx[l*CTX_W+:CTX_W]] != 2'd3) begin
          cancels[mres_ctx[l*CTX_W+:CTX_W]] <= cancels[mres_ctx[l*CTX_W+:CTX_W]] + 2'd1;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < Ctxs; c++) begin
      walker_holding[c] = locked[c] && walker_move[c] && (!walker_copy[c] || cancels[c] >= 2'd2);
    end
  end

  walker_hold_cap :
  assert property ($countones(walker_holding) <= WalkerHoldLimit)
  else $error("%0d walker migrations hold host requests", $countones(walker_holding));

  // ----------------------------------------------------------------------------
  // Lock hold bound of every started migration (HIC-MIG-14)
  // ----------------------------------------------------------------------------
  logic [`HIC_MK_W-1:0] acquire_kind[Ctxs];
  logic [`HIC_PAGE_W-1:0] acquire_page[Ctxs];
  logic [`HIC_MK_W-1:0] held_kind[Ctxs];
  logic [`HIC_PAGE_W-1:0] held_page[Ctxs];
  logic [Ctxs-1:0] held_walker;
  longint unsigned held_age[Ctxs];
  logic [Ctxs-1:0] held_over;
  logic [Ctxs-1:0] commit_pinned;

  // longest hold so far by kind, read by the testbench
  longint unsigned max_hold[16];

  function automatic longint unsigned hold_bound(logic [`HIC_MK_W-1:0] kind, logic walker);
    case (kind)
      `HIC_MK_PROMOTE, `HIC_MK_FENCED_PROMOTE: return BOUND_PROMOTE;
      `HIC_MK_DEMOTE: return BOUND_DEMOTE;
      `HIC_MK_DEMOTE_FAR: return BOUND_COPY;
      `HIC_MK_PROMOTE_FAR, `HIC_MK_FRAME_COMPACT: return walker ? BOUND_WALKER_COPY : BOUND_COPY;
      default: return BOUND_ONE_PASS;
    endcase
  endfunction

  always_comb begin
    commit_pinned = '0;
    for (int l = 0; l < Lanes; l++) begin
      if (mres_valid[l] && mres_code[l*`HIC_OP_W+:`HIC_OP_W] == `HIC_OP_COMMIT &&
          mres_status[l*`HIC_OS_W+:`HIC_OS_W] == `HIC_OS_PINNED) begin
        commit_pinned[mres_ctx[l*CTX_W+:CTX_W]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_over   <= '0;
      held_walker <= '0;
      for (int c = 0; c < Ctxs; c++) held_age[c] <= 0;
      for (int k = 0; k < 16; k++) max_hold[k] <= 0;
    end else begin
      for (int l = 0; l < Lanes; l++) begin
        if (mo_valid[l] && mo_ready[l] && mo_code[l*`HIC_OP_W+:`HIC_OP_W] == `HIC_OP_ACQUIRE) begin
          acquire_kind[mo_ctx[l*CTX_W+:CTX_W]] <= mo_kind[l*`HIC_MK_W+:`HIC_MK_W];
          acquire_page[mo_ctx[l*CTX_W+:CTX_W]] <= mo_page[l*`HIC_PAGE_W+:`HIC_PAGE_W];
        end
      end
      for (int c = 0; c < Ctxs; c++) begin
        if (lock_set[c]) begin
          held_age[c]    <= 1;
          held_over[c]   <= 1'b0;
          held_walker[c] <= ps_valid && ps_ctx == c ? 1'b0 : walker_move[c];
          held_kind[c]   <= ps_valid && ps_ctx == c ? ps_kind : acquire_kind[c];
          held_page[c]   <= ps_valid && ps_ctx == c ? ps_page : acquire_page[c];
        end else if (locked[c]) begin
          // A commit refused for a pinned set is outside the bound until a
          // way is clean, so the count starts again at every refusal.
          held_age[c] <= commit_pinned[c] ? 1 : held_age[c] + 1;
          if (held_age[c] > hold_bound(held_kind[c], held_walker[c])) held_over[c] <= 1'b1;
          if (held_age[c] > max_hold[held_kind[c]]) max_hold[held_kind[c]] <= held_age[c];
        end
      end
    end
  end

  for (genvar c = 0; c < Ctxs; c++) begin : g_hold
    hold_bounded :
    assert property (locked[c] && !held_over[c] |->
                     held_age[c] <= hold_bound(held_kind[c], held_walker[c]))
    else
      $error("context %0d page 0x%0h kind %0d%s held its lock over %0d cycles (HIC-MIG-14)",
             c, held_page[c], held_kind[c], held_walker[c] ? " (walker)" : "",
             hold_bound(held_kind[c], held_walker[c]));
  end

  // ----------------------------------------------------------------------------
  // Waits for a hold place before the final pass
  // ----------------------------------------------------------------------------
  // A walker copy after its first cancelled commit issues the commit that can
  // start its final pass only with a place (HIC-MIG-11). A wait is counted
  // when that commit follows within PlaceSlack cycles of a place leaving,
  // after the context had seen all four places taken.
  localparam int PlaceSlack = 8;

  longint unsigned cycle_count;
  logic [Ctxs-1:0] place_blocked;
  longint unsigned place_blocked_since[Ctxs];
  longint unsigned place_freed_age;
  int unsigned holders_last;
  longint unsigned place_waits;
  longint unsigned max_place_wait;
  longint unsigned max_place_wait_hold;
  logic [Ctxs-1:0] place_commit;

  always_comb begin
    place_commit = '0;
    for (int l = 0; l < Lanes; l++) begin
      if (mo_valid[l] && mo_ready[l] && mo_code[l*`HIC_OP_W+:`HIC_OP_W] == `HIC_OP_COMMIT) begin
        place_commit[mo_ctx[l*CTX_W+:CTX_W]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_count         <= 0;
      place_blocked       <= '0;
      place_freed_age     <= 64'hFFFF;
      holders_last        <= 0;
      place_waits         <= 0;
      max_place_wait      <= 0;
      max_place_wait_hold <= 0;
    end else begin
      cycle_count  <= cycle_count + 1;
      holders_last <= $countones(walker_holding);
      if ($countones(walker_holding) < holders_last) place_freed_age <= 0;
      else if (place_freed_age != 64'hFFFF) place_freed_age <= place_freed_age + 1;
      for (int c = 0; c < Ctxs; c++) begin
        automatic logic waiting_copy = locked[c] && walker_move[c] && walker_copy[c] &&
            cancels[c] == 2'd1;
        if (!waiting_copy || lock_set[c]) begin
          place_blocked[c] <= 1'b0;
        end else if (place_commit[c]) begin
          place_blocked[c] <= 1'b0;
          if (place_blocked[c] && place_freed_age <= PlaceSlack) begin
            place_waits <= place_waits + 1;
            if (cycle_count - place_blocked_since[c] > max_place_wait) begin
              max_place_wait      <= cycle_count - place_blocked_since[c];
              max_place_wait_hold <= held_age[c];
            end
          end
        end else if (!place_blocked[c] && $countones(walker_holding) == WalkerHoldLimit) begin
          place_blocked[c]       <= 1'b1;
          place_blocked_since[c] <= cycle_count;
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Walker move events and the INIT range
  // ----------------------------------------------------------------------------
  md_has_meaning :
  assert property (md_valid |-> md_end || md_requeue);
  md_report_is_compact :
  assert property (md_valid && md_requeue && !md_end |-> md_kind == `HIC_MK_FRAME_COMPACT);
  ini_in_command :
  assert property (ini_valid |-> st_busy);

  generate
    for (lane = 0; lane < Lanes; lane = lane + 1) begin : g_op
      wire [ `HIC_OP_W-1:0] code = mo_code[lane*`HIC_OP_W+:`HIC_OP_W];
      wire [CTX_W-1:0] ctx = mo_ctx[lane*CTX_W+:CTX_W];
      op_code_legal :
      assert property (mo_valid[lane] |-> code == `HIC_OP_ACQUIRE ||
                       code == `HIC_OP_COMMIT || code == `HIC_OP_RELEASE);
      acquire_unlocked :
      assert property (mo_valid[lane] && !(running && $past(mo_valid[lane] && !mo_ready[lane])) &&
                       code == `HIC_OP_ACQUIRE |->
                       !locked[ctx]);
      commit_locked :
      assert property (mo_valid[lane] && code != `HIC_OP_ACQUIRE |-> locked[ctx]);
      waiting_commit_kept :
      assert property (mo_valid[lane] && code == `HIC_OP_RELEASE |-> !commit_waiting[ctx]);
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Claims are answered in claim order
  // ----------------------------------------------------------------------------
  logic [CTX_W+`HIC_LINE_IN_PAGE_W-1:0] claim_q[$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      claim_q.delete();
    end else begin
      if (lcr_valid) begin
        claim_order : assert (claim_q.size() != 0 && claim_q[0] == {lcr_ctx, lcr_line});
        if (claim_q.size() != 0) begin
          void'(claim_q.pop_front());
        end
      end
      if (lc_valid && lc_ready) begin
        claim_q.push_back({lc_ctx, lc_line});
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Allocator: answers match requests, no index freed twice
  // ----------------------------------------------------------------------------
  logic [`HIC_POOL_W-1:0] pool_q[$];
  bit freed[logic [`HIC_POOL_W+`HIC_IDX_W-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pool_q.delete();
      freed.delete();
    end else begin
      if (ar_valid) begin
        alloc_answer : assert (pool_q.size() != 0 && pool_q[0] == ar_pool);
        if (pool_q.size() != 0) begin
          void'(pool_q.pop_front());
        end
        if (ar_ok) begin
          freed.delete({ar_pool, ar_index});
        end
      end
      if (aq_valid && aq_ready) begin
        pool_q.push_back(aq_pool);
      end

      // A demand promote takes its frame from the lock table's frame port,
      // which bypasses aq and ar, so the frame it names leaves the freed set.
      if (ps_valid) begin
        freed.delete({`HIC_POOL_FRAME, ps_frame});
      end
      if (af_valid && af_ready) begin
        free_once :
        assert (!freed.exists({af_pool, af_index}))
        else $error("pool %0d index %0d freed twice", af_pool, af_index);
        freed[{af_pool, af_index}] = 1'b1;
      end
    end
  end

  alloc_depth :
  assert property (pool_q.size() <= AllocDepth);

endmodule

`ifndef HIC_GLS_MIG
bind hic_mig hic_mig_chk #(
    .FAR_EN  (FAR_EN),
    .CONTEXTS(CONTEXTS),
    .SLOTS   (SLOTS),
    .CTX_W   (CTX_W),
    .TASK_W  (TASK_W)
) u_hic_mig_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .mo_valid       (mo_valid),
    .mo_ready       (mo_ready),
    .mo_code        (mo_code),
    .mo_ctx         (mo_ctx),
    .mo_page        (mo_page),
    .mo_kind        (mo_kind),
    .mo_entry       (mo_entry),
    .mres_valid     (mres_valid),
    .mres_ctx       (mres_ctx),
    .mres_code      (mres_code),
    .mres_status    (mres_status),
    .ps_valid       (ps_valid),
    .ps_trig        (ps_trig),
    .frame_recover  (frame_recover),
    .ps_ctx         (ps_ctx),
    .ps_kind        (ps_kind),
    .ps_page        (ps_page),
    .ps_frame       (ps_frame),
    .gr_valid       (gr_valid),
    .gr_ready       (gr_ready),
    .gr_addr        (gr_addr),
    .gr_slot        (gr_slot),
    .grr_valid      (grr_valid),
    .grr_slot       (grr_slot),
    .gw_valid       (gw_valid),
    .gw_ready       (gw_ready),
    .gw_addr        (gw_addr),
    .gw_slot        (gw_slot),
    .gbr_valid      (gbr_valid),
    .gbr_slot       (gbr_slot),
    .fq_valid       (fq_valid),
    .fq_ready       (fq_ready),
    .fq_write       (fq_write),
    .fq_slot        (fq_slot),
    .fqr_valid      (fqr_valid),
    .fqr_ready      (fqr_ready),
    .fqr_slot       (fqr_slot),
    .fqb_valid      (fqb_valid),
    .fqb_slot       (fqb_slot),
    .lc_valid       (lc_valid),
    .lc_ready       (lc_ready),
    .lc_ctx         (lc_ctx),
    .lc_line        (lc_line),
    .lcr_valid      (lcr_valid),
    .lcr_ctx        (lcr_ctx),
    .lcr_line       (lcr_line),
    .aq_valid       (aq_valid),
    .aq_ready       (aq_ready),
    .aq_pool        (aq_pool),
    .ar_valid       (ar_valid),
    .ar_pool        (ar_pool),
    .ar_ok          (ar_ok),
    .ar_index       (ar_index),
    .af_valid       (af_valid),
    .af_ready       (af_ready),
    .af_pool        (af_pool),
    .af_index       (af_index),
    .fr_valid       (fr_valid),
    .fr_ready       (fr_ready),
    .fr_tag         (fr_tag),
    .fr_resp        (fr_resp),
    .xj_valid       (xj_valid),
    .xj_ready       (xj_ready),
    .xj_job         (xj_job),
    .xi_valid       (xi_valid),
    .xi_ready       (xi_ready),
    .xi_job         (xi_job),
    .cj_valid       (cj_valid),
    .cj_ready       (cj_ready),
    .cj_ctx         (cj_ctx),
    .ctx_ts_valid   (ctx_ts_valid),
    .ctx_ts_mode    (ctx_ts_mode),
    .ctx_ts_task    (ctx_ts_task),
    .ci_valid       (ci_valid),
    .ci_ready       (ci_ready),
    .ci_ctx         (ci_ctx),
    .hc_demote_valid(cand_demote_valid),
    .hc_demote_ready(cand_demote_ready),
    .md_valid       (md_valid),
    .md_end         (md_end),
    .md_requeue     (md_requeue),
    .md_kind        (md_kind),
    .ini_valid      (ini_valid),
    .st_busy        (st_busy),
    .mig_idle       (mig_idle),
    .ms_valid       (ms_valid),
    .ms_ready       (ms_ready),
    .far_start      (far_start),
    .ms_kind        (ms_kind),
    .ms_ctx         (ctx_ms_ctx)
);
`endif

// ----------------------------------------------------------------------------
// Context starts and free records
// ----------------------------------------------------------------------------
module hic_mig_ctx_chk #(
    parameter integer CONTEXTS = `HIC_LK_ENTRIES,
    parameter integer CTX_W    = `HIC_CTX_W
) (
    input wire                clk,
    input wire                rst_n,
    input wire [         3:0] gp_count,
    input wire [         3:0] gp_frame_count,
    input wire [CONTEXTS-1:0] free_pend,
    input wire [CONTEXTS-1:0] free_grace,
    input wire [CONTEXTS-1:0] free_frame,
    input wire [CONTEXTS-1:0] free_ready,
    input wire                fp_fire,
    input wire [   CTX_W-1:0] fp_ctx,
    input wire                fp_push,
    input wire [         1:0] fp_route,
    input wire                fq_pop,
    input wire                cq_pop,
    input wire                s1_commit,
    input wire [   CTX_W-1:0] commit_ctx,
    input wire                ps_valid,
    input wire [   CTX_W-1:0] ps_ctx,
    input wire [CONTEXTS-1:0] idle_vec,
    input wire [   CTX_W-1:0] new_ctx,
    input wire                ms_fire,
    input wire                hc_fire
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Grace periods completed since each record's result, counted here from
  // every step of the count of the record's class and held at 2. A record
  // of frames counts gp_frame_count, a record of chunks gp_count.
  logic [1:0] periods [CONTEXTS];
  logic [3:0] gp_last;
  logic [3:0] gp_frame_last;
  wire step_all = (gp_count != gp_last);
  wire step_frame = (gp_frame_count != gp_frame_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gp_last <= 4'd0;
      gp_frame_last <= 4'd0;
      for (int c = 0; c < CONTEXTS; c++) periods[c] <= 2'd0;
    end else begin
      gp_last <= gp_count;
      gp_frame_last <= gp_frame_count;
      for (int c = 0; c < CONTEXTS; c++) begin
        if (!free_pend[c]) begin
          periods[c] <= 2'd0;
        end else if ((free_frame[c] ? step_frame : step_all) && (periods[c] != 2'd2)) begin
          periods[c] <= periods[c] + 2'd1;
        end
      end
    end
  end

  // A record that needs a grace period goes to the return queue from its
  // context only after two periods have ended since its result, the step of
  // this cycle included.
  wire step = free_frame[fp_ctx] ? step_frame : step_all;
  wire [2:0] periods_now = {1'b0, periods[fp_ctx]} + {2'd0, step && free_pend[fp_ctx]};

  free_after_grace :
  assert property (fp_fire && free_grace[fp_ctx] && free_ready[fp_ctx] |-> periods_now >= 3'd2)
  else $error("context %0d freed after %0d grace periods", fp_ctx, periods_now);

  // Records in the grace queues, each with the periods ended since its
  // result. A record leaves its grace queue only after two, the step of
  // that cycle included.
  localparam logic [1:0] RouteFrame = 2'd1;
  localparam logic [1:0] RouteChunk = 2'd2;
  logic [2:0] frame_wait [$];
  logic [2:0] chunk_wait [$];
  logic [2:0] read_periods;
  logic       read_grace;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_wait.delete();
      chunk_wait.delete();
      read_periods <= 3'd0;
      read_grace   <= 1'b0;
    end else begin
      if (fq_pop) begin
        free_frame_grace :
        assert (frame_wait.size() != 0 && (frame_wait[0] + {2'd0, step_frame}) >= 3'd2)
        else $error("frame record left its grace queue after %0d periods",
                    (frame_wait.size() != 0) ? frame_wait[0] : 3'd0);
        if (frame_wait.size() != 0) void'(frame_wait.pop_front());
      end
      if (cq_pop) begin
        free_chunk_grace :
        assert (chunk_wait.size() != 0 && (chunk_wait[0] + {2'd0, step_all}) >= 3'd2)
        else $error("chunk record left its grace queue after %0d periods",
                    (chunk_wait.size() != 0) ? chunk_wait[0] : 3'd0);
        if (chunk_wait.size() != 0) void'(chunk_wait.pop_front());
      end
      foreach (frame_wait[i]) if (step_frame && frame_wait[i] < 3'd2) frame_wait[i] += 3'd1;
      foreach (chunk_wait[i]) if (step_all && chunk_wait[i] < 3'd2) chunk_wait[i] += 3'd1;
      if (fp_fire) begin
        read_periods <= periods_now;
        read_grace   <= free_grace[fp_ctx];
      end else if (read_periods < 3'd2 && (fp_route == RouteFrame ? step_frame : step_all)) begin
        read_periods <= read_periods + 3'd1;
      end
      if (fp_push && (fp_route == RouteFrame)) begin
        frame_wait.push_back(((read_periods < 3'd2) && step_frame) ? read_periods + 3'd1 : read_periods);
        grace_record_frame :
        assert (read_grace)
        else $error("record without a grace period queued for one");
      end
      if (fp_push && (fp_route == RouteChunk)) begin
        chunk_wait.push_back(((read_periods < 3'd2) && step_all) ? read_periods + 3'd1 : read_periods);
        grace_record_chunk :
        assert (read_grace)
        else $error("record without a grace period queued for one");
      end
    end
  end

  // A context takes a new migration only once its record has left, so a
  // commit or release never finds the record of an earlier life.
  commit_record_free :
  assert property (s1_commit |-> !free_pend[commit_ctx])
  else $error("commit of context %0d with a free record pending", commit_ctx);
  promote_record_free :
  assert property (ps_valid |-> !free_pend[ps_ctx])
  else $error("demand promote on context %0d with a free record pending", ps_ctx);

  // A walker move or demote starts only on an idle context.
  start_on_idle :
  assert property (ms_fire || hc_fire |-> idle_vec[new_ctx])
  else $error("background start on busy context %0d", new_ctx);

endmodule

bind hic_mig_ctx hic_mig_ctx_chk #(
    .CONTEXTS(CONTEXTS),
    .CTX_W   (CTX_W)
) u_hic_mig_ctx_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .gp_count  (gp_count),
    .gp_frame_count(gp_frame_count),
    .free_pend (free_pend),
    .free_grace(free_grace),
    .free_frame(free_frame),
    .free_ready(free_ready),
    .fp_fire   (fp_fire),
    .fp_ctx    (fp_ctx),
    .fp_push   (fp_push),
    .fp_route  (fp_route_reg),
    .fq_pop    (fq_pop),
    .cq_pop    (cq_pop),
    .s1_commit (s1_commit),
    .commit_ctx(x),
    .ps_valid  (ps_valid),
    .ps_ctx    (ps_ctx),
    .idle_vec  (idle_vec),
    .new_ctx   (new_ctx),
    .ms_fire   (ms_fire),
    .hc_fire   (hc_fire)
);

// ============================================================================
// Decompress-only requests
// ============================================================================
module hic_mig_dj_chk #(
    parameter integer TAGS  = 128,
    parameter integer DATAW = `HIC_DATA_W
) (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  dj_valid,
    input wire                  dj_ready,
    input wire [`HIC_TAG_W-1:0] dj_tag,
    input wire [      TAGS-1:0] tag_valid,
    input wire                  xo_ready,
    input wire                  push,
    input wire [           1:0] fq_count,
    input wire [      TAGS-1:0] head_tags,
    input wire [      TAGS-1:0] tail_tags,
    input wire                  fv_valid,
    input wire                  fv_ready,
    input wire [`HIC_TAG_W-1:0] fv_tag,
    input wire [     DATAW-1:0] fv_data,
    input wire [           1:0] fv_resp
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // tags of the reply queue slots in use
  wire [TAGS-1:0] queued = ((fq_count != 2'd0) ? head_tags : {TAGS{1'b0}}) |
      ((fq_count == 2'd2) ? tail_tags : {TAGS{1'b0}});
  wire [$clog2(TAGS)-1:0] dj_index = {dj_tag[`HIC_TAG_PORT], dj_tag[`HIC_TAG_SLOT]};

  // Requests are kept by read tag, so a tag is never accepted twice.
  dj_read_tag :
  assert property (dj_valid |-> !dj_tag[`HIC_TAG_WRITE]);
  dj_tag_free :
  assert property (dj_valid && dj_ready |-> !tag_valid[dj_index] && !queued[dj_index]);
  fv_read_tag :
  assert property (fv_valid |-> !fv_tag[`HIC_TAG_WRITE]);

  // A tag waits in the table or in the queue, never in both.
  queued_once :
  assert property ((queued & tag_valid) == {TAGS{1'b0}});
  slots_disjoint :
  assert property ((fq_count == 2'd2) |-> ((head_tags & tail_tags) == {TAGS{1'b0}}));
  head_holds_tag :
  assert property ((fq_count != 2'd0) |-> (head_tags != {TAGS{1'b0}}));
  tail_holds_tag :
  assert property ((fq_count == 2'd2) |-> (tail_tags != {TAGS{1'b0}}));

  // the forwarded tag is the lowest tag of the head slot
  wire [$clog2(TAGS)-1:0] fv_index = {fv_tag[`HIC_TAG_PORT], fv_tag[`HIC_TAG_SLOT]};
  wire [TAGS-1:0] fv_below = ({{(TAGS - 1) {1'b0}}, 1'b1} << fv_index) - 1'b1;
  fv_head_lowest :
  assert property (fv_valid |-> head_tags[fv_index] && ((head_tags & fv_below) == {TAGS{1'b0}}));

  // queue bounds, output ready from the free slot
  queue_count :
  assert property (fq_count != 2'd3);
  queue_push :
  assert property (push |-> (fq_count != 2'd2));
  xo_ready_free :
  assert property (xo_ready == (fq_count != 2'd2));
  fv_valid_count :
  assert property (fv_valid == (fq_count != 2'd0));

  // a forwarded line waiting for its ready stays as it is
  fv_hold :
  assert property (fv_valid && !fv_ready |=>
                   fv_valid && $stable(fv_tag) && $stable(fv_data) && $stable(fv_resp));

endmodule

bind hic_mig_dj hic_mig_dj_chk #(
    .TAGS (Tags),
    .DATAW(DataW)
) u_hic_mig_dj_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .dj_valid (dj_valid),
    .dj_ready (dj_ready),
    .dj_tag   (dj_tag),
    .tag_valid(tag_valid),
    .xo_ready (xo_ready),
    .push     (push),
    .fq_count (fq_count_reg),
    .head_tags(fq_tags_reg[0]),
    .tail_tags(fq_tags_reg[1]),
    .fv_valid (fv_valid),
    .fv_ready (fv_ready),
    .fv_tag   (fv_tag),
    .fv_data  (fv_data),
    .fv_resp  (fv_resp)
);
