// ============================================================================
// hic_alloc_chk.sv : allocator hand-out, bound and progress assertions
// ============================================================================

`include "hic_defs.vh"

module hic_alloc_chk #(
    parameter integer FAR_EN       = 0,
    parameter integer ANSWER_BOUND = 20000
) (
    input logic clk,
    input logic rst_n,

    input logic [`HIC_IDX_W-1:0] cfg_mgd_chunks,
    input logic [`HIC_IDX_W-1:0] cfg_pool_limit,
    input logic [`HIC_IDX_W-1:0] cfg_far_frames,

    input logic                   aq_valid,
    input logic                   aq_ready,
    input logic [`HIC_POOL_W-1:0] aq_pool,
    input logic                   aq_walker,
    input logic                   ar_valid,
    input logic [`HIC_POOL_W-1:0] ar_pool,
    input logic                   ar_ok,
    input logic [ `HIC_IDX_W-1:0] ar_index,
    input logic                   af_valid,
    input logic                   af_ready,
    input logic [`HIC_POOL_W-1:0] af_pool,
    input logic [ `HIC_IDX_W-1:0] af_index,
    input logic                   ab_valid,
    input logic                   ab_ready,
    input logic [`HIC_POOL_W-1:0] ab_pool,
    input logic [ `HIC_IDX_W-1:0] ab_bound,
    input logic                   ax_valid,
    input logic [ `HIC_IDX_W-1:0] ax_first,
    input logic [ `HIC_IDX_W-1:0] ax_count,
    input logic [            1:0] al_op,
    input logic                   al_busy,
    input logic [ `HIC_IDX_W-1:0] al_frames,
    input logic [ `HIC_IDX_W-1:0] al_reserve,
    input logic                   fd_valid,
    input logic [ `HIC_IDX_W-1:0] fd_frame,
    input logic                   fd_free,
    input logic                   fd_pop,
    input logic [ `HIC_IDX_W-1:0] frame_head,
    input logic                   frame_empty,

    input logic                   mr_valid,
    input logic                   mr_ready,
    input logic [`HIC_LINE_W-1:0] mr_addr,
    input logic [`HIC_DSRC_W-1:0] mr_src,
    input logic                   mw_valid,
    input logic                   mw_ready,
    input logic [`HIC_LINE_W-1:0] mw_addr,
    input logic [`HIC_DSRC_W-1:0] mw_src,
    input logic [`HIC_DATA_W-1:0] mw_data,
    input logic                   mrr_valid,
    input logic [`HIC_DSRC_W-1:0] mrr_src,
    input logic                   mbr_valid,
    input logic [`HIC_DSRC_W-1:0] mbr_src
);

  localparam integer IdxW = `HIC_IDX_W;
  localparam int Chunk = 0;
  localparam int Frame = 1;
  localparam int Far = 2;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ----------------------------------------------------------------------------
  // Bounds as set through ab and ax
  // ----------------------------------------------------------------------------
  logic [IdxW-1:0] chunk_bound;
  logic [IdxW-1:0] frame_bound;
  logic chunk_set;
  logic frame_set;
  logic far_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chunk_set <= 1'b0;
      frame_set <= 1'b0;
      far_open  <= 1'b0;
    end else if (ab_valid && ab_ready) begin
      if (ab_pool == `HIC_POOL_CHUNK) begin
        chunk_set   <= 1'b1;
        chunk_bound <= ab_bound;
      end
      if (ab_pool == `HIC_POOL_FRAME) begin
        frame_set   <= 1'b1;
        frame_bound <= ab_bound;
      end
      if (ab_pool == `HIC_POOL_FAR) far_open <= (ab_bound != 0);
    end
  end

  wire [IdxW-1:0] chunk_limit = chunk_set ? chunk_bound : cfg_pool_limit;
  wire [IdxW-1:0] frame_limit = frame_set ? frame_bound : cfg_pool_limit;

  function automatic bit within_pool(input int pool, input logic [IdxW-1:0] index);
    case (pool)
      Chunk:
      return index < chunk_limit && !(ax_valid && index >= ax_first &&
          index < IdxW'(ax_first + ax_count));
      Frame: return 64'(index) * 8 >= 64'(frame_limit) && index < (cfg_mgd_chunks >> 3);
      Far: return FAR_EN != 0 && far_open && index < cfg_far_frames;
      default: return 1'b0;
    endcase
  endfunction

  // ----------------------------------------------------------------------------
  // Owners and requests
  // ----------------------------------------------------------------------------
  bit owned[3][logic [IdxW-1:0]];
  int pending_pool[$];
  bit pending_walker[$];
  int pending_age[$];
  int accept_wait;
  logic [IdxW-1:0] frames_last;
  logic [IdxW-1:0] reserve_last;

  // A hand-out of an owned index is found at its clock edge and reported at
  // the next one. The properties then sample two flags instead of the owner
  // sets, which the simulator would copy every cycle.
  bit answer_repeat;
  bit demand_repeat;

  wire ar_take = ar_valid && ar_ok;
  wire fd_take = fd_valid && fd_pop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int pool = 0; pool < 3; pool++) owned[pool].delete();
      pending_pool.delete();
      pending_walker.delete();
      pending_age.delete();
      accept_wait <= 0;
      answer_repeat <= 1'b0;
      demand_repeat <= 1'b0;
    end else begin
      answer_repeat <= ar_take && ar_pool < 3 && owned[ar_pool].exists(ar_index);
      demand_repeat <= fd_take && owned[Frame].exists(fd_frame);
      if (ar_valid && pending_pool.size() != 0) begin
        void'(pending_pool.pop_front());
        void'(pending_walker.pop_front());
        void'(pending_age.pop_front());
      end
      foreach (pending_age[entry]) pending_age[entry]++;
      if (aq_valid && aq_ready) begin
        pending_pool.push_back(int'(aq_pool));
        pending_walker.push_back(aq_walker);
        pending_age.push_back(0);
      end
      // an INIT clear frees every index at once
      if (al_op == 2'd2 && !al_busy) begin
        for (int pool = 0; pool < 3; pool++) owned[pool].delete();
      end
      if (ar_take && ar_pool < 3) owned[ar_pool][ar_index] = 1'b1;
      if (fd_take) owned[Frame][fd_frame] = 1'b1;
      if (af_valid && af_ready && af_pool < 3) owned[af_pool].delete(af_index);
      accept_wait <= (aq_valid && !aq_ready) ? accept_wait + 1 : 0;
    end
    frames_last  <= al_frames;
    reserve_last <= al_reserve;
  end

  // verdict of every index against the bounds in force one cycle earlier, and
  // against the exclusion of two cycles earlier, which the allocator
  // registers
  logic [IdxW-1:0] chunk_limit_last;
  logic [IdxW-1:0] frame_limit_last;
  logic far_open_last;
  logic ax_valid_seen;
  logic [IdxW-1:0] ax_first_seen;
  logic [IdxW-1:0] ax_count_seen;
  logic ax_valid_last;
  logic [IdxW-1:0] ax_first_last;
  logic [IdxW-1:0] ax_count_last;

  always_ff @(posedge clk) begin
    chunk_limit_last <= chunk_limit;
    frame_limit_last <= frame_limit;
    far_open_last    <= far_open;
    ax_valid_seen    <= ax_valid;
    ax_first_seen    <= ax_first;
    ax_count_seen    <= ax_count;
    ax_valid_last    <= ax_valid_seen;
    ax_first_last    <= ax_first_seen;
    ax_count_last    <= ax_count_seen;
  end

  function automatic bit inside_last(input int pool, input logic [IdxW-1:0] index);
    case (pool)
      Chunk:
      return index < chunk_limit_last && !(ax_valid_last && index >= ax_first_last &&
          index < IdxW'(ax_first_last + ax_count_last));
      Frame: return 64'(index) * 8 >= 64'(frame_limit_last) && index < (cfg_mgd_chunks >> 3);
      Far: return FAR_EN != 0 && far_open_last && index < cfg_far_frames;
      default: return 1'b0;
    endcase
  endfunction

  // ----------------------------------------------------------------------------
  // Reset
  // ----------------------------------------------------------------------------
  logic reset_held = 1'b0;
  always_ff @(posedge clk) reset_held <= !rst_n;

  // Readies are not gated in reset, because every sender is reset at the
  // same edges.
  reset_quiet :
  assert property (disable iff (1'b0) !rst_n && reset_held |->
      !ar_valid && !fd_valid && !mr_valid && !mw_valid);

  // ----------------------------------------------------------------------------
  // Hand-out
  // ----------------------------------------------------------------------------
  answer_requested :
  assert property (ar_valid |-> pending_pool.size() != 0);
  answer_in_order :
  assert property (ar_valid && pending_pool.size() != 0 |-> int'(ar_pool) == pending_pool[0]);
  answer_known_pool :
  assert property (ar_take |-> ar_pool == `HIC_POOL_CHUNK || ar_pool == `HIC_POOL_FRAME ||
      (FAR_EN != 0 && ar_pool == `HIC_POOL_FAR));
  answer_once :
  assert property (!answer_repeat);
  answer_inside_bound :
  assert property (ar_take |-> inside_last(int'(ar_pool), ar_index));
  demand_once :
  assert property (!demand_repeat);
  demand_inside_bound :
  assert property (fd_valid |-> within_pool(Frame, fd_frame));
  demand_not_answered_twice :
  assert property (fd_take && ar_take && ar_pool == `HIC_POOL_FRAME |-> ar_index != fd_frame);
  // the registered offer still names the head of the frame cache when taken
  demand_is_head :
  assert property (fd_take |-> !frame_empty && fd_frame == frame_head);
  // a frame at the head is counted, so the pool is not reported empty after it
  demand_head_counted :
  assert property (fd_valid |=> fd_free);
  walker_reserve :
  assert property (ar_take && ar_pool == `HIC_POOL_FRAME && pending_walker.size() != 0 &&
      pending_walker[0] |-> frames_last > reserve_last);

  // ----------------------------------------------------------------------------
  // Progress
  // ----------------------------------------------------------------------------
  answered_within_bound :
  assert property (pending_age.size() == 0 || pending_age[0] <= ANSWER_BOUND);
  accepted_within_bound :
  assert property (accept_wait <= ANSWER_BOUND);
  bound_waits_for_idle :
  assert property (ab_ready |-> !al_busy);

  // ----------------------------------------------------------------------------
  // Metadata port
  // ----------------------------------------------------------------------------
  logic mr_waiting;
  logic mw_waiting;
  logic [`HIC_LINE_W+`HIC_DSRC_W-1:0] mr_held;
  logic [`HIC_LINE_W+`HIC_DSRC_W+`HIC_DATA_W-1:0] mw_held;
  bit line_open[logic [`HIC_LINE_W-1:0]];
  logic [`HIC_LINE_W-1:0] source_line[64];
  bit read_repeat;
  bit write_repeat;

  always_ff @(posedge clk) begin
    mr_waiting <= rst_n && mr_valid && !mr_ready;
    mw_waiting <= rst_n && mw_valid && !mw_ready;
    mr_held <= {mr_addr, mr_src};
    mw_held <= {mw_addr, mw_src, mw_data};
    if (!rst_n) begin
      line_open.delete();
      read_repeat <= 1'b0;
      write_repeat <= 1'b0;
    end else begin
      read_repeat <= mr_valid && mr_ready && line_open.exists(mr_addr);
      write_repeat <= mw_valid && mw_ready && line_open.exists(mw_addr);
      if (mrr_valid && mrr_src[5:4] == `HIC_MSRC_ALLOC) line_open.delete(source_line[mrr_src]);
      if (mbr_valid && mbr_src[5:4] == `HIC_MSRC_ALLOC) line_open.delete(source_line[mbr_src]);
      if (mr_valid && mr_ready) begin
        line_open[mr_addr] = 1'b1;
        source_line[mr_src] <= mr_addr;
      end
      if (mw_valid && mw_ready) begin
        line_open[mw_addr] = 1'b1;
        source_line[mw_src] <= mw_addr;
      end
    end
  end

  read_stable :
  assert property (mr_waiting |-> mr_valid && {mr_addr, mr_src} == mr_held);
  write_stable :
  assert property (mw_waiting |-> mw_valid && {mw_addr, mw_src, mw_data} == mw_held);
  read_source :
  assert property (mr_valid |-> mr_src[5:4] == `HIC_MSRC_ALLOC);
  write_source :
  assert property (mw_valid |-> mw_src[5:4] == `HIC_MSRC_ALLOC);
  one_per_line_read :
  assert property (!read_repeat);
  one_per_line_write :
  assert property (!write_repeat);
  read_write_lines :
  assert property (mr_valid && mr_ready && mw_valid && mw_ready |-> mr_addr != mw_addr);

endmodule

`ifndef HIC_GLS_ALLOC
bind hic_alloc hic_alloc_chk #(
    .FAR_EN(FAR_EN)
) u_alloc_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .cfg_mgd_chunks(cfg_mgd_chunks),
    .cfg_pool_limit(cfg_pool_limit),
    .cfg_far_frames(cfg_far_frames),
    .aq_valid      (aq_valid),
    .aq_ready      (aq_ready),
    .aq_pool       (aq_pool),
    .aq_walker     (aq_walker),
    .ar_valid      (ar_valid),
    .ar_pool       (ar_pool),
    .ar_ok         (ar_ok),
    .ar_index      (ar_index),
    .af_valid      (af_valid),
    .af_ready      (af_ready),
    .af_pool       (af_pool),
    .af_index      (af_index),
    .ab_valid      (ab_valid),
    .ab_ready      (ab_ready),
    .ab_pool       (ab_pool),
    .ab_bound      (ab_bound),
    .ax_valid      (ax_valid),
    .ax_first      (ax_first),
    .ax_count      (ax_count),
    .al_op         (al_op),
    .al_busy       (al_busy),
    .al_frames     (al_frames),
    .al_reserve    (al_reserve),
    .fd_valid      (fd_valid),
    .fd_frame      (fd_frame),
    .fd_free       (fd_free),
    .fd_pop        (fd_pop),
    .frame_head    (cache_head[`HIC_IDX_W+:`HIC_IDX_W]),
    .frame_empty   (cache_empty[1]),
    .mr_valid      (mr_valid),
    .mr_ready      (mr_ready),
    .mr_addr       (mr_addr),
    .mr_src        (mr_src),
    .mw_valid      (mw_valid),
    .mw_ready      (mw_ready),
    .mw_addr       (mw_addr),
    .mw_src        (mw_src),
    .mw_data       (mw_data),
    .mrr_valid     (mrr_valid),
    .mrr_src       (mrr_src),
    .mbr_valid     (mbr_valid),
    .mbr_src       (mbr_src)
);
`endif
