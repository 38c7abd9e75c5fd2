// ============================================================================
// hic_alloc_fv.sv : allocator proofs at small size
// ============================================================================

`include "hic_defs.vh"

// ----------------------------------------------------------------------------
// Small allocator with its bitmap memory
// ----------------------------------------------------------------------------
// Eight-bit bitmap lines, four-entry caches and two engine slots. The
// managed region holds 64 chunks (eight chunk lines) and 8 frames, and three
// far frames follow the frames in the second frame bitmap line. Bounds,
// exclusions, frees, demand pops and pool operations arrive at any time.
// Memory answers every read and write in the next cycle.
module hic_alloc_fv (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   aq_valid,
    input wire [`HIC_POOL_W-1:0] aq_pool,
    input wire                   aq_walker,
    input wire                   af_valid,
    input wire [`HIC_POOL_W-1:0] af_pool,
    input wire [            5:0] af_index,
    input wire                   ab_valid,
    input wire [`HIC_POOL_W-1:0] ab_pool,
    input wire [            6:0] ab_bound,
    input wire                   ax_valid,
    input wire [            5:0] ax_first,
    input wire [            5:0] ax_count,
    input wire [            1:0] al_op,
    input wire [            3:0] al_reserve,
    input wire                   fd_pop,
    input wire                   fd_want,
    input wire                   mr_ready,
    input wire                   mw_ready,
    input wire [            6:0] pool_limit
);

  localparam integer IdxW = `HIC_IDX_W;
  localparam integer LineBits = 8;
  localparam integer Chunks = 64;
  localparam integer Frames = Chunks / 8;
  localparam integer FarFrames = 3;
  localparam integer ChunkLines = Chunks / LineBits;
  localparam integer Bound = 48;

  // environment reset for the first cycle
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  always @(*) begin
    if (!started) assume (!rst_n);
  end

  // the programmed limit stays put
  reg [6:0] limit_seen;
  always @(posedge clk) limit_seen <= pool_limit;
  always @(*) begin
    assume (pool_limit <= Chunks);
    if (started) assume (pool_limit == limit_seen);
  end

  wire ar_valid;
  wire [`HIC_POOL_W-1:0] ar_pool;
  wire ar_ok;
  wire [IdxW-1:0] ar_index;
  wire aq_ready;
  wire af_ready;
  wire ab_ready;
  wire al_busy;
  wire [IdxW-1:0] al_frames;
  wire fd_valid;
  wire [IdxW-1:0] fd_frame;
  wire mr_valid;
  wire [`HIC_LINE_W-1:0] mr_addr;
  wire [`HIC_DSRC_W-1:0] mr_src;
  wire mw_valid;
  wire [`HIC_LINE_W-1:0] mw_addr;
  wire [`HIC_DSRC_W-1:0] mw_src;
  wire [`HIC_DATA_W-1:0] mw_data;
  wire [`HIC_STRB_W-1:0] mw_strb;
  reg mrr_valid;
  reg [`HIC_DSRC_W-1:0] mrr_src;
  reg [`HIC_DATA_W-1:0] mrr_data;
  reg mbr_valid;
  reg [`HIC_DSRC_W-1:0] mbr_src;

  hic_alloc #(
      .FAR_EN     (1),
      .CACHE_DEPTH(4),
      .FREE_DEPTH (2),
      .SLOTS      (2),
      .LINE_BITS  (LineBits),
      .MAX_TAKE   (2)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_enable    (1'b0),
      .cfg_cbmp_base (28'd0),
      .cfg_fbmp_base (28'd1),
      .cfg_mgd_chunks(28'd64),
      .cfg_pool_limit({21'd0, pool_limit}),
      .cfg_far_frames(28'd3),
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
      .af_index      ({22'd0, af_index}),
      .ab_valid      (ab_valid),
      .ab_ready      (ab_ready),
      .ab_pool       (ab_pool),
      .ab_bound      ({21'd0, ab_bound}),
      .ax_valid      (ax_valid),
      .ax_first      ({22'd0, ax_first}),
      .ax_count      ({22'd0, ax_count}),
      .al_op         (al_op),
      .al_busy       (al_busy),
      .al_frames     (al_frames),
      .al_reserve    ({24'd0, al_reserve}),
      .fd_valid      (fd_valid),
      .fd_frame      (fd_frame),
      .fd_pop        (fd_pop),
      .fd_want       (fd_want),
      .mr_valid      (mr_valid),
      .mr_ready      (mr_ready),
      .mr_addr       (mr_addr),
      .mr_src        (mr_src),
      .mw_valid      (mw_valid),
      .mw_ready      (mw_ready),
      .mw_addr       (mw_addr),
      .mw_src        (mw_src),
      .mw_data       (mw_data),
      .mw_strb       (mw_strb),
      .mrr_valid     (mrr_valid),
      .mrr_src       (mrr_src),
      .mrr_data      (mrr_data),
      .mrr_resp      (2'b00),
      .mbr_valid     (mbr_valid),
      .mbr_src       (mbr_src),
      .mbr_resp      (2'b00)
  );

  // ----------------------------------------------------------------------------
  // Bitmap memory
  // ----------------------------------------------------------------------------
  // Chunk lines sit at line addresses 0 to 7 and frame lines at 64 and 65.
  // The memory starts with any content, which is consistent with no owner.
  reg [LineBits-1:0] chunk_line[0:ChunkLines-1];
  reg [LineBits-1:0] frame_line[0:1];

  function automatic [LineBits-1:0] line_value(input [`HIC_LINE_W-1:0] addr);
    begin
      if (addr < ChunkLines) line_value = chunk_line[addr[2:0]];
      else line_value = frame_line[addr[0]];
    end
  endfunction

  always @(posedge clk) begin
    mrr_valid <= rst_n && mr_valid && mr_ready;
    mrr_src   <= mr_src;
    mrr_data  <= {{(`HIC_DATA_W - LineBits) {1'b0}}, line_value(mr_addr)};
    mbr_valid <= rst_n && mw_valid && mw_ready;
    mbr_src   <= mw_src;
    if (rst_n && mw_valid && mw_ready) begin
      if (mw_addr < ChunkLines) chunk_line[mw_addr[2:0]] <= mw_data[LineBits-1:0];
      else frame_line[mw_addr[0]] <= mw_data[LineBits-1:0];
    end
  end

  // every access stays inside the two bitmaps
  always @(*) begin
    if (rst_n && mr_valid) assert (mr_addr < ChunkLines || mr_addr == 64 || mr_addr == 65);
    if (rst_n && mw_valid) assert (mw_addr < ChunkLines || mw_addr == 64 || mw_addr == 65);
  end

  // ----------------------------------------------------------------------------
  // Owners
  // ----------------------------------------------------------------------------
  reg [Chunks-1:0] chunk_owned;
  reg [Frames-1:0] frame_owned;
  reg [FarFrames-1:0] far_owned;

  // a free names an index its caller owns
  always @(*) begin
    if (af_valid) begin
      assume (af_pool != 2'd3);
      if (af_pool == `HIC_POOL_CHUNK) assume (chunk_owned[af_index]);
      if (af_pool == `HIC_POOL_FRAME) assume (af_index < Frames && frame_owned[af_index[2:0]]);
      if (af_pool == `HIC_POOL_FAR) assume (af_index < FarFrames && far_owned[af_index[1:0]]);
    end
  end

  wire ar_take = ar_valid && ar_ok;
  wire fd_take = fd_valid && fd_pop;
  wire init_clear = (al_op == 2'd2) && !al_busy;

  always @(posedge clk) begin
    if (!rst_n || init_clear) begin
      chunk_owned <= {Chunks{1'b0}};
      frame_owned <= {Frames{1'b0}};
      far_owned   <= {FarFrames{1'b0}};
    end else begin
      if (ar_take && ar_pool == `HIC_POOL_CHUNK) chunk_owned[ar_index[5:0]] <= 1'b1;
      if (ar_take && ar_pool == `HIC_POOL_FRAME) frame_owned[ar_index[2:0]] <= 1'b1;
      if (ar_take && ar_pool == `HIC_POOL_FAR) far_owned[ar_index[1:0]] <= 1'b1;
      if (fd_take) frame_owned[fd_frame[2:0]] <= 1'b1;
      if (af_valid && af_ready && af_pool == `HIC_POOL_CHUNK) chunk_owned[af_index] <= 1'b0;
      if (af_valid && af_ready && af_pool == `HIC_POOL_FRAME) frame_owned[af_index[2:0]] <= 1'b0;
      if (af_valid && af_ready && af_pool == `HIC_POOL_FAR) far_owned[af_index[1:0]] <= 1'b0;
    end
  end

  // ----------------------------------------------------------------------------
  // Bounds
  // ----------------------------------------------------------------------------
  reg [6:0] chunk_bound;
  reg [6:0] frame_bound;
  reg chunk_set;
  reg frame_set;
  reg far_open;

  always @(*) begin
    if (ab_valid) begin
      assume (ab_bound <= Chunks);
      assume (ab_pool != 2'd3);
    end
  end

  always @(posedge clk) begin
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

  wire [6:0] chunk_limit = chunk_set ? chunk_bound : pool_limit;
  wire [6:0] frame_limit = frame_set ? frame_bound : pool_limit;

  // the bounds as they stood in the cycle an answer was decided, and the
  // exclusion one cycle before that, because the allocator registers it
  reg [6:0] chunk_limit_last;
  reg [6:0] frame_limit_last;
  reg far_open_last;
  reg ax_valid_seen;
  reg [5:0] ax_first_seen;
  reg [5:0] ax_count_seen;
  reg ax_valid_last;
  reg [5:0] ax_first_last;
  reg [5:0] ax_count_last;

  always @(posedge clk) begin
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

  wire [IdxW-1:0] excl_end_last = {22'd0, ax_first_last} + {22'd0, ax_count_last};
  wire ar_chunk_inside = (ar_index < {21'd0, chunk_limit_last}) && !(ax_valid_last &&
      ar_index >= {22'd0, ax_first_last} && ar_index < excl_end_last);
  wire ar_frame_inside = ({ar_index, 3'b000} >= {24'd0, frame_limit_last}) && (ar_index < Frames);
  wire ar_far_inside = far_open_last && (ar_index < FarFrames);
  wire fd_inside = ({fd_frame, 3'b000} >= {24'd0, frame_limit}) && (fd_frame < Frames);

  // ----------------------------------------------------------------------------
  // No index handed out twice, none outside its bound
  // ----------------------------------------------------------------------------
  always @(*) begin
    if (rst_n && ar_take) begin
      assert (ar_pool != 2'd3);
      if (ar_pool == `HIC_POOL_CHUNK) begin
        assert (ar_chunk_inside);
        assert (!chunk_owned[ar_index[5:0]]);
      end
      if (ar_pool == `HIC_POOL_FRAME) begin
        assert (ar_frame_inside);
        assert (!frame_owned[ar_index[2:0]]);
      end
      if (ar_pool == `HIC_POOL_FAR) begin
        assert (ar_far_inside);
        assert (!far_owned[ar_index[1:0]]);
      end
    end
    if (rst_n && fd_valid) begin
      assert (fd_inside);
      if (fd_pop) assert (!frame_owned[fd_frame[2:0]]);
      if (fd_pop && ar_take && ar_pool == `HIC_POOL_FRAME) assert (ar_index != fd_frame);
    end
  end

  // ----------------------------------------------------------------------------
  // Every request is answered within a bound
  // ----------------------------------------------------------------------------
  // The bound counts from the acceptance of a request to its answer, and
  // from a request that waits for acceptance to its acceptance. Pool
  // operations and bound moves delay answers, so the environment starts
  // them only while no request waits and lets ready through every other
  // cycle at least.
  reg [7:0] accept_wait;
  reg [7:0] answer_wait;
  reg pending;
  reg mr_stalled;
  reg mw_stalled;

  always @(posedge clk) begin
    mr_stalled <= rst_n && mr_valid && !mr_ready;
    mw_stalled <= rst_n && mw_valid && !mw_ready;
  end

  always @(*) begin
    if (mr_stalled) assume (mr_ready);
    if (mw_stalled) assume (mw_ready);
    if (pending || aq_valid) begin
      assume (al_op == 2'd0);
      assume (!ab_valid);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pending     <= 1'b0;
      accept_wait <= 8'd0;
      answer_wait <= 8'd0;
    end else begin
      if (aq_valid && aq_ready) pending <= 1'b1;
      else if (ar_valid) pending <= 1'b0;
      accept_wait <= (aq_valid && !aq_ready) ? accept_wait + 1'b1 : 8'd0;
      answer_wait <= (pending && !ar_valid) ? answer_wait + 1'b1 : 8'd0;
    end
  end

  // the request holds until it is taken
  reg aq_waiting;
  reg [`HIC_POOL_W-1:0] aq_pool_seen;
  always @(posedge clk) begin
    aq_waiting   <= rst_n && aq_valid && !aq_ready;
    aq_pool_seen <= aq_pool;
  end
  always @(*) begin
    if (aq_waiting) assume (aq_valid && aq_pool == aq_pool_seen);
  end

  always @(*) begin
    if (rst_n) begin
      assert (accept_wait <= Bound);
      assert (answer_wait <= Bound);
    end
  end

endmodule
