// ============================================================================
// hic_alloc_tb_top.sv : allocator unit testbench with bitmap DRAM model
// ============================================================================

`include "hic_defs.vh"

module hic_alloc_tb_top;

  localparam integer IdxW = `HIC_IDX_W;
  localparam integer LineBits = 512;
  localparam integer CacheDepth = 32;

  // geometry of every test
  localparam int MgdChunks = 16384;
  localparam int FarFrames = 700;
  localparam int StartLimit = 8192;
  localparam int CbmpBase = 'h100;
  localparam int FbmpBase = 'h200;
  localparam longint CbmpLine = longint'(CbmpBase) << 6;
  localparam longint FbmpLine = longint'(FbmpBase) << 6;
  localparam int ChunkLines = MgdChunks / LineBits;
  localparam int FrameBits = MgdChunks / 8 + FarFrames;
  localparam int FrameLines = (FrameBits + LineBits - 1) / LineBits;
  localparam int AnswerLimit = 20000;

  localparam int Chunk = 0;
  localparam int Frame = 1;
  localparam int Far = 2;

  // ----------------------------------------------------------------------------
  // Clock, reset and DUT
  // ----------------------------------------------------------------------------
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #500 clk = !clk;

  logic [`HIC_PAGE_W-1:0] cfg_cbmp_base = CbmpBase;
  logic [`HIC_PAGE_W-1:0] cfg_fbmp_base = FbmpBase;
  logic [IdxW-1:0] cfg_mgd_chunks = MgdChunks;
  logic [IdxW-1:0] cfg_pool_limit = StartLimit;
  logic [IdxW-1:0] cfg_far_frames = FarFrames;
  logic cfg_enable = 1'b0;

  logic aq_valid = 1'b0;
  logic aq_ready;
  logic [1:0] aq_pool = '0;
  logic aq_walker = 1'b0;
  logic ar_valid;
  logic [1:0] ar_pool;
  logic ar_ok;
  logic [IdxW-1:0] ar_index;
  logic af_valid = 1'b0;
  logic af_ready;
  logic [1:0] af_pool = '0;
  logic [IdxW-1:0] af_index = '0;
  logic ab_valid = 1'b0;
  logic ab_ready;
  logic [1:0] ab_pool = '0;
  logic [IdxW-1:0] ab_bound = '0;
  logic ax_valid = 1'b0;
  logic [IdxW-1:0] ax_first = '0;
  logic [IdxW-1:0] ax_count = '0;
  logic [1:0] al_op = 2'd0;
  logic al_busy;
  logic [IdxW-1:0] al_frames;
  logic [IdxW-1:0] al_reserve = '0;
  logic fd_valid;
  logic [IdxW-1:0] fd_frame;
  logic fd_pop;

  logic mr_valid;
  logic mr_ready;
  logic [`HIC_LINE_W-1:0] mr_addr;
  logic [`HIC_DSRC_W-1:0] mr_src;
  logic mw_valid;
  logic mw_ready;
  logic [`HIC_LINE_W-1:0] mw_addr;
  logic [`HIC_DSRC_W-1:0] mw_src;
  logic [`HIC_DATA_W-1:0] mw_data;
  logic [`HIC_STRB_W-1:0] mw_strb;
  logic mrr_valid;
  logic [`HIC_DSRC_W-1:0] mrr_src;
  logic [`HIC_DATA_W-1:0] mrr_data;
  logic [1:0] mrr_resp;
  logic mbr_valid;
  logic [`HIC_DSRC_W-1:0] mbr_src;
  logic [1:0] mbr_resp;

  // allocator side of the metadata mux
  logic alloc_mr_valid;
  logic alloc_mr_ready;
  logic [`HIC_LINE_W-1:0] alloc_mr_addr;
  logic [`HIC_DSRC_W-1:0] alloc_mr_src;
  logic alloc_mw_valid;
  logic alloc_mw_ready;
  logic [`HIC_LINE_W-1:0] alloc_mw_addr;
  logic [`HIC_DSRC_W-1:0] alloc_mw_src;
  logic [`HIC_DATA_W-1:0] alloc_mw_data;
  logic [`HIC_STRB_W-1:0] alloc_mw_strb;
  logic alloc_mrr_valid;
  logic [`HIC_DSRC_W-1:0] alloc_mrr_src;
  logic [`HIC_DATA_W-1:0] alloc_mrr_data;
  logic [1:0] alloc_mrr_resp;
  logic alloc_mbr_valid;
  logic [`HIC_DSRC_W-1:0] alloc_mbr_src;
  logic [1:0] alloc_mbr_resp;

  hic_alloc #(
      .FAR_EN     (1),
      .CACHE_DEPTH(CacheDepth),
      .LINE_BITS  (LineBits)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_cbmp_base (cfg_cbmp_base),
      .cfg_fbmp_base (cfg_fbmp_base),
      .cfg_mgd_chunks(cfg_mgd_chunks),
      .cfg_pool_limit(cfg_pool_limit),
      .cfg_far_frames(cfg_far_frames),
      .cfg_enable    (cfg_enable),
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
      .fd_free       (),
      .fd_pop        (fd_pop),
      .fd_want       (1'b0),
      .mr_valid      (alloc_mr_valid),
      .mr_ready      (alloc_mr_ready),
      .mr_addr       (alloc_mr_addr),
      .mr_src        (alloc_mr_src),
      .mw_valid      (alloc_mw_valid),
      .mw_ready      (alloc_mw_ready),
      .mw_addr       (alloc_mw_addr),
      .mw_src        (alloc_mw_src),
      .mw_data       (alloc_mw_data),
      .mw_strb       (alloc_mw_strb),
      .mrr_valid     (alloc_mrr_valid),
      .mrr_src       (alloc_mrr_src),
      .mrr_data      (alloc_mrr_data),
      .mrr_resp      (alloc_mrr_resp),
      .mbr_valid     (alloc_mbr_valid),
      .mbr_src       (alloc_mbr_src),
      .mbr_resp      (alloc_mbr_resp)
  );


  // ----------------------------------------------------------------------------
  // Metadata mux with three other requesters
  // ----------------------------------------------------------------------------
  // The cache, walker and heat sweep requesters read and write lines of
  // their own region, one transaction per source, so the mux arbitrates and
  // routes under load while the allocator runs.
  localparam longint OtherBase = 'h40000;
  int other_pct = 20;

  logic [2:0] other_mr_valid;
  logic [2:0] other_mr_ready;
  logic [`HIC_DSRC_W-1:0] other_mr_src[3];
  logic [2:0] other_mw_valid;
  logic [2:0] other_mw_ready;
  logic [`HIC_DSRC_W-1:0] other_mw_src[3];
  logic [2:0] other_mrr_valid;
  logic [2:0] other_mbr_valid;
  logic [`HIC_DSRC_W-1:0] shared_mrr_src;
  logic [`HIC_DATA_W-1:0] shared_mrr_data;
  logic [1:0] shared_mrr_resp;
  logic [`HIC_DSRC_W-1:0] shared_mbr_src;
  logic [1:0] shared_mbr_resp;
  bit other_open[64];
  int other_done = 0;

  function automatic logic [`HIC_DSRC_W-1:0] other_source(input int requester);
    case (requester)
      0: return `HIC_DSRC_W'($urandom_range(31));
      1: return `HIC_DSRC_W'(48 + $urandom_range(7));
      default: return `HIC_DSRC_W'(56 + $urandom_range(7));
    endcase
  endfunction

  function automatic int other_owner(input logic [`HIC_DSRC_W-1:0] src);
    if (src < 32) return 0;
    if (src < 48) return -1;
    if (src < 56) return 1;
    return 2;
  endfunction

  always @(posedge clk) begin
    logic [`HIC_DSRC_W-1:0] src;
    if (!rst_n) begin
      foreach (other_open[index]) other_open[index] = 1'b0;
      other_mr_valid <= 3'b000;
      other_mw_valid <= 3'b000;
    end else begin
      for (int requester = 0; requester < 3; requester++) begin
        if (other_mr_valid[requester] && other_mr_ready[requester])
          other_mr_valid[requester] <= 1'b0;
        if (other_mw_valid[requester] && other_mw_ready[requester])
          other_mw_valid[requester] <= 1'b0;
        if (!other_mr_valid[requester] && $urandom_range(99) < other_pct) begin
          src = other_source(requester);
          if (!other_open[src]) begin
            other_open[src] = 1'b1;
            other_mr_src[requester]   <= src;
            other_mr_valid[requester] <= 1'b1;
          end
        end
        if (!other_mw_valid[requester] && $urandom_range(99) < other_pct) begin
          src = other_source(requester);
          if (!other_open[src]) begin
            other_open[src] = 1'b1;
            other_mw_src[requester]   <= src;
            other_mw_valid[requester] <= 1'b1;
          end
        end
        if (other_mrr_valid[requester]) begin
          if (other_owner(shared_mrr_src) != requester || !other_open[shared_mrr_src]) begin
            fail($sformatf(
                 "read response of source %0d routed to requester %0d", shared_mrr_src, requester));
          end
          if (shared_mrr_resp == `HIC_RESP_OKAY && shared_mrr_data[LineBits-1:0] != line_value(
                  OtherBase + shared_mrr_src
              )) begin
            fail($sformatf("read data of source %0d", shared_mrr_src));
          end
          other_open[shared_mrr_src] = 1'b0;
          other_done++;
        end
        if (other_mbr_valid[requester]) begin
          if (other_owner(shared_mbr_src) != requester || !other_open[shared_mbr_src]) begin
            fail($sformatf(
                 "write response of source %0d routed to requester %0d", shared_mbr_src, requester
                 ));
          end
          other_open[shared_mbr_src] = 1'b0;
          other_done++;
        end
      end
      if (alloc_mrr_valid && shared_mrr_src < 32)
        fail("cache read response routed to the allocator");
    end
  end

  assign alloc_mrr_src  = shared_mrr_src;
  assign alloc_mrr_data = shared_mrr_data;
  assign alloc_mrr_resp = shared_mrr_resp;
  assign alloc_mbr_src  = shared_mbr_src;
  assign alloc_mbr_resp = shared_mbr_resp;

  hic_meta_mux u_mux (
      .clk            (clk),
      .rst_n          (rst_n),
      .cache_mr_valid (other_mr_valid[0]),
      .cache_mr_ready (other_mr_ready[0]),
      .cache_mr_addr  (`HIC_LINE_W'(OtherBase + other_mr_src[0])),
      .cache_mr_src   (other_mr_src[0]),
      .cache_mw_valid (other_mw_valid[0]),
      .cache_mw_ready (other_mw_ready[0]),
      .cache_mw_addr  (`HIC_LINE_W'(OtherBase + other_mw_src[0])),
      .cache_mw_src   (other_mw_src[0]),
      .cache_mw_data  ({`HIC_DATA_W / 32{32'(other_mw_src[0]) * 32'h9E37_79B9}}),
      .cache_mw_strb  ('1),
      .cache_mrr_valid(other_mrr_valid[0]),
      .cache_mbr_valid(other_mbr_valid[0]),
      .alloc_mr_valid (alloc_mr_valid),
      .alloc_mr_ready (alloc_mr_ready),
      .alloc_mr_addr  (alloc_mr_addr),
      .alloc_mr_src   (alloc_mr_src),
      .alloc_mw_valid (alloc_mw_valid),
      .alloc_mw_ready (alloc_mw_ready),
      .alloc_mw_addr  (alloc_mw_addr),
      .alloc_mw_src   (alloc_mw_src),
      .alloc_mw_data  (alloc_mw_data),
      .alloc_mw_strb  (alloc_mw_strb),
      .alloc_mrr_valid(alloc_mrr_valid),
      .alloc_mbr_valid(alloc_mbr_valid),
      .walk_mr_valid  (other_mr_valid[1]),
      .walk_mr_ready  (other_mr_ready[1]),
      .walk_mr_addr   (`HIC_LINE_W'(OtherBase + other_mr_src[1])),
      .walk_mr_src    (other_mr_src[1]),
      .walk_mw_valid  (other_mw_valid[1]),
      .walk_mw_ready  (other_mw_ready[1]),
      .walk_mw_addr   (`HIC_LINE_W'(OtherBase + other_mw_src[1])),
      .walk_mw_src    (other_mw_src[1]),
      .walk_mw_data   ({`HIC_DATA_W / 32{32'(other_mw_src[1]) * 32'h9E37_79B9}}),
      .walk_mw_strb   ('1),
      .walk_mrr_valid (other_mrr_valid[1]),
      .walk_mbr_valid (other_mbr_valid[1]),
      .heat_mr_valid  (other_mr_valid[2]),
      .heat_mr_ready  (other_mr_ready[2]),
      .heat_mr_addr   (`HIC_LINE_W'(OtherBase + other_mr_src[2])),
      .heat_mr_src    (other_mr_src[2]),
      .heat_mw_valid  (other_mw_valid[2]),
      .heat_mw_ready  (other_mw_ready[2]),
      .heat_mw_addr   (`HIC_LINE_W'(OtherBase + other_mw_src[2])),
      .heat_mw_src    (other_mw_src[2]),
      .heat_mw_data   ({`HIC_DATA_W / 32{32'(other_mw_src[2]) * 32'h9E37_79B9}}),
      .heat_mw_strb   ('1),
      .heat_mrr_valid (other_mrr_valid[2]),
      .heat_mbr_valid (other_mbr_valid[2]),
      .s_mrr_src      (shared_mrr_src),
      .s_mrr_data     (shared_mrr_data),
      .s_mrr_resp     (shared_mrr_resp),
      .s_mbr_src      (shared_mbr_src),
      .s_mbr_resp     (shared_mbr_resp),
      .m_mr_valid     (mr_valid),
      .m_mr_ready     (mr_ready),
      .m_mr_addr      (mr_addr),
      .m_mr_src       (mr_src),
      .m_mw_valid     (mw_valid),
      .m_mw_ready     (mw_ready),
      .m_mw_addr      (mw_addr),
      .m_mw_src       (mw_src),
      .m_mw_data      (mw_data),
      .m_mw_strb      (mw_strb),
      .m_mrr_valid    (mrr_valid),
      .m_mrr_src      (mrr_src),
      .m_mrr_data     (mrr_data),
      .m_mrr_resp     (mrr_resp),
      .m_mbr_valid    (mbr_valid),
      .m_mbr_src      (mbr_src),
      .m_mbr_resp     (mbr_resp)
  );

  // ----------------------------------------------------------------------------
  // Test state
  // ----------------------------------------------------------------------------
  string test_name = "random";
  int seed = 1;
  int errors = 0;
  string first_error = "";
  longint cycle = 0;

  task automatic fail(input string message);
    errors++;
    if (errors == 1) first_error = message;
    if (errors <= 10) $display("ERROR %0d: %s", cycle, message);
  endtask

  // DRAM model knobs
  int ready_pct = 75;
  int error_pct = 0;
  int latency_max = 20;

  // traffic knobs
  int fd_pct = 0;

  // ----------------------------------------------------------------------------
  // Bitmap DRAM model
  // ----------------------------------------------------------------------------
  typedef struct {
    longint due;
    logic [`HIC_DSRC_W-1:0] src;
    longint line;
    bit error;
  } pending_t;

  logic [LineBits-1:0] memory[longint];
  pending_t reads[$];
  pending_t writes[$];
  int line_busy[longint];

  function automatic logic [LineBits-1:0] line_value(input longint line);
    if (memory.exists(line)) return memory[line];
    return '0;
  endfunction

  always @(negedge clk) begin
    mr_ready <= rst_n && ($urandom_range(99) < ready_pct);
    mw_ready <= rst_n && ($urandom_range(99) < ready_pct);
  end

  // responses are chosen among the due entries at random, so they return out
  // of order across sources
  task automatic pick_due(ref pending_t queue[$], output int position);
    int due_positions[$];
    position = -1;
    foreach (queue[entry]) if (queue[entry].due <= cycle) due_positions.push_back(entry);
    if (due_positions.size() > 0) begin
      position = due_positions[$urandom_range(due_positions.size()-1)];
    end
  endtask

  always @(posedge clk) begin
    int position;
    pending_t entry;
    mrr_valid <= 1'b0;
    mbr_valid <= 1'b0;
    if (!rst_n) begin
      reads.delete();
      writes.delete();
      line_busy.delete();
    end else begin
      // new requests
      if (mr_valid && mr_ready) begin
        entry.due   = cycle + 1 + $urandom_range(latency_max);
        entry.src   = mr_src;
        entry.line  = longint'(mr_addr);
        entry.error = ($urandom_range(99) < error_pct);
        if (line_busy.exists(entry.line))
          fail($sformatf("read of line %0h while busy", entry.line));
        line_busy[entry.line] = 1;
        reads.push_back(entry);
      end
      if (mw_valid && mw_ready) begin
        entry.due   = cycle + 1 + $urandom_range(latency_max);
        entry.src   = mw_src;
        entry.line  = longint'(mw_addr);
        entry.error = ($urandom_range(99) < error_pct);
        if (line_busy.exists(entry.line))
          fail($sformatf("write of line %0h while busy", entry.line));
        if (mw_strb != '1) fail("bitmap write without full strobes");
        line_busy[entry.line] = 1;
        if (!entry.error) memory[entry.line] = mw_data[LineBits-1:0];
        writes.push_back(entry);
      end

      // responses
      pick_due(reads, position);
      if (position >= 0) begin
        entry = reads[position];
        reads.delete(position);
        line_busy.delete(entry.line);
        mrr_valid <= 1'b1;
        mrr_src <= entry.src;
        mrr_resp <= entry.error ? `HIC_RESP_SLVERR : `HIC_RESP_OKAY;
        mrr_data  <= entry.error ? {`HIC_DATA_W{1'b1}} :
            {{(`HIC_DATA_W - LineBits) {1'b0}}, line_value(
            entry.line
        )};
      end
      pick_due(writes, position);
      if (position >= 0) begin
        entry = writes[position];
        writes.delete(position);
        line_busy.delete(entry.line);
        mbr_valid <= 1'b1;
        mbr_src   <= entry.src;
        mbr_resp  <= entry.error ? `HIC_RESP_SLVERR : `HIC_RESP_OKAY;
      end
    end
  end

  function automatic bit bitmap_bit(input int pool, input int index);
    longint bit_index;
    longint line;
    bit_index = (pool == Far) ? MgdChunks / 8 + index : index;
    line = ((pool == Chunk) ? CbmpLine : FbmpLine) + bit_index / LineBits;
    return line_value(line) [bit_index%LineBits];
  endfunction

  // ----------------------------------------------------------------------------
  // Pool model
  // ----------------------------------------------------------------------------
  // Bounds as the specification gives them: the chunk bound C, the frame
  // bound F in chunks and the far pool's open flag.
  int chunk_bound = StartLimit;
  int frame_bound = StartLimit;
  bit far_open = 1'b0;
  bit excl_on = 1'b0;
  int excl_first = 0;
  int excl_count = 0;

  // the same one cycle earlier, when the answer now seen was decided. The
  // allocator registers the exclusion, so a decision sees it one cycle late
  // and the answer now seen was checked against the exclusion of two cycles
  // ago.
  int chunk_bound_last = StartLimit;
  int frame_bound_last = StartLimit;
  bit far_open_last = 1'b0;
  bit excl_on_last = 1'b0;
  int excl_first_last = 0;
  int excl_count_last = 0;

  bit owned[3][int];
  int handed[3];
  int refused[3];
  int answers = 0;
  int requests = 0;
  int request_pool_q[$];
  bit request_walker_q[$];
  int last_index[3][$];

  function automatic bit inside_pool(input int pool, input int index, input bit last);
    int c = last ? chunk_bound_last : chunk_bound;
    int f = last ? frame_bound_last : frame_bound;
    bit open = last ? far_open_last : far_open;
    bit ex = last ? excl_on_last : excl_on;
    int ex_first = last ? excl_first_last : excl_first;
    int ex_count = last ? excl_count_last : excl_count;
    case (pool)
      Chunk:   return index < c && !(ex && index >= ex_first && index < ex_first + ex_count);
      Frame:   return index >= (f + 7) / 8 && index < MgdChunks / 8;
      default: return open && index < FarFrames;
    endcase
  endfunction

  function automatic int frames_free_model();
    int size = MgdChunks / 8 - (frame_bound + 7) / 8;
    int used = 0;
    foreach (owned[Frame][index]) if (inside_pool(Frame, index, 1'b0)) used++;
    return size - used;
  endfunction

  task automatic take(input int pool, input int index, input string how);
    if (owned[pool].exists(index))
      fail($sformatf("%s: pool %0d index %0d handed out twice", how, pool, index));
    owned[pool][index] = 1'b1;
    handed[pool]++;
    last_index[pool].push_back(index);
  endtask

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      request_pool_q.delete();
      request_walker_q.delete();
    end else begin
      // answers, decided one cycle earlier
      if (ar_valid) begin
        int pool;
        bit walker;
        answers++;
        if (request_pool_q.size() == 0) begin
          fail("answer without a request");
        end else begin
          pool   = request_pool_q.pop_front();
          walker = request_walker_q.pop_front();
          if (int'(ar_pool) != pool)
            fail($sformatf("answer for pool %0d, expected %0d", ar_pool, pool));
          if (ar_ok) begin
            if (!inside_pool(pool, int'(ar_index), 1'b1)) begin
              fail($sformatf("pool %0d index %0d handed out outside its bound", pool, ar_index));
            end
            take(pool, int'(ar_index), "ar");
          end else begin
            refused[pool]++;
          end
        end
      end

      // demand head, decided this cycle
      if (fd_valid && fd_pop) begin
        if (!inside_pool(Frame, int'(fd_frame), 1'b0)) begin
          fail($sformatf("demand frame %0d outside its bound", fd_frame));
        end
        take(Frame, int'(fd_frame), "fd");
      end

      if (aq_valid && aq_ready) begin
        requests++;
        request_pool_q.push_back(int'(aq_pool));
        request_walker_q.push_back(aq_walker);
      end

      if (af_valid && af_ready) begin
        owned[af_pool].delete(int'(af_index));
      end

      chunk_bound_last = chunk_bound;
      frame_bound_last = frame_bound;
      far_open_last = far_open;
      excl_on_last = excl_on;
      excl_first_last = excl_first;
      excl_count_last = excl_count;
      if (ab_valid && ab_ready) begin
        case (int'(ab_pool))
          Chunk: chunk_bound = int'(ab_bound);
          Frame: frame_bound = int'(ab_bound);
          Far: far_open = (ab_bound != 0);
          default: ;
        endcase
      end
      excl_on = ax_valid;
      excl_first = int'(ax_first);
      excl_count = int'(ax_count);
    end
  end

  // demand promotes pop the head at random
  always @(negedge clk) begin
    fd_pop <= fd_valid && ($urandom_range(99) < fd_pct);
  end

  // ----------------------------------------------------------------------------
  // Drivers
  // ----------------------------------------------------------------------------
  task automatic tick(input int count = 1);
    repeat (count) @(posedge clk);
  endtask

  task automatic request(input int pool, input bit walker = 1'b0);
    int waited = 0;
    @(negedge clk);
    aq_valid  = 1'b1;
    aq_pool   = pool[1:0];
    aq_walker = walker;
    @(posedge clk);
    while (!aq_ready) begin
      waited++;
      if (waited > AnswerLimit) begin
        fail($sformatf("request for pool %0d not accepted in %0d cycles", pool, AnswerLimit));
        break;
      end
      @(posedge clk);
    end
    @(negedge clk);
    aq_valid = 1'b0;
  endtask

  // wait until every accepted request has its answer
  task automatic settle_answers();
    int waited = 0;
    while (request_pool_q.size() != 0 || aq_valid) begin
      @(posedge clk);
      waited++;
      if (waited > AnswerLimit) begin
        fail("requests not answered within the bound");
        break;
      end
    end
    tick(2);
  endtask

  task automatic free(input int pool, input int index);
    int waited = 0;
    @(negedge clk);
    af_valid = 1'b1;
    af_pool  = pool[1:0];
    af_index = index;
    @(posedge clk);
    while (!af_ready) begin
      waited++;
      if (waited > AnswerLimit) begin
        fail("free not accepted");
        break;
      end
      @(posedge clk);
    end
    @(negedge clk);
    af_valid = 1'b0;
  endtask

  task automatic free_random(input int pool);
    int keys  [$];
    int index;
    foreach (owned[pool][key]) keys.push_back(key);
    if (keys.size() == 0) return;
    index = keys[$urandom_range(keys.size()-1)];
    free(pool, index);
  endtask

  task automatic free_all();
    int keys[$];
    for (int pool = 0; pool < 3; pool++) begin
      keys.delete();
      foreach (owned[pool][key]) keys.push_back(key);
      foreach (keys[entry]) free(pool, keys[entry]);
    end
  endtask

  task automatic wait_idle();
    int waited = 0;
    tick(2);
    while (al_busy) begin
      @(posedge clk);
      waited++;
      if (waited > 100000) begin
        fail("al_busy did not fall");
        break;
      end
    end
  endtask

  task automatic bound(input int pool, input int value);
    int waited = 0;
    @(negedge clk);
    ab_valid = 1'b1;
    ab_pool  = pool[1:0];
    ab_bound = value;
    @(posedge clk);
    while (!ab_ready) begin
      waited++;
      if (waited > 100000) begin
        fail("bound not accepted");
        break;
      end
      @(posedge clk);
    end
    @(negedge clk);
    ab_valid = 1'b0;
  endtask

  task automatic pool_op(input logic [1:0] op);
    while (al_busy) @(posedge clk);
    @(negedge clk);
    al_op = op;
    @(negedge clk);
    al_op = 2'd0;
    wait_idle();
  endtask

  // INIT clear, and the model forgets every owner
  task automatic init_clear();
    settle_answers();
    pool_op(2'd2);
    for (int pool = 0; pool < 3; pool++) owned[pool].delete();
  endtask

  // ----------------------------------------------------------------------------
  // Bitmap against the model
  // ----------------------------------------------------------------------------
  // After a flush on an idle allocator, a bit is set exactly when its index
  // is owned (HIC-MEM-05).
  task automatic check_bitmaps(input string when);
    int mismatches = 0;
    string first = "";
    int sizes[3] = '{MgdChunks, MgdChunks / 8, FarFrames};
    for (int pool = 0; pool < 3; pool++) begin
      for (int index = 0; index < sizes[pool]; index++) begin
        if (bitmap_bit(pool, index) != owned[pool].exists(index)) begin
          if (mismatches == 0) begin
            first = $sformatf("pool %0d index %0d bit %0d", pool, index, bitmap_bit(pool, index));
          end
          mismatches++;
        end
      end
    end
    if (mismatches != 0) begin
      fail($sformatf("%s: %0d bitmap bits differ from the owners, first %s", when, mismatches, first
           ));
    end
  endtask

  task automatic flush_and_check(input string when);
    settle_answers();
    pool_op(2'd1);
    tick(50);
    check_bitmaps(when);
  endtask

  task automatic check_frame_count(input string when);
    if (int'(al_frames) != frames_free_model()) begin
      fail($sformatf("%s: al_frames %0d, model %0d", when, al_frames, frames_free_model()));
    end
  endtask

  // ----------------------------------------------------------------------------
  // Tests
  // ----------------------------------------------------------------------------
  `include "hic_alloc_tb_tests.svh"

  initial begin
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    rst_n = 1'b0;
    tick(5);
    @(negedge clk);
    rst_n = 1'b1;
    run_test(test_name);
    tick(5);
    if (errors == 0 && handed[Chunk] + handed[Frame] + handed[Far] == 0 && test_name != "reset") begin
      fail("no index was handed out");
    end
    $display(
        "MEASURE alloc %s handed chunk=%0d frame=%0d far=%0d refused=%0d mux_others=%0d cycles=%0d",
        test_name, handed[Chunk], handed[Frame], handed[Far],
        refused[Chunk] + refused[Frame] + refused[Far], other_done, cycle);
    if (errors == 0) $display("PASS alloc %s seed=%0d", test_name, seed);
    else
      $display(
          "FAIL alloc %s seed=%0d %0d errors, first: %s", test_name, seed, errors, first_error
      );
    $finish;
  end

  initial begin
    #(64'd2_000_000_000);
    $display("FAIL alloc %s seed=%0d time-out", test_name, seed);
    $finish;
  end

endmodule
