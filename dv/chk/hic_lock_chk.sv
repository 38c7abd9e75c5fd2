// ============================================================================
// hic_lock_chk.sv : lock table, hold and dispatch checks
// ============================================================================

`include "hic_defs.vh"

// ----------------------------------------------------------------------------
// Dispatch, handshakes and error lane
// ----------------------------------------------------------------------------
module hic_lock_chk #(
    parameter integer ERR_DROP_W = 3,
    parameter integer ENTRIES    = `HIC_LK_ENTRIES,
    parameter integer CTX_W      = `HIC_CTX_W
) (
    input wire clk,
    input wire rst_n,

    input wire [                    `HIC_MC_BANKS-1:0] dp_valid,
    input wire [         `HIC_MC_BANKS*`HIC_TAG_W-1:0] dp_tag,
    input wire [        `HIC_MC_BANKS*`HIC_LINE_W-1:0] dp_line,
    input wire [          `HIC_MC_BANKS*`HIC_LK_W-1:0] dp_kind,
    input wire [     `HIC_MC_BANKS*`HIC_PAYLOAD_W-1:0] dp_entry,
    input wire [          `HIC_MC_BANKS*`HIC_OP_W-1:0] dp_op,
    input wire [                    `HIC_MC_BANKS-1:0] dp_miss,
    input wire [                    `HIC_MC_BANKS-1:0] dp_ready,
    input wire [                    `HIC_MC_BANKS-1:0] cq_valid,
    input wire [         `HIC_MC_BANKS*`HIC_TAG_W-1:0] cq_tag,
    input wire [`HIC_MC_BANKS*`HIC_LINE_IN_PAGE_W-1:0] cq_line,
    input wire [              `HIC_MC_BANKS*CTX_W-1:0] dp_ctx,

    input wire [            `HIC_MC_BANKS-1:0] dq_valid,
    input wire [`HIC_MC_BANKS*`HIC_LINE_W-1:0] dq_addr,
    input wire [ `HIC_MC_BANKS*`HIC_TAG_W-1:0] dq_tag,
    input wire [            `HIC_MC_BANKS-1:0] dq_write,
    input wire [            `HIC_MC_BANKS-1:0] dq_ready,
    input wire [            `HIC_MC_BANKS-1:0] pc_valid,
    input wire [ `HIC_MC_BANKS*`HIC_TAG_W-1:0] pc_tag,
    input wire [          2*`HIC_MC_BANKS-1:0] pc_resp,
    input wire [            `HIC_MC_BANKS-1:0] pc_zero,

    input wire [            `HIC_MC_BANKS-1:0] lr_valid,
    input wire [            `HIC_MC_BANKS-1:0] lr_ready,
    input wire [`HIC_MC_BANKS*`HIC_LINE_W-1:0] lr_line,
    input wire [ `HIC_MC_BANKS*`HIC_TAG_W-1:0] lr_tag,
    input wire [            `HIC_MC_BANKS-1:0] lr_full,
    input wire [            `HIC_MC_BANKS-1:0] mres_valid,
    input wire [  `HIC_MC_BANKS*`HIC_OS_W-1:0] mres_status,
    input wire [  `HIC_MC_BANKS*`HIC_OP_W-1:0] mres_code,
    input wire [            `HIC_MC_BANKS-1:0] dw_valid,

    input wire                   fd_valid,
    input wire [ `HIC_IDX_W-1:0] fd_frame,
    input wire                   fd_pop,
    input wire                   fd_want,
    input wire                   frame_retry,
    input wire                   was_coming,
    input wire                   ps_valid,
    input wire [ `HIC_IDX_W-1:0] ps_frame,
    input wire                   dj_valid,
    input wire                   dj_ready,
    input wire [ `HIC_TAG_W-1:0] dj_tag,
    input wire [`HIC_PAGE_W-1:0] dj_page,
    input wire                   lc_valid,
    input wire                   lc_ready,
    input wire                   lcr_valid,

    input wire [`HIC_PAGE_W-1:0] cfg_mgd_base,

    input wire                    err_valid,
    input wire [  `HIC_ERR_W-1:0] err_rec,
    input wire [  ERR_DROP_W-1:0] err_drop,
    input wire [`HIC_MC_BANK_W:0] ev_zero_rd,
    input wire [`HIC_MC_BANK_W:0] ev_err_page,

    // internal dispatch results
    input wire [`HIC_MC_BANKS-1:0] hold_valid,
    input wire [`HIC_MC_BANKS-1:0] count_valid,
    input wire [ENTRIES-1:0] released,
    input wire [`HIC_MC_BANKS-1:0] job_push,
    input wire [`HIC_MC_BANKS-1:0] far_push,
    input wire [`HIC_MC_BANKS*`HIC_LINE_W-1:0] far_addr,
    input wire [`HIC_MC_BANKS-1:0] start_lane,
    input wire writes_waiting,
    input wire far_draining,
    input wire [`HIC_MC_BANKS-1:0] act_install,
    input wire [`HIC_MC_BANKS-1:0] act_release,
    input wire [`HIC_MC_BANKS-1:0] act_fail,
    input wire [`HIC_MC_BANKS*CTX_W-1:0] act_ctx,
    input wire [`HIC_MC_BANKS-1:0] flag_failed,
    input wire [`HIC_MC_BANKS-1:0] flag_expired,
    input wire [`HIC_MC_BANKS-1:0] op_wrote,
    input wire [`HIC_MC_BANKS*`HIC_MK_W-1:0] op_kind,
    input wire [ENTRIES-1:0] busy,
    input wire [`HIC_MC_BANKS*ENTRIES-1:0] hit,

    // hold state
    input wire [        191:0] held_reg,
    input wire [        191:0] wake_reg,
    input wire [    2*192-1:0] wait_reg,
    input wire [192*CTX_W-1:0] hold_ctx_reg,
    input wire [        191:0] frame_wait,
    input wire [        191:0] failed_reg,
    input wire [        191:0] expired_reg,

    // grace counts
    input wire [191:0] counted_reg
);

  localparam int Lanes = `HIC_MC_BANKS;
  localparam int Admission = 4;
  localparam int Tags = 192;
  localparam logic [`HIC_OS_W-1:0] OsLocked = 3'd6;

  // hold fields are bit planes, bit b of every tag at [b*Tags +: Tags]
  function automatic logic [1:0] wait_of(int tag);
    return {wait_reg[Tags+tag], wait_reg[tag]};
  endfunction

  function automatic logic [CTX_W-1:0] ctx_of(int tag);
    logic [CTX_W-1:0] ctx;
    for (int plane = 0; plane < CTX_W; plane++) ctx[plane] = hold_ctx_reg[plane*Tags+tag];
    return ctx;
  endfunction

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic int tag_index(logic [`HIC_TAG_W-1:0] tag);
    int base;
    base = tag[`HIC_TAG_PORT] ? 96 : 0;
    return tag[`HIC_TAG_WRITE] ? base + 64 + int'(tag[4:0]) : base + int'(tag[5:0]);
  endfunction

  // Reset history must be known before the first clock edge, so these two
  // testbench flags start from a declared value.
  /* verilator lint_off PROCASSINIT */
  logic running = 1'b0;
  logic was_reset = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    running   <= rst_n;
    was_reset <= !rst_n;
  end

  // ----------------------------------------------------------------------------
  // Reference decode of unlocked host lookups
  // ----------------------------------------------------------------------------
  logic [Lanes-1:0] host;
  logic [Lanes-1:0] plain_near;
  logic [Lanes-1:0] plain_zero;
  logic [Lanes-1:0] page_error;
  logic [Lanes-1:0] entry_usable;
  logic [Lanes-1:0] meta_error;
  logic [Lanes*`HIC_LINE_W-1:0] near_addr;
  logic [Lanes-1:0] far_page;
  logic [Lanes*`HIC_LINE_W-1:0] far_line;
  logic [Lanes-1:0] was_host;
  logic [Lanes-1:0] was_hold;
  logic [Lanes-1:0] was_job;
  logic [Lanes-1:0] was_far;
  logic [Lanes-1:0] was_start_read;
  logic [Lanes-1:0] was_near;
  logic [Lanes-1:0] was_zero;
  logic [Lanes-1:0] was_page_error;
  logic [Lanes-1:0] was_meta_error;
  logic [Lanes-1:0] was_op;
  logic [Lanes-1:0] was_dw_op;
  logic [Lanes*`HIC_LINE_W-1:0] was_addr;
  logic [Lanes*`HIC_TAG_W-1:0] was_tag;
  logic [Lanes-1:0] was_cq;
  logic [Lanes-1:0] was_acquire_locked;
  logic [Lanes-1:0] was_lock_hit;
  logic [Lanes-1:0] was_count;

  // The compare result is registered, so a lane with no lock found in the
  // compare stage is checked against the plain state decode.
  logic [Lanes-1:0] unlocked;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [`HIC_PAYLOAD_W-1:0] entry;
      logic [`HIC_OP_W-1:0] op;
      logic ok;
      logic write;
      logic [`HIC_STATE_W-1:0] state;
      entry = dp_entry[lane*`HIC_PAYLOAD_W+:`HIC_PAYLOAD_W];
      op = dp_op[lane*`HIC_OP_W+:`HIC_OP_W];
      host[lane] = dp_valid[lane] && op == `HIC_OP_HOST;
      ok = host[lane] && (dp_kind[lane*`HIC_LK_W+:`HIC_LK_W] == `HIC_LK_OK);
      write = dp_tag[lane*`HIC_TAG_W+`HIC_TAG_WRITE];
      state = entry[`HIC_E_STATE];
      plain_near[lane] = ok && unlocked[lane] && state == `HIC_ST_NEAR;
      plain_zero[lane] = ok && unlocked[lane] && state == `HIC_ST_ZERO && !write;
      page_error[lane] = ok && unlocked[lane] && state > `HIC_ST_FAR;
      entry_usable[lane] = (dp_kind[lane*`HIC_LK_W+:`HIC_LK_W] == `HIC_LK_OK) &&
          state <= `HIC_ST_FAR;
      meta_error[lane] = host[lane] && !ok;
      near_addr[lane*`HIC_LINE_W+:`HIC_LINE_W] = {
        entry[`HIC_E_SLOT0] + cfg_mgd_base, dp_line[lane*`HIC_LINE_W+:`HIC_LINE_IN_PAGE_W]
      };
      far_page[lane] = ok && state == `HIC_ST_FAR;
      far_line[lane*`HIC_LINE_W+:`HIC_LINE_W] = {
        entry[`HIC_E_SLOT0], dp_line[lane*`HIC_LINE_W+:`HIC_LINE_IN_PAGE_W]
      };
    end
  end

  always_ff @(posedge clk) begin
    was_host <= host;
    was_hold <= hold_valid;
    was_job <= job_push;
    was_far <= far_push;
    was_start_read <= start_lane & ~{dp_tag[3*`HIC_TAG_W+`HIC_TAG_WRITE],
                                     dp_tag[2*`HIC_TAG_W+`HIC_TAG_WRITE],
                                     dp_tag[1*`HIC_TAG_W+`HIC_TAG_WRITE],
                                     dp_tag[0*`HIC_TAG_W+`HIC_TAG_WRITE]};
    was_near <= plain_near;
    was_zero <= plain_zero;
    was_page_error <= page_error;
    was_meta_error <= meta_error;
    was_addr <= near_addr;
    was_tag <= dp_tag;
    was_cq <= cq_valid;
    was_count <= count_valid;
    for (int lane = 0; lane < Lanes; lane++) begin
      was_op[lane] <= dp_valid[lane] &&
          (dp_op[lane*`HIC_OP_W+:`HIC_OP_W] inside {`HIC_OP_ACQUIRE, `HIC_OP_COMMIT,
                                                   `HIC_OP_RELEASE});
      was_dw_op[lane] <= dp_valid[lane] &&
          (dp_op[lane*`HIC_OP_W+:`HIC_OP_W] inside {`HIC_OP_COMMIT, `HIC_OP_HEAT});
      was_acquire_locked[lane] <= dp_valid[lane] && !dp_miss[lane] &&
          dp_op[lane*`HIC_OP_W+:`HIC_OP_W] == `HIC_OP_ACQUIRE &&
          entry_usable[lane] && !unlocked[lane];
      was_lock_hit[lane] <= !unlocked[lane];
    end
  end

  // the registered compare result of the dispatch stage
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_unlocked
    assign unlocked[lane] = (hit[lane*ENTRIES+:ENTRIES] == '0);
  end

  // ----------------------------------------------------------------------------
  // Per-lane dispatch
  // ----------------------------------------------------------------------------
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    wire [`HIC_TAG_W-1:0] tag = was_tag[lane*`HIC_TAG_W+:`HIC_TAG_W];
    wire [1:0] resp = pc_resp[lane*2+:2];
    int unsigned issued_without_room;

    always_ff @(posedge clk) begin
      if (!rst_n || dq_ready[lane]) begin
        issued_without_room <= 0;
      end else begin
        issued_without_room <= issued_without_room + 32'(dq_valid[lane]);
      end
    end

    // every host dispatch has exactly one outcome
    one_outcome :
    assert property (running |->
        (dq_valid[lane] || pc_valid[lane] || was_hold[lane] || was_job[lane] ||
         was_far[lane] || was_start_read[lane]) == was_host[lane]);
    outcome_exclusive :
    assert property ($countones(
        {dq_valid[lane], pc_valid[lane], was_hold[lane], was_job[lane], was_far[lane],
         was_start_read[lane]}
    ) <= 1);
    ready_needs_queue :
    assert property (dp_ready[lane] |-> dq_ready[lane]);
    near_addr_ok :
    assert property (was_near[lane] |->
        dq_valid[lane] && dq_addr[lane*`HIC_LINE_W+:`HIC_LINE_W] == was_addr[lane*`HIC_LINE_W+:`HIC_LINE_W]);
    demand_tag :
    assert property (dq_valid[lane] |->
        dq_tag[lane*`HIC_TAG_W+:`HIC_TAG_W] == tag && dq_write[lane] == tag[`HIC_TAG_WRITE]);
    completion_tag :
    assert property (pc_valid[lane] |-> pc_tag[lane*`HIC_TAG_W+:`HIC_TAG_W] == tag);
    zero_read_okay :
    assert property (was_zero[lane] |-> pc_valid[lane] && pc_zero[lane] && resp == `HIC_RESP_OKAY);
    zero_only_okay :
    assert property (pc_valid[lane] && !pc_zero[lane] |-> resp == `HIC_RESP_SLVERR);
    page_error_slverr :
    assert property ((was_page_error[lane] || was_meta_error[lane]) |->
        pc_valid[lane] && resp == `HIC_RESP_SLVERR);
    admission_bound :
    assert property (!dq_ready[lane] |-> issued_without_room + 32'(dq_valid[lane]) <= Admission);

    // A promote whose frame holds a host write leaves its lock only by a
    // commit that writes the entry, or on a page already in the error state,
    // so no acknowledged write is left behind in a released frame.
    written_promote_commits :
    assert property (act_release[lane] && op_wrote[lane] &&
        (op_kind[lane*`HIC_MK_W+:`HIC_MK_W] == `HIC_MK_PROMOTE ||
         op_kind[lane*`HIC_MK_W+:`HIC_MK_W] == `HIC_MK_PROMOTE_ZERO) &&
        dp_entry[lane*`HIC_PAYLOAD_W+:`HIC_STATE_W] != `HIC_ST_ERROR |=> dw_valid[lane]);

    // compare result and dispatch stay in step
    dispatch_after_compare :
    assert property (dp_valid[lane] |-> was_cq[lane]);

    // operation results and entry writes
    result_follows_op :
    assert property (running |-> (mres_valid[lane] &&
        mres_code[lane*`HIC_OP_W+:`HIC_OP_W] != `HIC_OP_HOST) == was_op[lane]);
    // a result with the host code reports a write that aborted a demote
    abort_notice_from_host :
    assert property (running && mres_valid[lane] &&
        mres_code[lane*`HIC_OP_W+:`HIC_OP_W] == `HIC_OP_HOST |->
        was_host[lane] && was_hold[lane] &&
        mres_status[lane*`HIC_OS_W+:`HIC_OS_W] == `HIC_OS_ABORT);
    acquire_locked :
    assert property (running && was_acquire_locked[lane] |->
        mres_status[lane*`HIC_OS_W+:`HIC_OS_W] == OsLocked);
    locked_needs_lock :
    assert property (mres_valid[lane] && mres_status[lane*`HIC_OS_W+:`HIC_OS_W] == OsLocked |->
        was_lock_hit[lane] && mres_code[lane*`HIC_OP_W+:`HIC_OP_W] == `HIC_OP_ACQUIRE);

    // A demand access counts toward grace periods from the dispatch that
    // sends it on, and a parked request does not count.
    hold_not_counted :
    assert property (hold_valid[lane] |-> !count_valid[lane]);
    counted_sent :
    assert property (running && was_count[lane] |->
        dq_valid[lane] || was_job[lane] || was_far[lane] || was_start_read[lane]);
    far_counted :
    assert property (far_push[lane] |-> count_valid[lane]);

    // A far line goes to the far frame of slot 0, and only from a host
    // lookup of a far page.
    far_from_far_page :
    assert property (far_push[lane] |-> far_page[lane]);
    far_line_addr :
    assert property (far_push[lane] |->
        far_addr[lane*`HIC_LINE_W+:`HIC_LINE_W] == far_line[lane*`HIC_LINE_W+:`HIC_LINE_W]);
    demand_counted :
    assert property (running && dq_valid[lane] |-> was_count[lane]);
    entry_write_source :
    assert property (dw_valid[lane] |-> was_dw_op[lane]);

    // replay handshake
    replay_stable :
    assert property (lr_valid[lane] && !lr_ready[lane] |=> lr_valid[lane] && $stable(
        lr_tag[lane*`HIC_TAG_W+:`HIC_TAG_W]
    ) && $stable(
        lr_line[lane*`HIC_LINE_W+:`HIC_LINE_W]
    ) && $stable(
        lr_full[lane]
    ));
    replay_not_held :
    assert property (lr_valid[lane] |-> !held_reg[tag_index(lr_tag[lane*`HIC_TAG_W+:`HIC_TAG_W])]);
    for (genvar other = lane + 1; other < Lanes; other++) begin : g_other
      replay_distinct :
      assert property (lr_valid[lane] && lr_valid[other] |->
          lr_tag[lane*`HIC_TAG_W+:`HIC_TAG_W] != lr_tag[other*`HIC_TAG_W+:`HIC_TAG_W]);
    end
  end

  // ----------------------------------------------------------------------------
  // Promote starts, jobs and claims
  // ----------------------------------------------------------------------------
  pop_needs_frame :
  assert property (fd_pop |-> fd_valid);
  start_one_lane :
  assert property ($onehot0(start_lane));

  // a read takes no frame while a held write waits for one
  for (genvar lane = 0; lane < `HIC_MC_BANKS; lane++) begin : g_writes_first
    read_start_behind_write :
    assert property (start_lane[lane] && !dp_tag[lane*`HIC_TAG_W+`HIC_TAG_WRITE] |->
        !writes_waiting);
  end

  // a read takes no frame while the far tier drains
  for (genvar lane = 0; lane < `HIC_MC_BANKS; lane++) begin : g_drain_reads
    read_start_in_drain :
    assert property (start_lane[lane] && !dp_tag[lane*`HIC_TAG_W+`HIC_TAG_WRITE] |-> !far_draining);
  end
  start_installs :
  assert property ((start_lane & ~act_install) == '0);
  start_follows_pop :
  assert property (running |-> ps_valid == $past(fd_pop));
  start_frame :
  assert property (fd_pop |=> ps_frame == $past(fd_frame));
  job_stable :
  assert property (dj_valid && !dj_ready |=> dj_valid && $stable(dj_tag) && $stable(dj_page));
  claim_result :
  assert property (running |-> lcr_valid == $past(lc_valid && lc_ready));

  // ----------------------------------------------------------------------------
  // Held requests have a wake-up
  // ----------------------------------------------------------------------------
  // A request waiting for a line or for the release of its entry is parked
  // on a busy entry, whose copy or commit wakes it. The wake of a release
  // lands one cycle after it, so the entry may have been released in the
  // cycle before.
  logic [ENTRIES-1:0] released_before;

  always_ff @(posedge clk) released_before <= released;

  always_ff @(posedge clk) begin
    if (rst_n && running && (held_reg & ~wake_reg) != '0) begin
      for (int tag = 0; tag < Tags; tag++) begin
        if (held_reg[tag] && !wake_reg[tag] && wait_of(tag) inside {2'd0, 2'd1}) begin
          held_on_busy_entry :
          assert (busy[ctx_of(tag)] || released_before[ctx_of(tag)])
          else $error("tag index %0d waits on free entry %0d", tag, ctx_of(tag));
        end
        if (held_reg[tag] && !wake_reg[tag] && wait_of(tag) == 2'd2 && (tag % 96) < 64) begin
          read_waits_for_coming_frame :
          assert (was_coming)
          else $error("read tag index %0d waits for a frame that is not coming", tag);
        end
      end
    end
  end

  held_not_counted :
  assert property ((held_reg & counted_reg) == '0);

  // ----------------------------------------------------------------------------
  // Flags read a stage early
  // ----------------------------------------------------------------------------
  // The flags of a host request are registered from the tag of the compare
  // stage, so they must equal the flags of the tag in the dispatch stage.
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_flags
    wire [`HIC_TAG_W-1:0] tag = dp_tag[lane*`HIC_TAG_W+:`HIC_TAG_W];

    host_tag_from_compare :
    assert property (running && $past(
        running
    ) && host[lane] |-> tag == $past(
        cq_tag[lane*`HIC_TAG_W+:`HIC_TAG_W]
    ));
    host_line_from_compare :
    assert property (running && $past(
        running
    ) && host[lane] |-> dp_line[lane*`HIC_LINE_W+:`HIC_LINE_IN_PAGE_W] == $past(
        cq_line[lane*`HIC_LINE_IN_PAGE_W+:`HIC_LINE_IN_PAGE_W]
    ));
    flag_failed_of_tag :
    assert property (running && host[lane] |-> flag_failed[lane] == failed_reg[tag_index(tag)]);
    flag_expired_of_tag :
    assert property (running && host[lane] |-> flag_expired[lane] == expired_reg[tag_index(tag)]);

    // releases and failures are decoded from the operation's own entry
    release_on_op_entry :
    assert property (act_release[lane] || act_fail[lane] |->
        act_ctx[lane*CTX_W+:CTX_W] == dp_ctx[lane*CTX_W+:CTX_W]);
  end

  // ----------------------------------------------------------------------------
  // Requests waiting for a frame
  // ----------------------------------------------------------------------------
  // A lock release, a frame arriving or the end of a frame wait wakes every
  // request parked for a frame, including one parked in that cycle, and the
  // refill is wanted meanwhile. A release is seen by the hold block one
  // cycle after it.
  logic any_release_before;
  logic frame_arrived_before;
  logic fd_valid_before;
  logic frame_retry_before;

  always_ff @(posedge clk) begin
    any_release_before   <= |released_before;
    fd_valid_before      <= fd_valid;
    frame_arrived_before <= fd_valid && !fd_valid_before && running;
    frame_retry_before   <= frame_retry && running;
    if (rst_n && running && (any_release_before || frame_arrived_before || frame_retry_before)) begin
      for (int tag = 0; tag < Tags; tag++) begin
        if (held_reg[tag] && wait_of(tag) == 2'd2) begin
          alloc_wait_woken :
          assert (wake_reg[tag])
          else $error("tag index %0d waits for a frame after a release or a frame", tag);
        end
      end
    end
  end

  frame_wanted :
  assert property (frame_wait != '0 |=> fd_want);

  // ----------------------------------------------------------------------------
  // Error lane and events
  // ----------------------------------------------------------------------------
  record_code :
  assert property (err_valid |->
      err_rec[`HIC_ERR_CODE] inside {`HIC_EC_NOT_IMPL, `HIC_EC_ALLOC_TO} &&
      err_rec[`HIC_ERR_RESP] == `HIC_RESP_SLVERR);
  // The ID field carries the request's tag, which hic_port turns into its
  // AXI ID, so the tag must name the record's port and direction.
  wire [`HIC_TAG_W-1:0] record_tag = err_rec[`HIC_ERR_ID];

  record_tag_matches :
  assert property (err_valid |->
      record_tag[`HIC_TAG_PORT] == err_rec[`HIC_ERR_PORT] &&
      record_tag[`HIC_TAG_WRITE] == err_rec[`HIC_ERR_WRITE]);
  drop_needs_record :
  assert property (err_drop != '0 |-> err_valid);
  zero_count :
  assert property (running |-> 32'(ev_zero_rd) >= $countones(was_zero));
  error_page_count :
  assert property (running |-> 32'(ev_err_page) >= $countones(was_page_error));

  // ----------------------------------------------------------------------------
  // Reset
  // ----------------------------------------------------------------------------
  quiet_after_reset :
  assert property (disable iff (1'b0) was_reset |->
      dq_valid == '0 && pc_valid == '0 && !err_valid && lr_valid == '0 && !dj_valid &&
      !ps_valid && mres_valid == '0 && dw_valid == '0 && !lcr_valid);

endmodule

// ----------------------------------------------------------------------------
// Lock entries and line states
// ----------------------------------------------------------------------------
module hic_lock_table_chk #(
    parameter integer ENTRIES  = 32,
    parameter integer CTX_W    = 5,
    parameter integer LINES    = 64,
    parameter integer LANES    = 4,
    parameter integer PAGE_W   = 28,
    parameter integer WTAGS    = 64,
    parameter integer LSTATE_W = 2
) (
    input wire                                                   clk,
    input wire                                                   rst_n,
    input wire [                                    ENTRIES-1:0] busy_reg,
    input wire [                             ENTRIES*PAGE_W-1:0] page_reg,
    input wire [                     ENTRIES*LINES*LSTATE_W-1:0] line_reg,
    input wire [ENTRIES*(WTAGS > 1 ? $clog2(WTAGS) + 1 : 2)-1:0] writes_reg,
    input wire [                                      WTAGS-1:0] src_valid_reg,
    input wire [                                WTAGS*CTX_W-1:0] src_ctx_reg,
    input wire [                        WTAGS*$clog2(LINES)-1:0] src_line_reg,
    input wire [                              LANES*ENTRIES-1:0] hit_reg,
    input wire [                                    ENTRIES-1:0] install_mask,
    input wire [                                    ENTRIES-1:0] release_mask,
    input wire [                              ENTRIES*LINES-1:0] dirty_reg,
    input wire [                                      LANES-1:0] act_dirty,
    input wire [                                      LANES-1:0] act_redirect,
    input wire [                      ENTRIES*$clog2(LINES)-1:0] entry_line_reg,
    input wire [                                LANES*CTX_W-1:0] act_ctx,
    input wire [                        LANES*$clog2(LINES)-1:0] act_line,
    input wire                                                   claim_go,
    input wire                                                   lc_redo,
    input wire [                                      CTX_W-1:0] lc_ctx,
    input wire [                              $clog2(LINES)-1:0] lc_line
);

  localparam int CountW = (WTAGS > 1) ? $clog2(WTAGS) + 1 : 2;
  localparam int RowW = LINES * LSTATE_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // install only into a free entry, release only a held one
  install_free :
  assert property ((install_mask & busy_reg) == '0);
  release_busy :
  assert property ((release_mask & ~busy_reg) == '0);
  install_release_apart :
  assert property ((install_mask & release_mask) == '0);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    compare_onehot :
    assert property ($onehot0(hit_reg[lane*ENTRIES+:ENTRIES]));
    compare_busy :
    assert property ((hit_reg[lane*ENTRIES+:ENTRIES] & ~busy_reg) == '0);

  end

  // A redirect or dirty mark names the entry its lane hit, and that entry's
  // registered line. Every page belongs to one bank lane, so no entry is hit
  // by two lanes. Both are checked by one assertion for every entry and lane.
  function automatic logic line_marks_wrong(
      input logic [LANES*ENTRIES-1:0] hits, input logic [LANES-1:0] marks,
      input logic [LANES*CTX_W-1:0] ctxs, input logic [LANES*$clog2(LINES)-1:0] lines,
      input logic [ENTRIES*$clog2(LINES)-1:0] entry_lines);
    localparam int LineBits = $clog2(LINES);
    line_marks_wrong = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      int lanes_hit;
      lanes_hit = 0;
      for (int lane = 0; lane < LANES; lane++) lanes_hit += int'(hits[lane*ENTRIES+entry]);
      if (lanes_hit > 1) line_marks_wrong = 1'b1;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      int entry;
      entry = int'(ctxs[lane*CTX_W+:CTX_W]);
      if (marks[lane] && (entry >= ENTRIES || !hits[lane*ENTRIES+entry] ||
                          entry_lines[entry*LineBits+:LineBits] !=
                          lines[lane*LineBits+:LineBits])) begin
        line_marks_wrong = 1'b1;
      end
    end
  endfunction

  line_marks_on_hit :
  assert property (!line_marks_wrong(
      hit_reg, act_redirect | act_dirty, act_ctx, act_line, entry_line_reg
  ));

  // one lock per page, ever
  function automatic logic page_clash(input logic [ENTRIES-1:0] busy,
                                      input logic [ENTRIES*PAGE_W-1:0] pages);
    page_clash = 1'b0;
    /*verilator unroll_disable*/
    for (int first = 0; first < ENTRIES; first++) begin
      /*verilator unroll_disable*/
      for (int second = first + 1; second < ENTRIES; second++) begin
        if (busy[first] && busy[second] &&
            pages[first*PAGE_W+:PAGE_W] == pages[second*PAGE_W+:PAGE_W]) begin
          page_clash = 1'b1;
        end
      end
    end
  endfunction

  one_lock_per_page :
  assert property (!page_clash(busy_reg, page_reg));

  // source writes counted per entry match the tags that carry them
  always_ff @(posedge clk) begin
    if (rst_n) begin
      int tags  [ENTRIES];
      int wrong;
      for (int entry = 0; entry < ENTRIES; entry++) tags[entry] = 0;
      /*verilator unroll_disable*/
      for (int tag = 0; tag < WTAGS; tag++) begin
        if (src_valid_reg[tag] && int'(src_ctx_reg[tag*CTX_W+:CTX_W]) < ENTRIES) begin
          tags[int'(src_ctx_reg[tag*CTX_W+:CTX_W])]++;
        end
      end
      wrong = -1;
      /*verilator unroll_disable*/
      for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
        if (busy_reg[entry] && int'(writes_reg[entry*CountW+:CountW]) != tags[entry]) begin
          wrong = entry;
        end
      end
      source_writes_counted :
      assert (wrong < 0)
      else
        $error(
            "entry %0d counts %0d source writes, %0d tags carry one",
            wrong,
            writes_reg[wrong*CountW+:CountW],
            tags[wrong]
        );
    end
  end

  // legal line state transitions
  localparam int LineW = $clog2(LINES);

  logic [ENTRIES*RowW-1:0] line_before;
  logic [ENTRIES*LINES-1:0] dirty_before;
  logic [ENTRIES-1:0] install_before;
  logic [LANES-1:0] dirty_act_before;
  logic [LANES*CTX_W-1:0] act_ctx_before;
  logic [LANES*LineW-1:0] act_line_before;
  logic clean_before;
  logic [CTX_W-1:0] clean_ctx_before;
  logic [LineW-1:0] clean_line_before;
  logic checking = 1'b0;

  // Only rows that moved, were installed or were named by a host write or a
  // re-copy claim are walked, and a line is checked only where its check can
  // fail. A line of any other row kept its state and dirty bit, which every
  // check below allows. The loops stay rolled in Verilator, because unrolled
  // they add about 25 MB of C++ to the testbench.
  always_ff @(posedge clk) begin
    line_before       <= line_reg;
    dirty_before      <= dirty_reg;
    install_before    <= install_mask;
    dirty_act_before  <= act_dirty;
    act_ctx_before    <= act_ctx;
    act_line_before   <= act_line;
    clean_before      <= claim_go;
    clean_ctx_before  <= lc_ctx;
    clean_line_before <= lc_line;
    checking          <= rst_n;
    if (rst_n && checking) begin
      /*verilator unroll_disable*/
      for (int entry = 0; entry < ENTRIES; entry++) begin
        logic touched;
        touched = install_before[entry] ||
            line_reg[entry*RowW+:RowW] != line_before[entry*RowW+:RowW] ||
            dirty_reg[entry*LINES+:LINES] != dirty_before[entry*LINES+:LINES] ||
            (clean_before && clean_ctx_before == CTX_W'(entry));
        for (int lane = 0; lane < LANES; lane++) begin
          if (dirty_act_before[lane] && act_ctx_before[lane*CTX_W+:CTX_W] == CTX_W'(entry)) begin
            touched = 1'b1;
          end
        end
        if (touched) begin
          /*verilator unroll_disable*/
          for (int line = 0; line < LINES; line++) begin
            logic [LSTATE_W-1:0] from;
            logic [LSTATE_W-1:0] to;
            logic legal;
            logic marked;
            logic cleaned;
            from = line_before[entry*RowW+line*LSTATE_W+:LSTATE_W];
            to   = line_reg[entry*RowW+line*LSTATE_W+:LSTATE_W];
            case (from)
              2'd0: legal = to inside {2'd0, 2'd1, 2'd3};
              2'd1: legal = to inside {2'd1, 2'd2};
              2'd2: legal = to inside {2'd2, 2'd1};
              2'd3: legal = to == 2'd3;
              default: legal = 1'b0;
            endcase
            if (install_before[entry]) legal = (to == 2'd0);
            if (install_before[entry] || from != to) begin
              line_transition :
              assert (legal)
              else $error("entry %0d line %0d moved from state %0d to %0d", entry, line, from, to);
            end

            // A dirty bit is set only by a host write to the source and cleared
            // only by a claim that goes, never by the copy write.
            marked = 1'b0;
            for (int lane = 0; lane < LANES; lane++) begin
              if (dirty_act_before[lane] && act_ctx_before[lane*CTX_W+:CTX_W] == CTX_W'(entry) &&
                  act_line_before[lane*LineW+:LineW] == LineW'(line)) begin
                marked = 1'b1;
              end
            end
            cleaned = clean_before && clean_ctx_before == CTX_W'(entry) &&
                clean_line_before == LineW'(line);
            if (install_before[entry]) begin
              dirty_after_install :
              assert (!dirty_reg[entry*LINES+line])
              else $error("entry %0d line %0d dirty after install", entry, line);
            end else if (marked || cleaned ||
                         dirty_reg[entry*LINES+line] != dirty_before[entry*LINES+line]) begin
              dirty_set_by_write :
              assert (dirty_reg[entry*LINES+line] == (marked ||
                                                     (dirty_before[entry*LINES+line] && !cleaned)))
              else
                $error(
                    "entry %0d line %0d dirty %0d, was %0d, write %0d, re-copy %0d",
                    entry,
                    line,
                    dirty_reg[entry*LINES+line],
                    dirty_before[entry*LINES+line],
                    marked,
                    cleaned
                );
            end
          end
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // No write lost at a commit
  // ----------------------------------------------------------------------------
  // A shadow of each line records whether the host wrote it at the source and
  // whether a copy claim went after the last such write had completed. An
  // entry that would let a copy commit (no dirty line, no source write in
  // flight) must have every written line copied again.
  logic [ENTRIES*LINES-1:0] written_reg;
  logic [ENTRIES*LINES-1:0] fresh_reg;

  function automatic logic line_in_flight(
      input logic [WTAGS-1:0] valid, input logic [WTAGS*CTX_W-1:0] ctxs,
      input logic [WTAGS*LineW-1:0] lines, input logic [CTX_W-1:0] ctx,
      input logic [LineW-1:0] line);
    line_in_flight = 1'b0;
    for (int tag = 0; tag < WTAGS; tag++) begin
      if (valid[tag] && ctxs[tag*CTX_W+:CTX_W] == ctx && lines[tag*LineW+:LineW] == line) begin
        line_in_flight = 1'b1;
      end
    end
  endfunction

  // The updates are made in rising priority, so the later one wins on a line
  // named twice in a cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_reg <= '0;
      fresh_reg   <= '0;
    end else begin
      if (claim_go && int'(lc_ctx) < ENTRIES && int'(lc_line) < LINES && !line_in_flight(
              src_valid_reg, src_ctx_reg, src_line_reg, lc_ctx, lc_line
          )) begin
        fresh_reg[int'(lc_ctx)*LINES+int'(lc_line)] <= 1'b1;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        int entry;
        int line;
        entry = int'(act_ctx[lane*CTX_W+:CTX_W]);
        line  = int'(act_line[lane*LineW+:LineW]);
        if (act_dirty[lane] && entry < ENTRIES && line < LINES) begin
          written_reg[entry*LINES+line] <= 1'b1;
          fresh_reg[entry*LINES+line]   <= 1'b0;
        end
      end
      /*verilator unroll_disable*/
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (install_mask[entry]) begin
          written_reg[entry*LINES+:LINES] <= '0;
          fresh_reg[entry*LINES+:LINES]   <= '0;
        end
      end
    end
  end

  // One assertion walks every entry, which costs far less in Verilator than
  // one assertion per entry.
  function automatic int uncopied_entry(
      input logic [ENTRIES-1:0] busy, input logic [ENTRIES*LINES-1:0] dirty,
      input logic [ENTRIES*CountW-1:0] writes, input logic [ENTRIES*LINES-1:0] written,
      input logic [ENTRIES*LINES-1:0] fresh);
    uncopied_entry = -1;
    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      if (busy[entry] && dirty[entry*LINES+:LINES] == '0 && writes[entry*CountW+:CountW] == '0 &&
          (written[entry*LINES+:LINES] & ~fresh[entry*LINES+:LINES]) != '0) begin
        uncopied_entry = entry;
      end
    end
  endfunction

  never_clean_when_written :
  assert property (uncopied_entry(busy_reg, dirty_reg, writes_reg, written_reg, fresh_reg) < 0)
  else
    $error(
        "entry %0d could commit with a written line not copied again",
        uncopied_entry(
            busy_reg, dirty_reg, writes_reg, written_reg, fresh_reg
        )
    );

endmodule

// ----------------------------------------------------------------------------
// Held requests
// ----------------------------------------------------------------------------
module hic_lock_hold_chk #(
    parameter integer TAGS        = 192,
    parameter integer INDEX_W     = 8,
    parameter integer PORT_TAGS   = 96,
    parameter integer WRITE_FIRST = 64,
    parameter integer LANES       = 4
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire [        LANES-1:0] hold_valid,
    input wire [LANES*INDEX_W-1:0] hold_index,
    input wire [      LANES*2-1:0] hold_wait,
    input wire [        LANES-1:0] disp_valid,
    input wire [LANES*INDEX_W-1:0] disp_index,
    input wire [             31:0] cfg_alloc_timeout,
    input wire [         TAGS-1:0] held_reg,
    input wire [         TAGS-1:0] wake_reg,
    input wire [       TAGS*2-1:0] wait_reg,
    input wire [         TAGS-1:0] picked,
    input wire [         TAGS-1:0] armed_reg,
    input wire [         TAGS-1:0] arm,
    input wire [         TAGS-1:0] expiring,
    input wire [         TAGS-1:0] clear,
    input wire [         TAGS-1:0] park,
    input wire [   LANES*TAGS-1:0] park_lane,
    input wire [         TAGS-1:0] near_reg
);

  // A request is released from its wait for a frame within ALLOC_TIMEOUT
  // plus this many cycles of its first park for one (HIC-PG-04, HIC-PG-05).
  localparam longint FrameSlack = 16;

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

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    park_free_tag :
    assert property (hold_valid[lane] |-> !held_reg[hold_index[lane*INDEX_W+:INDEX_W]]);
    for (genvar other = lane + 1; other < LANES; other++) begin : g_other
      park_distinct :
      assert property (hold_valid[lane] && hold_valid[other] |->
          hold_index[lane*INDEX_W+:INDEX_W] != hold_index[other*INDEX_W+:INDEX_W]);
    end
  end

  // nothing lost: a held tag leaves only by its replay, nothing duplicated: a
  // replay takes a held and woken tag once
  pick_held_woken :
  assert property ((picked & ~(held_reg & wake_reg)) == '0);
  held_kept :
  assert property (running |-> (($past(held_reg) & ~$past(picked)) & ~held_reg) == '0);

  // ----------------------------------------------------------------------------
  // Allocation deadlines
  // ----------------------------------------------------------------------------
  // The deadline of every arm is kept here in full. An armed tag must expire
  // in exactly the cycle its deadline is reached, unless it is cleared first,
  // and it parks again only on the lane whose register file holds its
  // deadline.
  longint unsigned cycle;
  longint unsigned deadline[TAGS];
  int              arm_lane[TAGS];

  // The tags are scanned without an assertion each, because Verilator spends
  // two assertion control calls on every assertion it reaches in a cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      automatic int wrong_expiry = -1;
      automatic int wrong_lane = -1;
      automatic int parked_lane = 0;
      cycle <= cycle + 1;
      for (int tag = 0; tag < TAGS; tag++) begin
        if (armed_reg[tag] && !clear[tag] && expiring[tag] != (cycle == deadline[tag])) begin
          wrong_expiry = tag;
        end
        if (arm[tag]) begin
          deadline[tag] <= cycle + longint'(cfg_alloc_timeout == 0 ? 1 : cfg_alloc_timeout);
          for (int lane = 0; lane < LANES; lane++) begin
            if (park_lane[lane*TAGS+tag]) arm_lane[tag] <= lane;
          end
        end
        if (armed_reg[tag] && park[tag] && !arm[tag]) begin
          for (int lane = 0; lane < LANES; lane++) begin
            if (park_lane[lane*TAGS+tag] && lane != arm_lane[tag]) begin
              wrong_lane  = tag;
              parked_lane = lane;
            end
          end
        end
      end
      deadline_exact :
      assert (wrong_expiry < 0)
      else
        $error(
            "tag index %0d expiring=%0b at cycle %0d, deadline %0d",
            wrong_expiry,
            expiring[wrong_expiry],
            cycle,
            deadline[wrong_expiry]
        );
      armed_park_lane :
      assert (wrong_lane < 0)
      else
        $error(
            "armed tag index %0d parks on lane %0d, armed on %0d",
            wrong_lane,
            parked_lane,
            arm_lane[wrong_lane]
        );
    end
  end

  near_only_armed :
  assert property ((near_reg & ~armed_reg) == '0);

  // ----------------------------------------------------------------------------
  // Wait for a frame
  // ----------------------------------------------------------------------------
  // A request is timed from its first park for a frame. While it is parked
  // for a frame and not yet woken, that time must stay within ALLOC_TIMEOUT
  // plus FrameSlack. A read keeps its deadline through a hold behind another
  // lock, so its episode ends only at a dispatch that does not park it. A
  // write loses its deadline at any dispatch that does not park it for a
  // frame, and its episode ends there too. The largest wait is read by the
  // testbench.
  longint unsigned now;
  longint unsigned frame_since    [TAGS];
  longint unsigned frame_limit    [TAGS];
  bit              in_episode     [TAGS];
  longint unsigned max_frame_wait;

  function automatic bit is_write(int tag);
    return (tag % PORT_TAGS) >= WRITE_FIRST;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= 0;
      max_frame_wait <= 0;
      for (int tag = 0; tag < TAGS; tag++) in_episode[tag] <= 1'b0;
    end else begin
      automatic longint unsigned longest = max_frame_wait;
      now <= now + 1;

      // parked and not released
      for (int tag = 0; tag < TAGS; tag++) begin
        if (in_episode[tag] && held_reg[tag] && !wake_reg[tag] &&
            {wait_reg[TAGS+tag], wait_reg[tag]} == 2'd2) begin
          if (now - frame_since[tag] > longest) longest = now - frame_since[tag];
          frame_wait_bound :
          assert (now - frame_since[tag] <= frame_limit[tag])
          else
            $error(
                "tag index %0d waits %0d cycles for a frame, limit %0d",
                tag,
                now - frame_since[tag],
                frame_limit[tag]
            );
        end
      end
      max_frame_wait <= longest;

      // first park for a frame, and the dispatch that ends the episode
      for (int lane = 0; lane < LANES; lane++) begin
        automatic int tag = int'(disp_index[lane*INDEX_W+:INDEX_W]);
        automatic bit parked = 1'b0;
        automatic bit for_frame = 1'b0;
        for (int other = 0; other < LANES; other++) begin
          if (hold_valid[other] &&
              hold_index[other*INDEX_W+:INDEX_W] == disp_index[lane*INDEX_W+:INDEX_W]) begin
            parked = 1'b1;
            for_frame = (hold_wait[other*2+:2] == 2'd2);
          end
        end
        if (disp_valid[lane] && tag < TAGS) begin
          if (parked && for_frame && !in_episode[tag]) begin
            in_episode[tag] <= 1'b1;
            frame_since[tag] <= now;
            frame_limit[tag] <= longint'(cfg_alloc_timeout == 0 ? 1 : cfg_alloc_timeout) +
                FrameSlack;
          end else if (!parked || (is_write(tag) && !for_frame)) begin
            in_episode[tag] <= 1'b0;
          end
        end
      end
    end
  end

endmodule

// ----------------------------------------------------------------------------
// Grace period counts
// ----------------------------------------------------------------------------
module hic_lock_grace_chk #(
    parameter integer TAGS    = 192,
    parameter integer INDEX_W = 8
) (
    input wire             clk,
    input wire             rst_n,
    input wire [ TAGS-1:0] counted_reg,
    input wire [ TAGS-1:0] epoch_of_reg,
    input wire [ TAGS-1:0] start,
    input wire [ TAGS-1:0] finished,
    input wire [INDEX_W:0] count_even,
    input wire [INDEX_W:0] count_odd
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); count_once :
  assert property ((start & counted_reg & ~finished) == '0);
  even_count :
  assert property (32'(count_even) == $countones(counted_reg & ~epoch_of_reg));
  odd_count :
  assert property (32'(count_odd) == $countones(counted_reg & epoch_of_reg));

endmodule

// ----------------------------------------------------------------------------
// Merge queues
// ----------------------------------------------------------------------------
// Every lane queue is modelled beside the register file, and the merged
// output must be the head of the lane it was read from, held while stalled.
module hic_lock_merge_chk #(
    parameter integer LANES = 4,
    parameter integer DEPTH = 8,
    parameter integer WIDTH = 8
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire [      LANES-1:0] push,
    input wire [LANES*WIDTH-1:0] push_data,
    input wire [      LANES-1:0] full,
    input wire [      LANES-1:0] pop,
    input wire                   m_valid,
    input wire                   m_ready,
    input wire [      WIDTH-1:0] m_data
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // rule bits
  localparam int PushFull = 0;
  localparam int PopEmpty = 1;
  localparam int PopTwice = 2;
  localparam int PopStalled = 3;
  localparam int Depth = 4;
  localparam int HeadOut = 5;
  localparam int HeldOut = 6;
  localparam int Rules = 7;

  logic [WIDTH-1:0] model          [LANES][$];
  logic [WIDTH-1:0] expected;
  logic             expected_valid;
  logic             stalled_before;
  logic [WIDTH-1:0] data_before;

  // The rules are checked by one assertion, because Verilator spends two
  // assertion control calls on every assertion each cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int lane = 0; lane < LANES; lane++) model[lane].delete();
      expected_valid <= 1'b0;
      stalled_before <= 1'b0;
    end else begin
      automatic logic [Rules-1:0] broken = '0;
      broken[PushFull]   = (push & full) != '0;
      broken[PopTwice]   = !$onehot0(pop);
      broken[PopStalled] = pop != '0 && m_valid && !m_ready;
      broken[HeadOut]    = m_valid && !(expected_valid && m_data == expected);
      broken[HeldOut]    = stalled_before && !(m_valid && m_data == data_before);
      for (int lane = 0; lane < LANES; lane++) begin
        if (pop[lane]) begin
          if (model[lane].size() == 0) begin
            broken[PopEmpty] = 1'b1;
          end else begin
            expected <= model[lane].pop_front();
            expected_valid <= 1'b1;
          end
        end
        if (push[lane] && !full[lane]) model[lane].push_back(push_data[lane*WIDTH+:WIDTH]);
        if (model[lane].size() > DEPTH) broken[Depth] = 1'b1;
      end
      stalled_before <= m_valid && !m_ready;
      data_before    <= m_data;
      merge_rules :
      assert (broken == '0)
      else $error("merge queue rules broken: %b", broken);
    end
  end

endmodule

`ifndef HIC_GLS_LOCK
bind hic_lock hic_lock_chk #(
    .ERR_DROP_W(ERR_DROP_W),
    .ENTRIES   (ENTRIES),
    .CTX_W     (CTX_W)
) u_hic_lock_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .dp_valid      (dp_valid),
    .dp_tag        (dp_tag),
    .dp_line       (dp_line),
    .dp_kind       (dp_kind),
    .dp_entry      (dp_entry),
    .dp_op         (dp_op),
    .dp_miss       (dp_miss),
    .dp_ready      (dp_ready),
    .cq_valid      (cq_valid),
    .cq_tag        (cq_tag),
    .cq_line       (cq_line),
    .dp_ctx        (dp_ctx),
    .dq_valid      (dq_valid),
    .dq_addr       (dq_addr),
    .dq_tag        (dq_tag),
    .dq_write      (dq_write),
    .dq_ready      (dq_ready),
    .pc_valid      (pc_valid),
    .pc_tag        (pc_tag),
    .pc_resp       (pc_resp),
    .pc_zero       (pc_zero),
    .lr_valid      (lr_valid),
    .lr_ready      (lr_ready),
    .lr_line       (lr_line),
    .lr_tag        (lr_tag),
    .lr_full       (lr_full),
    .mres_valid    (mres_valid),
    .mres_status   (mres_status),
    .mres_code     (mres_code),
    .dw_valid      (dw_valid),
    .fd_valid      (fd_valid),
    .fd_frame      (fd_frame),
    .fd_pop        (fd_pop),
    .fd_want       (fd_want),
    .frame_retry   (frame_retry),
    .was_coming    (frame_coming_reg),
    .ps_valid      (ps_valid),
    .ps_frame      (ps_frame),
    .dj_valid      (dj_valid),
    .dj_ready      (dj_ready),
    .dj_tag        (dj_tag),
    .dj_page       (dj_page),
    .lc_valid      (lc_valid),
    .lc_ready      (lc_ready),
    .lcr_valid     (lcr_valid),
    .cfg_mgd_base  (cfg_mgd_base),
    .err_valid     (err_valid),
    .err_rec       (err_rec),
    .err_drop      (err_drop),
    .ev_zero_rd    (ev_zero_rd),
    .ev_err_page   (ev_err_page),
    .hold_valid    (hold_valid),
    .count_valid   (count_valid),
    .released      (u_table.release_mask),
    .job_push      (job_push),
    .far_push      (far_push),
    .far_addr      (far_addr),
    .start_lane    (start_lane),
    .writes_waiting(write_wait_reg),
    .far_draining  (far_draining),
    .act_install   (act_install),
    .act_release   (act_release),
    .act_fail      (act_fail),
    .act_ctx       (act_ctx),
    .flag_failed   (flag_failed),
    .flag_expired  (flag_expired),
    .op_wrote      (op_wrote),
    .op_kind       (op_kind),
    .busy          (busy),
    .hit           (hit),
    .held_reg      (u_hold.held_reg),
    .wake_reg      (u_hold.wake_reg),
    .wait_reg      (u_hold.wait_reg),
    .hold_ctx_reg  (u_hold.ctx_reg),
    .frame_wait    (u_hold.for_frame),
    .failed_reg    (u_hold.failed_reg),
    .expired_reg   (u_hold.expired_reg),
    .counted_reg   (u_grace.counted_reg)
);
`endif

bind hic_lock_table hic_lock_table_chk #(
    .ENTRIES (ENTRIES),
    .CTX_W   (CTX_W),
    .LINES   (LINES),
    .LANES   (LANES),
    .PAGE_W  (PAGE_W),
    .WTAGS   (WTAGS),
    .LSTATE_W(LSTATE_W)
) u_hic_lock_table_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .busy_reg      (busy_reg),
    .page_reg      (page_reg),
    .line_reg      (line_reg),
    .writes_reg    (writes_reg),
    .src_valid_reg (src_valid_reg),
    .src_ctx_reg   (src_ctx_reg),
    .src_line_reg  (src_line_reg),
    .hit_reg       (hit_reg),
    .install_mask  (install_mask),
    .release_mask  (release_mask),
    .dirty_reg     (dirty_reg),
    .act_dirty     (act_dirty),
    .act_redirect  (act_redirect),
    .entry_line_reg(entry_line_reg),
    .act_ctx       (act_ctx),
    .act_line      (act_line),
    .claim_go      (claim_go),
    .lc_redo       (lc_redo),
    .lc_ctx        (lc_ctx),
    .lc_line       (lc_line)
);

bind hic_lock_hold hic_lock_hold_chk #(
    .TAGS       (TAGS),
    .INDEX_W    (INDEX_W),
    .PORT_TAGS  (PORT_TAGS),
    .WRITE_FIRST(WRITE_FIRST),
    .LANES      (LANES)
) u_hic_lock_hold_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .hold_valid       (hold_valid),
    .hold_index       (hold_index),
    .hold_wait        (hold_wait),
    .disp_valid       (disp_valid),
    .disp_index       (disp_index),
    .cfg_alloc_timeout(cfg_alloc_timeout),
    .held_reg         (held_reg),
    .wake_reg         (wake_reg),
    .wait_reg         (wait_reg),
    .picked           (picked),
    .armed_reg        (armed_reg),
    .arm              (arm),
    .expiring         (expiring),
    .clear            (clear),
    .park             (park),
    .park_lane        (park_lane),
    .near_reg         (near_reg)
);

bind hic_lock_grace hic_lock_grace_chk #(
    .TAGS   (TAGS),
    .INDEX_W(INDEX_W)
) u_hic_lock_grace_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .counted_reg (counted_reg),
    .epoch_of_reg(epoch_of_reg),
    .start       (start),
    .finished    (finished),
    .count_even  (count_reg[0]),
    .count_odd   (count_reg[1])
);

bind hic_lock_merge hic_lock_merge_chk #(
    .LANES(LANES),
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_hic_lock_merge_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .push_data(push_data),
    .full     (full),
    .pop      (pop),
    .m_valid  (m_valid),
    .m_ready  (m_ready),
    .m_data   (m_data)
);
