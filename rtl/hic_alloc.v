// ============================================================================
// hic_alloc.v : chunk, frame and far-frame pools with free caches
// ============================================================================

`include "hic_defs.vh"

module hic_alloc #(
    parameter integer FAR_EN      = 0,
    parameter integer CACHE_DEPTH = 32,
    parameter integer FREE_DEPTH  = 8,
    parameter integer SLOTS       = 8,
    parameter integer LINE_BITS   = 512,
    parameter integer MAX_TAKE    = 16
) (
    input wire clk,
    input wire rst_n,

    // geometry
    input wire [`HIC_PAGE_W-1:0] cfg_cbmp_base,
    input wire [`HIC_PAGE_W-1:0] cfg_fbmp_base,
    input wire [ `HIC_IDX_W-1:0] cfg_mgd_chunks,
    input wire [ `HIC_IDX_W-1:0] cfg_pool_limit,
    input wire [ `HIC_IDX_W-1:0] cfg_far_frames,
    input wire                   cfg_enable,

    // allocation requests and answers
    input  wire                   aq_valid,
    output wire                   aq_ready,
    input  wire [`HIC_POOL_W-1:0] aq_pool,
    input  wire                   aq_walker,
    output wire                   ar_valid,
    output wire [`HIC_POOL_W-1:0] ar_pool,
    output wire                   ar_ok,
    output wire [ `HIC_IDX_W-1:0] ar_index,

    // frees
    input  wire                   af_valid,
    output wire                   af_ready,
    input  wire [`HIC_POOL_W-1:0] af_pool,
    input  wire [ `HIC_IDX_W-1:0] af_index,

    // bounds, exclusion and pool operations
    input  wire                   ab_valid,
    output wire                   ab_ready,
    input  wire [`HIC_POOL_W-1:0] ab_pool,
    input  wire [ `HIC_IDX_W-1:0] ab_bound,
    input  wire                   ax_valid,
    input  wire [ `HIC_IDX_W-1:0] ax_first,
    input  wire [ `HIC_IDX_W-1:0] ax_count,
    input  wire [            1:0] al_op,
    output wire                   al_busy,
    output wire [ `HIC_IDX_W-1:0] al_frames,
    input  wire [ `HIC_IDX_W-1:0] al_reserve,

    // demand frame head
    output wire                  fd_valid,
    output wire [`HIC_IDX_W-1:0] fd_frame,
    output wire                  fd_free,
    input  wire                  fd_pop,
    input  wire                  fd_want,

    // bitmap lines on the metadata port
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
    input  wire                   mrr_valid,
    input  wire [`HIC_DSRC_W-1:0] mrr_src,
    input  wire [`HIC_DATA_W-1:0] mrr_data,
    input  wire [            1:0] mrr_resp,
    input  wire                   mbr_valid,
    input  wire [`HIC_DSRC_W-1:0] mbr_src,
    input  wire [            1:0] mbr_resp
);

  localparam integer IdxW = `HIC_IDX_W;
  localparam integer PoolW = `HIC_POOL_W;
  localparam integer Pools = 3;
  localparam integer BitsW = $clog2(LINE_BITS);
  localparam integer LineNumW = IdxW + 1 - BitsW;
  localparam integer TakeW = $clog2(MAX_TAKE + 1);
  localparam integer CountW = $clog2(CACHE_DEPTH + 1);
  localparam integer FreeW = PoolW + IdxW;
  localparam integer LineLastBit = LINE_BITS - 1;
  localparam [IdxW:0] LineLast = LineLastBit[IdxW:0];

  // The FIFO refuses a push while full even when it pops, so a cache keeps
  // one entry free for the recirculation of a bound sweep.
  localparam integer Usable = CACHE_DEPTH - 1;
  localparam integer RefillLevel = Usable - MAX_TAKE;

  localparam [PoolW-1:0] PoolChunk = `HIC_POOL_CHUNK;
  localparam [PoolW-1:0] PoolFrame = `HIC_POOL_FRAME;
  localparam [PoolW-1:0] PoolFar = `HIC_POOL_FAR;
  localparam integer Chunk = 0;
  localparam integer Frame = 1;
  localparam integer Far = 2;

  // operation states
  localparam [2:0] OpIdle = 3'd0;
  localparam [2:0] OpSweep = 3'd1;
  localparam [2:0] OpSettle = 3'd2;
  localparam [2:0] OpClearSweep = 3'd3;
  localparam [2:0] OpClearWrite = 3'd4;
  localparam [2:0] OpClearSettle = 3'd5;

  localparam [1:0] AlFlush = 2'd1;
  localparam [1:0] AlClear = 2'd2;

  // ----------------------------------------------------------------------------
  // Input registers
  // ----------------------------------------------------------------------------
  // Geometry is constant while traffic runs and the exclusion is a level, so
  // both are registered to keep input delay off the hand-out paths. An
  // exclusion therefore acts on hand-outs from the second cycle after it is
  // raised.
  reg  [`HIC_PAGE_W-1:0] cbmp_base_reg;
  reg  [`HIC_PAGE_W-1:0] fbmp_base_reg;
  reg  [       IdxW-1:0] mgd_chunks_reg;
  reg  [       IdxW-1:0] pool_limit_reg;
  reg  [       IdxW-1:0] far_frames_reg;
  reg                    excl_valid_reg;
  reg  [       IdxW-1:0] excl_first_reg;
  reg  [       IdxW-1:0] excl_end_reg;

  // bitmap end lines of the geometry
  reg  [   LineNumW-1:0] far_closed_end_reg;
  reg  [   LineNumW-1:0] far_open_end_reg;
  reg  [   LineNumW-1:0] frame_top_reg;
  reg  [   LineNumW-1:0] limit_end_reg;
  wire [         IdxW:0] cfg_far_first_bit = {4'b0, cfg_mgd_chunks[IdxW-1:3]};

  always @(posedge clk) begin
    cbmp_base_reg      <= cfg_cbmp_base;
    fbmp_base_reg      <= cfg_fbmp_base;
    mgd_chunks_reg     <= cfg_mgd_chunks;
    pool_limit_reg     <= cfg_pool_limit;
    far_frames_reg     <= cfg_far_frames;
    excl_first_reg     <= ax_first;
    excl_end_reg       <= ax_first + ax_count;
    far_closed_end_reg <= lines_of(cfg_far_first_bit);
    far_open_end_reg   <= lines_of(cfg_far_first_bit + {1'b0, cfg_far_frames});
    frame_top_reg      <= lines_of(cfg_far_first_bit);
    limit_end_reg      <= lines_of({1'b0, cfg_pool_limit});
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      excl_valid_reg <= 1'b0;
    end else begin
      excl_valid_reg <= ax_valid;
    end
  end

  // ----------------------------------------------------------------------------
  // Bounds
  // ----------------------------------------------------------------------------
  reg  [      IdxW-1:0] chunk_bound_reg;
  reg  [  LineNumW-1:0] bound_end_reg;
  reg                   chunk_bound_set_reg;
  reg                   frame_bound_set_reg;
  reg                   far_open_reg;
  reg  [           2:0] op_state_reg;

  wire [      IdxW-1:0] chunk_bound = chunk_bound_set_reg ? chunk_bound_reg : pool_limit_reg;
  reg  [      IdxW-1:0] frame_lo_reg;
  wire [      IdxW-1:0] frame_lo = frame_lo_reg;
  wire [      IdxW-1:0] frame_hi = {3'b000, mgd_chunks_reg[IdxW-1:3]};
  wire                  far_open = (FAR_EN != 0) && far_open_reg;
  wire [      IdxW-1:0] far_hi = far_open ? far_frames_reg : {IdxW{1'b0}};
  wire [        IdxW:0] far_first_bit = {4'b0, mgd_chunks_reg[IdxW-1:3]};

  wire [Pools*IdxW-1:0] range_lo = {{IdxW{1'b0}}, frame_lo, {IdxW{1'b0}}};
  wire [Pools*IdxW-1:0] range_hi = {far_hi, frame_hi, chunk_bound};

  // lowest frame wholly above a chunk limit
  function automatic [IdxW-1:0] first_frame(input [IdxW-1:0] limit);
    begin
      first_frame = {3'b000, limit[IdxW-1:3]} + {{(IdxW - 1) {1'b0}}, |limit[2:0]};
    end
  endfunction

  // bitmap line of a bitmap bit
  function automatic [LineNumW-1:0] line_of(input [IdxW:0] bit_index);
    begin
      line_of = bit_index[IdxW:BitsW];
    end
  endfunction

  // lines that hold the first count bits
  function automatic [LineNumW-1:0] lines_of(input [IdxW:0] count);
    begin
      lines_of = line_of(count + LineLast);
    end
  endfunction

  function automatic in_pool(input [PoolW-1:0] pool, input [IdxW-1:0] index);
    begin
      case (pool)
        PoolChunk:
        in_pool = (index < chunk_bound) &&
            !(excl_valid_reg && index >= excl_first_reg && index < excl_end_reg);
        PoolFrame: in_pool = (index >= frame_lo) && (index < frame_hi);
        PoolFar: in_pool = far_open && (index < far_frames_reg);
        default: in_pool = 1'b0;
      endcase
    end
  endfunction

  // an index that has a bit in its bitmap
  function automatic in_bitmap(input [PoolW-1:0] pool, input [IdxW-1:0] index);
    begin
      case (pool)
        PoolChunk: in_bitmap = index < mgd_chunks_reg;
        PoolFrame: in_bitmap = index < frame_hi;
        PoolFar:   in_bitmap = (FAR_EN != 0) && (index < far_frames_reg);
        default:   in_bitmap = 1'b0;
      endcase
    end
  endfunction

  // ----------------------------------------------------------------------------
  // Free caches
  // ----------------------------------------------------------------------------
  wire [       Pools-1:0] cache_push;
  wire [  Pools*IdxW-1:0] cache_push_index;
  wire [       Pools-1:0] cache_pop;
  wire [  Pools*IdxW-1:0] cache_head;
  wire [       Pools-1:0] cache_empty;
  wire [       Pools-1:0] cache_full;
  wire [Pools*CountW-1:0] cache_counts;
  wire [      CountW-1:0] cache_count      [0:Pools-1];
  wire [       Pools-1:0] head_ok;

  genvar pool_index;
  generate
    for (pool_index = 0; pool_index < Pools; pool_index = pool_index + 1) begin : g_cache
      hic_fifo #(
          .WIDTH(IdxW),
          .DEPTH(CACHE_DEPTH)
      ) u_cache (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (cache_push[pool_index]),
          .push_data(cache_push_index[pool_index*IdxW+:IdxW]),
          .full     (cache_full[pool_index]),
          .pop      (cache_pop[pool_index]),
          .pop_data (cache_head[pool_index*IdxW+:IdxW]),
          .empty    (cache_empty[pool_index]),
          .count    (cache_counts[pool_index*CountW+:CountW])
      );

      assign cache_count[pool_index] = cache_counts[pool_index*CountW+:CountW];

      assign head_ok[pool_index] = !cache_empty[pool_index] && in_pool(
          pool_index[PoolW-1:0], cache_head[pool_index*IdxW+:IdxW]
      );
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Bitmap engine
  // ----------------------------------------------------------------------------
  wire                      fq_valid;
  wire                      fq_ready;
  wire [         FreeW-1:0] fq_head;
  wire [         Pools-1:0] rf_valid;
  wire [         Pools-1:0] rf_ready;
  wire [Pools*LineNumW-1:0] rf_line;
  wire [   Pools*TakeW-1:0] rf_limit;
  wire                      push_valid;
  wire [         PoolW-1:0] push_pool;
  wire [          IdxW-1:0] push_index;
  wire                      done_valid;
  wire [         PoolW-1:0] done_pool;
  wire [      LineNumW-1:0] done_line;
  wire                      done_more;
  wire                      count_valid;
  wire [         PoolW-1:0] count_pool;
  wire [           BitsW:0] count_free;
  wire                      cl_valid;
  wire                      cl_ready;
  reg                       clear_frame_reg;
  reg  [      LineNumW-1:0] clear_line_reg;
  wire [         Pools-1:0] refill_busy;
  wire                      free_busy;
  wire                      engine_idle;

  hic_alloc_engine #(
      .SLOTS    (SLOTS),
      .LINE_BITS(LINE_BITS),
      .MAX_TAKE (MAX_TAKE)
  ) u_engine (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_cbmp_base(cbmp_base_reg),
      .cfg_fbmp_base(fbmp_base_reg),
      .far_first    (far_first_bit),
      .range_lo     (range_lo),
      .range_hi     (range_hi),
      .excl_valid   (excl_valid_reg),
      .excl_lo      (excl_first_reg),
      .excl_hi      (excl_end_reg),
      .fq_valid     (fq_valid),
      .fq_ready     (fq_ready),
      .fq_pool      (fq_head[IdxW+:PoolW]),
      .fq_index     (fq_head[IdxW-1:0]),
      .rf_valid     (rf_valid),
      .rf_ready     (rf_ready),
      .rf_line      (rf_line),
      .rf_limit     (rf_limit),
      .push_valid   (push_valid),
      .push_pool    (push_pool),
      .push_index   (push_index),
      .done_valid   (done_valid),
      .done_pool    (done_pool),
      .done_line    (done_line),
      .done_more    (done_more),
      .count_valid  (count_valid),
      .count_pool   (count_pool),
      .count_free   (count_free),
      .cl_valid     (cl_valid),
      .cl_ready     (cl_ready),
      .cl_frame     (clear_frame_reg),
      .cl_line      (clear_line_reg),
      .refill_busy  (refill_busy),
      .free_busy    (free_busy),
      .idle         (engine_idle),
      .mr_valid     (mr_valid),
      .mr_ready     (mr_ready),
      .mr_addr      (mr_addr),
      .mr_src       (mr_src),
      .mw_valid     (mw_valid),
      .mw_ready     (mw_ready),
      .mw_addr      (mw_addr),
      .mw_src       (mw_src),
      .mw_data      (mw_data),
      .mw_strb      (mw_strb),
      .mrr_valid    (mrr_valid),
      .mrr_src      (mrr_src),
      .mrr_data     (mrr_data),
      .mrr_resp     (mrr_resp),
      .mbr_valid    (mbr_valid),
      .mbr_src      (mbr_src),
      .mbr_resp     (mbr_resp)
  );

  // ----------------------------------------------------------------------------
  // Operation control
  // ----------------------------------------------------------------------------
  reg [Pools-1:0] sweep_pending_reg;
  reg [Pools-1:0] sweep_active_reg;
  reg flush_mode_reg;
  reg discard_mode_reg;

  // frame count scan
  reg enable_reg;
  reg count_known_reg;
  reg scan_active_reg;
  reg scan_more_reg;
  reg rescan_reg;
  reg [LineNumW-1:0] scan_line_reg;
  wire scan_wanted = (rescan_reg || (enable_reg && !count_known_reg)) && !scan_active_reg;
  wire count_hold = scan_wanted || scan_active_reg;

  wire op_idle = (op_state_reg == OpIdle);
  wire             op_clear = (op_state_reg == OpClearSweep) || (op_state_reg == OpClearWrite) ||
      (op_state_reg == OpClearSettle);
  wire op_flush = flush_mode_reg;
  wire al_start = op_idle && !count_hold && (al_op == AlFlush || al_op == AlClear);
  wire bound_move = ab_valid && ab_ready;

  assign ab_ready = op_idle && !count_hold && (al_op == 2'd0);
  assign al_busy  = !op_idle || count_hold;

  // ----------------------------------------------------------------------------
  // Free queue
  // ----------------------------------------------------------------------------
  // Indices leaving a cache and frees that miss the cache wait here for the
  // engine to clear their bitmap bits.
  reg  [               Pools-1:0] reject_want;
  wire [               Pools-1:0] reject_go;
  wire                            fq_full;
  wire                            fq_empty;
  wire [$clog2(FREE_DEPTH+1)-1:0] fq_count;
  reg  [               PoolW-1:0] fq_push_pool;
  reg  [                IdxW-1:0] fq_push_index;
  wire                            fq_push;
  wire                            fq_pop;

  wire [               Pools-1:0] reject_prefix;

  hic_prefix_or #(
      .N(Pools)
  ) u_reject_prefix (
      .in (reject_want),
      .out(reject_prefix)
  );

  assign reject_go = (reject_prefix & ~(reject_prefix << 1)) & {Pools{!fq_full}};

  // free routing
  wire af_bitmap = in_bitmap(af_pool, af_index);
  wire af_inside = in_pool(af_pool, af_index);
  wire [1:0] af_slot = (af_pool == PoolFar) ? 2'd2 : (af_pool == PoolFrame) ? 2'd1 : 2'd0;
  reg [TakeW-1:0] reserved_reg[0:Pools-1];
  wire [CountW:0] af_fill = {1'b0, cache_count[af_slot]} +
      {{(CountW + 1 - TakeW) {1'b0}}, reserved_reg[af_slot]};
  wire af_cache = af_inside && (af_fill < Usable[CountW:0]) && !cache_full[af_slot] && !(push_valid && push_pool == af_pool) &&
      !sweep_pending_reg[af_slot] && !op_clear && !op_flush;
  wire af_drop = !af_bitmap;
  wire af_queue = !af_drop && !af_cache && !fq_full && !(|reject_want);

  assign af_ready = !op_clear && (af_drop || af_cache || af_queue);

  wire af_take = af_valid && af_ready;

  always @(*) begin
    fq_push_pool  = af_pool;
    fq_push_index = af_index;
    if (reject_go[Chunk]) begin
      fq_push_pool  = PoolChunk;
      fq_push_index = cache_head[Chunk*IdxW+:IdxW];
    end else if (reject_go[Frame]) begin
      fq_push_pool  = PoolFrame;
      fq_push_index = cache_head[Frame*IdxW+:IdxW];
    end else if (reject_go[Far]) begin
      fq_push_pool  = PoolFar;
      fq_push_index = cache_head[Far*IdxW+:IdxW];
    end
  end

  assign fq_push = (|reject_go) || (af_take && !af_drop && !af_cache);

  hic_fifo #(
      .WIDTH(FreeW),
      .DEPTH(FREE_DEPTH)
  ) u_free_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fq_push),
      .push_data({fq_push_pool, fq_push_index}),
      .full     (fq_full),
      .pop      (fq_pop),
      .pop_data (fq_head),
      .empty    (fq_empty),
      .count    (fq_count)
  );

  // An INIT clear drops queued frees, because every bit is about to be cleared.
  assign fq_valid = !fq_empty && !discard_mode_reg && !scan_active_reg;
  assign fq_pop   = (fq_valid && fq_ready) || (discard_mode_reg && !fq_empty);

  // ----------------------------------------------------------------------------
  // Requests
  // ----------------------------------------------------------------------------
  reg req_valid_reg;
  reg [PoolW-1:0] req_pool_reg;
  reg req_walker_reg;
  reg ar_valid_reg;
  reg [PoolW-1:0] ar_pool_reg;
  reg ar_ok_reg;
  reg [IdxW-1:0] ar_index_reg;
  reg [IdxW-1:0] frame_free_reg;
  wire [Pools-1:0] exhausted;

  wire [1:0] req_slot = (req_pool_reg == PoolFar) ? 2'd2 : (req_pool_reg == PoolFrame) ? 2'd1 :
      2'd0;
  wire req_known = (req_pool_reg == PoolChunk) || (req_pool_reg == PoolFrame) ||
      (req_pool_reg == PoolFar && FAR_EN != 0);
  wire walker_frame = (req_pool_reg == PoolFrame) && req_walker_reg;
  wire reserve_refuse = walker_frame && !count_hold && (al_frames <= al_reserve);
  wire req_give = req_known && !reserve_refuse && head_ok[req_slot] &&
      !sweep_pending_reg[req_slot] && !(req_slot == 2'd1 && fd_pop) && !(walker_frame && count_hold);
  wire req_empty = req_known && cache_empty[req_slot] && exhausted[req_slot] &&
      !refill_busy[req_slot] && !rf_ready[req_slot] && !sweep_pending_reg[req_slot];
  wire req_answer = req_valid_reg && (!req_known || reserve_refuse || req_give || req_empty);

  // A request is taken only into an empty request register, which keeps the
  // answer checks off aq_ready. A new request is taken every second cycle.
  assign aq_ready = !op_clear && !op_flush && !req_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
      ar_valid_reg  <= 1'b0;
    end else begin
      if (aq_ready) begin
        req_valid_reg <= aq_valid;
      end else if (req_answer) begin
        req_valid_reg <= 1'b0;
      end
      ar_valid_reg <= req_answer;
    end
  end

  always @(posedge clk) begin
    if (aq_valid && aq_ready) begin
      req_pool_reg   <= aq_pool;
      req_walker_reg <= aq_walker;
    end
    if (req_answer) begin
      ar_pool_reg  <= req_pool_reg;
      ar_ok_reg    <= req_give;
      ar_index_reg <= req_give ? cache_head[req_slot*IdxW+:IdxW] : {IdxW{1'b0}};
    end
  end

  assign ar_valid = ar_valid_reg;
  assign ar_pool  = ar_pool_reg;
  assign ar_ok    = ar_ok_reg;
  assign ar_index = ar_index_reg;

  // demand head
  // The head is offered from registers to keep the cache read and the pool
  // compare off the start decision of hic_lock. An offer is registered only
  // in a cycle in which the head stays and its bounds hold, so it still names
  // the head when it is taken, and after a take the next head is offered one
  // cycle later.
  reg fd_valid_reg;
  reg [IdxW-1:0] fd_frame_reg;

  wire frame_bounds_hold = (frame_bound_set_reg || (cfg_pool_limit == pool_limit_reg)) &&
      (cfg_mgd_chunks == mgd_chunks_reg) && !bound_move && !al_start;
  wire frame_head_moves = (req_valid_reg && (req_slot == 2'd1)) || reject_go[Frame];
  wire fd_offer = head_ok[Frame] && !sweep_pending_reg[Frame] && !op_clear && !op_flush &&
      frame_bounds_hold && !frame_head_moves;

  always @(posedge clk) begin
    if (!rst_n) begin
      fd_valid_reg <= 1'b0;
    end else begin
      fd_valid_reg <= fd_offer && !fd_pop;
    end
  end

  always @(posedge clk) begin
    fd_frame_reg <= cache_head[Frame*IdxW+:IdxW];
  end

  assign fd_valid = fd_valid_reg;
  assign fd_frame = fd_frame_reg;

  // The pool holds a free frame, or the count scan has not ended yet. It is
  // registered to keep the count adder off the dispatch decision.
  reg  fd_free_reg;
  wire fd_free_next = count_hold || (al_frames != {IdxW{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      fd_free_reg <= 1'b0;
    end else begin
      fd_free_reg <= fd_free_next;
    end
  end

  assign fd_free = fd_free_reg;

  wire fd_take = fd_valid && fd_pop;

  // ----------------------------------------------------------------------------
  // Sweeps
  // ----------------------------------------------------------------------------
  // A bound move walks its cache once: indices still inside go round to the
  // tail and the others return to the bitmap. A flush returns every entry and
  // an INIT clear drops them.
  reg [CountW-1:0] sweep_left_reg[0:Pools-1];
  wire [Pools-1:0] sweep_start;
  wire [Pools-1:0] sweep_step;
  wire [Pools-1:0] recirculate;
  wire [Pools-1:0] discard;

  generate
    for (pool_index = 0; pool_index < Pools; pool_index = pool_index + 1) begin : g_sweep
      wire left = (sweep_left_reg[pool_index] != 0);
      wire active = sweep_active_reg[pool_index];
      wire keep = head_ok[pool_index] && !flush_mode_reg && !discard_mode_reg;

      assign sweep_start[pool_index] = sweep_pending_reg[pool_index] && !active &&
          !refill_busy[pool_index] && !rf_ready[pool_index];
      assign recirculate[pool_index] = active && left && keep;
      assign discard[pool_index] = active && left && discard_mode_reg;

      always @(*) begin
        reject_want[pool_index] = !cache_empty[pool_index] && !discard_mode_reg &&
            (active ? (left && !keep) : (!head_ok[pool_index] && !sweep_pending_reg[pool_index]));
      end

      assign sweep_step[pool_index] = recirculate[pool_index] || discard[pool_index] ||
          (active && reject_go[pool_index]);
    end
  endgenerate

  integer sweep_pool;
  integer hint_pool;
  integer reserve_pool;
  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_pending_reg <= {Pools{1'b0}};
      sweep_active_reg  <= {Pools{1'b0}};
      for (sweep_pool = 0; sweep_pool < Pools; sweep_pool = sweep_pool + 1) begin
        sweep_left_reg[sweep_pool] <= {CountW{1'b0}};
      end
    end else begin
      for (sweep_pool = 0; sweep_pool < Pools; sweep_pool = sweep_pool + 1) begin
        if (sweep_start[sweep_pool]) begin
          sweep_active_reg[sweep_pool] <= 1'b1;
          sweep_left_reg[sweep_pool]   <= cache_count[sweep_pool];
        end else if (sweep_active_reg[sweep_pool]) begin
          if (sweep_left_reg[sweep_pool] == 0) begin
            sweep_active_reg[sweep_pool]  <= 1'b0;
            sweep_pending_reg[sweep_pool] <= 1'b0;
          end else if (sweep_step[sweep_pool]) begin
            sweep_left_reg[sweep_pool] <= sweep_left_reg[sweep_pool] - 1'b1;
          end
        end
      end
      if (bound_move) begin
        sweep_pending_reg[ab_pool] <= 1'b1;
      end
      if (al_start) begin
        sweep_pending_reg <= {Pools{1'b1}};
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Cache pushes and pops
  // ----------------------------------------------------------------------------
  generate
    for (pool_index = 0; pool_index < Pools; pool_index = pool_index + 1) begin : g_port
      wire engine_push = push_valid && (push_pool == pool_index[PoolW-1:0]);
      wire free_push = af_take && af_cache && (af_pool == pool_index[PoolW-1:0]);
      wire give = req_valid_reg && req_give && (req_slot == pool_index[1:0]);

      assign cache_push[pool_index] = engine_push || free_push || recirculate[pool_index];
      assign cache_push_index[pool_index*IdxW+:IdxW] = recirculate[pool_index] ?
          cache_head[pool_index*IdxW+:IdxW] : engine_push ? push_index : af_index;
      assign cache_pop[pool_index] = give || recirculate[pool_index] || discard[pool_index] ||
          reject_go[pool_index] || ((pool_index == Frame) && fd_take);
    end
  endgenerate

  // ----------------------------------------------------------------------------
  // Refills
  // ----------------------------------------------------------------------------
  // The hint of a pool is the line where its next refill reads: the lowest
  // line that may hold a free chunk or far frame, and one above the highest
  // line that may hold a free frame.
  reg [LineNumW-1:0] hint_reg[0:Pools-1];
  reg [Pools-1:0] hint_known_reg;
  reg [LineNumW-1:0] excl_first_line_reg;
  reg excl_was_reg;

  wire [LineNumW-1:0] far_first_line = line_of(far_first_bit);
  wire [LineNumW-1:0] far_end_line = far_open ? far_open_end_reg : far_closed_end_reg;
  wire [LineNumW-1:0] chunk_end_line = chunk_bound_set_reg ? bound_end_reg : limit_end_reg;
  wire [LineNumW-1:0] frame_top = frame_top_reg;
  wire [LineNumW-1:0] frame_first_line = line_of({1'b0, frame_lo});

  wire [LineNumW-1:0] hint_chunk = hint_known_reg[Chunk] ? hint_reg[Chunk] : {LineNumW{1'b0}};
  wire [LineNumW-1:0] hint_frame = hint_known_reg[Frame] ? hint_reg[Frame] : frame_top;
  wire [LineNumW-1:0] hint_far = hint_known_reg[Far] ? hint_reg[Far] : far_first_line;

  assign exhausted[Chunk] = hint_chunk >= chunk_end_line;
  assign exhausted[Frame] = (hint_frame <= frame_first_line) || (frame_lo >= frame_hi);
  assign exhausted[Far]   = !far_open || (hint_far >= far_end_line);

  // Refills wait after a flush or an INIT clear until the next request or
  // free, so a flush on an idle allocator leaves the bitmaps exact. After
  // reset they start when the block is enabled, because software may load
  // the bitmaps until then and the first demand promote needs a frame at
  // hand.
  reg  armed_reg;
  wire refill_allowed = !op_clear && !op_flush && (armed_reg || req_valid_reg);
  wire enable_rise = cfg_enable && !enable_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      armed_reg  <= 1'b0;
      enable_reg <= 1'b0;
    end else begin
      enable_reg <= cfg_enable;
      if (al_start) begin
        armed_reg <= 1'b0;
      end else if ((aq_valid && aq_ready) || (af_valid && af_ready) || fd_want || enable_rise) begin
        armed_reg <= 1'b1;
      end
    end
  end

  generate
    for (pool_index = 0; pool_index < Pools; pool_index = pool_index + 1) begin : g_refill
      if (pool_index == Frame) begin : g_frame
        assign rf_valid[pool_index] = scan_active_reg ? scan_more_reg :
            (refill_allowed && !count_hold && !exhausted[pool_index] && !refill_busy[pool_index] &&
            !sweep_pending_reg[pool_index] && (cache_count[pool_index] <= RefillLevel[CountW-1:0]));
        assign rf_limit[pool_index*TakeW+:TakeW] = scan_active_reg ? {TakeW{1'b0}} :
            MAX_TAKE[TakeW-1:0];
      end else begin : g_other
        assign rf_valid[pool_index] = refill_allowed && !exhausted[pool_index] &&
            !refill_busy[pool_index] && !sweep_pending_reg[pool_index] &&
            (cache_count[pool_index] <= RefillLevel[CountW-1:0]);
        assign rf_limit[pool_index*TakeW+:TakeW] = MAX_TAKE[TakeW-1:0];
      end
    end
  endgenerate

  assign rf_line = {hint_far, scan_active_reg ? scan_line_reg : hint_frame - 1'b1, hint_chunk};

  // line of a queued free in its bitmap
  wire [PoolW-1:0] free_pool = fq_head[IdxW+:PoolW];
  wire [IdxW:0] free_bit = (free_pool == PoolFar) ? far_first_bit + {1'b0, fq_head[IdxW-1:0]} :
      {1'b0, fq_head[IdxW-1:0]};
  wire [LineNumW-1:0] free_line = line_of(free_bit);
  wire free_issue_now = fq_valid && fq_ready;

  // A cleared bit moves the hint one cycle after its clear is issued, which
  // only delays a refill, because the clear holds its line until written.
  // A chunk inside the exclusion leaves the hint alone, because no refill can
  // take it and a stream of such frees would keep the scan from ever ending
  // empty. The end of the exclusion moves the hint back to its first line.
  reg free_issue;
  reg [PoolW-1:0] free_pool_reg;
  reg [LineNumW-1:0] free_line_reg;
  reg free_excluded_reg;
  wire free_excluded = excl_valid_reg && (fq_head[IdxW-1:0] >= excl_first_reg) &&
      (fq_head[IdxW-1:0] < excl_end_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      free_issue <= 1'b0;
    end else begin
      free_issue <= free_issue_now;
    end
  end

  always @(posedge clk) begin
    free_pool_reg     <= free_pool;
    free_line_reg     <= free_line;
    free_excluded_reg <= free_excluded;
  end

  // bound moves that open space
  wire [IdxW-1:0] new_frame_lo = first_frame(ab_bound);
  wire chunk_grows = bound_move && (ab_pool == PoolChunk) && (ab_bound > chunk_bound);
  wire frame_grows = bound_move && (ab_pool == PoolFrame) && (new_frame_lo < frame_lo);
  wire frame_shrinks = bound_move && (ab_pool == PoolFrame) && (new_frame_lo > frame_lo);
  wire far_opens = bound_move && (ab_pool == PoolFar) && (ab_bound != 0);
  wire [LineNumW-1:0] old_frame_top = line_of({1'b0, frame_lo} - 1'b1);
  wire [LineNumW-1:0] old_chunk_end = line_of({1'b0, chunk_bound});
  wire excl_ends = excl_was_reg && !excl_valid_reg;

  reg [LineNumW-1:0] hint_next[0:Pools-1];
  reg [Pools-1:0] hint_write;

  always @(*) begin
    hint_next[Chunk] = hint_chunk;
    hint_next[Frame] = hint_frame;
    hint_next[Far] = hint_far;
    hint_write = {Pools{1'b0}};

    // a refill that left its line without free bits moves past it
    if (done_valid && !done_more) begin
      if (done_pool == PoolChunk && hint_chunk == done_line) begin
        hint_next[Chunk]  = done_line + 1'b1;
        hint_write[Chunk] = 1'b1;
      end
      if (done_pool == PoolFrame && hint_frame == done_line + 1'b1) begin
        hint_next[Frame]  = done_line;
        hint_write[Frame] = 1'b1;
      end
      if (done_pool == PoolFar && hint_far == done_line) begin
        hint_next[Far]  = done_line + 1'b1;
        hint_write[Far] = 1'b1;
      end
    end

    // a cleared bit may sit behind the hint
    if (free_issue) begin
      if (free_pool_reg == PoolChunk && !free_excluded_reg && free_line_reg < hint_next[Chunk]) begin
        hint_next[Chunk]  = free_line_reg;
        hint_write[Chunk] = 1'b1;
      end
      if (free_pool_reg == PoolFrame && free_line_reg >= hint_next[Frame]) begin
        hint_next[Frame]  = free_line_reg + 1'b1;
        hint_write[Frame] = 1'b1;
      end
      if (free_pool_reg == PoolFar && free_line_reg < hint_next[Far]) begin
        hint_next[Far]  = free_line_reg;
        hint_write[Far] = 1'b1;
      end
    end

    if (chunk_grows && old_chunk_end < hint_next[Chunk]) begin
      hint_next[Chunk]  = old_chunk_end;
      hint_write[Chunk] = 1'b1;
    end
    if (excl_ends && excl_first_line_reg < hint_next[Chunk]) begin
      hint_next[Chunk]  = excl_first_line_reg;
      hint_write[Chunk] = 1'b1;
    end
    if (frame_grows && old_frame_top >= hint_next[Frame]) begin
      hint_next[Frame]  = old_frame_top + 1'b1;
      hint_write[Frame] = 1'b1;
    end
    if (far_opens) begin
      hint_next[Far]  = far_first_line;
      hint_write[Far] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      hint_known_reg <= {Pools{1'b0}};
      excl_was_reg   <= 1'b0;
    end else begin
      excl_was_reg <= excl_valid_reg;
      if (op_state_reg == OpClearSettle && engine_idle) begin
        hint_known_reg <= {Pools{1'b0}};
      end else begin
        hint_known_reg <= hint_known_reg | hint_write;
      end
    end
  end

  always @(posedge clk) begin
    for (hint_pool = 0; hint_pool < Pools; hint_pool = hint_pool + 1) begin
      if (hint_write[hint_pool]) begin
        hint_reg[hint_pool] <= hint_next[hint_pool];
      end
    end
    if (excl_valid_reg) begin
      excl_first_line_reg <= line_of({1'b0, excl_first_reg});
    end
  end

  // room promised to refills in flight
  always @(posedge clk) begin
    if (!rst_n) begin
      for (reserve_pool = 0; reserve_pool < Pools; reserve_pool = reserve_pool + 1) begin
        reserved_reg[reserve_pool] <= {TakeW{1'b0}};
      end
    end else begin
      for (reserve_pool = 0; reserve_pool < Pools; reserve_pool = reserve_pool + 1) begin
        if (rf_ready[reserve_pool]) begin
          reserved_reg[reserve_pool] <= rf_limit[reserve_pool*TakeW+:TakeW];
        end else if (done_valid && done_pool == reserve_pool[PoolW-1:0]) begin
          reserved_reg[reserve_pool] <= {TakeW{1'b0}};
        end else if (push_valid && push_pool == reserve_pool[PoolW-1:0] && reserved_reg[reserve_pool] != 0) begin
          reserved_reg[reserve_pool] <= reserved_reg[reserve_pool] - 1'b1;
        end
      end
    end
  end

  // ----------------------------------------------------------------------------
  // Bound registers
  // ----------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      chunk_bound_set_reg <= 1'b0;
      frame_bound_set_reg <= 1'b0;
      far_open_reg        <= 1'b0;
    end else if (bound_move) begin
      case (ab_pool)
        PoolChunk: chunk_bound_set_reg <= 1'b1;
        PoolFrame: frame_bound_set_reg <= 1'b1;
        PoolFar:   far_open_reg <= (ab_bound != 0);
        default:   far_open_reg <= far_open_reg;
      endcase
    end
  end

  // The lowest frame of the frame pool is kept with its bound. Until a bound
  // is set it follows the limit input directly, so it is right from the
  // first cycle after a one-cycle reset.
  always @(posedge clk) begin
    if (bound_move && ab_pool == PoolChunk) begin
      chunk_bound_reg <= ab_bound;
      bound_end_reg   <= lines_of({1'b0, ab_bound});
    end
    if (bound_move && ab_pool == PoolFrame) begin
      frame_lo_reg <= new_frame_lo;
    end else if (!rst_n || !frame_bound_set_reg) begin
      frame_lo_reg <= first_frame(cfg_pool_limit);
    end
  end

  // ----------------------------------------------------------------------------
  // Operation sequence
  // ----------------------------------------------------------------------------
  wire [LineNumW-1:0] chunk_lines = lines_of({1'b0, mgd_chunks_reg});
  wire [LineNumW-1:0] frame_lines = lines_of(
      far_first_bit + ((FAR_EN != 0) ? {1'b0, far_frames_reg} : {(IdxW + 1) {1'b0}})
  );
  wire [LineNumW-1:0] clear_lines = clear_frame_reg ? frame_lines : chunk_lines;
  wire clear_last = (clear_line_reg + 1'b1 >= clear_lines);

  assign cl_valid = (op_state_reg == OpClearWrite) && (clear_line_reg < clear_lines);

  always @(posedge clk) begin
    if (!rst_n) begin
      op_state_reg     <= OpIdle;
      flush_mode_reg   <= 1'b0;
      discard_mode_reg <= 1'b0;
      clear_frame_reg  <= 1'b0;
      clear_line_reg   <= {LineNumW{1'b0}};
    end else begin
      case (op_state_reg)
        OpIdle: begin
          if (al_start) begin
            op_state_reg     <= (al_op == AlClear) ? OpClearSweep : OpSweep;
            flush_mode_reg   <= (al_op == AlFlush);
            discard_mode_reg <= (al_op == AlClear);
          end else if (bound_move) begin
            op_state_reg <= OpSweep;
          end
        end
        OpSweep: begin
          if (!(|sweep_pending_reg)) begin
            op_state_reg <= OpSettle;
          end
        end
        OpSettle: begin
          if (fq_count == 0 && !free_busy) begin
            op_state_reg   <= OpIdle;
            flush_mode_reg <= 1'b0;
          end
        end
        OpClearSweep: begin
          if (!(|sweep_pending_reg) && fq_empty && engine_idle) begin
            op_state_reg    <= OpClearWrite;
            clear_frame_reg <= 1'b0;
            clear_line_reg  <= {LineNumW{1'b0}};
          end
        end
        OpClearWrite: begin
          if (!cl_valid || (cl_ready && clear_last)) begin
            clear_line_reg <= {LineNumW{1'b0}};
            if (clear_frame_reg) begin
              op_state_reg <= OpClearSettle;
            end else begin
              clear_frame_reg <= 1'b1;
            end
          end else if (cl_ready) begin
            clear_line_reg <= clear_line_reg + 1'b1;
          end
        end
        default: begin
          if (engine_idle) begin
            op_state_reg     <= OpIdle;
            discard_mode_reg <= 1'b0;
          end
        end
      endcase
    end
  end

  // ----------------------------------------------------------------------------
  // Free frame count
  // ----------------------------------------------------------------------------
  // The count is exact from an INIT clear or a count scan on. A frame pool
  // that shrinks is counted again by a scan, because the free frames of the
  // fenced lines are not known without reading their bitmap bits.
  wire [IdxW-1:0] frame_pool_size = (frame_hi > frame_lo) ? frame_hi - frame_lo : {IdxW{1'b0}};
  // A frame returned to the bitmap is counted one cycle late, which keeps the
  // free input off this path and errs toward refusing a walker frame.
  reg frame_freed;

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_freed <= 1'b0;
    end else begin
      frame_freed <= fq_push && (fq_push_pool == PoolFrame) && in_pool(PoolFrame, fq_push_index);
    end
  end

  // A frame taken by a refill is known late in the cycle, after the index
  // add and bound checks of the engine. The count is therefore formed for
  // both cases, and the take only selects one of the two sums.
  wire frame_taken = push_valid && (push_pool == PoolFrame);
  wire [IdxW-1:0] frame_free_up = frame_free_reg + 1'b1;
  wire [IdxW-1:0] frame_free_down = (frame_free_reg != 0) ? frame_free_reg - 1'b1 : frame_free_reg;
  wire [IdxW-1:0] frame_free_kept = frame_freed ? frame_free_up : frame_free_reg;
  wire [IdxW-1:0] frame_free_taken = frame_freed ? frame_free_reg : frame_free_down;

  // Count scan
  // When the block is enabled with bitmaps that no INIT clear wrote, and
  // after every bound move that shrinks the frame pool, every line of the
  // frame pool is read once by a refill that takes no frame, and
  // the count is the sum of the free bits in the pool. The scan starts with
  // no frame refill or bit clear in flight and holds both until it ends, so a
  // queued free is counted on its queue entry and never also by the scan.
  // Frames in the free cache have their bits set and are not counted.
  localparam integer WaitW = $clog2(SLOTS + 1) + 1;
  reg [WaitW-1:0] scan_wait_reg;

  wire scan_start = scan_wanted && op_idle && !refill_busy[Frame] && fq_empty && !free_busy &&
      !frame_freed;
  wire scan_issue = scan_active_reg && rf_ready[Frame];
  wire scan_counted = scan_active_reg && count_valid && (count_pool == PoolFrame);
  wire scan_end = scan_active_reg && !scan_more_reg && (scan_wait_reg == 0);

  always @(posedge clk) begin
    if (!rst_n) begin
      count_known_reg <= 1'b0;
      scan_active_reg <= 1'b0;
      scan_more_reg   <= 1'b0;
      rescan_reg      <= 1'b0;
      scan_wait_reg   <= {WaitW{1'b0}};
    end else begin
      if (scan_start) begin
        rescan_reg <= 1'b0;
      end else if (frame_shrinks) begin
        rescan_reg <= 1'b1;
      end
      if ((op_state_reg == OpClearSettle && engine_idle) || scan_end) begin
        count_known_reg <= 1'b1;
      end
      if (scan_start) begin
        scan_active_reg <= 1'b1;
        scan_more_reg   <= (frame_lo < frame_hi);
      end else if (scan_end) begin
        scan_active_reg <= 1'b0;
      end else if (scan_issue && scan_line_reg == frame_first_line) begin
        scan_more_reg <= 1'b0;
      end
      if (scan_issue && !scan_counted) begin
        scan_wait_reg <= scan_wait_reg + 1'b1;
      end else if (scan_counted && !scan_issue) begin
        scan_wait_reg <= scan_wait_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (scan_start) begin
      scan_line_reg <= frame_top - 1'b1;
    end else if (scan_issue) begin
      scan_line_reg <= scan_line_reg - 1'b1;
    end
  end

  wire [IdxW-1:0] scan_free = scan_counted ?
      {{(IdxW - BitsW - 1) {1'b0}}, count_free} : {IdxW{1'b0}};

  // frames added to the count besides frees and takes
  wire [IdxW-1:0] frame_added = scan_active_reg ? scan_free :
      frame_grows ? frame_lo - new_frame_lo : {IdxW{1'b0}};
  wire [IdxW-1:0] frame_free_hold = frame_free_kept + frame_added;
  wire [IdxW-1:0] frame_free_less = frame_free_taken + frame_added;

  // The take selects the sums with an AND-OR rather than a mux, so that
  // synthesis does not share one adder behind a mux on its operands.
  wire [IdxW-1:0] frame_free_next = ({IdxW{frame_taken}} & frame_free_less) |
      ({IdxW{!frame_taken}} & frame_free_hold);

  always @(posedge clk) begin
    if (!rst_n) begin
      frame_free_reg <= {IdxW{1'b0}};
    end else if (op_state_reg == OpClearSettle && engine_idle) begin
      frame_free_reg <= frame_pool_size;
    end else if (scan_start) begin
      frame_free_reg <= {IdxW{1'b0}};
    end else begin
      frame_free_reg <= frame_free_next;
    end
  end

  assign al_frames = frame_free_reg + {{(IdxW - CountW) {1'b0}}, cache_count[Frame]};

endmodule
